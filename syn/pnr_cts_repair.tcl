# Timing repair after clock tree synthesis, in place of the flow's own
#
# Every input port has a hold budget of 20 ps against a clock that reaches the
# flops about 80 ps later at the fast corner, so hold repair needs a few
# buffers on most input bits. That is more than the flow's cap of 20% of the
# instances, so we run the same repair here with the cap from syn/config.mk.
repair_timing_helper -max_buffer_percent $::env(LAYOUT_HOLD_BUFFER_PERCENT)

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after CTS repair: $message"
}
check_placement -verbose
