# ============================================================================
# Makefile : deframer unit test
# ============================================================================

ROOT      := ../../..
BUILD     ?= $(ROOT)/build/rx/ohp
Z         ?= 40
MODEL_DIR := $(ROOT)/dv/model

RTL := $(ROOT)/rtl/scw_pkg.sv \
       $(ROOT)/rtl/scw_frame_pkg.sv \
       $(ROOT)/rtl/scw_cfg_if.sv \
       $(ROOT)/rtl/scw_exit_if.sv \
       $(ROOT)/rtl/scw_arm_if.sv \
       $(ROOT)/rtl/scw_axis_if.sv \
       $(ROOT)/rtl/scw_rxctl_if.sv \
       $(ROOT)/rtl/scw_event_if.sv \
       $(ROOT)/rtl/macros/fakeregfile_32x46.sv \
       $(ROOT)/rtl/macros/fakeregfile_64x64.sv \
       $(ROOT)/rtl/scw_ram_1r1w.sv \
       $(ROOT)/rtl/scw_ohp_syn.sv \
       $(ROOT)/rtl/scw_ohp_crc.sv \
       $(ROOT)/rtl/scw_ohp_asm.sv \
       $(ROOT)/rtl/scw_ohp_vote.sv \
       $(ROOT)/rtl/scw_ohp.sv \
       $(ROOT)/dv/sva/scw_ohp_sva.sv

C_SRC := tb_ohp.cpp $(MODEL_DIR)/scw_ref.c $(MODEL_DIR)/scw_frame.c

# Interface members and package constants that this unit leaves to others
# are waived.
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-UNDRIVEN -O2 \
          --x-assign unique --x-initial unique \
          +define+SCW_Z=$(Z) +define+SCW_N_PROC=12 \
          -CFLAGS "-O1 -DTB_Z=$(Z) -I$(abspath $(MODEL_DIR)) -I$(abspath $(ROOT)/sw)" \
          --top-module tb_ohp

include $(ROOT)/dv/coverage/bench.mk
VFLAGS += $(SCW_BENCH_FLAGS)

.PHONY: build test test-full clean

build: $(BUILD)/z$(Z)/Vtb_ohp

test: $(BUILD)/z$(Z)/Vtb_ohp
	$< +verilator+rand+reset+2

# The same scenarios at full size, outside the per-landing time budget
test-full:
	$(MAKE) test Z=160

$(BUILD)/z$(Z)/Vtb_ohp: $(RTL) Makefile tb_ohp.sv $(C_SRC)
	mkdir -p $(BUILD)/z$(Z)
	verilator $(VFLAGS) --Mdir $(BUILD)/z$(Z) -o Vtb_ohp $(RTL) tb_ohp.sv $(abspath $(C_SRC))

clean:
	rm -rf $(BUILD)
