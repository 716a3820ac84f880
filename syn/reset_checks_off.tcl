# Reset checks before the reset tree

# Turn off recovery and removal checks until the reset net is buffered. The
# repair after global placement builds its tree, and until then a reset net
# of many thousand pins misses by nanoseconds at every register and would
# steer floorplan repair and timing-driven placement. Data pins stay timed.
# The floorplan writes this setting into its constraints, so the placement
# steps keep it.
set ::sta_recovery_removal_checks_enabled 0
