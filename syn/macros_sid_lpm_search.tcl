# MACRO PLACEMENT OF THE SEARCH BLOCK
# A level's node word becomes the next level's bank address in the same cycle, so the banks go around
# the core in lookup order with the lookup logic inside: the root table and levels 1 to 8 along the
# bottom edge, levels 9 to 12 up the right edge, and the leaf banks along the top edge, where the last
# stages read them together with bank 12. The macro placer, which knows nothing of that order, left a
# level's bank up to 376 um from the next level's.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set left [expr { double([$core xMin]) / $dbu + $halo_x }]
set bottom [expr { double([$core yMin]) / $dbu + $halo_y }]
set right [expr { double([$core xMax]) / $dbu - $halo_x }]
set top [expr { double([$core yMax]) / $dbu - $halo_y }]

# BANKS
# Each bank's macros in row and column order of the RAM wrapper, with the macro size. The macro placer
# has locked its placement, which is released here.
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  $inst setPlacementStatus PLACED
  set name [$inst getName]
  if { ![regexp {g_(rt|node|leaf)\\?\[([0-9]+)\\?\]} $name -> kind index] } {
    error "macro placement: macro $name belongs to no bank"
  }
  lappend banks($kind$index) $name
  set size($kind$index) [list [expr { double([$master getWidth]) / $dbu }] \
    [expr { double([$master getHeight]) / $dbu }]]
}
foreach bank [array names banks] {
  set banks($bank) [lsort -dictionary $banks($bank)]
}

# A macro at a lower left corner in um, snapped to the placement sites and rows. The database is set
# directly, because the placer's own command refuses a move onto a macro that is still to be moved.
proc put_macro { name x y } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set site [[lindex [$block getRows] 0] getSite]
  set site_w [$site getWidth]
  set site_h [$site getHeight]
  set inst [$block findInst $name]
  set x_dbu [expr { [$core xMin] + round(($x * $dbu - [$core xMin]) / $site_w) * $site_w }]
  set y_dbu [expr { [$core yMin] + round(($y * $dbu - [$core yMin]) / $site_h) * $site_h }]
  $inst setOrient R0
  $inst setLocation $x_dbu $y_dbu
  $inst setPlacementStatus FIRM
}

# A bank as a grid of columns, filled column by column from its lower left corner
proc place_bank { bank x y columns gap_x gap_y } {
  upvar banks banks size size
  lassign $size($bank) width height
  set rows [expr { ([llength $banks($bank)] + $columns - 1) / $columns }]
  set index 0
  foreach name $banks($bank) {
    set column [expr { $index / $rows }]
    set row [expr { $index % $rows }]
    put_macro $name [expr { $x + $column * ($width + $gap_x) }] [expr { $y + $row * ($height + $gap_y) }]
    incr index
  }
  return [expr { $columns * $width + ($columns - 1) * $gap_x }]
}

proc bank_width { bank columns gap_x } {
  upvar size size
  return [expr { $columns * [lindex $size($bank) 0] + ($columns - 1) * $gap_x }]
}

# BOTTOM EDGE
# The root table and levels 1 to 8, each bank with its number of columns, spread over the edge
set row_banks {{rt0 1} {rt1 1} {node1 1} {node2 1} {node3 1} {node4 1} {node5 1} {node6 3} {node7 3}
  {node8 3}}
set used 0.0
foreach entry $row_banks {
  set used [expr { $used + [bank_width {*}$entry [expr { 2.0 * $halo_x }]] }]
}
# Halos of neighbouring banks may overlap, but a gap of one halo is the least that leaves their pins
# room to be reached.
set gap [expr { ($right - $left - $used) / ([llength $row_banks] - 1) }]
if { $gap < $halo_x } {
  error "macro placement: the bottom edge is [format %.1f [expr { $right - $left }]] um, short of\
    [format %.1f [expr { $used + $halo_x * ([llength $row_banks] - 1) }]] um"
}
set x $left
foreach entry $row_banks {
  lassign $entry bank columns
  set x [expr { $x + [place_bank $bank $x $bottom $columns [expr { 2.0 * $halo_x }] [expr { 2.0 * $halo_y }]] + $gap }]
}

# RIGHT EDGE
# Levels 9 to 12 above level 8, against the right edge
set node8_height [expr { 3 * [lindex $size(node8) 1] + 2 * 2.0 * $halo_y }]
set y [expr { $bottom + $node8_height + 2.0 * $halo_y }]
foreach entry {{node9 3} {node10 2} {node11 2} {node12 2}} {
  lassign $entry bank columns
  set x [expr { $right - [bank_width $bank $columns [expr { 2.0 * $halo_x }]] }]
  place_bank $bank $x $y $columns [expr { 2.0 * $halo_x }] [expr { 2.0 * $halo_y }]
  set rows [expr { ([llength $banks($bank)] + $columns - 1) / $columns }]
  set y [expr { $y + $rows * ([lindex $size($bank) 1] + 2.0 * $halo_y) }]
}
if { $y - 2.0 * $halo_y > $top } {
  error "macro placement: levels 9 to 12 reach [format %.1f $y] um, above the core"
}

# TOP EDGE
# The leaf banks side by side, from the right edge's column leftwards
set right_column [expr { $right - [bank_width node9 3 [expr { 2.0 * $halo_x }]] }]
lassign $size(leaf0) leaf_width leaf_height
set x [expr { $right_column - 2.0 * $halo_x - $leaf_width }]
set y [expr { $top - $leaf_height }]
foreach name [concat $banks(leaf0) $banks(leaf1)] {
  if { $x < $left } {
    error "macro placement: the leaf banks do not fit along the top edge"
  }
  put_macro $name $x $y
  set x [expr { $x - $leaf_width - 2.0 * $halo_x }]
}
