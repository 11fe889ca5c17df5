# Timing repair after the clock tree

# Repair setup
repair_timing_helper -setup

# Pad hold with the hold buffers
# Every input port is timed from the clock source, and every register behind
# it from the end of a clock tree of 200 to 330 ps, so each port bit needs a
# chain of hold buffers. A unit with thousands of port bits needs more of
# them than the repair's default cap of a fifth of the instance count.
set hold_buffers [get_lib_cells HB*xp67_ASAP7_75t_*]
unset_dont_use $hold_buffers
repair_timing_helper -hold -max_buffer_percent 40
set_dont_use $hold_buffers

# Legalize the new cells
set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the timing repair: $message"
}
check_placement -verbose
