# Bus properties of ivory_spi3w_engine at the default configuration, proved by k-induction.
# Paths are relative to the repository root, where make formal runs sby.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL ivory_accel_pkg.sv ivory_sync_cell.sv ivory_spi3w_engine.sv formal_spi3w_engine.sv --top formal_spi3w_engine
prep -top formal_spi3w_engine

[files]
rtl/accel_seq/ivory_accel_pkg.sv
rtl/common/ivory_sync_cell.sv
rtl/accel_seq/ivory_spi3w_engine.sv
tests/accel_seq/formal/formal_spi3w_engine.sv
