set clk_period 2500

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGET
# The reset is timed like the other inputs, with no false path as in synthesis. A unit's rst_n
# comes from the reset synchronizer in emb_top, so its release must meet recovery and removal at
# every flop through the buffer tree that placement builds.
set io_max [expr {0.2 * $clk_period}]
set io_min 50

set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
