# ============================================================================
# Makefile : encoder unit test at Z = 40 and Z = 160
# ============================================================================

ROOT    := ../../..
BUILD   ?= $(ROOT)/build/tx/enc
RTL     := $(ROOT)/rtl
MODEL   := $(ROOT)/dv/model
SW      := $(ROOT)/sw

SOURCES := $(RTL)/scw_pkg.sv $(RTL)/scw_cfg_if.sv $(RTL)/scw_txword_if.sv \
           $(RTL)/macros/fakeregfile_32x46.sv $(RTL)/macros/fakeregfile_64x64.sv \
           $(RTL)/scw_ram_1r1w.sv \
           $(RTL)/scw_enc_rot.sv $(RTL)/scw_enc_solve.sv $(RTL)/scw_enc.sv \
           $(ROOT)/dv/sva/scw_enc_sva.sv tb_enc.sv
CSOURCES := $(abspath tb_enc.c $(MODEL)/scw_ref.c)
CFLAGS  := -O2 -I$(abspath $(MODEL)) -I$(abspath $(SW))

# The shared package and interfaces carry constants and signals of other
# units, which this bench leaves unused or undriven. The units themselves
# are linted clean with -Wall.
VFLAGS  := --binary --timing --assert -Wall -O2 \
           --x-assign unique --x-initial unique \
           -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-UNDRIVEN \
           --top-module tb_enc -CFLAGS "$(CFLAGS)"

include $(ROOT)/dv/coverage/bench.mk
VFLAGS += $(SCW_BENCH_FLAGS)

.PHONY: build test test-full clean

# The full-size run builds for about a minute more, so it is kept out of test.
build: $(BUILD)/z40/Vtb_enc

# Profile choices: 0 to 3 are the reference profiles (rate 5/6 and 7/8 at
# memory 2, then at memory 3), 4 and 5 random legal memory-3 profiles.
RUNS      := "z40 +seed=1 +frames=40 +prof0=0 +prof1=1" \
             "z40 +seed=7 +frames=40 +prof0=0 +prof1=1" \
             "z40 +seed=2 +frames=40 +prof0=2 +prof1=3" \
             "z40 +seed=3 +frames=40 +prof0=0 +prof1=3" \
             "z40 +seed=4 +frames=40 +prof0=2 +prof1=1" \
             "z40 +seed=5 +frames=40 +prof0=4 +prof1=5"
RUNS_FULL := $(RUNS) \
             "z160 +seed=3 +frames=12 +prof0=0 +prof1=1" \
             "z160 +seed=5 +frames=12 +prof0=2 +prof1=3" \
             "z160 +seed=6 +frames=12 +prof0=0 +prof1=3" \
             "z160 +seed=8 +frames=12 +prof0=2 +prof1=1"

# With SUITE_FAIL_FAST set, as in a mutant run, the first failure ends the list
define run-list
	@set -e; pass=0; fail=0; \
	for run in $(1); do \
	  set -- $$run; \
	  echo "== $$run"; \
	  if $(BUILD)/$$1/Vtb_enc +verilator+rand+reset+2 $$2 $$3 $$4 $$5; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	  if [ -n "$$SUITE_FAIL_FAST" ] && [ $$fail -gt 0 ]; then break; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
endef

test: $(BUILD)/z40/Vtb_enc
	$(call run-list,$(RUNS))

test-full: $(BUILD)/z40/Vtb_enc $(BUILD)/z160/Vtb_enc
	$(call run-list,$(RUNS_FULL))

$(BUILD)/z%/Vtb_enc: $(SOURCES) $(CSOURCES)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) +define+SCW_Z=$* -Mdir $(BUILD)/z$* -o Vtb_enc \
	  $(SOURCES) $(CSOURCES) > $(BUILD)/z$*.log 2>&1 || (cat $(BUILD)/z$*.log; exit 1)

clean:
	rm -rf $(BUILD)
