# PORT CLOCK LATENCY
# The port clock takes the earliest and the latest rising clock arrival at the unit's flops over
# both corners. A single SDC serves both corners, so the early value of BC and the late value of
# WC are used together, which is pessimistic at each corner for setup and hold alike. Every flop
# of the design takes the rising edge.
proc emb_set_port_latency {} {
    set clock_pins [all_registers -clock_pins]
    if {[llength $clock_pins] == 0} {
        error "no flop clock pins to take the port clock latency from"
    }

    set early {}
    set late {}
    foreach pin $clock_pins {
        set min_arrival [get_property $pin arrival_min_rise]
        set max_arrival [get_property $pin arrival_max_rise]
        if {$early eq {} || $min_arrival < $early} {
            set early $min_arrival
        }
        if {$late eq {} || $max_arrival > $late} {
            set late $max_arrival
        }
    }

    set_clock_latency -source -min $early [get_clocks clk_io]
    set_clock_latency -source -max $late [get_clocks clk_io]
    puts [format "port clock latency: %.1f ps early, %.1f ps late" $early $late]
    return [list $early $late]
}
