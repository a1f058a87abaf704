# CORE AREA
# The core is sized from the cells and from the macros with their halos, because the halos of many small
# macros need more room than a fixed utilization leaves (42 register files in pna_csr did not fit in the
# macro placer at 40 %). The cells get the placement density and a quarter more for the macro channels.
# A block of a few macros and almost no cells gets at least three times its macros with their halos: the
# macro placer tiles whole macros beside the cells, and five macros of pna_sid_lpm_release found no tiling
# in a core sized by area alone (13.8 %).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set halo_x [lindex $::env(MACRO_PLACE_HALO) 0]
set halo_y [lindex $::env(MACRO_PLACE_HALO) 1]
set macro_area 0.0
set halo_area 0.0
set cell_area 0.0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr { double([$master getWidth]) / $dbu }]
  set height [expr { double([$master getHeight]) / $dbu }]
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr { $macro_area + $width * $height }]
    set halo_area [expr { $halo_area + ($width + 2 * $halo_x) * ($height + 2 * $halo_y) }]
  } else {
    set cell_area [expr { $cell_area + $width * $height }]
  }
}
set core_area [expr { 1.25 * ($halo_area + $cell_area / $::env(PLACE_DENSITY)) }]
if { $macro_count > 0 && $macro_count <= 8 && $core_area < 3.0 * $halo_area } {
  set core_area [expr { 3.0 * $halo_area }]
}
# PIN PERIMETER
# The pin placer puts a pin on every second track of M4 and M5, about ten pins per um of die edge (2,580
# places on the 254 um edge of the update block of pna_sid_lpm, which has 2,939 ports). A block with many
# ports gets an edge that holds them with a quarter more.
set pin_side [expr { 1.25 * [llength [$block getBTerms]] * 0.1 / 4.0 }]
if { $core_area < $pin_side * $pin_side } {
  set core_area [expr { $pin_side * $pin_side }]
}
set utilization [expr { 100.0 * ($macro_area + $cell_area) / $core_area }]
if { $utilization < $::env(CORE_UTILIZATION) } {
  set ::env(CORE_UTILIZATION) [format %.1f $utilization]
}
puts "Core utilization $::env(CORE_UTILIZATION) %: macros [format %.0f $macro_area] um2 with halos\
  [format %.0f $halo_area] um2, cells [format %.0f $cell_area] um2"
