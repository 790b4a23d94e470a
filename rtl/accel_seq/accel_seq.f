// Sources of the ivory-accel sequencer, paths relative to this file (read with -F).
ivory_accel_pkg.sv
../common/ivory_sync_cell.sv
../common/ivory_reset_sync.sv
../common/ivory_ram_1r1w.sv
ivory_timebase.sv
ivory_int_qualifier.sv
ivory_spi3w_engine.sv
ivory_sensor_ctrl.sv
ivory_scheduler.sv
ivory_frame_builder.sv
ivory_stream_fifo.sv
ivory_csr.sv
ivory_accel_seq.sv
