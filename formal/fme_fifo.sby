# Unbounded proof by abc pdr, one task for each depth.
[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G DEPTH=3 --top fme_fifo_props fme_fifo.sv fme_fifo_props.sv
depth4: read_slang -G DEPTH=4 --top fme_fifo_props fme_fifo.sv fme_fifo_props.sv
prep -top fme_fifo_props
async2sync

[files]
rtl/common/fme_fifo.sv
formal/fme_fifo_props.sv
