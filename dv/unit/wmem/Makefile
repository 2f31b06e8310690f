# ============================================================================
# Makefile : window memory and window control unit tests
# ============================================================================

ROOT      ?= ../../..
WMEM_BUILD ?= $(ROOT)/build/wmem
VERILATOR ?= verilator

RTL = $(ROOT)/rtl
SCW_PKG ?= $(RTL)/scw_pkg.sv
PKG = $(SCW_PKG) \
      $(RTL)/scw_frame_pkg.sv \
      $(RTL)/scw_cfg_if.sv \
      $(RTL)/scw_rxword_if.sv \
      $(RTL)/scw_arm_if.sv \
      $(RTL)/scw_rxctl_if.sv \
      $(RTL)/scw_event_if.sv \
      $(RTL)/scw_exit_if.sv \
      $(RTL)/scw_proc_if.sv \
      $(RTL)/scw_link_if.sv \
      $(RTL)/scw_entry_if.sv
MACROS = $(RTL)/macros/fakeregfile_32x46.sv \
         $(RTL)/macros/fakeregfile_64x64.sv
DUT = $(RTL)/scw_ram_1r1w.sv \
      $(RTL)/scw_wmem_seg.sv \
      $(RTL)/scw_wmem.sv \
      $(RTL)/scw_wctl.sv
SVA = $(ROOT)/dv/sva/scw_wmem_sva.sv \
      $(ROOT)/dv/sva/scw_wctl_sva.sv \
      $(ROOT)/dv/sva/scw_window_sva.sv
TB  = tb_wmem_pkg.sv tb_proc.sv tb_wmem.sv

# Waivers: the shared package and interfaces carry members that only other
# units use (UNUSEDPARAM, UNUSEDSIGNAL, VARHIDDEN), and the reference model
# in the testbench runs as blocking code at the clock edge (BLKSEQ). Loops are
# kept rolled to hold the compile time down.
VFLAGS = --binary --timing --assert -O1 -Wall \
         -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-VARHIDDEN -Wno-BLKSEQ \
         --unroll-count 8 --unroll-stmts 200 --build-jobs 2 -MAKEFLAGS OPT_FAST=-O0 \
         --x-assign unique --x-initial unique --top-module tb_wmem

# The short run first, so that a mutant run that fails it ends early
BUILDS = z40_p3 z40_p12

include $(ROOT)/dv/coverage/bench.mk
VFLAGS += $(SCW_BENCH_FLAGS)

.PHONY: build test lint clean

build: $(foreach b,$(BUILDS),$(WMEM_BUILD)/$(b)/Vtb_wmem)
.SECONDARY:

# With SUITE_FAIL_FAST set, as in a mutant run, the first failure ends the test
test:
	@pass=0; fail=0; \
	for b in $(BUILDS); do \
	  if $(MAKE) --no-print-directory run_$$b; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  if [ -n "$$SUITE_FAIL_FAST" ] && [ $$fail -gt 0 ]; then break; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(WMEM_BUILD)/%/Vtb_wmem: $(PKG) $(MACROS) $(DUT) $(SVA) $(TB)
	mkdir -p $(WMEM_BUILD)/$*
	$(VERILATOR) $(VFLAGS) $(DEFINES_$*) -Mdir $(WMEM_BUILD)/$* $(PKG) $(MACROS) $(DUT) $(SVA) $(TB) \
	  > $(WMEM_BUILD)/$*/compile.log 2>&1 || (cat $(WMEM_BUILD)/$*/compile.log; exit 1)

DEFINES_z40_p12 = +define+SCW_Z=40 +define+SCW_N_PROC=12
DEFINES_z40_p3  = +define+SCW_Z=40 +define+SCW_N_PROC=3

run_%: $(WMEM_BUILD)/%/Vtb_wmem
	$(WMEM_BUILD)/$*/Vtb_wmem +verilator+rand+reset+2 +verilator+seed+7 > $(WMEM_BUILD)/$*/run.log 2>&1; \
	status=$$?; tail -5 $(WMEM_BUILD)/$*/run.log; \
	grep -q "^PASS" $(WMEM_BUILD)/$*/run.log && [ $$status -eq 0 ]

# Lint of this unit with the real processors; warnings in the shared package
# and interfaces belong to the top-level lint and are not counted here.
OWN = scw_wmem_seg|scw_wmem|scw_wctl|scw_dec|scw_entry_if|lint_dec

lint:
	@for d in "40 12" "40 3" "160 12"; do \
	  set -- $$d; \
	  $(VERILATOR) --lint-only -Wall +define+SCW_Z=$$1 +define+SCW_N_PROC=$$2 $(PKG) $(MACROS) $(DUT) \
	    $(RTL)/macros/ICGx1_ASAP7_75t_R.sv $(RTL)/scw_clkgate.sv \
	    $(RTL)/scw_dec.sv $(RTL)/scw_proc_ctl.sv $(RTL)/scw_proc.sv $(RTL)/scw_delay.sv $(RTL)/scw_perm.sv \
	    $(RTL)/scw_cnp_msg.sv \
	    $(RTL)/scw_cnp.sv lint_dec.sv \
	    --top-module lint_dec > $(WMEM_BUILD)/lint.log 2>&1; \
	  if grep -E "^%(Warning|Error)" $(WMEM_BUILD)/lint.log | grep -E "$(OWN)"; then exit 1; fi; \
	  if grep -E "^%Error" $(WMEM_BUILD)/lint.log | grep -v "Exiting due to"; then exit 1; fi; \
	  echo "lint Z=$$1 N_PROC=$$2 clean"; \
	done

clean:
	rm -rf $(WMEM_BUILD)
