# Stream properties of ivory_stream_fifo at the default depth (16), proved by k-induction.
# Paths are relative to the repository root, where make formal runs sby.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL ivory_accel_pkg.sv ivory_ram_1r1w.sv ivory_stream_fifo.sv formal_stream_fifo.sv --top formal_stream_fifo
# read_slang keeps (* anyconst *) as an attribute of a wire it ties to x through a buffer:
# that x becomes the free constant.
setundef -anyconst a:anyconst %ci1:+$buf[Y]
prep -top formal_stream_fifo

[files]
rtl/accel_seq/ivory_accel_pkg.sv
rtl/common/ivory_ram_1r1w.sv
rtl/accel_seq/ivory_stream_fifo.sv
tests/accel_seq/formal/formal_stream_fifo.sv
