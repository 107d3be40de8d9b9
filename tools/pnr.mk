# Layout of the units, included by the Makefile. Each unit is synthesized alone by gatesyn,
# placed and routed by laypnr under the stock OpenROAD flow, and its routed netlist is proved
# equal to the RTL by eqcheck.

FLOW_HOME ?= /opt/orfs/flow
PNR_UNITS ?= gi_phc gi_pdly gi_parse gi_egress_port gi_rtc gi_trk gi_servo gi_regs
PNR_CORES ?= 4
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_HARNESS := syn/pnr/gi_egress_port.sv
PNR_EQ_TIMEOUT ?= 3600

# Sources of a unit, with the layout harness where the unit is one
pnr_sources = -f $(SYNTH_FILELIST) $(if $(filter gi_egress_port,$(1)),$(PNR_HARNESS))

# Synthesis of one unit, with its stages for the equivalence check
pnr_synth = gatesyn --top $(1) $(addprefix --lib ,$(SYNTH_LIBERTY) $(SYNTH_MACRO_LIBERTY)) \
  $(addprefix --lef ,$(SYNTH_LEF)) --sdc syn/pnr/gi_unit.sdc --reset rst_n --same-polarity \
  $(addprefix --dont-use ,$(SYNTH_DONT_USE)) $(addprefix -D ,$(SYNTH_DEFINES)) --threads $(PNR_CORES) \
  --stages $(2)/eq/in/stages --stat $(2)/synth/stat.txt -o $(2)/synth/$(1).v $(call pnr_sources,$(1))

# Reference of the RTL, with the macros as boxes
pnr_reference = gatesyn ref --top $(1) $(addprefix --lib ,$(SYNTH_MACRO_LIBERTY)) $(addprefix -D ,$(SYNTH_DEFINES)) \
  --findings $(2)/eq/in/ref.found -o $(2)/eq/in/ref.v $(call pnr_sources,$(1))

# The stock flow with the router, from the unit's netlist
pnr_flow = cd $(2)/flow && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$(2)/synth/$(1).v OPENROAD_EXE=$$(command -v laypnr) \
  NUM_CORES=$(PNR_CORES) WORK_HOME=$(2)/flow $(PNR_FLOW_ARGS)

# Equivalence of the routed netlist, run in the real folder with its inputs one level below
pnr_equivalence = cp $(2)/flow/results/asap7/$(1)/base/6_final.v $(2)/eq/in/routed.v && \
  sed -e 's|@TOP@|$(1)|g' \
    -e 's|@LIBERTY@|$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_LIBERTY) $(SYNTH_MACRO_LIBERTY),'$(lib)'))|' \
    tools/pnr_equivalence.yaml > $(2)/eq/job.yaml && \
  cd $$(realpath $(2)/eq) && timeout --kill-after=30 $(PNR_EQ_TIMEOUT) eqcheck --config job.yaml > eqcheck.log 2>&1

comma := ,
space := $(empty) $(empty)

# One unit: synthesis, reference, layout and equivalence. The result of the check goes to
# equivalence.txt for the report, and a failed step ends the unit.
pnr_unit = dir=$(abspath $(PNR_DIR))/$(1); rm -rf $$dir && mkdir -p $$dir/synth $$dir/flow $$dir/eq/in && \
  start=$$(date +%s) && \
  echo "pnr: $(1) synthesis" && \
  { $(call pnr_synth,$(1),$$dir) > $$dir/synth/synth.log 2>&1 || { tail -20 $$dir/synth/synth.log; false; }; } && \
  { $(call pnr_reference,$(1),$$dir) > $$dir/eq/reference.log 2>&1 || { tail -20 $$dir/eq/reference.log; false; }; } && \
  echo "pnr: $(1) layout" && \
  { ( $(call pnr_flow,$(1),$$dir) ) > $$dir/flow/flow.log 2>&1 || { tail -30 $$dir/flow/flow.log; false; }; } && \
  echo "pnr: $(1) equivalence" && \
  { ( $(call pnr_equivalence,$(1),$$dir) ); code=$$?; \
    if [ $$code -eq 0 ]; then echo pass; else echo "fail (exit $$code)"; fi > $$dir/equivalence.txt; \
    tail -3 $$dir/eq/eqcheck.log; } && \
  echo "$$(( $$(date +%s) - start ))" > $$dir/seconds.txt

# Every unit of PNR_UNITS in turn, then the report of all of them, which fails on any miss
pnr_run = mkdir -p $(PNR_DIR) && status=0; \
  $(foreach unit,$(PNR_UNITS),( $(call pnr_unit,$(unit)) ) || { echo "pnr: $(unit) stopped"; status=1; };) \
  $(PYTHON) syn/pnr/report.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
  exit $$status
