# Gate-level simulation with cocotb, included by the Makefile after tools/flow.mk

GATE_THREADS ?= 2
GATE_TIMEOUT ?= 7200

# The netlist starts from unknown values, because a two-state start would hide what the check is for. Cell
# libraries go in with -v so that their unused cells are no tops, and -nospecify drops the cells' delays and timing
# checks, for which the netlist of synthesis has no data.
# $(call sim_gate,SOURCES,CELL_FILES,TOPLEVEL)
sim_gate = poppy sim $(call source_args,$(1)) $(addprefix -v ,$(2)) --top $(3) --timescale 1ns/1ps -nospecify \
  --threads $(GATE_THREADS) --seed $(SEED) -vpi $(COCOTB_VPI_SIM)

# Directed check of the macro models, which stops with an error on any mismatch
# $(call sim_check,SOURCES,TOPLEVEL)
sim_check = poppy sim $(1) --top $(2) --timescale 1ns/1ps --seed $(SEED)

# One run of the gate test: $(call gate_run,NAME,COMMAND)
# The run's folder holds run.log, results.xml, status (exit code and seconds) and a row for dv/summary.py.
gate_suite = $(patsubst %/,%,$(dir $(GATE_TEST)))
gate_run = mkdir -p $(GATE_DIR)/$(1) && rm -f $(GATE_DIR)/$(1)/results.xml $(GATE_DIR)/$(1)/status && \
  echo "  run       $(GATE_TEST) [$(1)]" && \
  start=$$(date +%s); \
  $(call cocotb_env,$(gate_suite)/$(1)/$(notdir $(GATE_TEST)),$(GATE_DIR)/$(1)) \
    timeout --kill-after=30 $(GATE_TIMEOUT) $(2) > $(GATE_DIR)/$(1)/run.log 2>&1; \
  echo $$? $$(( $$(date +%s) - start )) > $(GATE_DIR)/$(1)/status; \
  printf '$(gate_suite)\t$(1)\t$(notdir $(GATE_TEST))\t$(GATE_DIR)/$(1)\n' > $(GATE_DIR)/$(1)/runs.tsv

# The check of the macro models and the RTL with the macros in place of the flop arrays, run as the test target
# runs it, go first, because they take seconds and tell a fault of the models from one of the netlist. Every run
# goes even when one before it fails.
gates_run = missing=; \
  for file in $(GATE_NETLIST) $(GATE_REPORT) $(GATE_CELLS) $(GATE_MODELS) $(GATE_MODEL_TB); do \
    [ -f $$file ] || missing="$$missing $$file"; \
  done; \
  if [ -n "$$missing" ]; then echo "gates: missing$$missing (run make synth first)"; exit 1; fi; \
  grep -q '^ *RAM macros' $(GATE_REPORT) || { echo "gates: no line of RAM macros in $(GATE_REPORT)"; exit 1; }; \
  macros=$$(sed -n 's/^ *RAM macros *//p' $(GATE_REPORT)); \
  for kind in $$(echo "$$macros" | grep -o 'fake[a-z0-9_]*'); do \
    echo " $(GATE_MODELS) " | grep -q "/$$kind.sv " || missing="$$missing $$kind"; \
  done; \
  if [ -n "$$missing" ]; then echo "gates: no model of$$missing in dv/gate"; exit 1; fi; \
  echo "  netlist   $(GATE_NETLIST), $$(sed -n 's/^Run with //p' $(GATE_REPORT))"; \
  echo "  macros    $$macros"; \
  rm -f $(GATE_DIR)/runs.tsv $(GATE_DIR)/models.log && mkdir -p $(GATE_DIR); \
  timeout --kill-after=30 300 $(call sim_check,$(GATE_MODELS) $(GATE_MODEL_TB),$(basename $(notdir $(GATE_MODEL_TB)))) \
    > $(GATE_DIR)/models.log 2>&1 && grep -q 'every check passed' $(GATE_DIR)/models.log; \
  models=$$?; \
  if [ $$models -eq 0 ]; then echo "  models    every check passed"; \
  else echo "  FAIL      macro model check, see $(GATE_DIR)/models.log"; fi; \
  $(call gate_run,rtl-macros,$(call sim_cocotb,$(addprefix +define+,$(GATE_DEFINES)) $(GATE_RTL_SOURCES),\
    $(GATE_TOPLEVEL))); \
  $(call gate_run,netlist,$(call sim_gate,$(GATE_NETLIST_SOURCES),$(GATE_CELLS),$(GATE_TOPLEVEL))); \
  cat $(GATE_DIR)/rtl-macros/runs.tsv $(GATE_DIR)/netlist/runs.tsv > $(GATE_DIR)/runs.tsv; \
  $(PYTHON) dv/summary.py $(GATE_DIR)/runs.tsv && [ $$models -eq 0 ]
