# slow-corner rvt libraries, the landing-buffer macro and the shipped sources, for the synthesis scripts
# sets: platform, libs, sources

set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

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
