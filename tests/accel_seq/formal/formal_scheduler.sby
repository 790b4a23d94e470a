# Scheduler: one grant at a time, none in flight or around an apply, DATA before MAINT,
# the round-robin bound, apply only on a quiet bus, hand-over and routing (ivory_scheduler).
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL ivory_accel_pkg.sv ivory_scheduler.sv formal_scheduler.sv --top formal_scheduler
prep -top formal_scheduler

# Paths are relative to the repository root, where make formal runs sby.
[files]
rtl/accel_seq/ivory_accel_pkg.sv
rtl/accel_seq/ivory_scheduler.sv
tests/accel_seq/formal/formal_scheduler.sv
