# Resizer buffer cap for the timing repair after CTS and after global route
if {[info procs ::nvr_repair_timing_helper] eq ""} {
  rename ::repair_timing_helper ::nvr_repair_timing_helper
  proc ::repair_timing_helper {args} {
    ::nvr_repair_timing_helper -max_buffer_percent $::env(NVR_MAX_BUFFER_PERCENT) {*}$args
  }
}
