// Sources of the I2C accelerometer sequencer, paths relative to this file (read with -F):
// the SPI package and the SPI sequencer's units it reuses, the rtl/common wrappers, the I2C files.
../accel_seq/ivory_accel_pkg.sv
ivory_accel_i2c_pkg.sv
../common/ivory_sync_cell.sv
../common/ivory_reset_sync.sv
../common/ivory_ram_1r1w.sv
../accel_seq/ivory_timebase.sv
../accel_seq/ivory_int_qualifier.sv
../accel_seq/ivory_sensor_ctrl.sv
../accel_seq/ivory_scheduler.sv
../accel_seq/ivory_frame_builder.sv
../accel_seq/ivory_stream_fifo.sv
../accel_seq/ivory_csr.sv
ivory_i2c_engine.sv
ivory_accel_i2c_seq.sv
