# Giessen-PTP lint, tests, synthesis checks and mutants

BUILD_DIR ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 7200
TEST_CPU_LIMIT ?= 1800
TEST_FILTER ?=
SIMULATORS ?= sim verilator
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
CPU_TIME ?= /usr/bin/time

# Units whose mutants run in CI
MUTANT_UNITS ?= parse egress patch phc rtc regs common trk pdly servo

RTL_FILES := $(shell cat rtl/gi.f)
FORMAT_FILES := $(shell find rtl dv/tb dv/gate -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)
SUITES ?= $(sort $(patsubst dv/tests/%/suite.mk,%,$(wildcard dv/tests/*/suite.mk)))
TEST_DIR := $(BUILD_DIR)/test

.PHONY: all ci lint lint-verilator lint-slang lint-format lint-filelist elab synth gates pnr test test-models \
  test-runs coverage mutants probes clean FORCE
.DELETE_ON_ERROR:

all: lint test elab

include tools/flow.mk
include tools/gates.mk
include tools/pnr.mk

# Every step runs, so one report shows everything that fails. All steps share one pool of JOBS job slots, so that
# the machine is never oversubscribed and a long run is not slowed down by more jobs than cores. The steps start
# together (coverage once the test step is done), each on a slot of its own, and their jobs then take the other
# slots as these free up, whichever step asks. Each step's output goes to its own log, shown in a fixed order once
# all are done.
CI_STEPS := lint test coverage elab formal mutants probes
CI_POOL_ORDER := test formal mutants probes lint elab coverage
CI_DIR := $(BUILD_DIR)/ci
# Threads of the mutant and probe runners that wait for a slot at once
CI_MUTANT_JOBS ?= 3
CI_PROBE_JOBS ?= 2

# Under the pool, sub-makes take their slots from it instead of starting a pool of their own
POOL_JOBS = $(if $(CI_POOL),,-j$(JOBS))

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) CI_POOL=1 $(addprefix $(CI_DIR)/,$(addsuffix .status,$(CI_POOL_ORDER))); \
	status=0; \
	for step in $(CI_STEPS); do \
	  echo "== $$step"; \
	  cat $(CI_DIR)/$$step.log; \
	  read code seconds < $(CI_DIR)/$$step.status || code=1; \
	  [ "$$code" = 0 ] || status=1; \
	done; \
	echo "== time"; \
	for step in $(CI_STEPS); do \
	  read code seconds cpu < $(CI_DIR)/$$step.status; \
	  printf '  %-9s %5s s, %6s s CPU, exit %s\n' $$step "$$seconds" "$$cpu" "$$code"; \
	done; \
	echo "  all       $$(( $$(date +%s) - start )) s, load average $$(cut -d' ' -f1-3 /proc/loadavg)"; \
	summary=$$(grep -h '^[0-9]* passed, [0-9]* failed$$' $(CI_DIR)/test.log 2>/dev/null | tail -1); \
	echo "$${summary:-0 passed, 1 failed}"; \
	exit $$status

$(CI_DIR)/coverage.status: $(CI_DIR)/test.status

# The status file holds the step's exit code, wall-clock seconds and CPU seconds
$(CI_DIR)/%.status:
	@echo "  start     $*"
	+@$(CPU_TIME) -f '%e %U %S' -o $(CI_DIR)/$*.time \
	  $(MAKE) --no-print-directory $* $(if $(filter mutants,$*),JOBS=$(CI_MUTANT_JOBS))$(if \
	  $(filter probes,$*),JOBS=$(CI_PROBE_JOBS)) > $(CI_DIR)/$*.log 2>&1; \
	code=$$?; \
	echo $$code $$(awk 'END { printf "%d %d", $$1 + 0.5, $$2 + $$3 + 0.5 }' $(CI_DIR)/$*.time) > $@; \
	echo "  done      $* (exit $$code)"

# Lint

lint:
	@$(MAKE) --no-print-directory -k lint-filelist lint-verilator lint-slang lint-format

lint-filelist:
	@missing="$(filter-out $(RTL_FILES),$(wildcard rtl/*.sv rtl/common/*.sv))"; \
	if [ -n "$$missing" ]; then echo "not in rtl/gi.f: $$missing"; exit 1; fi

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module gi_top rtl/lint/verilator.vlt -f rtl/gi.f

lint-slang:
	$(SLANG) --quiet -Wextra -Werror --top gi_top -f rtl/gi.f

lint-format:
	$(VERIBLE_FORMAT) --flagfile=rtl/lint/verible.flags --verify --inplace $(FORMAT_FILES) || { echo; exit 1; }

# Synthesis lint

elab:
	@mkdir -p $(BUILD_DIR)/elab
	$(elab_check) > $(BUILD_DIR)/elab/elab.log 2>&1 || { tail -40 $(BUILD_DIR)/elab/elab.log; exit 1; }
	@echo "elab clean: $(BUILD_DIR)/elab/elab.log"

# Synthesis of the full design, with its timing report

synth:
	@$(synth_run)

# Gate-level simulation of the netlist of the last make synth, with the ASAP7 cell models and the RAM macro models
# of dv/gate (not part of make ci). A directed check of the models, and the same test on the RTL with the macros in
# place, run first.

GATE_DIR := $(BUILD_DIR)/gates
GATE_TEST := top/test_short_pair
GATE_TOPLEVEL := gi_top_tb
GATE_NETLIST = $(SYNTH_DIR)/$(SYNTH_TOP).v
GATE_REPORT = $(SYNTH_DIR)/report.txt
GATE_DEFINES = $(SYNTH_DEFINES)
GATE_MODEL_TB := dv/gate/gi_macro_models_tb.sv
GATE_MODELS := $(filter-out $(GATE_MODEL_TB),$(sort $(wildcard dv/gate/*.sv)))
GATE_CELLS = $(addprefix $(ASAP7_DIR)/verilog/stdcell/, \
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_RTL_SOURCES = rtl/gi.f $(GATE_MODELS) dv/tb/gi_top_tb.sv
GATE_NETLIST_SOURCES = $(filter %_pkg.sv,$(RTL_FILES)) $(GATE_NETLIST) $(GATE_MODELS) dv/tb/gi_top_tb.sv

gates:
	@$(gates_run)

# Layout of each unit, with its equivalence check (not part of make ci)

pnr:
	@$(pnr_run)

# Formal proofs of the units at reduced size, reachability of their cover points, and the
# equivalence proofs of surviving mutants. Each proof is a job on one core, the longest first, and any
# that fails, stays undecided or runs past FORMAL_TIMEOUT wall-clock seconds fails the target.

.PHONY: formal formal-proofs

FORMAL_TIMEOUT ?= 3600
FORMAL_PROOFS := gi_phc gi_parse_queue gi_rtc gi_egress gi_trk gi_patch
FORMAL_MUTANTS := $(shell awk -F'\t' '$$9 ~ /^proved equivalent/ { print $$1 }' dv/mutants/mutants.tsv)
# The equivalence of M026 takes longer than any other proof
FORMAL_FIRST := $(filter M026,$(FORMAL_MUTANTS))
FORMAL_RESULTS := $(patsubst %,$(BUILD_DIR)/formal/mutants/%.result,$(FORMAL_FIRST)) \
  $(patsubst %,$(BUILD_DIR)/formal/%.result,$(FORMAL_PROOFS)) \
  $(patsubst %,$(BUILD_DIR)/formal/mutants/%.result,$(filter-out $(FORMAL_FIRST),$(FORMAL_MUTANTS)))

formal:
	@mkdir -p $(BUILD_DIR)/formal/mutants
	@rm -f $(BUILD_DIR)/formal/*.result $(BUILD_DIR)/formal/*.log $(BUILD_DIR)/formal/mutants/*.result \
	  $(BUILD_DIR)/formal/mutants/*.log
	@$(MAKE) --no-print-directory -k $(POOL_JOBS) formal-proofs || true
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  read result seconds < $(BUILD_DIR)/formal/$$proof.result || result=1; \
	  grep -E '\] DONE|failed assertion|unreached cover|timed out after' $(BUILD_DIR)/formal/$$proof.log | \
	    sed 's/^SBY [0-9:]* //'; \
	  echo "formal $$proof: $$([ "$$result" = 0 ] && echo passed || echo FAILED) in $$seconds s"; \
	  [ "$$result" = 0 ] || status=1; \
	done; \
	for row in $(FORMAL_MUTANTS); do \
	  cat $(BUILD_DIR)/formal/mutants/$$row.log; \
	  read result seconds < $(BUILD_DIR)/formal/mutants/$$row.result || result=1; \
	  [ "$$result" = 0 ] || status=1; \
	done; \
	exit $$status

formal-proofs: $(FORMAL_RESULTS)

# The limit ends the proof's whole process group. Its exit is 124, or 137 where the proof outlived the grace
# period and was killed.
formal_limit = timeout --kill-after=60 $(FORMAL_TIMEOUT)
formal_timed_out = if [ $$code = 124 ] || { [ $$code = 137 ] && [ $$seconds -ge $(FORMAL_TIMEOUT) ]; }; then \
  echo "$(1) timed out after $$seconds s, the limit is $(FORMAL_TIMEOUT) s" >> $(2); fi

$(BUILD_DIR)/formal/%.result: FORCE
	@start=$$(date +%s); \
	(cd formal && TMPDIR=/tmp $(formal_limit) sby -f --prefix $(abspath $(BUILD_DIR))/formal/$* $*.sby) \
	  > $(BUILD_DIR)/formal/$*.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	$(call formal_timed_out,$*,$(BUILD_DIR)/formal/$*.log); \
	echo "$$code $$seconds" > $@

$(BUILD_DIR)/formal/mutants/%.result: FORCE
	@start=$$(date +%s); \
	$(formal_limit) $(PYTHON) formal/mutants/prove.py --ids $* --work $(abspath $(BUILD_DIR))/formal/mutants \
	  > $(BUILD_DIR)/formal/mutants/$*.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	$(call formal_timed_out,$*,$(BUILD_DIR)/formal/mutants/$*.log); \
	echo "$$code $$seconds" > $@

# Test suites, each module a run of its own on every simulator

define load_suite
SUITE_TOPLEVEL :=
SUITE_SOURCES :=
SUITE_MODULES :=
SUITE_KNOWN :=
SUITE_SPLIT :=
include dv/tests/$(1)/suite.mk
$(1).top := $$(strip $$(SUITE_TOPLEVEL))
$(1).sources := $$(strip $$(SUITE_SOURCES))
$(1).modules := $$(strip $$(SUITE_MODULES))
$(1).known := $$(strip $$(SUITE_KNOWN))
$(1).split := $$(strip $$(SUITE_SPLIT))
endef
$(foreach suite,$(SUITES),$(eval $(call load_suite,$(suite))))

source_args = $(foreach source,$(1),$(if $(filter %.f,$(source)),-f $(source),$(source)))
# Options such as +define+ are not files, and nested file lists are followed
source_files = $(foreach source,$(filter-out -% +%,$(1)),$(source) $(if $(filter %.f,$(source)),$(call source_files,$(shell cat $(source)))))

# A run is SUITE/SIMULATOR/MODULE, with its results in the folder of that name under TEST_DIR. A long module is
# split into runs side by side: each MODULE.CASE of SUITE_SPLIT runs that case alone (MODULE.CASE+CASE runs
# both), and MODULE.rest runs the module's other cases, so that a case added later still runs.
parts_of = $(if $(filter $(2).%,$($(1).split)),$(filter $(2).%,$($(1).split)) $(2).rest,$(2))
ALL_RUNS := $(foreach suite,$(SUITES),$(foreach module,$($(suite).modules),\
  $(foreach part,$(call parts_of,$(suite),$(module)),$(foreach simulator,$(SIMULATORS),$(suite)/$(simulator)/$(part)))))

# The longest runs start first, so that none of them is left running alone at the end of the step
TEST_FIRST ?= top/test_stress_peers top/test_stress pdelay_pair/test_pdelay_pair top/test_pdelay \
  top/test_wire.line_rate_all_ports top/test_rate_ratio top/test_servo_lock_two_step top/test_servo_lock \
  top/test_servo_lock_two_step_fast top/test_servo_lock_slow top/test_pdelay_faults.missing_and_stray_responses \
  top/test_pdelay_faults.phc_step_during_exchanges top/test_reset.reset_every_unit top/test_link top/test_servo.clamp \
  top/test_servo_response top/test_irq.peer_delay_sources top/test_servo.rest top/test_pdelay_timing \
  top/test_corners.rest top/test_servo.outlier_run top/test_pdelay_timeouts top/test_egress_pause top/test_meet
FIRST_RUNS := $(foreach first,$(TEST_FIRST),$(filter $(subst /,/%/,$(first)),$(ALL_RUNS)))
RUNS := $(FIRST_RUNS) $(filter-out $(FIRST_RUNS),$(ALL_RUNS))

define newline


endef
tab := $(shell printf '\t')
suite_of = $(word 1,$(subst /, ,$(1)))
simulator_of = $(word 2,$(subst /, ,$(1)))
module_of = $(word 3,$(subst /, ,$(1)))
cocotb_module_of = $(word 1,$(subst ., ,$(call module_of,$(1))))
case_of = $(word 2,$(subst ., ,$(call module_of,$(1))))
split_cases = $(subst +, ,$(patsubst $(call cocotb_module_of,$(1)).%,%,$(filter $(call cocotb_module_of,$(1)).%,\
  $($(call suite_of,$(1)).split))))
empty :=
space := $(empty) $(empty)
# A given TEST_FILTER takes the place of the filter of a part
part_filter = $(if $(TEST_FILTER),$(TEST_FILTER),$(if $(call case_of,$(1)),^$(call cocotb_module_of,$(1))\.$(if \
  $(filter rest,$(call case_of,$(1))),(?!($(subst $(space),|,$(call split_cases,$(1))))$$),($(subst +,|,$(call \
  case_of,$(1))))$$)))
run_row = $(subst /,$(tab),$(1))$(tab)$(TEST_DIR)/$(1)$(tab)$($(call suite_of,$(1)).known)

COCOTB_LIB_DIR = $(eval COCOTB_LIB_DIR := $(shell $(PYTHON) -m cocotb_tools.config --lib-dir))$(COCOTB_LIB_DIR)
COCOTB_SHARE = $(eval COCOTB_SHARE := $(shell $(PYTHON) -m cocotb_tools.config --share))$(COCOTB_SHARE)
GPI_USERS = $(eval GPI_USERS := $(shell $(PYTHON) -m cocotb_tools.config --libpython);$(shell \
  $(PYTHON) -m cocotb_tools.config --pygpi-entry-point))$(GPI_USERS)
PYGPI_PYTHON_BIN = $(eval PYGPI_PYTHON_BIN := $(shell $(PYTHON) -m cocotb_tools.config --python-bin))$(PYGPI_PYTHON_BIN)

# $(call cocotb_env,SUITE/SIMULATOR/MODULE[,RESULTS_DIR])
cocotb_env = COCOTB_TEST_MODULES=$(call cocotb_module_of,$(1)) \
  COCOTB_TOPLEVEL=$($(call suite_of,$(1)).top) \
  TOPLEVEL_LANG=verilog \
  COCOTB_RESULTS_FILE=$(abspath $(or $(2),$(TEST_DIR)/$(1))/results.xml) \
  COCOTB_RANDOM_SEED=$(SEED) \
  COCOTB_ANSI_OUTPUT=0 \
  $(if $(call part_filter,$(1)),COCOTB_TEST_FILTER='$(call part_filter,$(1))') \
  PYGPI_PYTHON_BIN=$(PYGPI_PYTHON_BIN) \
  GPI_USERS='$(GPI_USERS)' \
  PYTHONPATH=$(CURDIR)/dv/tests/$(call suite_of,$(1)):$(CURDIR)/dv/model:$(CURDIR)/dv$(if $(PYTHONPATH),:$(PYTHONPATH))

# The Verilator model of a suite is built once and run by every module
# It carries line and branch coverage, so the coverage target only merges what the runs wrote
# Only the top level's signals are public, because the testbenches touch nothing below it. With every signal
# public, the model evaluated all combinational logic again in each of its calls and ran three times slower.
VERILATOR_TEST_FLAGS := -cc --exe --vpi --public-depth 1 --prefix Vtop -o Vtop \
  --assert --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --output-split 20000 --output-split-cfuncs 5000

# The runs spend their time in the Python testbench, so a model built at -O1 runs as fast as one at -Os, the
# default, and builds in half the CPU time
VERILATOR_MAKE_FLAGS ?= OPT_FAST=-O1

run_sim = $(call sim_cocotb,$($(1).sources),$($(1).top))
run_verilator = $(TEST_DIR)/$(1)/verilator.obj/Vtop +verilator+rand+reset+2 +verilator+seed+$(SEED) \
  +verilator+coverage+file+$(2)/coverage.dat

define suite_rules
$(TEST_DIR)/$(1)/verilator.obj/Vtop: $(call source_files,$($(1).sources)) dv/tests/$(1)/suite.mk
	@rm -f $$@ $$(@D)/../verilator.build.time
	@mkdir -p $$(@D)
	@echo "  build     $(1) [verilator]"
	@{ $(CPU_TIME) -f '%e %U %S' -a -o $$(@D)/../verilator.build.time \
	    $(VERILATOR) $(VERILATOR_TEST_FLAGS) -Mdir $$(@D) --top-module $($(1).top) \
	    -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIB_DIR) -L$$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	    $(call source_args,$($(1).sources)) $$(COCOTB_SHARE)/lib/verilator/verilator.cpp && \
	  $(CPU_TIME) -f '%e %U %S' -a -o $$(@D)/../verilator.build.time \
	    $$(MAKE) -C $$(@D) -f Vtop.mk $(VERILATOR_MAKE_FLAGS); } > $$(@D)/../verilator.build.log 2>&1 || \
	  echo "  FAILED    $(1) [verilator] build, see $$(@D)/../verilator.build.log"

$(addsuffix /status,$(addprefix $(TEST_DIR)/$(1)/verilator/,$(sort $($(1).modules) \
  $(foreach module,$($(1).modules),$(call parts_of,$(1),$(module)))))): $(TEST_DIR)/$(1)/verilator.obj/Vtop

$(TEST_DIR)/$(1)/sim.compile: $(call source_files,$($(1).sources)) FORCE
	@mkdir -p $$(@D)
	$$(call sim_compile,$($(1).sources),$($(1).top)) > $$@.log 2>&1 || { cat $$@.log; exit 1; }
	@touch $$@
endef
$(foreach suite,$(SUITES),$(eval $(call suite_rules,$(suite))))

# The status file holds the exit code, the wall-clock seconds and the CPU seconds of the run. A run is stopped at
# TEST_CPU_LIMIT CPU seconds, so that a loaded machine does not time it out, and at TEST_TIMEOUT wall-clock seconds
# in case it hangs without using the CPU.
$(TEST_DIR)/%/status: FORCE
	@rm -f $(@D)/results.xml $(@D)/run.log $(@D)/coverage.dat $(@D)/cover.json $(@D)/time
	@mkdir -p $(@D)
	@echo "  run       $(call suite_of,$*)/$(call module_of,$*) [$(call simulator_of,$*)]"
	@ulimit -t $$(( $(TEST_CPU_LIMIT) + 30 )); ulimit -S -t $(TEST_CPU_LIMIT); \
	$(call cocotb_env,$*) $(CPU_TIME) -f '%e %U %S' -o $(@D)/time timeout --kill-after=30 $(TEST_TIMEOUT) \
	  $(call run_$(call simulator_of,$*),$(call suite_of,$*),$(abspath $(@D))) \
	  > $(@D)/run.log 2>&1; code=$$?; echo $$code $$(awk 'END { printf "%d %d", $$1 + 0.5, $$2 + $$3 + 0.5 }' $(@D)/time) > $@

# The Verilator models are built first with every job, so that their compiles do not wait behind long runs
MODELS := $(if $(filter verilator,$(SIMULATORS)),$(foreach suite,$(SUITES),$(TEST_DIR)/$(suite)/verilator.obj/Vtop))

test:
	$(file >$(shell mkdir -p $(TEST_DIR))$(TEST_DIR)/runs.tsv,$(foreach run,$(RUNS),$(call run_row,$(run))$(newline)))
	@$(MAKE) --no-print-directory -k $(POOL_JOBS) test-models || true
	@$(MAKE) --no-print-directory -k $(POOL_JOBS) test-runs || true
	@$(PYTHON) dv/summary.py $(TEST_DIR)/runs.tsv

test-models: $(MODELS)

test-runs: $(patsubst %,$(TEST_DIR)/%/status,$(RUNS))

# Line and branch coverage merged from the Verilator runs of the test target, and the cover points of every run
# on both simulators, per unit against the target with the exclusions and known shortfalls of one file

coverage:
	@$(PYTHON) dv/coverage/report.py --runs $(TEST_DIR)/runs.tsv --waivers dv/coverage/waivers.tsv \
	  --work $(BUILD_DIR)/coverage

# Mutants of the ready units, each on a copy of the tree

mutants:
	+$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(JOBS) --work $(BUILD_DIR)/mutants

# Hand-picked link-down faults that the link test must catch

probes:
	+$(PYTHON) dv/mutants/run.py --table dv/mutants/probes.tsv --units egress --jobs $(JOBS) --work $(BUILD_DIR)/probes

# The soak with peer delay on further seeds, each on both simulators and each in a build folder of its own that
# shares the Verilator model of the top-level suite (not part of make ci). The test's own seed takes the same
# number, and no failure of the soak counts as known here.

SOAK_SEEDS ?= 2 3 4 5
SOAK_JOBS ?= 2
SOAK_DIR := $(BUILD_DIR)/soak

.PHONY: soak soak-runs

soak:
	@$(MAKE) --no-print-directory -k -j$(SOAK_JOBS) soak-runs || true
	@failed=0; \
	for seed in $(SOAK_SEEDS); do \
	  result=$$(grep -h '^[0-9]* passed, [0-9]* failed$$' $(SOAK_DIR)/$$seed/soak.log 2>/dev/null | tail -1); \
	  echo "  soak seed $$seed: $${result:-0 passed, 1 failed}, see $(SOAK_DIR)/$$seed/soak.log"; \
	  case "$$result" in *", 0 failed") ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "$$(( $(words $(SOAK_SEEDS)) - failed )) passed, $$failed failed"; \
	[ $$failed -eq 0 ]

soak-runs: $(addprefix $(SOAK_DIR)/,$(addsuffix /soak.log,$(SOAK_SEEDS)))

$(SOAK_DIR)/%/soak.log: $(TEST_DIR)/top/verilator.obj/Vtop FORCE
	@mkdir -p $(@D)/test/top
	@ln -sfn $(abspath $(TEST_DIR))/top/verilator.obj $(@D)/test/top/verilator.obj
	@echo "  soak      seed $*"
	@GI_SEED=$* $(MAKE) --no-print-directory test SUITES=top top.modules=test_stress_peers top.known= SEED=$* \
	  BUILD_DIR=$(@D) JOBS=1 > $@ 2>&1 || true

clean:
	rm -rf $(BUILD_DIR)
