# ============================================================================
# Makefile : register block and RAM wrapper unit tests
# ============================================================================

ROOT    := ../../..
BUILD   := $(ROOT)/build/regs
RTL     := $(ROOT)/rtl
MODEL   := $(ROOT)/dv/model

PACKAGES := $(RTL)/scw_pkg.sv $(RTL)/scw_regmap_pkg.sv $(RTL)/scw_apb_if.sv \
            $(RTL)/scw_cfg_if.sv $(RTL)/scw_txctl_if.sv $(RTL)/scw_rxctl_if.sv \
            $(RTL)/scw_statrd_if.sv
REGS     := $(RTL)/scw_regs_load.sv $(RTL)/scw_regs.sv
SOURCES  := $(PACKAGES) $(REGS) $(ROOT)/dv/sva/scw_regs_sva.sv tb_regs.sv
RAMS     := $(RTL)/scw_ram_1r1w.sv $(RTL)/scw_ram_1p.sv $(wildcard $(RTL)/macros/*.sv)
CSOURCES := $(abspath tb_regs.c $(MODEL)/scw_ref.c)
CFLAGS   := -O1 -I$(abspath $(MODEL)) -I$(abspath $(ROOT)/sw)

# The bench code is large and runs briefly, so its C++ is built without
# optimization to keep the build time low.
VFLAGS  := --binary --timing --assert -Wall -O1 --x-assign unique --x-initial unique \
           -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" waivers.vlt
SLANG   := slang -Weverything -Wno-unused-but-set-variable -Wno-unused-package-parameter \
           -Wno-unused-package-typedef

# Builds: name, Z, TX_PATH, HISTOGRAM, seed. The full-size build runs only in
# test-z160, to keep the unit tests short.
BUILDS  := full40:40:1:1:1 rxonly40:40:0:0:3
EXTRA   := full160:160:1:1:2

include $(ROOT)/dv/coverage/bench.mk
VFLAGS += $(SCW_BENCH_FLAGS)

.PHONY: build test test-z160 lint clean

# Parts that build and test take, every one by default. A mutant run takes
# them one at a time and stops at the first that fails.
PARTS     ?= $(foreach b,$(BUILDS),$(word 1,$(subst :, ,$(b)))) ram
PART_BINS := $(foreach p,$(filter-out ram,$(PARTS)),$(BUILD)/$(p)/tb_regs) \
             $(if $(filter ram,$(PARTS)),$(BUILD)/ram/tb_ram)

build: $(PART_BINS)

# A mutant run lints its copy before the test, and passes LINTED so that the
# same lint does not run twice. With SUITE_FAIL_FAST set, as in a mutant run,
# the first failure ends the test.
test: $(PART_BINS)
	@pass=0; fail=0; \
	for z in $(if $(LINTED),,40 160); do \
	  if $(MAKE) --no-print-directory lint-z$$z; then pass=$$((pass+1)); \
	  else echo "FAIL lint at Z=$$z"; fail=$$((fail+1)); fi; \
	  if [ -n "$$SUITE_FAIL_FAST" ] && [ $$fail -gt 0 ]; then echo "$$pass passed, $$fail failed"; exit 1; fi; \
	done; \
	for b in $(filter-out ram,$(PARTS)); do \
	  echo "== regs $$b"; \
	  if $(BUILD)/$$b/tb_regs +verilator+rand+reset+2; then pass=$$((pass+1)); \
	  else echo "FAIL regs $$b"; fail=$$((fail+1)); fi; \
	  if [ -n "$$SUITE_FAIL_FAST" ] && [ $$fail -gt 0 ]; then echo "$$pass passed, $$fail failed"; exit 1; fi; \
	done; \
	for r in $(filter ram,$(PARTS)); do \
	  echo "== ram"; \
	  if $(BUILD)/ram/tb_ram +verilator+rand+reset+2; then pass=$$((pass+1)); \
	  else echo "FAIL ram"; fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

test-z160: $(BUILD)/full160/tb_regs
	$(BUILD)/full160/tb_regs +verilator+rand+reset+2

lint: lint-z40 lint-z160

lint-z%:
	@for p in "1 1" "1 0" "0 1" "0 0"; do \
	  set -- $$p; \
	  verilator --lint-only -Wall +define+SCW_Z=$* -GTX_PATH=$$1 -GHISTOGRAM=$$2 \
	    --top-module regs_lint_top waivers.vlt $(PACKAGES) $(REGS) regs_lint_top.sv || exit 1; \
	  $(SLANG) -DSCW_Z=$* -GTX_PATH=$$1 -GHISTOGRAM=$$2 --top regs_lint_top \
	    $(PACKAGES) $(REGS) regs_lint_top.sv > $(BUILD)/slang-z$*.log 2>&1 \
	    || { cat $(BUILD)/slang-z$*.log; exit 1; }; \
	  if grep -q "warning:" $(BUILD)/slang-z$*.log; then cat $(BUILD)/slang-z$*.log; exit 1; fi; \
	done; \
	echo "lint at Z=$* clean"

define regs_build
$(BUILD)/$(1)/tb_regs: $(SOURCES) $(CSOURCES) waivers.vlt | $(BUILD)
	verilator $(VFLAGS) +define+SCW_Z=$(2) -GTX_PATH=$(3) -GHISTOGRAM=$(4) -GSEED=$(5) \
	  --top-module tb_regs -CFLAGS "$(CFLAGS)" -Mdir $(BUILD)/$(1) -o tb_regs \
	  $(SOURCES) $(CSOURCES) > $(BUILD)/$(1).log 2>&1 || (cat $(BUILD)/$(1).log; exit 1)
endef
$(foreach b,$(BUILDS) $(EXTRA),$(eval $(call regs_build,$(word 1,$(subst :, ,$(b))),$(word 2,$(subst :, ,$(b))),$(word 3,$(subst :, ,$(b))),$(word 4,$(subst :, ,$(b))),$(word 5,$(subst :, ,$(b))))))

$(BUILD)/ram/tb_ram: tb_ram.sv $(RAMS) waivers.vlt | $(BUILD)
	verilator $(VFLAGS) --top-module tb_ram -Mdir $(BUILD)/ram -o tb_ram \
	  tb_ram.sv $(RAMS) > $(BUILD)/ram.log 2>&1 || (cat $(BUILD)/ram.log; exit 1)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
