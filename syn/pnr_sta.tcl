# SETUP
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# The port delays set after clock tree synthesis came from placement parasitics. They are set
# again from the routed clock tree, so that the ports are checked against the final tree.
source [file join [file dirname [info script]] pnr_latency.tcl]
set port_clock [emb_set_port_latency]

set block [ord::get_db_block]
set lines [list "unit $::env(DESIGN_NAME)"]

# AREA
# Fill and decap cells are left out of the cell count and the utilization.
set skipped [concat [find_physical_only_masters] $::env(FILL_CELLS)]
set cells 0
set cell_area 0
set macros [dict create]
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set name [$master getName]
    if {[$master isBlock]} {
        dict lappend macros $name [$inst getPlacementStatus]
    } elseif {[lsearch -exact $skipped $name] >= 0} {
        continue
    } else {
        incr cells
    }
    set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] \
        * [ord::dbu_to_microns [$master getHeight]]}]
}

set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
lappend lines "cells $cells"
lappend lines [format "core_area %.1f" $core_area]
lappend lines [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
foreach {corner early late} $port_clock {
    lappend lines [format "port_latency %s %.1f %.1f" $corner $early $late]
}

# MACROS
dict for {name states} $macros {
    set placed 0
    foreach state $states {
        if {$state in {PLACED LOCKED FIRM COVER}} {
            incr placed
        }
    }
    lappend lines "macro $name [llength $states] $placed"
}

# ROUTING
# A signal net with two or more pins and no routed wire is counted as unrouted. Nets of one pin
# are left out, because they have nothing to connect.
set unrouted 0
foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
lappend lines "unrouted $unrouted"

# TIMING
# Setup and hold at both corners. A corner without a constrained path gives no slack. The path's
# end points are read before the slack commands, which update the search and free the path.
foreach corner $::env(CORNERS) {
    foreach min_max {max min} {
        set paths [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1 \
            -sort_by_slack]
        if {[llength $paths] == 0} {
            lappend lines "slack $corner $min_max none"
            continue
        }
        set path [lindex $paths 0]
        set start [get_full_name [get_property $path startpoint]]
        set end [get_full_name [get_property $path endpoint]]
        set wns [sta::worst_slack -corner $corner -$min_max]
        set tns [sta::total_negative_slack -corner $corner -$min_max]
        lappend lines [format "slack %s %s %.1f %.1f %s %s" $corner $min_max $wns $tns $start $end]
    }
}

# SUMMARY
# Written whole at the end, so a run that stops early leaves no summary.
set fh [open $::env(EMB_SUMMARY).tmp w]
puts $fh [join $lines "\n"]
close $fh
file rename -force $::env(EMB_SUMMARY).tmp $::env(EMB_SUMMARY)
