# MODEL OF ONE UNIT
# The model is written against the clock alone. The port budgets of the SDC stay out of it,
# because the assembled run gives every port its real driver and load. The reset rules are
# those of syn/emb.sdc.

foreach lib $::env(EMB_LIBS) {
    read_liberty $lib
}
read_verilog $::env(EMB_NETLIST)
link_design $::env(EMB_TOP)

set fh [open $::env(SDC_FILE) r]
regexp -line {^set clk_period (\S+)$} [read $fh] -> clk_period
close $fh
create_clock -name clk -period $clk_period [get_ports clk]
set_input_transition $::env(EMB_MODEL_SLEW) [all_inputs -no_clocks]
set_false_path -from [get_ports rst_n]
set async_pins [get_pins -quiet -hierarchical -filter "lib_pin_name == RESETN || lib_pin_name == SETN"]
if {[llength $async_pins] > 0} {
    set_false_path -to $async_pins
}

write_timing_model -library_name $::env(EMB_TOP)_model -cell_name $::env(EMB_TOP) $::env(EMB_MODEL)
