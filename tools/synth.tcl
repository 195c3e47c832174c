# gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR [KEEP_MODULE...]
# SYNTH_THREADS sets the thread count (4 if unset); SYNTH_REFERENCE=1 also
# writes the equivalence reference and the stage hints beside the netlist;
# SYNTH_PARAMETERS sets parameters of the top; SYNTH_SDC names the constraint
# file (syn/bcp.sdc if unset).
lassign $argv top file_list out_dir
set keep [lrange $argv 3 end]
file mkdir $out_dir

set threads 4
if {[info exists ::env(SYNTH_THREADS)]} { set threads $::env(SYNTH_THREADS) }
set reference [expr {[info exists ::env(SYNTH_REFERENCE)] && $::env(SYNTH_REFERENCE)}]

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64} {
  read_liberty $lib_dir/$macro.lib
}

set sources {}
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir+*" $line] || [string match "#*" $line]} { continue }
  lappend sources $line
}
# SYNTH_PARAMETERS "NAME=VALUE ..." sets parameters of the top for a reduced build
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach setting $::env(SYNTH_PARAMETERS) { lappend parameters -parameter $setting }
}
read_rtl -top $top -include rtl -define BCP_ASAP7_MACROS {*}$parameters {*}$sources
set_design_rules -same_polarity
foreach module $keep { set_keep_hierarchy $module }
set sdc syn/bcp.sdc
if {[info exists ::env(SYNTH_SDC)] && $::env(SYNTH_SDC) ne ""} { set sdc $::env(SYNTH_SDC) }
read_sdc $sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

if {$reference} {
  file mkdir $out_dir/ref
  write_reference -findings $out_dir/findings.txt $out_dir/ref/$top.ref.v
  # units whose equivalence check needs the netlist built from provable rewrites
  if {[info exists ::env(SYNTH_PROVABLE)] && $::env(SYNTH_PROVABLE)} {
    synthesize -provable -stages $out_dir/stages
  } else {
    synthesize -stages $out_dir/stages
  }
} else {
  synthesize
}

report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_checks -path_count 20 -group_path_count 5 > $out_dir/paths.txt
report_checks -path_delay min -path_count 5 > $out_dir/hold.txt
report_wns > $out_dir/wns.txt

# worst path ending in each kept unit, grouped by the instance prefix of the data pin
array set unit_pins {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0 || [string first / $name [expr {$slash + 1}]] < 0} { continue }
  lappend unit_pins([string range $name 0 [expr {$slash - 1}]]) $pin
}
foreach instance [array names unit_pins] {
  set file $out_dir/unit_path.[string map {[ _ ] _} $instance].txt
  if {[catch {report_checks -path_count 1 -to $unit_pins($instance) > $file} message]} {
    set handle [open $file w]
    puts $handle "report failed: $message"
    close $handle
  }
}

write_netlist $out_dir/$top.v
