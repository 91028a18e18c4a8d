# Unbounded proofs by abc pdr, one task for each group of properties.
[tasks]
reads
routing
writes

[options]
mode prove

[engines]
abc pdr

[script]
reads: read_slang -G CHECK_ROUTING=0 -G CHECK_WRITES=0 --top fme_axi_manager_props fme_pkg.sv fme_skid.sv fme_axi_manager.sv fme_axi_manager_props.sv
routing: read_slang -G CHECK_READS=0 -G CHECK_WRITES=0 --top fme_axi_manager_props fme_pkg.sv fme_skid.sv fme_axi_manager.sv fme_axi_manager_props.sv
writes: read_slang -G CHECK_READS=0 -G CHECK_ROUTING=0 --top fme_axi_manager_props fme_pkg.sv fme_skid.sv fme_axi_manager.sv fme_axi_manager_props.sv
prep -top fme_axi_manager_props
async2sync

[files]
rtl/fme_pkg.sv
rtl/common/fme_skid.sv
rtl/axi/fme_axi_manager.sv
formal/fme_axi_manager_props.sv
