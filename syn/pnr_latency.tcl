# PORT BUDGET
# Kept equal to the budget in syn/pnr.sdc.
proc emb_port_budget {} {
    set period [get_property [get_clocks clk] period]
    return [list [expr {0.2 * $period}] 50]
}

# PORT CLOCK
# Once the tree is built, the port delays are given against clk at one clock pin of the unit's
# own flops, the latest at the first corner. The arrival at a reference pin is taken at the
# corner being timed, which a virtual clock's latency cannot do. Each delay is then widened by
# the worst gap over the corners between the reference pin and the earliest or latest clock pin,
# so that at every corner a port is timed as if the flop on its far side were the worst flop of
# that corner's tree. Every flop of the design takes the rising edge.
proc emb_clock_extremes {corner} {
    sta::redirect_string_begin
    report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 3
    set text [sta::redirect_string_end]

    # The report lists the earliest pin in its min column and the latest in its max column.
    set rise [lindex [split [string map {"rise -> rise" \x01 "fall -> fall" \x01} $text] \x01] 1]
    set early {}
    set late {}
    foreach line [split $rise "\n"] {
        if {![regexp -indices {^\s*(-?\d+\.\d+)\s+network latency (\S+)$} $line -> number pin]} {
            continue
        }
        set entry [list [string range $line {*}$pin] [string range $line {*}$number]]
        if {[lindex $number 1] < 9} {
            set early $entry
        } else {
            set late $entry
        }
    }
    if {$early eq {} || $late eq {}} {
        error "no earliest and latest clk pin in the clock latency report of $corner:\n$text"
    }
    return [concat $early $late]
}

proc emb_pin_arrival {corner pin} {
    sta::redirect_string_begin
    report_arrival -scene $corner -digits 3 $pin
    set text [sta::redirect_string_end]
    if {![regexp {\(clk \^\) r (-?\d+\.\d+):(-?\d+\.\d+)} $text -> min_arrival max_arrival]} {
        error "no rising clk arrival at $pin in $corner:\n$text"
    }
    return [list $min_arrival $max_arrival]
}

proc emb_set_port_latency {} {
    lassign [emb_port_budget] io_max io_min
    set inputs [all_inputs -no_clocks]
    set outputs [all_outputs]

    # Hold is timed on the min arrivals and setup on the max arrivals of the clock pins.
    set reference {}
    set early_gap {}
    set late_gap {}
    set gaps {}
    set arrivals {}
    foreach corner $::env(CORNERS) {
        lassign [emb_clock_extremes $corner] early_pin early late_pin late
        if {$reference eq {}} {
            set reference $late_pin
        }
        lassign [emb_pin_arrival $corner $reference] min_arrival max_arrival
        foreach {key gap} [list early_min [expr {$min_arrival - $early}] \
                               late_min [expr {$late - $min_arrival}] \
                               early_max [expr {$max_arrival - $early}] \
                               late_max [expr {$late - $max_arrival}]] {
            if {![dict exists $gaps $key] || $gap > [dict get $gaps $key]} {
                dict set gaps $key $gap
            }
        }
        lappend arrivals $corner $early $late
        puts [format "port clock at %s: %.1f ps early (%s), %.1f ps late (%s)" \
            $corner $early $early_pin $late $late_pin]
    }

    # INPUTS AND OUTPUTS
    # The far flop launches an input at its latest arrival for setup and its earliest for hold,
    # and captures an output at its earliest arrival for setup and its latest for hold.
    set input_max [expr {$io_max + [dict get $gaps late_max]}]
    set input_min [expr {$io_min - [dict get $gaps early_min]}]
    set output_max [expr {$io_max + [dict get $gaps early_max]}]
    set output_min [expr {$io_min - [dict get $gaps late_min]}]

    foreach clock {clk_io clk} {
        unset_input_delay -clock $clock $inputs
        unset_output_delay -clock $clock $outputs
    }
    set pin [get_pins $reference]
    set_input_delay -clock clk -reference_pin $pin -max $input_max $inputs
    set_input_delay -clock clk -reference_pin $pin -min $input_min $inputs
    set_output_delay -clock clk -reference_pin $pin -max $output_max $outputs
    set_output_delay -clock clk -reference_pin $pin -min $output_min $outputs
    puts [format "port delays at %s: input %.1f / %.1f ps, output %.1f / %.1f ps (max / min)" \
        $reference $input_max $input_min $output_max $output_min]
    return $arrivals
}
