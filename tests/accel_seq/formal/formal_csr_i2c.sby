# Register block in the I2C map: one B per accepted write and one R per accepted read,
# responses held until taken, SLVERR exactly for the offsets mapped in neither the SPI map nor
# the I2C additions, DEVICE_ADDR and the configuration moving only at an apply (ivory_csr).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL ivory_accel_pkg.sv ivory_accel_i2c_pkg.sv ivory_csr.sv formal_csr_i2c.sv --top formal_csr_i2c
prep -top formal_csr_i2c

# Paths are relative to the repository root, where make formal runs sby.
[files]
rtl/accel_seq/ivory_accel_pkg.sv
rtl/accel_i2c/ivory_accel_i2c_pkg.sv
rtl/accel_seq/ivory_csr.sv
tests/accel_seq/formal/formal_csr_i2c.sv
