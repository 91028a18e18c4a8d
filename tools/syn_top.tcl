# synthesis of one shipped build with the RAM macros as Liberty cells
# argv: top, file list, SDC, output folder, largest register array in bits, threads,
# then the Liberty files with the macros' last
lassign $argv top file_list sdc out_dir mem_max_bits threads
set libraries [lrange $argv 6 end]

set_thread_count $threads
foreach library $libraries {
  read_liberty -dont_use $::env(SYN_TOP_DONT_USE) $library
}

# sources from the file list, comment lines left out
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match //* $line]} {
    lappend sources $line
  }
}
close $list_file

set_memory_limit $mem_max_bits
read_rtl -top $top {*}$sources

# units kept apart, so that each one's worst path can be named
set units {
  u_reset_sync fme_reset_sync  u_regfile fme_regfile  u_job fme_job
  u_axi_manager fme_axi_manager  u_source_fetch fme_source_fetch  u_window fme_window
  u_analysis fme_analysis  u_motion fme_motion  u_temporal fme_temporal
  u_decision fme_decision  u_record_writer fme_record_writer
}
set_keep_hierarchy fme_top {*}[dict values $units]
set_design_rules -same_polarity
link_design $top
read_sdc $sdc

synthesize
write_netlist $out_dir/$top.v

# reports, each after its own heading line, for the report reader in syn/
# The estimate holds the design's worst paths with the wires, buffers and clock tree of
# layout estimated. The worst path of each unit is timed on the netlist after the
# buffer trees of layout are built, by syn/netlist_timing.tcl.
puts "== results"
report_results
puts "== cells"
report_cell_usage -flat
puts "== units"
report_cell_usage
puts "== estimate"
report_estimate -path_count 4
puts "== end"
