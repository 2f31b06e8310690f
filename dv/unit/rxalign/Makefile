# ============================================================================
# Makefile : aligner unit test
# ============================================================================

ROOT      := ../../..
BUILD     ?= $(ROOT)/build/rx/rxalign
Z         ?= 40
SWEEP     ?= 1
MODEL_DIR := $(ROOT)/dv/model

RTL := $(ROOT)/rtl/scw_pkg.sv \
       $(ROOT)/rtl/scw_cfg_if.sv \
       $(ROOT)/rtl/scw_rxword_if.sv \
       $(ROOT)/rtl/scw_rxctl_if.sv \
       $(ROOT)/rtl/scw_event_if.sv \
       $(ROOT)/rtl/scw_rxalign_search.sv \
       $(ROOT)/rtl/scw_rxalign_prbs.sv \
       $(ROOT)/rtl/scw_rxalign.sv \
       $(ROOT)/dv/sva/scw_rxalign_sva.sv

# Interface members and package constants that this unit leaves to others
# are waived, and so are the testbench-only warnings.
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-UNDRIVEN -O2 \
          --x-assign unique --x-initial unique \
          +define+SCW_Z=$(Z) +define+SCW_N_PROC=12 \
          -CFLAGS "-O1 -DTB_Z=$(Z) -DTB_SWEEP_STEP=$(SWEEP) -I$(abspath $(MODEL_DIR))" \
          --top-module tb_rxalign

include $(ROOT)/dv/coverage/bench.mk
VFLAGS += $(SCW_BENCH_FLAGS)

.PHONY: build test test-full run clean

build:
	$(MAKE) $(BUILD)/z40s1/Vtb_rxalign Z=40 SWEEP=1

# Every offset at the reduced size
test:
	$(MAKE) run Z=40 SWEEP=1

# At full size every straddling offset and a sample of the others, outside
# the per-landing time budget
test-full:
	$(MAKE) run Z=160 SWEEP=16

run: $(BUILD)/z$(Z)s$(SWEEP)/Vtb_rxalign
	$< +verilator+rand+reset+2

$(BUILD)/z$(Z)s$(SWEEP)/Vtb_rxalign: $(RTL) Makefile tb_rxalign.sv tb_rxalign.cpp $(MODEL_DIR)/scw_frame.c
	mkdir -p $(BUILD)/z$(Z)s$(SWEEP)
	verilator $(VFLAGS) --Mdir $(BUILD)/z$(Z)s$(SWEEP) -o Vtb_rxalign $(RTL) tb_rxalign.sv \
	  $(abspath tb_rxalign.cpp) $(abspath $(MODEL_DIR)/scw_frame.c)

clean:
	rm -rf $(BUILD)
