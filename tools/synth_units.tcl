# usage: gatesyn tools/synth_units.tcl OUT_DIR UNIT, from the repository root

set out_dir [lindex $argv 0]
set top [lindex $argv 1]
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Each unit is built alone, with the units below it as boxes, so that its stages stay
# small enough to guide the proof. kc_chol keeps the units as modules and gives only the
# wiring between them.
set units {kc_rst_sync kc_regs kc_sched kc_dma kc_slot_store kc_seq kc_dot_array kc_rsqrt}
set kept(kc_chol) $units
set boxed(kc_dot_array) {kc_dot_unit}

# slow corner, rvt
set libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libs $lib_dir/asap7sc7p5t_$group
}
lappend libs $lib_dir/fakeram7_64x256.lib
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram7_64x256.lef
flow_source $platform/setRC.tcl

set sources {}
set list_file [open rtl/kc_chol.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "//*" $line]} continue
  lappend sources rtl/$line
}
close $list_file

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
  read_sdc syn/kc_chol.sdc
  synthesize
} else {
  synthesize -period 3000 -stages $out_dir/stages
}

write_netlist $out_dir/netlist.v
puts [format "FIGURE cells %d" [llength [get_cells *]]]
