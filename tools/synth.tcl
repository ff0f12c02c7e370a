# usage: gatesyn tools/synth.tcl OUT_DIR [DOT_UNITS], from the repository root

set out_dir [lindex $argv 0]
set dot_units [lindex $argv 1]
if {$dot_units eq ""} {
  set dot_units 8
}
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set top kc_chol

# slow corner, rvt
set libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libs $lib_dir/asap7sc7p5t_$group
}
# The macro library is read last because the first library sets the time unit.
lappend libs $lib_dir/fakeram7_64x256.lib
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram7_64x256.lef
flow_source $platform/setRC.tcl

# sources from the shipped file list
set sources {}
set list_file [open rtl/kc_chol.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "//*" $line]} continue
  lappend sources rtl/$line
}
close $list_file

read_rtl -top $top -include rtl -define KC_RAM_MACROS -parameter NumDotUnits=$dot_units $sources

set_design_rules -same_polarity
set_thread_count 4

# Aim 10% past the clock, because the estimate counts high-fanout buffering that the netlist does not have yet.
set_layout_estimate -figures {derate 0.10}

read_sdc syn/kc_chol.sdc
synthesize -stages $out_dir/stages

# results
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 50 > $out_dir/paths.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/drv.rpt
report_check_types -max_slew -max_capacitance -violators > $out_dir/drv_nets.rpt

set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
puts [format "FIGURE dot_units %d" $dot_units]
puts [format "FIGURE cells %d" [llength $cells]]
puts [format "FIGURE area_um2 %.1f" $area]
puts [format "FIGURE wns_ps %.1f" [worst_slack -max]]
puts [format "FIGURE tns_ps %.1f" [total_negative_slack -max]]
