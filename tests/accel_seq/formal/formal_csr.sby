# Register block: one B per accepted write and one R per accepted read, responses held until
# taken, SLVERR exactly for the unmapped addresses of the register map (ivory_csr).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL ivory_accel_pkg.sv ivory_csr.sv formal_csr.sv --top formal_csr
prep -top formal_csr

# Paths are relative to the repository root, where make formal runs sby.
[files]
rtl/accel_seq/ivory_accel_pkg.sv
rtl/accel_seq/ivory_csr.sv
tests/accel_seq/formal/formal_csr.sv
