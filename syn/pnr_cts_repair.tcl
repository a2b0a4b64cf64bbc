# Hold repair of a unit whose many register outputs each need delay cells stops at the default
# limit of 20% new buffers, so the repair after clock tree synthesis runs here with a higher one.
repair_timing_helper -max_buffer_percent $::env(SHM_HOLD_BUFFER_PERCENT)
detailed_placement
check_placement -verbose
