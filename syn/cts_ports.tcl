# PORT TIMING AFTER THE TREE
# The ports are timed against a virtual clock that stands for the flops of the neighbouring units, which
# sit at the same depth of the same tree. Once the tree is built, the port delays are referred instead to
# the clock pin of the flop whose latency is nearest the mean of the unit's clock pins at WC, so that the
# ports follow the tree at every corner. A single latency figure holds at one corner only, and the fast
# corner then fails hold at the outputs. The budgets are those of the SDC's PORT BUDGETS. The flow calls
# clock_tree_synthesis once, so it is wrapped here.
rename clock_tree_synthesis pna_clock_tree_synthesis

proc clock_tree_synthesis { args } {
  pna_clock_tree_synthesis {*}$args
  set_propagated_clock [get_clocks clk]
  estimate_parasitics -placement

  # MEAN LATENCY AT WC
  set sum 0.0
  set count 0
  set flops {}
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if { ![string is double -strict $arrival] } {
      continue
    }
    set sum [expr { $sum + $arrival }]
    incr count
    if { ![string match fake* [get_property [$pin instance] ref_name]] } {
      lappend flops [list $pin $arrival]
    }
  }
  if { [llength $flops] == 0 } {
    error "no flop clock pin with a propagated arrival"
  }
  set mean [expr { $sum / $count }]

  # REFERENCE FLOP
  set reference [lindex $flops 0 0]
  set best Inf
  foreach flop $flops {
    set distance [expr { abs([lindex $flop 1] - $mean) }]
    if { $distance < $best } {
      set best $distance
      set reference [lindex $flop 0]
    }
  }

  # PORT BUDGETS
  set period [get_property [get_clocks clk] period]
  set io_max [expr { $::env(PNA_IO_MAX) * $period }]
  set io_hold $::env(PNA_IO_HOLD)
  set data_inputs [all_inputs -no_clocks]
  unset_input_delay -clock clk_ports $data_inputs
  unset_output_delay -clock clk_ports [all_outputs]
  set_input_delay -max $io_max -clock clk -reference_pin $reference $data_inputs
  set_input_delay -min $io_hold -clock clk -reference_pin $reference $data_inputs
  set_output_delay -max $io_max -clock clk -reference_pin $reference [all_outputs]
  set_output_delay -min [expr { -$io_hold }] -clock clk -reference_pin $reference [all_outputs]
  if { [info exists ::env(PNA_PORT_BUDGETS)] } {
    foreach budget $::env(PNA_PORT_BUDGETS) {
      lassign [split $budget =] pattern fraction
      set delay [expr { $fraction * $period }]
      set inputs [get_ports -quiet $pattern -filter "direction == input"]
      set outputs [get_ports -quiet $pattern -filter "direction == output"]
      if { [llength $inputs] > 0 } {
        set_input_delay -max $delay -clock clk -reference_pin $reference $inputs
      }
      if { [llength $outputs] > 0 } {
        set_output_delay -max $delay -clock clk -reference_pin $reference $outputs
      }
    }
  }
  puts "Ports referred to [get_full_name $reference], mean clock latency [format %.1f $mean] ps at WC"
}
