# usage: gatesyn tools/synth_units.tcl OUT_DIR UNIT [BLOCK], from the repository root
# BLOCK (kc_chol by default) names the file list that holds UNIT

set out_dir [lindex $argv 0]
set top [lindex $argv 1]
set block [lindex $argv 2]
if {$block eq ""} {
  set block kc_chol
}

# Each unit is built alone, with the units below it as boxes, so that its stages stay
# small enough to guide the proof. kc_chol keeps the units as modules and gives only the
# wiring between them.
set units {kc_rst_sync kc_regs kc_sched kc_dma kc_slot_store kc_seq kc_dot_array kc_rsqrt}
set kept(kc_chol) $units
set boxed(kc_dot_array) {kc_dot_unit}

source tools/synth_setup.tcl

read_rtl -top $top -include rtl -define KC_RAM_MACROS $sources
if {[info exists boxed($top)]} {
  foreach box $boxed($top) {
    read_rtl -blackbox $box
  }
}
if {[info exists kept($top)]} {
  set_keep_hierarchy -ports $kept($top)
}

set_design_rules -same_polarity
set_thread_count 2

# the block's constraints name the ports of kc_chol, so a unit is built to the clock alone
if {$top eq "kc_chol"} {
  read_sdc syn/kc_block.sdc
  synthesize
} else {
  synthesize -period 3000 -stages $out_dir/stages
}

write_netlist $out_dir/netlist.v
puts [format "FIGURE cells %d" [llength [get_cells *]]]
