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
# A pattern that matches no pin fails the run, because the path would not be searched at all.
source [file join [file dirname [info script]] through.tcl]

set fh [open $out_dir/paths.txt w]
sta::set_report_path_format full_clock_expanded
sta::redirect_file_begin $out_dir/paths.rpt
set missing {}
foreach line [path_specs $::env(EMB_STA_PATHS)] {
    set name [lindex $line 0]
    lassign [worst_through [lrange $line 1 end]] counts absent path
    foreach pattern $absent {
        lappend missing "$name $pattern"
    }
    if {[llength $absent] > 0} {
        puts $fh "$name nopins"
        continue
    }
    if {$path eq ""} {
        puts $fh "$name [join $counts ,] none"
        continue
    }
    puts $fh "$name [join $counts ,] [format %.1f [get_property $path slack]] [format %.1f [path_arrival $path]]\
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
    sta::report_path_end $path
}
sta::redirect_file_end
close $fh

if {[llength $missing] > 0} {
    puts "no pin matches: [join $missing {; }]"
    exit 1
}
