# CLOCK
# ASAP7 timing is in picoseconds. 1,667 ps is 600 MHz.
set clk_period 1667
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

# PORT BUDGETS
# A unit port leaves 30 % of the period to the logic on the other side of it, so every unit is
# timed alone. The minimum delays are for hold.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
