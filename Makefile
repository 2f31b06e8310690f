# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD       ?= build
JOBS        ?= $(shell nproc)

include tools/tools.mk
include tools/synth.mk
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

.PHONY: all lint test elab coverage formal mutants mutants-ci model synth pnr clean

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
TB_BUILD     ?= z40p12

test:
	bash dv/suite.sh \
	  "profiles:make -C sw check" \
	  "model:make -C dv/model test" \
	  $(foreach u,$(UNIT_BENCHES),"$(notdir $(patsubst %/,%,$(u))):make -C $(u) test") \
	  "top-$(TB_BUILD):make --no-print-directory tb-test BUILD_NAME=$(TB_BUILD)"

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
# Mutants
# ----------------------------------------------------------------------------
# Units whose own benches pass; their rows of the table run in CI
MUTANT_UNITS := txfrm enc rxalign ohp stat perm cnp regs wmem wctl

mutants:
	bash dv/mutants/run.sh dv/mutants/mutants.tsv

mutants-ci:
	bash dv/mutants/run.sh dv/mutants/mutants.tsv $(MUTANT_UNITS)

# ----------------------------------------------------------------------------
# Murphi models of the profile switch protocol, outside CI
# ----------------------------------------------------------------------------
model:
	$(MAKE) -C dv/murphi check counterexamples

clean:
	rm -rf $(BUILD)
