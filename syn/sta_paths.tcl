# SETUP
set out_dir $::env(EMB_STA_DIR)

foreach lib $::env(LIB_FILES) {
    read_liberty $lib
}
read_verilog $::env(EMB_NETLIST)
link_design $::env(EMB_UNIT)

suppress_msg 1551
read_sdc $::env(SDC_FILE)

# NAMED PATHS
# Each line of the list names a path and gives one pin pattern for each -through, in order. A
# pattern that matches no pin fails the run, because the path would not be searched at all.
set spec [open $::env(EMB_STA_PATHS) r]
set lines [split [read $spec] "\n"]
close $spec

set fh [open $out_dir/paths.txt w]
sta::set_report_path_format full_clock_expanded
sta::redirect_file_begin $out_dir/paths.rpt
set missing {}
foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
        continue
    }
    set name [lindex $line 0]
    set through {}
    set counts {}
    foreach pattern [lrange $line 1 end] {
        set pins [get_pins -quiet $pattern]
        if {[llength $pins] == 0} {
            lappend missing "$name $pattern"
        }
        lappend counts [llength $pins]
        lappend through -through $pins
    }
    if {[lsearch -exact $counts 0] >= 0} {
        puts $fh "$name nopins"
        continue
    }
    set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$through]
    if {[llength $paths] == 0} {
        puts $fh "$name [join $counts ,] none"
        continue
    }
    set path [lindex $paths 0]
    set arrival [get_property [lindex [get_property $path points] end] arrival]
    puts $fh "$name [join $counts ,] [format %.1f [get_property $path slack]] [format %.1f $arrival]\
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
    sta::report_path_end $path
}
sta::redirect_file_end
close $fh

if {[llength $missing] > 0} {
    puts "no pin matches: [join $missing {; }]"
    exit 1
}
