# ============================================================================
# Makefile : processor unit testbench and lint
# ============================================================================

# Sources are named relative to this folder, because Verilator writes their
# names into the generated code. An absolute name differs in every mutant
# copy and made its largest files miss the compiler cache.
ROOT   := ../../..
BUILD  ?= $(ROOT)/build/proc
SEED   ?= 1
MODE   ?= 0

RTL := $(ROOT)/rtl/macros/fakeregfile_32x46.sv \
       $(ROOT)/rtl/macros/fakeregfile_64x64.sv \
       $(ROOT)/rtl/macros/ICGx1_ASAP7_75t_R.sv \
       $(ROOT)/rtl/scw_pkg.sv \
       $(ROOT)/rtl/scw_cfg_if.sv \
       $(ROOT)/rtl/scw_proc_if.sv \
       $(ROOT)/rtl/scw_link_if.sv \
       $(ROOT)/rtl/scw_ram_1r1w.sv \
       $(ROOT)/rtl/scw_clkgate.sv \
       $(ROOT)/rtl/scw_delay.sv \
       $(ROOT)/rtl/scw_perm.sv \
       $(ROOT)/rtl/scw_cnp_msg.sv \
       $(ROOT)/rtl/scw_cnp.sv \
       $(ROOT)/rtl/scw_proc_ctl.sv \
       $(ROOT)/rtl/scw_proc.sv

SVA   := $(ROOT)/dv/sva/scw_proc_sva.sv
HERE  := .

# Slots per run and the second processor at each circulant size
SLOTS_40   := 240
SLOTS_160  := 64
SECOND_40  := 1
SECOND_160 := 11

VERILATOR_FLAGS := --binary --timing --assert -Wall \
                   --x-assign unique --x-initial unique \
                   -O1 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
                   -CFLAGS -O1 --top-module tb_proc

include $(ROOT)/dv/coverage/bench.mk
VERILATOR_FLAGS += $(SCW_BENCH_FLAGS)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: build test run run-built lint clean

build:
	$(MAKE) --no-print-directory $(BUILD)/z40/Vtb_proc Z=40 SLOTS=$(SLOTS_40)
	$(MAKE) --no-print-directory $(BUILD)/z160/Vtb_proc Z=160 SLOTS=$(SLOTS_160)

# A mutant run lints its copy before the test, and passes LINTED so that the
# same lint does not run twice. Each size is built once, before its runs, and
# mode 0 and mode 1 put memory 3 in one slot and memory 2 in the other.
test:
	bash $(ROOT)/dv/suite.sh \
	  $(if $(LINTED),,"lint_z40:$(MAKE) --no-print-directory lint Z=40") \
	  $(if $(LINTED),,"lint_z160:$(MAKE) --no-print-directory lint Z=160") \
	  "build_z40:$(MAKE) --no-print-directory $(BUILD)/z40/Vtb_proc Z=40 SLOTS=$(SLOTS_40)" \
	  "build_z160:$(MAKE) --no-print-directory $(BUILD)/z160/Vtb_proc Z=160 SLOTS=$(SLOTS_160)" \
	  "proc_z40_m0@build_z40:$(MAKE) --no-print-directory run-built Z=40 MODE=0" \
	  "proc_z40_m1@build_z40:$(MAKE) --no-print-directory run-built Z=40 MODE=1" \
	  "proc_z160_m0@build_z160:$(MAKE) --no-print-directory run-built Z=160 MODE=0" \
	  "proc_z160_m1@build_z160:$(MAKE) --no-print-directory run-built Z=160 MODE=1"

run: $(BUILD)/z$(Z)/Vtb_proc
	$(MAKE) --no-print-directory run-built

run-built:
	$(BUILD)/z$(Z)/Vtb_proc +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +mode=$(MODE)

$(BUILD)/z$(Z)/Vtb_proc: $(RTL) $(SVA) $(HERE)/tb_proc.sv $(HERE)/proc_glue.c $(HERE)/lint.vlt
	mkdir -p $(BUILD)/z$(Z)
	verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/z$(Z) -j 2 \
	  +define+SCW_Z=$(Z) +define+SCW_N_PROC=12 +define+TB_SLOTS=$(SLOTS) \
	  +define+TB_SECOND_PROC=$(SECOND_$(Z)) \
	  $(HERE)/lint.vlt $(RTL) $(SVA) $(HERE)/tb_proc.sv $(abspath proc_glue.c)

# Lint the processor alone through its flat-port shell
lint:
	for index in 0 5 11; do \
	  verilator --lint-only -Wall +define+SCW_Z=$(Z) +define+SCW_N_PROC=12 -GPROC_INDEX=$$index \
	    $(HERE)/lint.vlt $(RTL) $(HERE)/proc_lint_top.sv --top-module proc_lint_top || exit 1; \
	done

clean:
	rm -rf $(BUILD)
