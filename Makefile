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

.PHONY: all lint test test-top elab coverage formal mutants mutants-refresh model synth pnr clean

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

# Every bench run leaves its coverage data here. The top-level tests of each
# build in TB_BUILDS take longest, so they start first, and after their one
# build they run in JOBS parts (every JOBS-th test of the list) beside the
# other checks.
COVERAGE_DIR := $(abspath $(BUILD))/coverage
export SCW_COVERAGE_DIR := $(COVERAGE_DIR)/data

TOP_TESTS = $(shell awk -F'|' '!/^\#/ && NF >= 6 { gsub(/ /, "", $$1); gsub(/ /, "", $$5); \
              if ($$5 == "$(TB_BUILD)") print $$1 }' $(TB_LIST))
top_part  = $(foreach i,$(shell seq $(1) $(JOBS) $(words $(TOP_TESTS))),$(word $(i),$(TOP_TESTS)))

test:
	rm -rf $(SCW_COVERAGE_DIR)
	mkdir -p $(SCW_COVERAGE_DIR)
	SUITE_JOBS=$(JOBS) bash dv/suite.sh \
	  $(foreach b,$(TB_BUILDS),"top-$(b):make --no-print-directory test-top TB_BUILD=$(b)") \
	  "profiles:make -C sw check" \
	  "model:make -C dv/model test" \
	  $(foreach u,$(UNIT_BENCHES),"$(notdir $(patsubst %/,%,$(u))):make -C $(u) test")
	touch $(SCW_COVERAGE_DIR)/complete

test-top:
	$(MAKE) --no-print-directory tb-build BUILD_NAME=$(TB_BUILD)
	SUITE_JOBS=$(JOBS) bash dv/suite.sh $(foreach p,$(shell seq 1 $(JOBS)),$(if $(call top_part,$(p)), \
	  "part-$(p):$(MAKE) --no-print-directory tb-test BUILD_NAME=$(TB_BUILD) TESTS='$(strip $(call top_part,$(p)))'"))

-include dv/tb/tests.mk

# ----------------------------------------------------------------------------
# Synthesis read of the whole design
# ----------------------------------------------------------------------------
ELAB_BUILDS := full reduced

elab: $(addprefix elab-,$(ELAB_BUILDS))

elab-%: tool-check-$(SYNTH_TOOL)
	@echo "== elab $*"
	grep -v scw_macros.f $(LIST_$*) > $(BUILD)/elab-$*.f
	$(SYNTH_LINT) --top scw_top $(PARAM_$*) $(addprefix $(SYNTH_LINT_OURS) ,$(shell cat rtl/scw_macros.f)) -f $(BUILD)/elab-$*.f

# ----------------------------------------------------------------------------
# Formal proofs and the simulation run of their assertions
# ----------------------------------------------------------------------------
# Proofs run at Z = 1 and N_PROC = 1, the smallest build that elaborates. The
# deframer proof runs at Z = 40, because its valid map must lie in the first
# exit word. The same properties, as bound assertions, run in top-level tests
# of the reduced build.
FORMAL_TASKS     := window:prove window:cover slots:prove slots:profile slots:cover order:bmc order:cover
FORMAL_SVA       := dv/sva/scw_window_sva.sv dv/sva/scw_slots_sva.sv dv/sva/scw_order_sva.sv
FORMAL_SIM_FILES := rtl/scw_reduced.f
FORMAL_SIM_RUNS  := switch regs_basic relock
FORMAL_SIM_switch     := 61 +test=switch +prof=0 +ebn0=6.0 +lead=8 +switches=1 +watchdog=40000
FORMAL_SIM_regs_basic := 81 +test=regs_basic +watchdog=20000
FORMAL_SIM_relock     := 32 +test=relock +prof=0 +ebn0=6.0 +watchdog=30000

.PHONY: formal-proofs formal-sim

formal: formal-proofs formal-sim

formal-proofs: tool-check-sby tool-check-yosys-abc tool-check-yices-smt2
	bash dv/formal/run.sh $(CURDIR)/$(BUILD)/formal $(FORMAL_TASKS)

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
mutants:
	MUTANT_JOBS=$(JOBS) bash dv/mutants/run.sh dv/mutants/mutants.tsv

# After an RTL change: follow every row to its line, move the rows whose line
# is gone (or that did not build in RESULTS, a results.txt of make mutants)
# to the removed list, and redraw their share. Commit the tables, then run
# make mutants.
mutants-refresh:
	bash dv/mutants/draw.sh --refresh $(abspath $(RESULTS))

# ----------------------------------------------------------------------------
# Murphi models of the profile switch protocol, outside CI
# ----------------------------------------------------------------------------
model:
	$(MAKE) -C dv/murphi check counterexamples

clean:
	rm -rf $(BUILD)
