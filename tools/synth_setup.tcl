# slow-corner rvt libraries, a block's macros and its shipped sources, for the synthesis scripts
# reads: block (kc_chol unless set); sets: platform, libs, sources

if {![info exists block]} {
  set block kc_chol
}

# macros that the ram wrappers place under KC_RAM_MACROS
set block_macros(kc_chol) {fakeram7_64x256}
set block_macros(kc_qr) {fakeram7_256x256 fakeregfile_128x64}

set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# slow corner, rvt
set libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libs $lib_dir/asap7sc7p5t_$group
}
# The macro libraries are read last because the first library sets the time unit.
foreach macro $block_macros($block) {
  lappend libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $block_macros($block) {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# sources from the shipped file list
set sources {}
set list_file [open rtl/$block.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "//*" $line]} continue
  lappend sources rtl/$line
}
close $list_file
