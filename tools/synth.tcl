# usage: gatesyn tools/synth.tcl OUT_DIR [BLOCK [DOT_UNITS [units]]], from the repository root
# BLOCK is kc_chol (default) or kc_qr; DOT_UNITS sets NumDotUnits of kc_chol; units keeps
# the units of kc_chol as modules, for the equivalence proof only

set out_dir [lindex $argv 0]
set block [lindex $argv 1]
if {$block eq ""} {
  set block kc_chol
}
set dot_units [lindex $argv 2]
if {$dot_units eq ""} {
  set dot_units 8
}
set keep_units [expr {[lindex $argv 3] eq "units"}]
set top $block

source tools/synth_setup.tcl

set parameters {}
if {$block eq "kc_chol"} {
  lappend parameters -parameter NumDotUnits=$dot_units
}
read_rtl -top $top -include rtl -define KC_RAM_MACROS {*}$parameters $sources

# kc_qr keeps its units as modules, each built where it stands, so that the equivalence
# proof can take every multiplier array alone; the nine lanes come out as variants
set kept(kc_qr) {kc_rst_sync kc_regs kc_qr_sched kc_qr_dma kc_qr_seq kc_qr_gen kc_rsqrt kc_qr_rot
                 kc_qr_rot_lane kc_qr_rstore kc_qr_back kc_qr_back_step}
# The release netlist of kc_chol stays flat, because keeping its units cost slack. The
# proof's build keeps them and the lanes of kc_dot_array, so that the array is proved
# with its lanes as boxes.
if {$block eq "kc_chol" && $keep_units} {
  set kept(kc_chol) {kc_rst_sync kc_regs kc_sched kc_dma kc_slot_store kc_seq kc_dot_array kc_rsqrt
                     kc_dot_unit kc_scale_lane kc_dot_resbuf}
}
if {[info exists kept($block)]} {
  set_keep_hierarchy -in_place $kept($block)
}

set_design_rules -same_polarity
set_thread_count 4

# Aim 10% past the clock, because the estimate counts high-fanout buffering that the netlist does not have yet.
# kc_qr aims 15% past it, because at 10% the adders of its back substitution land a few ps either
# side of the clock from one build to the next.
set derate(kc_chol) 0.10
set derate(kc_qr) 0.15
set_layout_estimate -figures [list derate $derate($block)]

# The order in which gates are met. kc_chol takes draw 1, because with draw 0 the lanes of its
# scale multipliers missed the clock in the netlist by 86 ps. KC_SYNTH_SEED draws another for a trial.
set seed(kc_chol) 1
set seed(kc_qr) 0
if {[info exists ::env(KC_SYNTH_SEED)]} {
  set seed($block) $::env(KC_SYNTH_SEED)
}

read_sdc syn/kc_block.sdc
synthesize -seed $seed($block) -stages $out_dir/stages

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
if {$block eq "kc_chol"} {
  puts [format "FIGURE dot_units %d" $dot_units]
}
puts [format "FIGURE cells %d" [llength $cells]]
puts [format "FIGURE area_um2 %.1f" $area]
puts [format "FIGURE wns_ps %.1f" [worst_slack -max]]
puts [format "FIGURE tns_ps %.1f" [total_negative_slack -max]]
