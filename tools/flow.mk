# Commands of the simulator and of synthesis, included by the Makefile

SIM_THREADS ?= 1

# Simulator with cocotb, run from the repository root
# $(call sim_cocotb,SOURCES,TOPLEVEL)
sim_cocotb = poppy sim $(call source_args,$(1)) --top $(2) --timescale 1ns/1ps \
  --threads $(SIM_THREADS) --seed $(SEED) \
  --two-state=random:$(SEED) --two-state-module $(2) \
  -vpi $(COCOTB_VPI_SIM)

# Compile only, to tell a design that does not build from a failing test
# $(call sim_compile,SOURCES,TOPLEVEL)
sim_compile = poppy sim --lint-only $(call source_args,$(1)) --top $(2) --timescale 1ns/1ps

COCOTB_VPI_SIM = $(eval COCOTB_VPI_SIM := $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus))$(COCOTB_VPI_SIM)

# Synthesis lint of the whole design: no latch, loop, undriven or multiply driven net, also in logic
# that no output reads, because the simulators keep that logic
elab_check = gatesyn lint --top gi_top --rules chip --no-latches --clock clk --reset rst_n --portable -f rtl/gi.f

# Synthesis of the whole design with its short report in $(BUILD_DIR)/synth/report.txt. The
# script exits 1 on an input-to-output path or a report it cannot read, and the report is
# shown whenever it was written. A run with another seed writes to a folder of its own, so
# that two runs can stand side by side.
include syn/synth.mk

SYNTH_TIMEOUT ?= 1800
SYNTH_EFFORT ?= medium
SYNTH_DIR ?= $(BUILD_DIR)/synth$(if $(filter-out 0,$(SYNTH_SEED)),-seed$(SYNTH_SEED))
SYNTH_VARIABLES := SYNTH_EFFORT SYNTH_TOP SYNTH_FILELIST SYNTH_SDC SYNTH_RESET SYNTH_DEFINES SYNTH_THREADS SYNTH_SEED \
  SYNTH_LIBERTY SYNTH_MACRO_LIBERTY SYNTH_LEF SYNTH_WIRE_RC SYNTH_DONT_USE SYNTH_UNITS SYNTH_COMMON_DIR

synth_run = rm -f $(SYNTH_DIR)/report.txt && mkdir -p $(SYNTH_DIR) && \
  { $(foreach name,$(SYNTH_VARIABLES),$(name)='$($(name))') \
    timeout --kill-after=30 $(SYNTH_TIMEOUT) gatesyn tools/synth.tcl $(SYNTH_DIR) > $(SYNTH_DIR)/synth.log 2>&1; \
    status=$$?; \
    if [ -f $(SYNTH_DIR)/report.txt ]; then cat $(SYNTH_DIR)/report.txt; grep '^synth:' $(SYNTH_DIR)/synth.log; \
    else tail -40 $(SYNTH_DIR)/synth.log; fi; \
    if [ $$status -ne 0 ]; then echo "synthesis failed (exit $$status), see $(SYNTH_DIR)/synth.log"; exit 1; fi; }
