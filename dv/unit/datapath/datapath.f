rtl/fme_pkg.sv
rtl/common/fme_fifo.sv
rtl/common/fme_skid.sv
rtl/common/fme_ram_1r1w.sv
-f rtl/fme_macros.f
rtl/axi/fme_axi_manager.sv
rtl/source/fme_decimator.sv
rtl/source/fme_source_fetch.sv
rtl/writer/fme_record_writer.sv
rtl/checkers/fme_fifo_checker.sv
rtl/checkers/fme_skid_checker.sv
rtl/checkers/fme_ram_1r1w_checker.sv
rtl/checkers/fme_axi_manager_checker.sv
rtl/checkers/fme_source_fetch_checker.sv
rtl/checkers/fme_record_writer_checker.sv
rtl/checkers/fme_datapath_binds.sv
rtl/checkers/fme_record_writer_twin.sv
dv/unit/datapath/fme_tb_axi_memory.sv
