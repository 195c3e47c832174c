# gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR [KEEP_MODULE...]
lassign $argv top file_list out_dir
set keep [lrange $argv 3 end]
file mkdir $out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}

set sources {}
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir+*" $line] || [string match "#*" $line]} { continue }
  lappend sources $line
}
read_rtl -top $top -include rtl -define BCP_ASAP7_MACROS {*}$sources
read_sdc syn/bcp.sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
foreach module $keep { set_keep_hierarchy $module }
set_thread_count 8
synthesize

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 5 > $out_dir/paths.txt
write_netlist $out_dir/$top.v
