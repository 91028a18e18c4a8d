# Unbounded proof by abc pdr.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fme_skid_props fme_skid.sv fme_skid_props.sv
prep -top fme_skid_props
async2sync

[files]
rtl/common/fme_skid.sv
formal/fme_skid_props.sv
