# Sensor controller in the I2C configuration: as formal_sensor_ctrl, with response errors as
# failed init attempts and a failed sample read starting init again (ivory_sensor_ctrl, I2C).
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL ivory_accel_pkg.sv ivory_accel_i2c_pkg.sv ivory_sensor_ctrl.sv formal_sensor_ctrl_i2c.sv --top formal_sensor_ctrl_i2c
prep -top formal_sensor_ctrl_i2c

# Paths are relative to the repository root, where make formal runs sby.
[files]
rtl/accel_seq/ivory_accel_pkg.sv
rtl/accel_i2c/ivory_accel_i2c_pkg.sv
rtl/accel_seq/ivory_sensor_ctrl.sv
tests/accel_i2c/formal/formal_sensor_ctrl_i2c.sv
