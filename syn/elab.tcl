# Reads one build's file list and fails on latches, loops and bad nets.
yosys -import

set flist [lindex $argv end]
set incdirs {}
set files {}
set fh [open $flist r]
foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
        continue
    }
    if {[string match "+incdir+*" $line]} {
        lappend incdirs -I [string range $line 8 end]
    } else {
        lappend files $line
    }
}
close $fh

read_slang {*}$incdirs --top emb_top {*}$files
hierarchy -check -top emb_top
yosys proc
opt_clean

# No latch may come out of the always blocks
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Undriven, multiply driven and combinational loops
check -assert -noinit
