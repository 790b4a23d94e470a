# Sensor controller: no request when DISABLED or FAILED, FAILED after exactly four failed
# init attempts counted at the ports, at most one request outstanding (ivory_sensor_ctrl).
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL ivory_accel_pkg.sv ivory_sensor_ctrl.sv formal_sensor_ctrl.sv --top formal_sensor_ctrl
prep -top formal_sensor_ctrl

# Paths are relative to the repository root, where make formal runs sby.
[files]
rtl/accel_seq/ivory_accel_pkg.sv
rtl/accel_seq/ivory_sensor_ctrl.sv
tests/accel_seq/formal/formal_sensor_ctrl.sv
