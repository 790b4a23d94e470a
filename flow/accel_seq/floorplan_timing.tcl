# Floorplan hook: time data pins only. Before placement the synchronized reset is one
# unbuffered net to every flop, so its recovery and removal checks show a slew that
# placement's buffering removes, and floorplan's timing repair would chase it. Each flow
# stage is its own OpenROAD run: from placement on, the checks are on again by default.
set ::sta_recovery_removal_checks_enabled 0
