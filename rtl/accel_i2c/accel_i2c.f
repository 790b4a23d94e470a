// Sources of the I2C accelerometer sequencer, paths relative to this file (read with -F).
../accel_seq/ivory_accel_pkg.sv
ivory_accel_i2c_pkg.sv
../common/ivory_sync_cell.sv
ivory_i2c_engine.sv
