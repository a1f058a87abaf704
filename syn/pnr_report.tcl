source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out [open $::env(REPORTS_DIR)/pna_pnr.txt w]
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "missing $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

# TIMING PER CORNER
# Setup at each corner, hold at each corner, with the extracted parasitics of the routed design
foreach scene {WC BC} {
  puts $out "setup_wns_ps $scene [format %.1f [worst_slack -max -scene $scene]]"
  puts $out "setup_tns_ps $scene [format %.1f [total_negative_slack -max -scene $scene]]"
  puts $out "hold_wns_ps $scene [format %.1f [worst_slack -min -scene $scene]]"
  puts $out "hold_tns_ps $scene [format %.1f [total_negative_slack -min -scene $scene]]"
}
report_checks -path_delay max -scene WC -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/pna_pnr_setup.txt
report_checks -path_delay min -scene BC -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/pna_pnr_hold.txt

# ROUTING
# A signal net with two or more pins and no wire is unrouted
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

# AREA
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP_PRE ENDCAP_POST ENDCAP}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "cell_area_um2 [format %.1f $cell_area]"
puts $out "macros $macros"
puts $out "macro_area_um2 [format %.1f $macro_area]"
puts $out "core_area_um2 [format %.1f $core_area]"
puts $out "utilization_pct [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]"
close $out
