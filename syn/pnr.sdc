set clk_period 2500

# CLOCKS
# Up to clock tree synthesis the ports are timed against clk_io, a virtual copy of clk with no
# latency. Once the tree is built, syn/pnr_cts.tcl moves them onto clk at the unit's own flops,
# because in emb_top the flops on the far side of every port sit on the same tree.
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_io -period $clk_period

# PORT BUDGET
# The reset is timed like the other inputs, with no false path as in synthesis. A unit's rst_n
# comes from the reset synchronizer in emb_top, so its release must meet recovery and removal at
# every flop through the buffer tree that placement builds. syn/pnr_latency.tcl uses the same
# budget after clock tree synthesis.
set io_max [expr {0.2 * $clk_period}]
set io_min 50

set_input_delay -clock clk_io -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk_io -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
