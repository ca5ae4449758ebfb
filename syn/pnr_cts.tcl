source [file join [file dirname [info script]] pnr_latency.tcl]
emb_set_port_latency

# REPAIR
# The flow's own repair after clock tree synthesis is skipped (SKIP_CTS_REPAIR_TIMING) and run
# here, once the ports are timed against the built tree.
repair_timing_helper

set result [catch {detailed_placement} msg]
if {$result != 0} {
    error "detailed placement after timing repair failed: $msg"
}
check_placement -verbose
