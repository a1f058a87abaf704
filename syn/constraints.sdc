# CLOCK
# ASAP7 timing is in picoseconds. 1,667 ps is 600 MHz.
set clk_period 1667
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

# CLOCK TREE LATENCY
# The unit's ports are timed against a virtual clock whose source latency is the insertion delay of a clock tree,
# because the neighbouring unit's flops sit at the leaves of the same tree. Referred to the ideal clock
# instead, every input that reaches a flop through a short path fails hold by the whole insertion delay
# once the tree is built, and the hold buffers crowd out placement at the ports. The same latency is
# given to the real clock while it is ideal, so that timing before the tree is neutral. The figure holds
# only until the tree is built. Clock tree synthesis then refers the port delays to a flop of the unit's
# own tree (syn/cts_ports.tcl), whose latency is about 600 ps at WC in the larger units.
set tree_latency 200
set_clock_latency $tree_latency [get_clocks clk]
create_clock -name clk_ports -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# PORT BUDGETS
# Set in syn/config.mk, where they are explained. A port leaves PNA_IO_MAX of the period to the logic
# on the other side. The hold budget PNA_IO_HOLD is taken by the receiving side and supplied by the
# driving side, hence the opposite signs.
set io_max [expr {$::env(PNA_IO_MAX) * $clk_period}]
set io_hold $::env(PNA_IO_HOLD)
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk_ports $data_inputs
set_input_delay -min $io_hold -clock clk_ports $data_inputs
set_output_delay -max $io_max -clock clk_ports [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock clk_ports [all_outputs]

# Ports that face a macro of a split unit (syn/config.mk, BLOCK PORT BUDGETS)
if { [info exists ::env(PNA_PORT_BUDGETS)] } {
  foreach budget $::env(PNA_PORT_BUDGETS) {
    lassign [split $budget =] pattern fraction
    set ports [get_ports -quiet $pattern]
    if { [llength $ports] == 0 } {
      error "no port matches $pattern"
    }
    set delay [expr { $fraction * $clk_period }]
    set inputs [get_ports -quiet $pattern -filter "direction == input"]
    set outputs [get_ports -quiet $pattern -filter "direction == output"]
    if { [llength $inputs] > 0 } {
      set_input_delay -max $delay -clock clk_ports $inputs
    }
    if { [llength $outputs] > 0 } {
      set_output_delay -max $delay -clock clk_ports $outputs
    }
  }
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
