# SETUP
set out_dir $::env(EMB_STA_DIR)
set path_count 500

foreach lib $::env(LIB_FILES) {
    read_liberty $lib
}
set models {}
if {[file exists $out_dir/models.txt]} {
    set fh [open $out_dir/models.txt r]
    foreach line [split [string trim [read $fh]] "\n"] {
        if {$line ne ""} {
            lappend models [lindex $line 0]
            read_liberty [lindex $line 1]
        }
    }
    close $fh
}
set fh [open $out_dir/netlists.txt r]
foreach netlist [split [string trim [read $fh]] "\n"] {
    read_verilog $netlist
}
close $fh
link_design -no_black_boxes emb_top

suppress_msg 1551
read_sdc $::env(SDC_FILE)

# UNITS
# Every unit is a hierarchical instance at the top of the glue netlist, emb_ctl's units
# included, because the glue run flattens emb_ctl around them.
# A unit replaced by an extracted timing model is a leaf cell of its own library.
set units {}
set model_units {}
foreach cell [get_cells *] {
    if {[get_property $cell is_hierarchical]} {
        lappend units [get_full_name $cell]
    } elseif {[lsearch -exact $models [get_property $cell ref_name]] >= 0} {
        lappend units [get_full_name $cell]
        lappend model_units [get_full_name $cell]
    }
}
set units [lsort $units]

proc unit_of {pin_name} {
    global units
    foreach unit $units {
        if {[string first "$unit/" $pin_name] == 0} {
            return $unit
        }
    }
    if {[string first "/" $pin_name] < 0 && [llength [get_ports -quiet $pin_name]] > 0} {
        return port
    }
    return glue
}

# Data pins of a unit, without its clock and reset.
proc boundary_pins {unit direction} {
    set pins {}
    foreach pin [get_pins $unit/*] {
        set name [get_property $pin name]
        if {[get_property $pin direction] eq $direction && $name ne "clk" && $name ne "rst_n"} {
            lappend pins $pin
        }
    }
    return $pins
}

# Launch unit, the units passed through, and the capture unit of a path.
proc route_of {path} {
    set route {}
    foreach point [get_property $path points] {
        set unit [unit_of [get_full_name [get_property $point pin]]]
        if {[llength $route] == 0 || [lindex $route end] ne $unit} {
            lappend route $unit
        }
    }
    return $route
}

proc path_line {path} {
    set route [route_of $path]
    set through [lrange $route 1 end-1]
    if {[llength $through] == 0} {
        set through -
    }
    return "[format %.1f [get_property $path slack]] [lindex $route 0] [join $through ,]\
        [lindex $route end] [get_full_name [get_property $path startpoint]]\
        [get_full_name [get_property $path endpoint]]"
}

# WHOLE DESIGN
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
    -fields {fanout cap slew} -digits 1 > $out_dir/worst_path.rpt
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
    -format end -digits 1 > $out_dir/endpoints.rpt
check_setup -verbose > $out_dir/check_setup.rpt

# A model output without an arc is a constant in its unit netlist, and a top port that it drives
# is listed here, because check_setup counts it as an unconstrained endpoint.
set fh [open $out_dir/model_constants.txt w]
foreach unit $model_units {
    foreach pin [boundary_pins $unit output] {
        if {[llength [get_timing_edges -to $pin]] == 0} {
            foreach port [get_ports -quiet -of_objects [get_nets -of_objects $pin]] {
                puts $fh [get_full_name $port]
            }
        }
    }
}
close $fh

# A search frees the paths of the one before, so each result is written out at once.
set cells [get_cells -hierarchical -filter "is_hierarchical==0" *]
set worst [find_timing_paths -path_delay max -group_path_count 1]
if {[llength $worst] == 0} {
    set worst_line "slack none"
} else {
    set worst_line "worst [path_line [lindex $worst 0]]"
}
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1]
set failing_lines {}
foreach path $failing {
    lappend failing_lines [path_line $path]
}

set fh [open $out_dir/summary.txt w]
puts $fh "build $::env(EMB_BUILD)"
puts $fh "period [get_property [get_clocks clk] period]"
puts $fh "cells [llength $cells]"
puts $fh "units [llength $units]"
puts $fh $worst_line
puts $fh "tns [format %.1f [sta::total_negative_slack_cmd max]]"
puts $fh "failing [llength $failing_lines]"
close $fh

# FAILING PATHS
# Each failing endpoint with its worst path, and the full path of the worst fifty.
set fh [open $out_dir/failing.txt w]
foreach line $failing_lines {
    puts $fh $line
}
close $fh
report_checks -path_delay max -slack_max 0 -group_path_count 50 -endpoint_path_count 1 \
    -format full_clock_expanded -fields {fanout cap slew} -digits 1 > $out_dir/failing_paths.rpt

# UNIT BOUNDARIES
# The worst path into and out of each unit, and the worst path of each route among the worst
# path to each endpoint that those searches return. The route list is a sample, not every route.
set routes [dict create]
set fh [open $out_dir/boundaries.txt w]
sta::set_report_path_format full_clock_expanded
sta::redirect_file_begin $out_dir/boundaries.rpt
foreach unit $units {
    foreach direction {input output} {
        set pins [boundary_pins $unit $direction]
        set paths [find_timing_paths -path_delay max -through $pins \
            -group_path_count $path_count -endpoint_path_count 1]
        if {[llength $paths] == 0} {
            puts $fh "$unit $direction none"
            continue
        }
        puts $fh "$unit $direction [llength $paths] [format %.1f [get_property [lindex $paths end] slack]]\
            [path_line [lindex $paths 0]]"
        sta::report_path_end [lindex $paths 0]
        foreach path $paths {
            set route [route_of $path]
            if {[llength $route] < 2} {
                continue
            }
            set slack [get_property $path slack]
            if {![dict exists $routes $route] || [lindex [dict get $routes $route] 0] > $slack} {
                dict set routes $route [list $slack [path_line $path]]
            }
        }
    }
}
sta::redirect_file_end
close $fh

set fh [open $out_dir/routes.txt w]
foreach route [lsort -real -index 0 [dict values $routes]] {
    puts $fh [lindex $route 1]
}
close $fh

# NAMED PATHS
# The worst path through each line of syn/top_paths.txt, a name and then one pin pattern for
# each -through in order, and whether the path runs through a timing model.
proc on_model {path} {
    global model_units
    foreach point [get_property $path points] {
        if {[lsearch -exact $model_units [unit_of [get_full_name [get_property $point pin]]]] >= 0} {
            return 1
        }
    }
    return 0
}

source [file join [file dirname [info script]] through.tcl]

set fh [open $out_dir/through.txt w]
sta::redirect_file_begin $out_dir/through.rpt
foreach line [path_specs $::env(EMB_STA_PATHS)] {
    set name [lindex $line 0]
    lassign [worst_through [lrange $line 1 end]] counts missing path
    if {[llength $missing] > 0} {
        puts $fh "$name nopins [join $missing ,]"
        continue
    }
    if {$path eq ""} {
        puts $fh "$name none"
        continue
    }
    puts $fh "$name [format %.1f [path_arrival $path]] [expr {[on_model $path] ? "model" : "netlist"}]\
        [path_line $path]"
    sta::report_path_end $path
}
sta::redirect_file_end
close $fh

# BOUNDARY PINS
# The worst slack through a data pin of a unit is the worst slack of the leaf loads and top
# ports on its far side, or the slack of the pin itself on a model.
proc pin_slack {object} {
    set slack [get_property $object slack_max]
    if {![string is double -strict $slack] || $slack > 1e20} {
        return {}
    }
    return [list $slack]
}

proc net_loads {net} {
    set slacks {}
    foreach pin [get_pins -quiet -of_objects $net] {
        if {[get_property $pin direction] ne "input"} {
            continue
        }
        if {[get_property $pin is_hierarchical]} {
            set slacks [concat $slacks [net_loads [get_nets -quiet [get_full_name $pin]]]]
        } else {
            set slacks [concat $slacks [pin_slack $pin]]
        }
    }
    foreach port [get_ports -quiet -of_objects $net] {
        if {[get_property $port direction] eq "output"} {
            set slacks [concat $slacks [pin_slack $port]]
        }
    }
    return $slacks
}

set fh [open $out_dir/pins.txt w]
foreach unit $units {
    set model [expr {[lsearch -exact $model_units $unit] >= 0}]
    foreach direction {input output} {
        foreach pin [boundary_pins $unit $direction] {
            if {$model} {
                set slacks [pin_slack $pin]
            } elseif {$direction eq "input"} {
                set slacks [net_loads [get_nets -quiet [get_full_name $pin]]]
            } else {
                set slacks [net_loads [get_nets -quiet -of_objects $pin]]
            }
            set worst none
            if {[llength $slacks] > 0} {
                set worst [format %.1f [tcl::mathfunc::min {*}$slacks]]
            }
            puts $fh "$direction [expr {$model ? "model" : "netlist"}] $worst [get_full_name $pin]"
        }
    }
}
close $fh

# MODEL INPUT SLEWS
# A timing model is written for one input slew, and its delays are only bounds while every
# input of the model sees a smaller slew in the assembled design.
set fh [open $out_dir/model_slews.txt w]
foreach unit $model_units {
    foreach pin [boundary_pins $unit input] {
        puts $fh "[format %.1f [get_property $pin slew_max]] [get_full_name $pin]"
    }
}
close $fh
