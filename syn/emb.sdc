set clk_period 2500

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGET
set io_max [expr {0.2 * $clk_period}]
set io_min 50

set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# RESETS
# The reset nets are not buffered before placement, so only data pins are timed. The reset port
# and the asynchronous set and clear pins of every flop are left out of the analysis.
set_false_path -from [get_ports rst_n]
set async_pins [get_pins -quiet -hierarchical -filter "lib_pin_name == RESETN || lib_pin_name == SETN"]
if {[llength $async_pins] > 0} {
    set_false_path -to $async_pins
}
