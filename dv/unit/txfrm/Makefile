# ============================================================================
# Makefile : framer and encoder unit test against the transmit model
# ============================================================================

ROOT    := ../../..
BUILD   ?= $(ROOT)/build/tx/txfrm
RTL     := $(ROOT)/rtl
MODEL   := $(ROOT)/dv/model
SW      := $(ROOT)/sw
PKG     ?= $(RTL)/scw_pkg.sv

SOURCES := $(PKG) $(RTL)/scw_frame_pkg.sv $(RTL)/scw_cfg_if.sv $(RTL)/scw_txword_if.sv $(RTL)/scw_axis_if.sv \
           $(RTL)/scw_txctl_if.sv $(RTL)/scw_event_if.sv \
           $(RTL)/macros/fakeregfile_32x46.sv $(RTL)/macros/fakeregfile_64x64.sv \
           $(RTL)/scw_ram_1r1w.sv \
           $(RTL)/scw_enc_rot.sv $(RTL)/scw_enc_solve.sv $(RTL)/scw_enc.sv \
           $(RTL)/scw_txfrm_fifo.sv $(RTL)/scw_txfrm_build.sv $(RTL)/scw_txfrm_gear.sv \
           $(RTL)/scw_txfrm_line.sv $(RTL)/scw_txfrm.sv \
           $(ROOT)/dv/sva/scw_enc_sva.sv $(ROOT)/dv/sva/scw_txfrm_sva.sv tb_txfrm.sv
CSOURCES := $(abspath tb_txfrm.c $(MODEL)/scw_ref.c $(MODEL)/scw_tx.c $(MODEL)/scw_frame.c)
CFLAGS  := -O2 -I$(abspath $(MODEL)) -I$(abspath $(SW))

# The shared package and interfaces carry constants and signals of other
# units, which this bench leaves unused or undriven. The units themselves
# are linted clean with -Wall.
VFLAGS  := --binary --timing --assert -Wall -O2 \
           --x-assign unique --x-initial unique \
           -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-UNDRIVEN \
           --top-module tb_txfrm -CFLAGS "$(CFLAGS)"
# Bench state in the sampling processes is updated in program order, and a
# 48-cycle $$past is the frame-start rule itself.
VFLAGS  += -Wno-BLKSEQ -Wno-TICKCOUNT

include $(ROOT)/dv/coverage/bench.mk
VFLAGS += $(SCW_BENCH_FLAGS)

.PHONY: build test test-full clean

# The full-size run builds for about a minute more, so it is kept out of test.
build: $(BUILD)/z40/Vtb_txfrm

# Reference profiles per slot: 0 and 1 are rate 5/6 and 7/8 at memory 2,
# 2 and 3 the same rates at memory 3.
RUNS      := "z40 +seed=1 +prof0=0 +prof1=1" \
             "z40 +seed=2 +prof0=0 +prof1=1" \
             "z40 +seed=3 +prof0=0 +prof1=3" \
             "z40 +seed=4 +prof0=2 +prof1=3" \
             "z40 +seed=5 +prof0=2 +prof1=1"
RUNS_FULL := "z40 +seed=1 +frames=30 +prof0=0 +prof1=1" \
             "z40 +seed=2 +frames=30 +prof0=0 +prof1=1" \
             "z40 +seed=3 +frames=30 +prof0=0 +prof1=3" \
             "z40 +seed=4 +frames=30 +prof0=2 +prof1=3" \
             "z40 +seed=5 +frames=30 +prof0=2 +prof1=1" \
             "z160 +seed=3 +frames=12 +prof0=0 +prof1=1" \
             "z160 +seed=6 +frames=12 +prof0=2 +prof1=3"

# With SUITE_FAIL_FAST set, as in a mutant run, the first failure ends the list
define run-list
	@set -e; pass=0; fail=0; \
	for run in $(1); do \
	  set -- $$run; \
	  echo "== $$run"; \
	  if $(BUILD)/$$1/Vtb_txfrm +verilator+rand+reset+2 $$2 $$3 $$4 $$5; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	  if [ -n "$$SUITE_FAIL_FAST" ] && [ $$fail -gt 0 ]; then break; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
endef

test: $(BUILD)/z40/Vtb_txfrm
	$(call run-list,$(RUNS))

test-full: $(BUILD)/z40/Vtb_txfrm $(BUILD)/z160/Vtb_txfrm
	$(call run-list,$(RUNS_FULL))

$(BUILD)/z%/Vtb_txfrm: $(SOURCES) $(CSOURCES)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) +define+SCW_Z=$* -Mdir $(BUILD)/z$* -o Vtb_txfrm \
	  $(SOURCES) $(CSOURCES) > $(BUILD)/z$*.log 2>&1 || (cat $(BUILD)/z$*.log; exit 1)

clean:
	rm -rf $(BUILD)
