# OpenROAD-flow-scripts settings for ivory_accel_seq on ihp-sg13g2 (make pnr).
ACCEL_FLOW_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ACCEL_FILELIST := $(abspath $(ACCEL_FLOW_DIR)/../../rtl/accel_seq/accel_seq.f)

export DESIGN_NAME = ivory_accel_seq
export PLATFORM    = ihp-sg13g2

ifeq ($(wildcard $(ACCEL_FILELIST)),)
  $(error file list $(ACCEL_FILELIST) not found)
endif
# The sources are those of the file list, whose paths are relative to the list itself.
export VERILOG_FILES := $(foreach source,$(shell sed -e 's|//.*||' $(ACCEL_FILELIST)),\
  $(abspath $(dir $(ACCEL_FILELIST))$(source)))
export SDC_FILE = $(ACCEL_FLOW_DIR)/constraint.sdc
# Before placement only data pins are timed: the reset net is not buffered yet.
export PRE_FLOORPLAN_TCL = $(ACCEL_FLOW_DIR)/floorplan_timing.tcl

# slang reads SystemVerilog packages, struct and type parameters as written.
export SYNTH_HDL_FRONTEND = slang
# Run with ABC inside Yosys's coarse synthesis, adders come out as slow ripple chains.
export SYNTH_ARGS = -noabc

# Sign-off corners: slow (1.08 V, 125 C) and fast (1.32 V, -40 C).
export CORNERS = slow fast

# The finished layout holds 31,050 cells (565,465 um^2), 5,045 of them flip-flops
# (make pnr-report); at 40 % the router finishes with no violation.
export CORE_UTILIZATION = 40
# Repair every failing endpoint, not only the worst ones: no negative slack may remain.
export TNS_END_PERCENT = 100
# Hold is repaired on the estimated parasitics of placement and global routing; the extracted
# ones of the finished layout differ by a few picoseconds, so the repair aims 0.1 ns beyond the
# requirement (the constraint's hold uncertainty and port delays stay as they are).
export HOLD_SLACK_MARGIN = 0.1
# Metal fill, for the kit's density rules.
export USE_FILL = 1
