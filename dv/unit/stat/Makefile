# ============================================================================
# Makefile : statistics unit test
# ============================================================================

ROOT  := ../../..
BUILD ?= $(ROOT)/build/rx/stat
Z     ?= 40
HIST  ?= 1
VARIANT := $(if $(filter 0,$(HIST)),z$(Z)nohist,z$(Z))
HIST_DEFINE := $(if $(filter 0,$(HIST)),+define+TB_NO_HIST -CFLAGS -DTB_NO_HIST,)

RTL := $(ROOT)/rtl/scw_pkg.sv \
       $(ROOT)/rtl/scw_regmap_pkg.sv \
       $(ROOT)/rtl/scw_event_if.sv \
       $(ROOT)/rtl/scw_statrd_if.sv \
       $(ROOT)/rtl/scw_stat_counter.sv \
       $(ROOT)/rtl/scw_stat_hist.sv \
       $(ROOT)/rtl/scw_stat.sv \
       $(ROOT)/dv/sva/scw_stat_sva.sv

# Interface members and package constants that this unit leaves to others
# are waived. The testbench forces counters near saturation, which reads as
# a second driver.
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-UNDRIVEN \
          -Wno-MULTIDRIVEN -O2 \
          --x-assign unique --x-initial unique \
          +define+SCW_Z=$(Z) +define+SCW_N_PROC=12 \
          -CFLAGS "-O1 -DTB_Z=$(Z) -DTB_N_PROC=12" \
          --top-module tb_stat

include $(ROOT)/dv/coverage/bench.mk
VFLAGS += $(SCW_BENCH_FLAGS)

.PHONY: build build-one test run clean

build:
	$(MAKE) build-one HIST=1
	$(MAKE) build-one HIST=0

build-one: $(BUILD)/$(VARIANT)/Vtb_stat

# With and without the histogram
test:
	$(MAKE) run HIST=1
	$(MAKE) run HIST=0

run: $(BUILD)/$(VARIANT)/Vtb_stat
	$< +verilator+rand+reset+2

$(BUILD)/$(VARIANT)/Vtb_stat: $(RTL) Makefile tb_stat.sv tb_stat.cpp
	mkdir -p $(BUILD)/$(VARIANT)
	verilator $(VFLAGS) $(HIST_DEFINE) --Mdir $(BUILD)/$(VARIANT) -o Vtb_stat $(RTL) tb_stat.sv \
	  $(abspath tb_stat.cpp)

clean:
	rm -rf $(BUILD)
