# SETUP
set unit    $::env(EMB_UNIT)
set out_dir $::env(EMB_STA_DIR)

foreach lib $::env(LIB_FILES) {
    read_liberty $lib
}
read_verilog $::env(EMB_NETLIST)
link_design $unit

# Flops without an asynchronous set or clear have that pin tied off, and the SDC's false path
# to it draws one warning per flop.
suppress_msg 1551
read_sdc $::env(SDC_FILE)

# REPORTS
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
    -fields {fanout cap slew} -digits 1 > $out_dir/worst_path.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -format end -digits 1 > $out_dir/endpoints.rpt
check_setup -verbose > $out_dir/check_setup.rpt

# SUMMARY
# Leaf cells only, so a netlist that keeps its module hierarchy counts the same as a flat one.
set cells [get_cells -hierarchical -filter "is_hierarchical==0" *]
set macro_count [dict create]
foreach cell $cells {
    set ref [get_property [get_lib_cells -of_objects $cell] name]
    if {[string match fake* $ref]} {
        dict incr macro_count $ref
    }
}

set paths [find_timing_paths -path_delay max -group_path_count 1]
set fh [open $out_dir/summary.txt w]
puts $fh "unit $unit"
puts $fh "build $::env(EMB_BUILD)"
puts $fh "period [get_property [get_clocks clk] period]"
puts $fh "cells [llength $cells]"
dict for {ref count} $macro_count {
    puts $fh "macro $ref $count"
}
if {[llength $paths] == 0} {
    puts $fh "slack none"
} else {
    set path [lindex $paths 0]
    puts $fh "slack [format %.1f [get_property $path slack]]"
    puts $fh "start [get_full_name [get_property $path startpoint]]"
    puts $fh "end [get_full_name [get_property $path endpoint]]"
}
puts $fh "tns [format %.1f [sta::total_negative_slack_cmd max]]"
close $fh

# SUBMODULES
# A flat netlist keeps the instance path only as the prefix of each cell name, and a hierarchical
# one as the path of the kept module, so both separators start a group.
set groups [dict create]
foreach cell $cells {
    if {[regexp {^([^./]+)[./]} [get_full_name $cell] -> prefix]} {
        dict lappend groups $prefix $cell
    }
}
set fh [open $out_dir/groups.txt w]
dict for {prefix members} $groups {
    set paths [find_timing_paths -path_delay max -to $members -group_path_count 1]
    if {[llength $paths] == 0} {
        puts $fh "$prefix [llength $members] none"
        continue
    }
    set path [lindex $paths 0]
    puts $fh "$prefix [llength $members] [format %.1f [get_property $path slack]]\
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
}
close $fh
