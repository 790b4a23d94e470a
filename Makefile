# ivory-accel: lint, simulation and elaboration checks, and the layout flow.
# make ci (what .ci/run runs) is lint, elab, test, coverage, formal and mutants; make all is lint,
# elab and test; make pnr runs the OpenROAD flow on ihp-sg13g2.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

FILELIST := rtl/accel_seq/accel_seq.f
TOP      := ivory_accel_seq
# Thin tops for non-default configurations; each file holds one module named as the file.
WRAPPERS := $(sort $(wildcard tests/accel_seq/wrappers/*.sv))
# Wrapper tops that the tests also build with other parameters, as top:NAME=VALUE,...;
# lint and elab check each of these configurations too.
CONFIG_BUILDS := tb_accel_seq_cfg:NUM_SENSORS=1 tb_accel_seq_cfg:NUM_SENSORS=8 \
  tb_accel_seq_cfg:NUM_SENSORS=8,SCLK_DIV=104,WATCHDOG_CYCLES=125000 \
  tb_accel_seq_cfg:NUM_SENSORS=8,SCLK_DIV=28,WATCHDOG_CYCLES=31250 \
  tb_csr_cfg:NUM_SENSORS=8,SCLK_DIV=8,GLITCH_CYCLES=3,WATCHDOG_CYCLES=100000,FIFO_DEPTH=32
# Shell fragment: for each configuration build, sets top, wrapper and gflags (-G options).
for_config = for build in $(CONFIG_BUILDS); do \
	  top=$${build%%:*}; wrapper=tests/accel_seq/wrappers/$$top.sv; \
	  gflags=$$(echo "$${build\#*:}" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' ');
RTL_SV   := $(sort $(shell find rtl -name '*.sv' -o -name '*.svh' 2>/dev/null))
ALL_SV   := $(sort $(shell find rtl tests -name '*.sv' -o -name '*.svh' 2>/dev/null))

BUILD       := build
PYTHON      ?= python3
NPROC       := $(shell nproc)
# make pnr BLOCK=<name> lays out the block of flow/<name>/config.mk.
BLOCK       ?= accel_seq
PNR_CONFIG  := $(abspath flow/$(BLOCK)/config.mk)
PNR_DIR     := $(abspath $(BUILD)/pnr)
PNR_TARGET  ?= finish
VERIBLE_LINT_RULES := $(wildcard .rules.verible_lint)

# pytest's simulator builds, sby and eqy run job pools of their own; started with $(OWN_JOBS)
# they keep them under make -j (make ci) instead of joining make's job server (sby would take
# its slots, cocotb's make -j4 resets it with a warning).
OWN_JOBS := MAKEFLAGS=

# $(call need,TOOL): stop with a clear message when TOOL is not on PATH.
need = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) not found on PATH" >&2; exit 1; }

.PHONY: all ci lint lint-verilator lint-slang lint-format lint-verible test elab pnr clean

all: lint elab test

# Lint and elaboration first, so that a slip stops the run within a minute; then the four long
# targets two at a time, test beside coverage and formal and mutants as a slot frees, so that
# one target's last long tests share the cores with the next one instead of leaving them idle.
# -Otarget prints each target's output whole when it ends; -o coverage-lint: lint ran it.
ci: lint elab
	$(MAKE) -j2 -Otarget -o coverage-lint test coverage formal mutants

lint: lint-verilator lint-slang lint-format lint-verible lint-i2c lint-i2c-tb lint-i2c-top-tb \
  lint-temp3w lint-temp3w-tb coverage-lint

lint-verilator:
	@$(call need,verilator)
	verilator --lint-only -Wall -F $(FILELIST) --top-module $(TOP)
	@for wrapper in $(WRAPPERS); do \
	  top=$$(basename $$wrapper .sv); \
	  echo "verilator --lint-only -Wall -F $(FILELIST) $$wrapper --top-module $$top"; \
	  verilator --lint-only -Wall -F $(FILELIST) $$wrapper --top-module $$top; \
	done
	@$(for_config) \
	  echo "verilator --lint-only -Wall -F $(FILELIST) $$wrapper --top-module $$top $$gflags"; \
	  verilator --lint-only -Wall -F $(FILELIST) $$wrapper --top-module $$top $$gflags; \
	done

lint-slang:
	@$(call need,slang)
	slang -Werror -F $(FILELIST) --top $(TOP)
	@for wrapper in $(WRAPPERS); do \
	  top=$$(basename $$wrapper .sv); \
	  echo "slang -Werror -F $(FILELIST) $$wrapper --top $$top"; \
	  slang -Werror -F $(FILELIST) $$wrapper --top $$top; \
	done
	@$(for_config) \
	  echo "slang -Werror -F $(FILELIST) $$wrapper --top $$top $$gflags"; \
	  slang -Werror -F $(FILELIST) $$wrapper --top $$top $$gflags; \
	done

lint-format:
	@$(call need,verible-verilog-format)
	@unformatted=""; \
	for file in $(ALL_SV); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || unformatted="$$unformatted $$file"; \
	done; \
	if [ -n "$$unformatted" ]; then \
	  echo "verible-verilog-format: these files need formatting (verible-verilog-format --inplace FILE):"; \
	  for file in $$unformatted; do echo "  $$file"; done; \
	  exit 1; \
	fi; \
	echo "verible-verilog-format --verify: $(words $(ALL_SV)) files formatted"

lint-verible:
	@$(call need,verible-verilog-lint)
	verible-verilog-lint $(if $(VERIBLE_LINT_RULES),--rules_config $(VERIBLE_LINT_RULES)) $(RTL_SV)

# TEST=<expression> selects tests by name (pytest -k).
# The latency tests write their measured figures next to their builds; they are printed
# after the run so a CI log carries them.
test:
	rm -f $(BUILD)/sim/*/*.latency.txt
	$(OWN_JOBS) $(PYTHON) -m pytest $(if $(TEST),-k '$(TEST)')
	@cat $(BUILD)/sim/*/*.latency.txt 2>/dev/null || true

# Yosys reads the design as synthesis does and fails on a latch, a combinational loop,
# an undriven, a multiply driven or an initialised net (flow/accel_seq/elab.tcl).
elab: elab-i2c elab-temp3w
	@$(call need,yosys)
	@mkdir -p $(BUILD)/elab
	@run_elab() { \
	  top=$$1; extra=$${2:-}; name=$$top$${3:-}; log=$(BUILD)/elab/$$name.log; \
	  echo "elab: $$top $$extra (yosys -c flow/accel_seq/elab.tcl, log in $$log)"; \
	  TMPDIR=/tmp ELAB_FILELIST=$(FILELIST) ELAB_TOP=$$top ELAB_EXTRA="$$extra" \
	    ELAB_RTLIL=$(BUILD)/elab/$$name.il yosys -q -l $$log -c flow/accel_seq/elab.tcl \
	    || { tail -n 40 $$log; return 1; }; \
	}; \
	run_elab $(TOP); \
	for wrapper in $(WRAPPERS); do run_elab $$(basename $$wrapper .sv) $$wrapper; done; \
	$(for_config) \
	  run_elab $$top "$$wrapper $$gflags" "_$$(echo $$gflags | tr -dc 'A-Za-z0-9_=' )"; \
	done

# The SPI sequencer against an earlier revision (REF=<commit>): Yosys proves the two
# flattened designs equivalent (flow/accel_seq/equiv.tcl), e.g. the revision a layout ran on.
.PHONY: equiv-ref
equiv-ref:
	@test -n "$(REF)" || { echo "error: REF=<commit> names the reference revision" >&2; exit 1; }
	@$(call need,yosys)
	rm -rf $(BUILD)/equiv && mkdir -p $(BUILD)/equiv/ref
	git archive $(REF) rtl | tar -x -C $(BUILD)/equiv/ref
	TMPDIR=/tmp EQUIV_GOLD_FILELIST=$(BUILD)/equiv/ref/$(FILELIST) EQUIV_GATE_FILELIST=$(FILELIST) \
	  EQUIV_TOP=$(TOP) yosys -q -l $(BUILD)/equiv/equiv.log -c flow/accel_seq/equiv.tcl \
	  || { tail -n 20 $(BUILD)/equiv/equiv.log; exit 1; }
	@grep -B1 "are proven and 0 are unproven" $(BUILD)/equiv/equiv.log

# The stock OpenROAD flow (FLOW_HOME: OpenROAD-flow-scripts' flow folder), run in build/pnr.
pnr:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME must name OpenROAD-flow-scripts' flow folder" >&2; exit 1; }
	@test -f $(PNR_CONFIG) || { echo "error: no flow settings $(PNR_CONFIG) for BLOCK=$(BLOCK)" >&2; exit 1; }
	@$(call need,yosys)
	@$(call need,openroad)
	@mkdir -p $(PNR_DIR)
	TMPDIR=/tmp $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(PNR_DIR) NUM_CORES=$(NPROC) $(PNR_TARGET)

clean:
	rm -rf $(BUILD) .pytest_cache results.xml
	find tests -name __pycache__ -type d -prune -exec rm -rf {} +

# DS1626 thermometer controller ivory_temp3w: Verilator and slang lint, Yosys elaboration.
TEMP3W_FILELIST := rtl/temp3w/temp3w.f
TEMP3W_TOP      := ivory_temp3w

.PHONY: lint-temp3w elab-temp3w

lint-temp3w:
	@$(call need,verilator)
	@$(call need,slang)
	verilator --lint-only -Wall -F $(TEMP3W_FILELIST) --top-module $(TEMP3W_TOP)
	slang -Werror -F $(TEMP3W_FILELIST) --top $(TEMP3W_TOP)

elab-temp3w:
	@$(call need,yosys)
	@mkdir -p $(BUILD)/elab
	@log=$(BUILD)/elab/$(TEMP3W_TOP).log; \
	echo "elab: $(TEMP3W_TOP) (yosys -c flow/accel_seq/elab.tcl, log in $$log)"; \
	TMPDIR=/tmp ELAB_FILELIST=$(TEMP3W_FILELIST) ELAB_TOP=$(TEMP3W_TOP) ELAB_EXTRA="" \
	  ELAB_RTLIL=$(BUILD)/elab/$(TEMP3W_TOP).il yosys -q -l $$log -c flow/accel_seq/elab.tcl \
	  || { tail -n 40 $$log; exit 1; }

# ivory_temp3w test tops: Verilator and slang lint of each wrapper in the configurations the tests build.
TEMP3W_TB_BUILDS := \
  tb_temp3w_cfg:CLK_DIV=50,SAMPLE_CYCLES=4000,EEPROM_WAIT_CYCLES=1500,FIFO_DEPTH=4 \
  tb_temp3w_cfg:CLK_DIV=30,SAMPLE_CYCLES=1920,EEPROM_WAIT_CYCLES=300,FIFO_DEPTH=2 \
  tb_temp3w_engine_cfg:CLK_DIV=50 tb_temp3w_engine_cfg:CLK_DIV=30

.PHONY: lint-temp3w-tb

lint-temp3w-tb:
	@$(call need,verilator)
	@$(call need,slang)
	@for build in $(TEMP3W_TB_BUILDS); do \
	  top=$${build%%:*}; wrapper=tests/temp3w/wrappers/$$top.sv; \
	  gflags=$$(echo "$${build#*:}" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "verilator --lint-only -Wall -F $(TEMP3W_FILELIST) $$wrapper --top-module $$top $$gflags"; \
	  verilator --lint-only -Wall -F $(TEMP3W_FILELIST) $$wrapper --top-module $$top $$gflags; \
	  echo "slang -Werror -F $(TEMP3W_FILELIST) $$wrapper --top $$top $$gflags"; \
	  slang -Werror -F $(TEMP3W_FILELIST) $$wrapper --top $$top $$gflags; \
	done

# ---- formal: every tests/*/formal/*.sby proved by SymbiYosys in prove mode (build/formal) ----
FORMAL_SBY  := $(sort $(wildcard tests/*/formal/*.sby))
FORMAL_JOBS ?= $(NPROC)

.PHONY: formal
formal:
	@$(call need,sby)
	$(OWN_JOBS) $(PYTHON) tests/accel_seq/formal/run_formal.py --jobs $(FORMAL_JOBS) --build $(BUILD)/formal \
	  $(FORMAL_SBY)

# ---------------------------------------------------------------------------------------------
# Layout sign-off figures and gate-level runs of the flow's netlist (after make pnr).
# ---------------------------------------------------------------------------------------------
.PHONY: pnr-report gl-test gl-xstart

PNR_DESIGN   = $(shell sed -n 's/^export DESIGN_NAME *= *//p' $(PNR_CONFIG))
PNR_PLATFORM = $(shell sed -n 's/^export PLATFORM *= *//p' $(PNR_CONFIG))
PNR_RESULTS  = $(PNR_DIR)/results/$(PNR_PLATFORM)/$(PNR_DESIGN)/base
# The final netlist (buffers, clock tree and hold cells included); GL_NETLIST=<file> picks
# another, such as the synthesized $(PNR_RESULTS)/1_2_yosys.v.
GL_NETLIST  ?= $(PNR_RESULTS)/6_final.v

# Slack per corner, port delays, routing, DRC and cell figures of the finished layout; fails
# on any negative slack, check_setup finding, port without a delay, unrouted net or router DRC
# violation (flow/pnr_report.tcl and .py). BUILD=<folder> reads the layout in <folder>/pnr.
PNR_REPORT_LOG = $(PNR_DIR)/logs/$(PNR_PLATFORM)/$(PNR_DESIGN)/base/pnr_report.log
pnr-report:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME must name OpenROAD-flow-scripts' flow folder" >&2; exit 1; }
	@$(call need,openroad)
	@test -f $(PNR_RESULTS)/6_final.odb || \
	  { echo "error: no finished layout in $(PNR_RESULTS): run make pnr first" >&2; exit 1; }
	rm -f $(PNR_REPORT_LOG)
	TMPDIR=/tmp $(MAKE) -s -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(PNR_DIR) RUN_SCRIPT=$(abspath flow/pnr_report.tcl) RUN_LOG_NAME_STEM=pnr_report \
	  run >/dev/null || { tail -n 20 $(PNR_REPORT_LOG); exit 1; }
	$(PYTHON) flow/pnr_report.py $(PNR_CONFIG) $(PNR_DIR)

# Steady streaming of four sensors on the netlist for 64 data-ready periods, as the RTL test.
gl-test:
	@$(call need,iverilog)
	TMPDIR=/tmp $(PYTHON) tests/accel_seq/gate/run_gl.py $(GL_NETLIST) gl_steady_streaming

# The netlist from X in Icarus: after reset every control output is 0 or 1.
gl-xstart:
	@$(call need,iverilog)
	TMPDIR=/tmp $(PYTHON) tests/accel_seq/gate/run_gl.py $(GL_NETLIST) gl_xstart

# Coverage: the SPI sequencer suite built with line, branch and user coverage, then the
# merged figures and cover points checked (tests/accel_seq/cover/coverage_report.py).
COV_ROOT := $(BUILD)/cov
COV_CHECKERS := $(sort $(wildcard tests/accel_seq/cover/*.sv))
# Extra pytest arguments, e.g. COV_PYTEST_ARGS="-n 3" on a shared machine.
COV_PYTEST_ARGS ?=

.PHONY: coverage coverage-lint

coverage-lint:
	@$(call need,verilator)
	@$(call need,slang)
	verilator --lint-only -Wall -F $(FILELIST) $(COV_CHECKERS) --top-module $(TOP)
	slang -Werror -F $(FILELIST) $(COV_CHECKERS) --top $(TOP)
	@for wrapper in $(WRAPPERS); do \
	  top=$$(basename $$wrapper .sv); \
	  echo "verilator --lint-only -Wall -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top-module $$top"; \
	  verilator --lint-only -Wall -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top-module $$top; \
	  echo "slang -Werror -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top $$top"; \
	  slang -Werror -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top $$top; \
	done
	@$(for_config) \
	  echo "verilator --lint-only -Wall -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top-module $$top $$gflags"; \
	  verilator --lint-only -Wall -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top-module $$top $$gflags; \
	  echo "slang -Werror -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top $$top $$gflags"; \
	  slang -Werror -F $(FILELIST) $$wrapper $(COV_CHECKERS) --top $$top $$gflags; \
	done

coverage: coverage-lint
	@$(call need,verilator_coverage)
	rm -rf $(COV_ROOT)
	$(OWN_JOBS) IVORY_COVERAGE=1 IVORY_SIM_BUILD_ROOT=$(COV_ROOT) $(PYTHON) -m pytest tests/accel_seq $(COV_PYTEST_ARGS)
	$(PYTHON) tests/accel_seq/cover/coverage_report.py $(COV_ROOT)

# Mutation testing: every planted fault of tests/accel_seq/mutants/mutants.tsv, applied to a
# copy of rtl/ under build/mutants/, must be killed by the test named for it.
MUTANT_JOBS ?= $(NPROC)

.PHONY: mutants
mutants:
	@$(call need,verilator)
	$(OWN_JOBS) TMPDIR=/tmp $(PYTHON) tests/accel_seq/mutants/run_mutants.py --jobs $(MUTANT_JOBS)

# I2C accelerometer sequencer (rtl/accel_i2c/): lint and elaboration of its file list, for the
# block's top and for the bit engine on its own (the engine's unit tests build it alone).
I2C_FILELIST := rtl/accel_i2c/accel_i2c.f
I2C_TOP      := ivory_accel_i2c_seq
I2C_TOPS     := $(I2C_TOP) ivory_i2c_engine

.PHONY: lint-i2c elab-i2c

lint-i2c:
	@$(call need,verilator)
	@$(call need,slang)
	@for top in $(I2C_TOPS); do \
	  echo "verilator --lint-only -Wall -F $(I2C_FILELIST) --top-module $$top"; \
	  verilator --lint-only -Wall -F $(I2C_FILELIST) --top-module $$top; \
	  echo "slang -Werror -F $(I2C_FILELIST) --top $$top"; \
	  slang -Werror -F $(I2C_FILELIST) --top $$top; \
	done

elab-i2c:
	@$(call need,yosys)
	@mkdir -p $(BUILD)/elab
	@for top in $(I2C_TOPS); do \
	  log=$(BUILD)/elab/$$top.log; \
	  echo "elab: $$top (yosys -c flow/accel_seq/elab.tcl, log in $$log)"; \
	  TMPDIR=/tmp ELAB_FILELIST=$(I2C_FILELIST) ELAB_TOP=$$top ELAB_EXTRA="" \
	    ELAB_RTLIL=$(BUILD)/elab/$$top.il yosys -q -l $$log -c flow/accel_seq/elab.tcl \
	    || { tail -n 40 $$log; exit 1; }; \
	done

# ---- I2C bit engine test tops (tests/accel_i2c/wrappers/): Verilator and slang lint ----
# Each build is top:PARAM=VALUE,... (top: alone for its defaults), as the tests build them.
I2C_TB_FILELIST := rtl/accel_i2c/accel_i2c.f
I2C_TB_BUILDS := tb_i2c_engine: \
  tb_i2c_engine:SCL_LOW_CYCLES=100,SCL_HIGH_CYCLES=45,STRETCH_LIMIT=2000 tb_i2c_pins:

.PHONY: lint-i2c-tb

lint-i2c-tb:
	@$(call need,verilator)
	@$(call need,slang)
	@for build in $(I2C_TB_BUILDS); do \
	  top=$${build%%:*}; wrapper=tests/accel_i2c/wrappers/$$top.sv; params=$${build#*:}; \
	  gflags=$$(test -z "$$params" || echo "$$params" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  files="-F $(I2C_TB_FILELIST)"; test "$$top" != tb_i2c_pins || files=""; \
	  echo "verilator --lint-only -Wall $$files $$wrapper --top-module $$top $$gflags"; \
	  verilator --lint-only -Wall $$files $$wrapper --top-module $$top $$gflags; \
	  echo "slang -Werror $$files $$wrapper --top $$top $$gflags"; \
	  slang -Werror $$files $$wrapper --top $$top $$gflags; \
	done

# ---- I2C sequencer test top (tests/accel_i2c/wrappers/tb_accel_i2c_cfg.sv): Verilator and slang lint ----
# One build per configuration the top-level tests build through the wrapper
# (tests/accel_i2c/test_i2c_top_streaming.py: NUM_SENSORS 1, and 8 with the 200 Hz watchdog;
# tests/accel_i2c/test_i2c_top_bus_budget.py: 3 with the 800 Hz and 7 with the 400 Hz watchdog).
I2C_TOP_TB_COMMON := GLITCH_CYCLES=8,FIFO_DEPTH=16,SCL_LOW_CYCLES=80,SCL_HIGH_CYCLES=45,STRETCH_LIMIT=50000
# The error tests' second build (tests/accel_i2c/test_i2c_top_faults_timing.py; TIMING_CONFIG in
# tests/accel_i2c/test_i2c_top_faults.py).
I2C_TOP_FAULTS_TIMING := NUM_SENSORS=2,WATCHDOG_CYCLES=125000,GLITCH_CYCLES=8,FIFO_DEPTH=16,SCL_LOW_CYCLES=115,SCL_HIGH_CYCLES=45,STRETCH_LIMIT=2000
I2C_TOP_TB_BUILDS := NUM_SENSORS=1,WATCHDOG_CYCLES=125000,$(I2C_TOP_TB_COMMON) \
  NUM_SENSORS=8,WATCHDOG_CYCLES=500000,$(I2C_TOP_TB_COMMON) \
  NUM_SENSORS=3,WATCHDOG_CYCLES=125000,$(I2C_TOP_TB_COMMON) \
  NUM_SENSORS=7,WATCHDOG_CYCLES=250000,$(I2C_TOP_TB_COMMON) \
  $(I2C_TOP_FAULTS_TIMING)

.PHONY: lint-i2c-top-tb

lint-i2c-top-tb:
	@$(call need,verilator)
	@$(call need,slang)
	@wrapper=tests/accel_i2c/wrappers/tb_accel_i2c_cfg.sv; \
	for params in $(I2C_TOP_TB_BUILDS); do \
	  gflags=$$(echo "$$params" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "verilator --lint-only -Wall -F $(I2C_FILELIST) $$wrapper --top-module tb_accel_i2c_cfg $$gflags"; \
	  verilator --lint-only -Wall -F $(I2C_FILELIST) $$wrapper --top-module tb_accel_i2c_cfg $$gflags; \
	  echo "slang -Werror -F $(I2C_FILELIST) $$wrapper --top tb_accel_i2c_cfg $$gflags"; \
	  slang -Werror -F $(I2C_FILELIST) $$wrapper --top tb_accel_i2c_cfg $$gflags; \
	done

# ---- Register block in the I2C map (ivory_csr with I2C_REGS): Verilator and slang lint of its
# test top tests/accel_i2c/wrappers/tb_i2c_csr.sv, as top:PARAM=VALUE,... (top: alone for its
# defaults). lint-i2c runs it.
I2C_CSR_SOURCES := rtl/accel_seq/ivory_accel_pkg.sv rtl/accel_i2c/ivory_accel_i2c_pkg.sv \
  rtl/accel_seq/ivory_csr.sv
I2C_CSR_BUILDS := tb_i2c_csr: tb_i2c_csr:NUM_SENSORS=1 tb_i2c_csr:NUM_SENSORS=8

.PHONY: lint-i2c-csr
lint-i2c: lint-i2c-csr

lint-i2c-csr:
	@$(call need,verilator)
	@$(call need,slang)
	@for build in $(I2C_CSR_BUILDS); do \
	  top=$${build%%:*}; wrapper=tests/accel_i2c/wrappers/$$top.sv; params=$${build#*:}; \
	  gflags=$$(test -z "$$params" || echo "$$params" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "verilator --lint-only -Wall $(I2C_CSR_SOURCES) $$wrapper --top-module $$top $$gflags"; \
	  verilator --lint-only -Wall $(I2C_CSR_SOURCES) $$wrapper --top-module $$top $$gflags; \
	  echo "slang -Werror $(I2C_CSR_SOURCES) $$wrapper --top $$top $$gflags"; \
	  slang -Werror $(I2C_CSR_SOURCES) $$wrapper --top $$top $$gflags; \
	done
