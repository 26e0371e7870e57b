# TIMING REPAIR AFTER THE CLOCK TREE
# Replaces the flow's own repair in the clock tree step for units whose wide
# input buses load flops straight from their ports. Every such flop needs about
# 100 ps of hold delay against the clock tree's insertion delay, which takes
# more buffers than the repair's default cap of 20 % of the cells.
repair_timing_helper -max_buffer_percent 40

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the clock tree repair: $message"
}
check_placement -verbose
