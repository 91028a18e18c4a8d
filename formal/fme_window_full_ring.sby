# Unbounded proofs by abc pdr. The bank of every pushed word is free, and a cycle after
# the ring's hold has no read, as the window stops its read pipeline.
# runs: any reads in any cycle, with no idle cycle
# rows: each read one row below the last, six banks at most
# search: at most 22 read cycles in a row, as the refinement loads a patch, and no hold
# The RAM wrapper of the write buffer is replaced by a model with no storage and free read
# data, since the proofs are about drains and not about words.
[tasks]
runs
rows
search

[options]
mode prove

[engines]
abc pdr

[script]
runs: read_slang -G WAIT_LIMIT=26 --top fme_window_full_ring_props fme_pkg.sv fme_window_pkg.sv fme_ram_1r1w_free.sv fme_window_full_write.sv fme_window_full_ring_props.sv
rows: read_slang -G ROW_STEP=1 -G WAIT_LIMIT=5 --top fme_window_full_ring_props fme_pkg.sv fme_window_pkg.sv fme_ram_1r1w_free.sv fme_window_full_write.sv fme_window_full_ring_props.sv
search: read_slang -G READ_RUN=22 -G WAIT_LIMIT=24 --top fme_window_full_ring_props fme_pkg.sv fme_window_pkg.sv fme_ram_1r1w_free.sv fme_window_full_write.sv fme_window_full_ring_props.sv
prep -top fme_window_full_ring_props
async2sync

[files]
rtl/fme_pkg.sv
rtl/window/fme_window_pkg.sv
formal/fme_ram_1r1w_free.sv
rtl/window/fme_window_full_write.sv
formal/fme_window_full_ring_props.sv
