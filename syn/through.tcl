# NAMED PATHS
# A list file holds one path a line: a name, then one pin pattern for each -through, in order.
proc path_specs {file} {
    set spec [open $file r]
    set specs {}
    foreach line [split [read $spec] "\n"] {
        set line [string trim $line]
        if {$line eq "" || [string index $line 0] eq "#"} {
            continue
        }
        lappend specs $line
    }
    close $spec
    return $specs
}

# The worst path through the patterns of one line, as the pin count of each pattern, the patterns
# that match no pin, and the path, which is empty when no pattern is missing and no path is found.
proc worst_through {patterns} {
    set through {}
    set counts {}
    set missing {}
    foreach pattern $patterns {
        set pins [get_pins -quiet $pattern]
        if {[llength $pins] == 0} {
            lappend missing $pattern
        }
        lappend counts [llength $pins]
        lappend through -through $pins
    }
    if {[llength $missing] > 0} {
        return [list $counts $missing {}]
    }
    set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$through]
    return [list $counts {} [lindex $paths 0]]
}

proc path_arrival {path} {
    return [get_property [lindex [get_property $path points] end] arrival]
}
