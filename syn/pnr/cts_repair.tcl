# The stock repair after clock tree synthesis stops once it has added buffers
# for a fifth of the instances. A small unit with wide inputs needs more hold
# buffers than that, so the repair runs here without that limit.
repair_timing_helper -max_buffer_percent 100

set result [catch {detailed_placement} message]
if {$result != 0} {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $message"
}
check_placement -verbose
