// Sources of the DS1626 thermometer controller, paths relative to this file (read with -F).
ivory_temp3w_pkg.sv
../common/ivory_sync_cell.sv
../common/ivory_reset_sync.sv
../common/ivory_ram_1r1w.sv
ivory_temp3w_engine.sv
ivory_temp3w_ctrl.sv
ivory_temp3w_fifo.sv
ivory_temp3w_csr.sv
ivory_temp3w.sv
