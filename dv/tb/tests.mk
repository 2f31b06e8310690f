# ==============================================================================
# tests.mk : top-level testbench build and test list
# ==============================================================================

# The build is named by BUILD_NAME, or by BUILD when this file runs alone
TESTS     ?=
VERILATOR ?= verilator
TB_NAME   := $(or $(BUILD_NAME),$(filter z40p12 z40p12_rxonly z160p12 z40p3,$(BUILD)),z40p12)

include $(dir $(lastword $(MAKEFILE_LIST)))../coverage/bench.mk

TB_DIR       := dv/tb
TB_OUT       := build/tb/$(TB_NAME)
TB_LIST      := dv/tests/cases/testlist.txt
TB_BIN       := $(TB_OUT)/obj/Vtb_top

TB_FILES_z40p12  := rtl/scw_z40p12.f
TB_FILES_z160p12 := rtl/scw_full.f
TB_FILES_z40p3   := rtl/scw_reduced.f
TB_FILES_z40p12_rxonly := rtl/scw_z40p12_rxonly.f
TB_FILES         := $(TB_FILES_$(TB_NAME))

# Bound checkers of each build. The receive-only build has no encoder or
# transmit framer, so their checkers are left out of its list.
SVA_DIR      := dv/sva
TB_SVA_RX    := $(addprefix $(SVA_DIR)/,scw_regs_sva.sv scw_slots_sva.sv scw_stat_sva.sv \
                  scw_rxalign_sva.sv scw_wmem_sva.sv scw_wctl_sva.sv scw_proc_sva.sv \
                  scw_window_sva.sv scw_order_sva.sv scw_ohp_sva.sv)
TB_SVA_TX    := $(addprefix $(SVA_DIR)/,scw_enc_sva.sv scw_txfrm_sva.sv)

TB_SVA_z40p12          := $(TB_SVA_RX) $(TB_SVA_TX)
TB_SVA_z160p12         := $(TB_SVA_RX) $(TB_SVA_TX)
TB_SVA_z40p3           := $(TB_SVA_RX) $(TB_SVA_TX)
TB_SVA_z40p12_rxonly   := $(TB_SVA_RX)
TB_SVA                 := $(TB_SVA_$(TB_NAME))

# Top parameters of the builds that differ from the defaults
TB_DEFS_z40p12_rxonly := +define+TB_TX_PATH=0
TB_DEFS          := $(TB_DEFS_$(TB_NAME))

TB_SV := $(TB_DIR)/tb_pkg.sv $(TB_DIR)/tb_apb_bfm.sv $(TB_DIR)/tb_client_src.sv \
         $(TB_DIR)/tb_client_sink.sv $(TB_DIR)/tb_line.sv $(TB_DIR)/tb_cover.sv \
         $(TB_DIR)/tb_top.sv
TB_SV += $(TB_DIR)/tb_activity.sv
TB_MODEL_C := scw_chan.c scw_dpi.c scw_frame.c scw_ref.c scw_rx.c scw_tx.c scw_win.c
TB_C       := $(TB_DIR)/tb_glue.c $(addprefix dv/model/,$(TB_MODEL_C))

# Random initial state comes from --x-initial unique and the run-time
# options that the runner passes. Never -march=native, which some hosts
# miscompile. Warnings in the design belong to the lint target, so they do
# not stop this build, but a warning in a testbench file does.
# The generated code is over a hundred megabytes, so its compile time
# outweighs the run time of the tests. The code that runs once at start-up
# and the test sequences (sequences.mk) are compiled without optimization,
# and the rest at -O1.
#
# The simulator inlines every function that a test calls, and the variables
# of each copy are written and read by the one initial block of the tests.
# Its duplicate-logic search walks every input of that block once for each
# variable that the block drives, which took over 290 s of the conversion
# and found no duplicate, so -fno-dedup turns it off. The generated code is
# the same without it.
TB_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --top-module tb_top \
             --x-assign unique --x-initial unique \
             $(SCW_BENCH_FLAGS) -O2 -fno-dedup --timescale 1ps/1ps \
             -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 -f $(CURDIR)/$(TB_DIR)/sequences.mk" \
             -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/sw" \
             +incdir+$(TB_DIR) $(TB_DIR)/tb_waivers.vlt

.PHONY: tb-build tb-test

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SV) $(wildcard $(TB_DIR)/*.svh) $(TB_C) $(TB_FILES) $(TB_SVA) $(TB_DIR)/tb_waivers.vlt $(TB_DIR)/sequences.mk \
           $(BENCH_HOME)/bench.mk $(wildcard rtl/*.sv rtl/*.f rtl/macros/*.sv)
	@test -n "$(TB_FILES)" || { echo "tb: unknown build $(TB_NAME)"; exit 1; }
	@test -f "$(TB_FILES)" || { echo "tb: file list $(TB_FILES) missing"; exit 1; }
	mkdir -p $(TB_OUT)
	$(VERILATOR) $(TB_VFLAGS) $(TB_DEFS) --Mdir $(TB_OUT)/obj -o Vtb_top \
	  -f $(TB_FILES) $(TB_SVA) $(TB_SV) $(abspath $(TB_C)) > $(TB_OUT)/build.log 2>&1 || \
	  { grep -A3 "%Error" $(TB_OUT)/build.log | head -n 40; exit 1; }
	@! grep -E "^%Warning.*$(SVA_DIR)/" $(TB_OUT)/build.log || \
	  { echo "tb: checker warnings, see $(TB_OUT)/build.log"; rm -f $@; exit 1; }
	@! grep -E "^%Warning.*dv/tb/" $(TB_OUT)/build.log || \
	  { echo "tb: testbench warnings, see $(TB_OUT)/build.log"; rm -f $@; exit 1; }

tb-test: $(TB_BIN)
	$(TB_DIR)/run_tests.sh $(TB_BIN) $(TB_LIST) $(TB_NAME) $(TB_OUT) "$(TESTS)"
