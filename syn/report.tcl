source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit $::env(DESIGN_NAME)
set reports $::env(REPORTS_DIR)
set scene WC
set path_count 20

# PATH GROUPS
set data_inputs [all_inputs -no_clocks]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]

proc report_paths {file} {
  report_checks -path_delay max -scene $::scene -group_path_count $::path_count -endpoint_path_count 1 \
    -sort_by_slack -fields {fanout cap slew} -digits 1 > $file
}

# SYNTHESIZED NETLIST
# Synthesis leaves the reset nets, the ports and the memory pins unbuffered. Recovery and removal checks
# stay off in every figure below, because the reset tree is only built at placement, so data pins alone
# are timed.
check_setup -verbose > $reports/pna_check_setup.txt
set setup_problems [exec wc -l < $reports/pna_check_setup.txt]
sta::set_recovery_removal_checks_enabled 0
set wns_unbuffered [worst_slack -max -scene $scene]

# FAN-OUT BUFFERING
# Synthesis buffers large fan-outs as long chains. In a unit they are removed, and the resizer's
# pre-placement mode rebuilds every large fan-out as a buffer tree. The figures have no wire load, so the
# slack is an upper bound. The repaired netlist is kept for the whole engine.
# The whole engine is joined from those repaired netlists and is not repaired again, because its own
# repair took most of 40 minutes. This assumes that every net of pna_top itself runs from a unit's port buffer (or a top
# port) to the port buffers of the units that read it, so its load is a few input pins. The largest
# fan-out of such a net is reported to show that this holds.
if {$unit ne "pna_top"} {
  remove_buffers
  buffer_ports
  repair_design -pre_placement
  write_verilog $::env(RESULTS_DIR)/pna_repaired.v
}

# NETLIST CONTENTS
# The netlist is counted as it is timed, after the fan-out repair. Macros are the platform memories.
# Flops are the library's sequential cells. In the whole engine every instance is counted against the
# unit whose instance (u_<unit>) holds it, and the rest against pna_top. A unit run counts its
# sub-module instances instead.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set units [expr {[info exists ::env(SYNTH_BLACKBOXES)] ? $::env(SYNTH_BLACKBOXES) : {}}]

# A unit run names the sub-module instead
proc unit_of {name} {
  set top [lindex [split $name /] 0]
  if {$top eq $name} {
    return $::unit
  }
  if {[llength $::units] == 0} {
    return "$::unit/$top"
  }
  if {[string match u_* $top] && [lsearch -exact $::units "pna_[string range $top 2 end]"] >= 0} {
    return "pna_[string range $top 2 end]"
  }
  return $::unit
}

# A path point is a port or an instance pin, and the pin name is not part of the owner.
proc owner_of {point} {
  set slash [string last / $point]
  return [unit_of [expr {$slash < 0 ? $point : [string range $point 0 [expr {$slash - 1}]]}]]
}

set cells 0
set flops 0
set cell_area 0.0
set macro_area 0.0
set macros [dict create]
set per_unit [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set owner [unit_of [$inst getName]]
  if {![dict exists $per_unit $owner]} {
    dict set per_unit $owner {0 0 0.0 0}
  }
  lassign [dict get $per_unit $owner] unit_cells unit_flops unit_area unit_macros
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $area}]
    incr unit_macros
  } else {
    incr cells
    incr unit_cells
    set cell_area [expr {$cell_area + $area}]
    set unit_area [expr {$unit_area + $area}]
    if {[regexp {^(ASYNC_)?DFF|^DHL|^DLL} [$master getName]]} {
      incr flops
      incr unit_flops
    }
  }
  dict set per_unit $owner [list $unit_cells $unit_flops $unit_area $unit_macros]
}
set macro_count 0
set macro_kinds {}
dict for {name count} $macros {
  incr macro_count $count
  lappend macro_kinds "$count $name"
}

report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/pna_electrical.txt
report_paths $reports/pna_timing.txt

set wns [worst_slack -max -scene $scene]
set tns [total_negative_slack -max -scene $scene]
set paths [find_timing_paths -path_delay max -scene $scene -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  error "$unit: no constrained path"
}
set path_rows {}
foreach path [lrange $paths 0 [expr {$path_count - 1}]] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  lappend path_rows "[format %.0f [get_property $path slack]] [owner_of $start] [owner_of $end] $start $end"
}
set negative [sta::endpoint_violation_count max]

# FAILING ENDPOINTS
# Every failing endpoint with the start point of its worst path in each path group it belongs to, up to
# 5,000 in a group, so that the designers can group them by register.
set fh [open $reports/pna_endpoints.txt w]
foreach path [find_timing_paths -path_delay max -scene $scene -group_path_count 5000 -endpoint_path_count 1 \
  -sort_by_slack -slack_max 0] {
  puts $fh "[format %.0f [get_property $path slack]] [get_full_name [get_property $path startpoint]]\
    [get_full_name [get_property $path endpoint]]"
}
close $fh

# UNIT INTERFACES
# In the whole engine every net of pna_top itself joins a driving unit (or a top port) to the units that
# read it. Each pair of units is given the worst slack at its reading pins, with a count of its nets and
# of the failing ones, and the worst path through its worst net is reported in full.
# An unconstrained pin reads as no slack or as a huge one.
proc timed {slack} {
  return [expr {[string is double -strict $slack] && abs($slack) < 1e6}]
}

set interfaces {}
set glue_fanout 0
set glue_net none
if {$unit == "pna_top"} {
  set clock_ports [lmap port [all_inputs] {get_full_name $port}]
  foreach port $data_inputs {
    set clock_ports [lsearch -all -inline -not -exact $clock_ports [get_full_name $port]]
  }
  set pairs [dict create]
  foreach net [get_nets *] {
    set name [get_full_name $net]
    if {[string first / $name] >= 0 || [lsearch -exact $clock_ports $name] >= 0} {
      continue
    }
    set drivers [sta::net_driver_pins $net]
    if {[llength $drivers] != 1} {
      continue
    }
    set driver [lindex $drivers 0]
    if {![timed [get_property $driver slack_max]]} {
      continue
    }
    set driver_name [get_full_name $driver]
    set from [expr {[string first / $driver_name] < 0 ? "port" : [owner_of $driver_name]}]

    # Reading pins
    set loads {}
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
      lappend loads $pin [owner_of [get_full_name $pin]]
    }
    foreach port [get_ports -quiet -of_objects $net -filter "direction == output"] {
      lappend loads $port port
    }
    if {[llength $loads] / 2 > $glue_fanout} {
      set glue_fanout [expr {[llength $loads] / 2}]
      set glue_net $name
    }

    # Worst slack per reading unit
    set worst [dict create]
    foreach {load to} $loads {
      set slack [get_property $load slack_max]
      if {![timed $slack]} {
        continue
      }
      if {![dict exists $worst $to] || $slack < [lindex [dict get $worst $to] 0]} {
        dict set worst $to [list $slack $load]
      }
    }
    dict for {to worst_load} $worst {
      lassign $worst_load slack load
      set pair "$from->$to"
      if {![dict exists $pairs $pair]} {
        dict set pairs $pair [list $slack $load $name 0 0]
      }
      lassign [dict get $pairs $pair] pair_slack pair_load pair_name nets failing
      incr nets
      if {$slack < 0} {
        incr failing
      }
      if {$slack < $pair_slack} {
        set pair_slack $slack
        set pair_load $load
        set pair_name $name
      }
      dict set pairs $pair [list $pair_slack $pair_load $pair_name $nets $failing]
    }
  }

  set rows {}
  dict for {pair row} $pairs {
    lappend rows [list $pair {*}$row]
  }
  close [open $reports/pna_interfaces.txt w]
  foreach row [lsort -real -index 1 $rows] {
    lassign $row pair slack load name nets failing
    set path [lindex [find_timing_paths -path_delay max -scene $scene -through $load] 0]
    if {$path == ""} {
      error "$unit: no path through $name"
    }
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    lappend interfaces "[format %.0f $slack] $pair $failing $nets $name $start $end"
    report_checks -path_delay max -scene $scene -through $load -fields {fanout cap slew} -digits 1 \
      >> $reports/pna_interfaces.txt
  }
}

# SUMMARY
set fh [open $reports/pna_summary.txt w]
puts $fh "unit $unit"
puts $fh "cells $cells"
puts $fh "flops $flops"
puts $fh "cell_area_um2 [format %.0f $cell_area]"
puts $fh "macro_area_um2 [format %.0f $macro_area]"
puts $fh "macros $macro_count"
puts $fh "macro_kinds [join $macro_kinds {, }]"
puts $fh "setup_problems $setup_problems"
puts $fh "wns_unbuffered_ps [format %.0f $wns_unbuffered]"
puts $fh "wns_ps [format %.0f $wns]"
puts $fh "tns_ps [format %.0f $tns]"
puts $fh "negative_endpoints $negative"
if {$unit == "pna_top"} {
  puts $fh "glue_fanout $glue_fanout $glue_net"
}
foreach owner [lsort [dict keys $per_unit]] {
  lassign [dict get $per_unit $owner] unit_cells unit_flops unit_area unit_macros
  puts $fh "part $owner $unit_cells $unit_flops [format %.0f $unit_area] $unit_macros"
}
foreach row $path_rows {
  puts $fh "path $row"
}
foreach row $interfaces {
  puts $fh "interface $row"
}
close $fh
