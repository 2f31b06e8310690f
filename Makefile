# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD       ?= build
JOBS        ?= $(shell nproc)

include tools/tools.mk
include tools/synth.mk
include dv/coverage/bench.mk
include tools/pnr.mk

# ----------------------------------------------------------------------------
# Shipped builds: name, file list and top parameters
# ----------------------------------------------------------------------------
SHIPPED          := full full_nohist rxonly rxonly_nohist reduced
LIST_full          := rtl/scw_full.f
LIST_full_nohist   := rtl/scw_full.f
LIST_rxonly        := rtl/scw_rxonly.f
LIST_rxonly_nohist := rtl/scw_rxonly.f
LIST_reduced       := rtl/scw_reduced.f
PARAM_full          := -GTX_PATH=1 -GHISTOGRAM=1
PARAM_full_nohist   := -GTX_PATH=1 -GHISTOGRAM=0
PARAM_rxonly        := -GTX_PATH=0 -GHISTOGRAM=1
PARAM_rxonly_nohist := -GTX_PATH=0 -GHISTOGRAM=0
PARAM_reduced       := -GTX_PATH=1 -GHISTOGRAM=1

VERILATOR_LINT := verilator --lint-only -Wall --top-module scw_top rtl/lint/waivers.vlt
SLANG_LINT     := slang --top scw_top -Wextra

.PHONY: all ci lint test test-top elab coverage formal mutants mutants-refresh model synth pnr clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint on every shipped build
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(SHIPPED))

lint-%:
	@echo "== lint $*"
	$(VERILATOR_LINT) $(PARAM_$*) -f $(LIST_$*)
	$(SLANG_LINT) $(PARAM_$*) -f $(LIST_$*) > $(BUILD)/lint-$*.slang.log 2>&1 || { cat $(BUILD)/lint-$*.slang.log; exit 1; }
	@if grep -q "warning:" $(BUILD)/lint-$*.slang.log; then cat $(BUILD)/lint-$*.slang.log; exit 1; fi

$(shell mkdir -p $(BUILD))

# ----------------------------------------------------------------------------
# Tests: profiles, model, unit benches, top-level testbench
# ----------------------------------------------------------------------------
UNIT_BENCHES := $(sort $(dir $(wildcard dv/unit/*/Makefile)))
TB_BUILDS    ?= z40p12 z40p12_rxonly
TB_BUILD     ?= $(firstword $(TB_BUILDS))

# Every bench run leaves its coverage data here
COVERAGE_DIR := $(abspath $(BUILD))/coverage
export SCW_COVERAGE_DIR := $(COVERAGE_DIR)/data

# Checks run from one list, JOBS at a time. A free place goes to the first
# check in the list that can start, so the longest come first: the build of
# each testbench, the unit benches in the order of BENCH_ORDER, which the
# mutant rows follow too, and the model, then the top-level tests by
# watchdog limit. Builds and checks without a wall-clock limit run at a
# lower priority than the proofs and tests, which have one.
export BENCH_ORDER := proc wmem regs txfrm enc ohp stat rxalign
NICE         := nice -n 5
UNIT_NAMES   := $(notdir $(patsubst %/,%,$(UNIT_BENCHES)))
UNIT_ORDER   := $(filter $(UNIT_NAMES),$(BENCH_ORDER)) $(filter-out $(BENCH_ORDER),$(UNIT_NAMES))

top_tests = $(shell awk -F'|' '!/^\#/ && NF >= 6 { gsub(/ /, "", $$1); gsub(/ /, "", $$4); \
              gsub(/ /, "", $$5); if ($$5 == "$(1)") print $$4, NR, $$1 }' $(TB_LIST) | \
              sort -k1,1nr -k2,2n | cut -d' ' -f3)
TOP_TESTS  = $(call top_tests,$(TB_BUILD))

TOP_BUILD_ITEMS = $(foreach b,$(1),"build-$(b):$(NICE) make --no-print-directory tb-build BUILD_NAME=$(b)")
TOP_TEST_ITEMS  = $(foreach b,$(1),$(foreach t,$(call top_tests,$(b)), \
                    "$(b)/$(t)@build-$(b):make --no-print-directory tb-test BUILD_NAME=$(b) TESTS=$(t)"))
UNIT_ITEMS      = $(foreach u,$(UNIT_ORDER),"$(u):$(NICE) make -C dv/unit/$(u) test") \
                  "model:$(NICE) make -C dv/model test" \
                  "profiles:$(NICE) make -C sw check"
TEST_ITEMS      = $(call TOP_BUILD_ITEMS,$(TB_BUILDS)) $(UNIT_ITEMS) $(call TOP_TEST_ITEMS,$(TB_BUILDS))

test:
	rm -rf $(SCW_COVERAGE_DIR)
	mkdir -p $(SCW_COVERAGE_DIR)
	SUITE_JOBS=$(JOBS) bash dv/suite.sh $(TEST_ITEMS)
	touch $(SCW_COVERAGE_DIR)/complete

test-top:
	SUITE_JOBS=$(JOBS) bash dv/suite.sh $(call TOP_BUILD_ITEMS,$(TB_BUILD)) $(call TOP_TEST_ITEMS,$(TB_BUILD))

-include dv/tb/tests.mk

# ----------------------------------------------------------------------------
# Synthesis read of the whole design
# ----------------------------------------------------------------------------
ELAB_BUILDS := full reduced

elab: $(addprefix elab-,$(ELAB_BUILDS))

# The clock gate cell is read as a black box, because its model holds the
# one latch that the design may have. Any other latch still fails the read.
elab-%: tool-check-$(SYNTH_TOOL)
	@echo "== elab $*"
	grep -v scw_macros.f $(LIST_$*) > $(BUILD)/elab-$*.f
	$(SYNTH_LINT) --top scw_top $(PARAM_$*) $(SYNTH_LINT_BOX) $(ASAP7_CLOCK_GATE) \
	  $(addprefix $(SYNTH_LINT_OURS) ,$(shell cat rtl/scw_macros.f)) -f $(BUILD)/elab-$*.f

# ----------------------------------------------------------------------------
# Formal proofs and the simulation run of their assertions
# ----------------------------------------------------------------------------
# Proofs run at Z = 1 and N_PROC = 1, the smallest build that elaborates. The
# conveyor proof runs at N_PROC = 2, the smallest build with a shared read cell
# and a tap that takes two write-backs. The gate proof runs on processor 1 of
# 2, the first one that can stop a row block. The deframer proof runs at
# Z = 40, because its valid map must lie in the first exit word. The window,
# slot, order and processor properties, as bound assertions, also run in
# top-level tests of the reduced build.
FORMAL_TASKS     := window:prove window:cover slots:prove slots:profile slots:cover order:prove order:bmc \
                    order:cover conveyor:prove conveyor:rule5 conveyor:cover conveyor:rule5_cover \
                    gate:prove gate:cover
FORMAL_SVA       := dv/sva/scw_window_sva.sv dv/sva/scw_slots_sva.sv dv/sva/scw_order_sva.sv \
                    dv/sva/scw_proc_sva.sv
FORMAL_SIM_FILES := rtl/scw_reduced.f
FORMAL_SIM_RUNS  := switch regs_basic relock unannounced
FORMAL_SIM_switch     := 61 +test=switch +prof=0 +ebn0=6.0 +lead=8 +switches=1 +watchdog=40000
FORMAL_SIM_regs_basic := 81 +test=regs_basic +watchdog=20000
FORMAL_SIM_relock     := 32 +test=relock +prof=0 +ebn0=6.0 +watchdog=30000
# The one run known to reach the slot-use bound of the last block
FORMAL_SIM_unannounced := 116 +test=exit_latency +mode=unannounced +prof=1 +ebn0=6.0 +load=1000000 +watchdog=12000

.PHONY: formal-proofs formal-sim formal-tools formal-full

# Each task runs alone into its own folder, the longest first. The two
# simulator runs share a build folder, so they run one after the other.
FORMAL_FIRST := window:cover order:cover order:prove slots:prove window:prove conveyor:cover
FORMAL_ORDER := $(foreach t,$(FORMAL_FIRST),$(filter $(t)%,$(FORMAL_TASKS))) \
                $(filter-out $(addsuffix %,$(FORMAL_FIRST)),$(FORMAL_TASKS))
FORMAL_ITEMS  = $(foreach t,$(FORMAL_ORDER),"formal-$(subst :,-,$(t)):bash dv/formal/run.sh \
                  $(CURDIR)/$(BUILD)/formal/$(subst :,_,$(t)) $(t)")

formal: formal-tools
	SUITE_JOBS=$(JOBS) bash dv/suite.sh $(FORMAL_ITEMS) "formal-sim:make --no-print-directory formal-sim"

formal-tools: tool-check-sby tool-check-yosys-abc tool-check-yices-smt2 tool-check-bitwuzla \
              tool-check-$(SIM_TOOL)

formal-proofs: formal-tools
	SUITE_JOBS=$(JOBS) bash dv/suite.sh $(FORMAL_ITEMS)

# The order proof at Z = 160 takes several minutes a task, so it stays out
# of make formal and CI.
FORMAL_FULL_TASKS := order:full order:full_cover
FORMAL_FULL_ITEMS  = $(foreach t,$(FORMAL_FULL_TASKS),"formal-$(subst :,-,$(t)):bash dv/formal/run.sh \
                       $(CURDIR)/$(BUILD)/formal/$(subst :,_,$(t)) $(t)")

formal-full: formal-tools
	SUITE_JOBS=$(JOBS) bash dv/suite.sh $(FORMAL_FULL_ITEMS)

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIM_RUNS))

formal-sim-%: tool-check-$(SIM_TOOL)
	mkdir -p $(BUILD)/formal
	$(SIM_SVA_RUN) -f $(FORMAL_SIM_FILES) $(FORMAL_SVA) $(TB_SV) $(abspath $(TB_C)) \
	  +incdir+$(TB_DIR) $(SIM_SVA_C_INCLUDE) $(CURDIR)/dv/model $(SIM_SVA_C_INCLUDE) $(CURDIR)/sw \
	  $(SIM_SVA_TOP) tb_top $(SIM_SVA_SEED) $(firstword $(FORMAL_SIM_$*)) \
	  +seed=$(firstword $(FORMAL_SIM_$*)) $(wordlist 2,99,$(FORMAL_SIM_$*)) \
	  > $(BUILD)/formal/sim-$*.log 2>&1 || { tail -n 40 $(BUILD)/formal/sim-$*.log; exit 1; }
	@grep -q "^PASS " $(BUILD)/formal/sim-$*.log || { tail -n 40 $(BUILD)/formal/sim-$*.log; exit 1; }
	@echo "assertion run $* passed"

# ----------------------------------------------------------------------------
# Coverage of the RTL
# ----------------------------------------------------------------------------
# The data come from the runs of make test, which run again only when a
# source has changed since. Every program listed must have written data.
COVERAGE_PROGRAMS := Vtb_top Vtb_enc Vtb_txfrm Vtb_ohp Vtb_proc tb_regs tb_ram \
                     Vtb_rxalign Vtb_stat Vtb_wmem
COVERAGE_INPUTS   := $(shell find rtl sw dv/tb dv/unit dv/sva dv/model dv/tests -type f) \
                     dv/suite.sh dv/coverage/bench.mk dv/coverage/scw_coverage_file.cpp

coverage:
	$(MAKE) --no-print-directory $(SCW_COVERAGE_DIR)/complete
	rm -f $(COVERAGE_DIR)/merged.dat
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(SCW_COVERAGE_DIR)/*.dat
	python3 dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --data $(SCW_COVERAGE_DIR) \
	  --expect "$(COVERAGE_PROGRAMS)" --exclusions dv/coverage/exclusions.txt \
	  --report $(COVERAGE_DIR)/report.txt

$(SCW_COVERAGE_DIR)/complete: $(COVERAGE_INPUTS)
	$(MAKE) --no-print-directory test

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ROWS   = $(shell bash dv/mutants/run.sh --order $(MUTANT_TABLE))
MUTANT_ITEMS  = $(foreach r,$(MUTANT_ROWS),"$(subst :,@,$(r)):bash dv/mutants/run.sh --id \
                  $(firstword $(subst :, ,$(r))) $(MUTANT_TABLE)")

mutants:
	MUTANT_JOBS=$(JOBS) bash dv/mutants/run.sh $(MUTANT_TABLE)

# After an RTL change: follow every row to its line, move the rows whose line
# is gone (or that did not build in RESULTS, a results.txt of make mutants)
# to the removed list, and redraw their share. Commit the tables, then run
# make mutants.
mutants-refresh:
	bash dv/mutants/draw.sh --refresh $(abspath $(RESULTS))

# ----------------------------------------------------------------------------
# CI: lint, test, elab, coverage, formal and mutants in one run
# ----------------------------------------------------------------------------
# The checks of all six targets share one list, so that a core that one
# check leaves idle goes to the next. The longest single checks come first,
# so that the many short ones fill the cores at the end: the first testbench
# build, which every top-level test waits for, the proofs, the other build,
# the unit benches and the model, then the top-level tests. Each mutant row
# starts once the bench that it runs has passed in the main tree, so that
# its copy finds the objects of the unchanged units in the compiler cache.
LINT_ITEMS = $(foreach b,$(SHIPPED),"lint-$(b):$(NICE) make --no-print-directory lint-$(b)")
ELAB_ITEMS = $(foreach b,$(ELAB_BUILDS),"elab-$(b):$(NICE) make --no-print-directory elab-$(b)")
CI_ITEMS   = $(call TOP_BUILD_ITEMS,$(firstword $(TB_BUILDS))) $(FORMAL_ITEMS) \
             $(call TOP_BUILD_ITEMS,$(wordlist 2,99,$(TB_BUILDS))) $(UNIT_ITEMS) \
             "formal-sim:$(NICE) make --no-print-directory formal-sim" \
             $(call TOP_TEST_ITEMS,$(TB_BUILDS)) $(LINT_ITEMS) $(ELAB_ITEMS) $(MUTANT_ITEMS)

ci: formal-tools tool-check-$(SYNTH_TOOL)
	rm -rf $(SCW_COVERAGE_DIR) $(BUILD)/mutants/rows
	mkdir -p $(SCW_COVERAGE_DIR)
	SUITE_JOBS=$(JOBS) bash dv/suite.sh $(CI_ITEMS)
	touch $(SCW_COVERAGE_DIR)/complete
	$(MAKE) --no-print-directory coverage
	bash dv/mutants/run.sh --tally $(MUTANT_TABLE)

# ----------------------------------------------------------------------------
# Murphi models of the profile switch protocol, outside CI
# ----------------------------------------------------------------------------
# The Murphi tool comes from the Debian package rumur, installed here when it
# is missing. A failed install fails the target.
model:
	@command -v rumur >/dev/null || { apt-get update -q && \
	  DEBIAN_FRONTEND=noninteractive apt-get install -y -q rumur; }
	@command -v rumur >/dev/null || { echo "missing tool: rumur" >&2; exit 1; }
	$(MAKE) -C dv/murphi check counterexamples

clean:
	rm -rf $(BUILD)
