# Macros of kc_qr, where the macro placer puts them for the current netlist, except the first R store
# column. At the placer's spot (119.768 um) the router left spacing violations and shorts at that
# macro's pin edge in either orientation, so it stands 2.7 um further left.
set places {
  {u_dma/u_land.u_landing.g_macro_256.u_macro} {355.639 70.632} MX
  {u_rstore/u_ram.g_macro.g_col\[0\].u_macro} {117.068 182.112} MY
  {u_rstore/u_ram.g_macro.g_col\[1\].u_macro} {125.547 244.224} MY
  {u_rstore/u_ram.g_macro.g_col\[2\].u_macro} {166.838 200.592} R0
  {u_rstore/u_ram.g_macro.g_col\[3\].u_macro} {172.07 282.96} MY
}

foreach {name location orient} $places {
  place_macro -macro_name $name -location $location -orientation $orient
}

# 2 um soft halo on the pin side, which is the left edge in R0 and MX and the right edge in MY
set block [ord::get_db_block]
set pin_side [ord::microns_to_dbu 2.0]
set edge [ord::microns_to_dbu 0.135]
foreach {name location orient} $places {
  set inst [$block findInst $name]
  set box [$inst getBBox]
  set left $edge
  set right $edge
  if {$orient eq "MY"} {
    set right $pin_side
  } else {
    set left $pin_side
  }
  set halo [odb::dbBlockage_create $block [expr {[$box xMin] - $left}] [expr {[$box yMin] - $edge}] \
    [expr {[$box xMax] + $right}] [expr {[$box yMax] + $edge}] $inst]
  $halo setSoft
}
