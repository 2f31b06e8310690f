# ============================================================================
# synth.mk : gatesyn synthesis of the builds and units
# ============================================================================

BUILD            ?= build
JOBS             ?= $(shell nproc)
SYNTH            ?= gatesyn
SYNTH_DIR        ?= $(BUILD)/synth
SYNTH_SCRIPT     := tools/synth.tcl
SYNTH_SDC        ?= syn/scw.sdc
SYNTH_THREADS    ?= $(JOBS)

# ----------------------------------------------------------------------------
# ASAP7 slow corner, RVT
# ----------------------------------------------------------------------------
# Standard cells are the platform's WC_NLDM_LIB_FILES, which hold its
# WC_NLDM_DFF_LIB_FILE. They are read ahead of the macros because the first
# library sets the time unit (ps) and the macros' libraries are in ns.
ASAP7_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR    ?= $(ASAP7_PLATFORM)/lib/NLDM
ASAP7_CELL_LIBS  := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := fakeregfile_64x64.lib \
                    fakeregfile_32x46.lib
ASAP7_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Clock gate cell that scw_clkgate instantiates. ICG* stays in the don't-use
# list, so gatesyn adds no gate of its own. An instance in the RTL is kept,
# with the warning OUT-012 for each module that holds one.
ASAP7_CLOCK_GATE := ICGx1_ASAP7_75t_R

# The simulation models of the macros and of the clock gate cell are left
# out, so that each stays a library cell and is never built from its model.
SYNTH_SKIP_LIST  := rtl/scw_macros.f

SYNTH_ARGS = -sdc $(SYNTH_SDC) \
             -threads $(SYNTH_THREADS) \
             -skip $(SYNTH_SKIP_LIST) \
             $(foreach lib,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS),-lib $(ASAP7_LIB_DIR)/$(lib)) \
             $(foreach cell,$(ASAP7_DONT_USE),-dont_use '$(cell)') \
             -gate $(ASAP7_CLOCK_GATE)

# ----------------------------------------------------------------------------
# Builds and layout partition
# ----------------------------------------------------------------------------
SYNTH_LIST_full      ?= rtl/scw_full.f
SYNTH_LIST_reduced   ?= rtl/scw_reduced.f
SYNTH_PARAM_full     ?= TX_PATH=1 HISTOGRAM=1
SYNTH_PARAM_reduced  ?= TX_PATH=1 HISTOGRAM=1

# Units of each build, each synthesized and laid out alone. A unit MODULE.N
# is MODULE with its index parameter set to N, and scw_top is the top level
# with every other unit left as an instance. Repeated units that are alike
# are built once and counted by SYNTH_COUNT. At full size the window memory
# outside its segments is built with the top level, whose ports are few.
# Window segment 1 has no B3 tap, segments 2 to 11 add the B3 delta of the
# processor two back, and segment 12 has four stages, so each kind is built.
# The last processor passes no state on and has no link registers or link
# sign delay, so it is built apart from processors 1 to 10.
# The build options reach the units through the top, so only the top is
# given them.
SYNTH_PARTITION_reduced := scw_top scw_regs scw_rxalign scw_wctl scw_wmem \
                           scw_proc.0 scw_proc.1 scw_ohp scw_stat scw_txfrm scw_enc
SYNTH_PARTITION_full    := scw_top scw_regs scw_rxalign scw_wctl \
                           scw_wmem_seg.0 scw_wmem_seg.1 scw_wmem_seg.2 scw_wmem_seg.12 \
                           scw_proc.0 scw_proc.1 scw_proc.11 scw_ohp scw_stat scw_txfrm scw_enc

SYNTH_INDEX_scw_proc              := PROC_INDEX
SYNTH_INDEX_scw_wmem_seg          := SEG
SYNTH_COUNT_reduced_scw_proc.1    := 2
SYNTH_COUNT_full_scw_proc.1       := 10
SYNTH_COUNT_full_scw_wmem_seg.2   := 10

# The reduced top holds only the reset and valid gates between the units, and
# the estimate draws their nets across the whole reduced die. The highest
# effort sizes their drivers, at no cost in a part of a few cells. At high
# effort the netlist of release 1.2 drove the inverted reset, 186 fF by the
# estimate, from one inverter and missed by 30.1 ps from rst_n to
# m_axis_tvalid.
SYNTH_EFFORT_reduced_scw_top      := max

SYNTH_BOX_reduced_scw_top         := scw_regs scw_rxalign scw_wctl scw_wmem scw_proc \
                                     scw_ohp scw_stat scw_txfrm scw_enc
SYNTH_BOX_full_scw_top            := scw_regs scw_rxalign scw_wctl scw_wmem_seg scw_proc \
                                     scw_ohp scw_stat scw_txfrm scw_enc

# Cell limit of one unit of the reduced build, for a layout run alone
SYNTH_UNIT_MAX_CELLS  := 400000
SYNTH_SUM             := python3 syn/sum_units.py

synth-part-top    = $(basename $(1))
synth-part-params = $(if $(suffix $(1)),$(SYNTH_INDEX_$(basename $(1)))=$(patsubst .%,%,$(suffix $(1))))
synth-part-boxes  = $(SYNTH_BOX_$(1)_$(2))
synth-part-count  = $(or $(SYNTH_COUNT_$(1)_$(2)),1)
synth-part-effort = $(or $(SYNTH_EFFORT_$(1)_$(2)),medium)

.PHONY: synth synth-reduced synth-units synth-units-full synth-partition-%

synth: synth-units-full
	$(SYNTH_SUM) --out $(SYNTH_DIR)/full/summary.txt \
	  $(foreach part,$(SYNTH_PARTITION_full),$(call synth-part-count,full,$(part))x$(SYNTH_DIR)/full-$(part))

synth-reduced:
	$(call synth-run,scw_top,$(SYNTH_LIST_reduced),$(SYNTH_PARAM_reduced),$(SYNTH_DIR)/reduced,)
	$(SYNTH_SUM) --out $(SYNTH_DIR)/reduced/check.txt --min-slack 0 1x$(SYNTH_DIR)/reduced

synth-units: $(addprefix synth-part-reduced-,$(SYNTH_PARTITION_reduced))
	$(SYNTH_SUM) --out $(SYNTH_DIR)/reduced-units.txt --max-unit $(SYNTH_UNIT_MAX_CELLS) --min-slack 0 \
	  $(foreach part,$(SYNTH_PARTITION_reduced),$(call synth-part-count,reduced,$(part))x$(SYNTH_DIR)/reduced-$(part))

# Full-size units are run one after another, because each takes gigabytes
synth-units-full:
	$(foreach part,$(SYNTH_PARTITION_full),$(MAKE) --no-print-directory synth-part-full-$(part) &&) true

# Partition of a build, for the layout scripts
synth-partition-%:
	@echo $(SYNTH_PARTITION_$*)

# One run: top, file list, parameters, output folder, black boxes, effort
define synth-run
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 libraries in '$(ASAP7_LIB_DIR)'" >&2; exit 1; }
	@mkdir -p $(4)
	@rm -f $(4)/summary.txt
	@echo "== synth $(1) ($(2)) into $(4)"
	$(SYNTH) --run-record $(4)/run.json $(SYNTH_SCRIPT) \
	  -top $(1) -list $(2) -out $(4) \
	  $(foreach param,$(3),-param $(param)) \
	  $(foreach box,$(5),-blackbox $(box)) \
	  -effort $(or $(6),medium) \
	  $(SYNTH_ARGS) > $(4)/synth.log 2>&1 \
	  || { tail -n 20 $(4)/synth.log; exit 1; }
	@cat $(4)/summary.txt
endef

define synth-part-rule
synth-part-$(1)-$(2):
	$$(call synth-run,$(call synth-part-top,$(2)),$$(SYNTH_LIST_$(1)),$(if $(filter scw_top,$(2)),$$(SYNTH_PARAM_$(1))) $(call synth-part-params,$(2)),$$(SYNTH_DIR)/$(1)-$(2),$(call synth-part-boxes,$(1),$(call synth-part-top,$(2))),$(call synth-part-effort,$(1),$(2)))
endef

$(foreach build,reduced full,$(foreach part,$(SYNTH_PARTITION_$(build)),\
  $(eval $(call synth-part-rule,$(build),$(part)))))
