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
