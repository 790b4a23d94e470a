# OpenROAD-flow-scripts settings for ivory_temp3w on ihp-sg13g2.
TEMP3W_FLOW_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
TEMP3W_FILELIST := $(abspath $(TEMP3W_FLOW_DIR)/../../rtl/temp3w/temp3w.f)

export DESIGN_NAME = ivory_temp3w
export PLATFORM    = ihp-sg13g2

ifeq ($(wildcard $(TEMP3W_FILELIST)),)
  $(error file list $(TEMP3W_FILELIST) not found)
endif
# The sources are those of the file list, whose paths are relative to the list itself.
export VERILOG_FILES := $(foreach source,$(shell sed -e 's|//.*||' $(TEMP3W_FILELIST)),\
  $(abspath $(dir $(TEMP3W_FILELIST))$(source)))
export SDC_FILE = $(TEMP3W_FLOW_DIR)/constraint.sdc

# slang reads SystemVerilog packages, struct and type parameters as written.
export SYNTH_HDL_FRONTEND = slang
# Run with ABC inside Yosys's coarse synthesis, adders come out as slow ripple chains.
export SYNTH_ARGS = -noabc

# Sign-off corners: slow (1.08 V, 125 C) and fast (1.32 V, -40 C).
export CORNERS = slow fast

# About 1,000 flops (register block, counters, a four-beat FIFO in flops): 40 % leaves room
# for buffering and routing and still gives a core well above the power ring's minimum.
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
