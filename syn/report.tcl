source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit $::env(DESIGN_NAME)
set reports $::env(REPORTS_DIR)
set scene WC
set path_count 10

# NETLIST CONTENTS
# Macros are the platform memories. Flops are the library's sequential cells.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set flops 0
set cell_area 0.0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
  } else {
    incr cells
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    if {[regexp {^(ASYNC_)?DFF|^DHL|^DLL} [$master getName]]} {
      incr flops
    }
  }
}
set macro_count 0
set macro_kinds {}
dict for {name count} $macros {
  incr macro_count $count
  lappend macro_kinds "$count $name"
}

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
# Synthesis leaves the reset nets, the ports and the memory pins unbuffered, so this figure is kept in
# the summary only, with data pins alone timed.
check_setup -verbose > $reports/pna_check_setup.txt
set setup_problems [exec wc -l < $reports/pna_check_setup.txt]
sta::set_recovery_removal_checks_enabled 0
set wns_unbuffered [worst_slack -max -scene $scene]
sta::set_recovery_removal_checks_enabled 1

# FAN-OUT BUFFERING
# Synthesis buffers large fan-outs as long chains. They are removed, and the resizer's pre-placement
# mode rebuilds every large fan-out as a buffer tree. Every pin is then timed, with no wire load, so
# the slack is an upper bound.
remove_buffers
buffer_ports
repair_design -pre_placement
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
  lappend path_rows "[format %.0f [get_property $path slack]] $start $end"
}

# UNIT INTERFACES
# In the whole engine, the worst paths through the nets of pna_top itself show where the budgets of
# two units add up. The nets are taken worst first by the slack at their driver, and one path is kept
# for each pair of units it joins.
set interfaces {}
if {$unit == "pna_top"} {
  set clock_ports [lmap port [all_inputs] {get_full_name $port}]
  foreach port $data_inputs {
    set clock_ports [lsearch -all -inline -not -exact $clock_ports [get_full_name $port]]
  }
  set nets {}
  foreach net [get_nets *] {
    set name [get_full_name $net]
    if {[string first / $name] >= 0 || [lsearch -exact $clock_ports $name] >= 0} {
      continue
    }
    foreach pin [sta::net_driver_pins $net] {
      set slack [get_property $pin slack_max]
      if {[string is double -strict $slack]} {
        lappend nets [list $slack $net $name]
      }
    }
  }
  set pairs [dict create]
  close [open $reports/pna_interfaces.txt w]
  foreach row [lrange [lsort -real -index 0 $nets] 0 99] {
    lassign $row slack net name
    set path [lindex [find_timing_paths -path_delay max -scene $scene -through $net] 0]
    if {$path == ""} {
      continue
    }
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set pair [lmap point [list $start $end] {
      expr {[string first / $point] < 0 ? "port" : [lindex [split $point /] 0]}
    }]
    if {[dict exists $pairs $pair]} {
      continue
    }
    dict set pairs $pair 1
    lappend interfaces "[format %.0f $slack] [join $pair ->] $name $start $end"
    report_checks -path_delay max -scene $scene -through $net -fields {fanout cap slew} -digits 1 \
      >> $reports/pna_interfaces.txt
    if {[llength $interfaces] == $path_count} {
      break
    }
  }
}

# SUMMARY
set fh [open $reports/pna_summary.txt w]
puts $fh "unit $unit"
puts $fh "cells $cells"
puts $fh "flops $flops"
puts $fh "cell_area_um2 [format %.0f $cell_area]"
puts $fh "macros $macro_count"
puts $fh "macro_kinds [join $macro_kinds {, }]"
puts $fh "setup_problems $setup_problems"
puts $fh "wns_unbuffered_ps [format %.0f $wns_unbuffered]"
puts $fh "wns_ps [format %.0f $wns]"
puts $fh "tns_ps [format %.0f $tns]"
foreach row $path_rows {
  puts $fh "path $row"
}
foreach row $interfaces {
  puts $fh "interface $row"
}
close $fh
