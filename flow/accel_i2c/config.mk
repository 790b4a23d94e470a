# OpenROAD-flow-scripts settings for ivory_accel_i2c_seq on ihp-sg13g2 (make pnr BLOCK=accel_i2c).
I2C_FLOW_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
I2C_FLOW_FILELIST := $(abspath $(I2C_FLOW_DIR)/../../rtl/accel_i2c/accel_i2c.f)

export DESIGN_NAME = ivory_accel_i2c_seq
export PLATFORM    = ihp-sg13g2

ifeq ($(wildcard $(I2C_FLOW_FILELIST)),)
  $(error file list $(I2C_FLOW_FILELIST) not found)
endif
# The sources are those of the file list, whose paths are relative to the list itself.
export VERILOG_FILES := $(foreach source,$(shell sed -e 's|//.*||' $(I2C_FLOW_FILELIST)),\
  $(abspath $(dir $(I2C_FLOW_FILELIST))$(source)))
export SDC_FILE = $(I2C_FLOW_DIR)/constraint.sdc
# Before placement only data pins are timed: the reset net is not buffered yet (the SPI
# sequencer's hook, the same reason).
export PRE_FLOORPLAN_TCL = $(I2C_FLOW_DIR)/../accel_seq/floorplan_timing.tcl

# slang reads SystemVerilog packages, struct and type parameters as written.
export SYNTH_HDL_FRONTEND = slang
# Run with ABC inside Yosys's coarse synthesis, adders come out as slow ripple chains.
export SYNTH_ARGS = -noabc

# Sign-off corners: slow (1.08 V, 125 C) and fast (1.32 V, -40 C).
export CORNERS = slow fast

# The SPI sequencer's units at two sensors, with the 16-beat FIFO and both init-table copies
# in flops: 40 % leaves room for buffering and routing, as for the SPI block.
export CORE_UTILIZATION = 40
# Repair every failing endpoint, not only the worst ones: no negative slack may remain.
export TNS_END_PERCENT = 100
# Hold is repaired on the estimated parasitics of placement and global routing; the extracted
# ones of the finished layout differ by a few picoseconds, so the repair aims 0.03 ns beyond the
# requirement (the constraint's hold uncertainty and port delays stay as they are). The SPI
# block's 0.1 ns ran this block's repair out of its buffer budget (20 % of the instances) at
# clock tree synthesis.
export HOLD_SLACK_MARGIN = 0.03
# Metal fill, for the kit's density rules.
export USE_FILL = 1
