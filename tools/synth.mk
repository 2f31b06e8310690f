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
ASAP7_MACRO_LIBS := fakeregfile_128x64.lib \
                    fakeregfile_64x64.lib \
                    fakeregfile_32x46.lib
ASAP7_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The macros' simulation models are left out, so that each macro stays a
# library cell and is never built from its model.
SYNTH_SKIP_LIST  := rtl/scw_macros.f

SYNTH_ARGS = -sdc $(SYNTH_SDC) \
             -threads $(SYNTH_THREADS) \
             -skip $(SYNTH_SKIP_LIST) \
             $(foreach lib,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS),-lib $(ASAP7_LIB_DIR)/$(lib)) \
             $(foreach cell,$(ASAP7_DONT_USE),-dont_use '$(cell)')

# ----------------------------------------------------------------------------
# Builds and units
# ----------------------------------------------------------------------------
SYNTH_LIST_full      ?= rtl/scw_full.f
SYNTH_LIST_reduced   ?= rtl/scw_reduced.f
SYNTH_LIST_rxonly    ?= rtl/scw_rxonly.f
SYNTH_PARAM_full     ?= TX_PATH=1 HISTOGRAM=1
SYNTH_PARAM_reduced  ?= TX_PATH=1 HISTOGRAM=1
SYNTH_PARAM_rxonly   ?= TX_PATH=0 HISTOGRAM=1

# At full size scw_dec whole is tens of millions of cells, more than one
# run can hold in memory, so its units are taken apart. Processor 1 and
# window segment 1 stand for the eleven and twelve copies that are alike.
SYNTH_UNITS_reduced      := scw_regs scw_rxalign scw_dec scw_proc scw_ohp scw_stat scw_txfrm scw_enc
SYNTH_UNITS_full         := scw_regs scw_rxalign scw_wctl scw_wmem_seg scw_proc scw_ohp \
                            scw_stat scw_txfrm scw_enc
SYNTH_PARAM_scw_proc     ?= PROC_INDEX=1
SYNTH_PARAM_scw_wmem_seg ?= SEG=1

.PHONY: synth synth-full synth-reduced synth-rxonly synth-units synth-units-full

synth: synth-full

synth-full: synth-build-full

synth-reduced: synth-build-reduced

synth-rxonly: synth-build-rxonly

synth-units: $(addprefix synth-unit-reduced-,$(SYNTH_UNITS_reduced))

synth-units-full: $(addprefix synth-unit-full-,$(SYNTH_UNITS_full))

# One run: top, file list, parameters, output folder
define synth-run
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 libraries in '$(ASAP7_LIB_DIR)'" >&2; exit 1; }
	@mkdir -p $(4)
	@rm -f $(4)/summary.txt
	@echo "== synth $(1) ($(2)) into $(4)"
	$(SYNTH) --run-record $(4)/run.json $(SYNTH_SCRIPT) \
	  -top $(1) -list $(2) -out $(4) \
	  $(foreach param,$(3),-param $(param)) \
	  $(SYNTH_ARGS) > $(4)/synth.log 2>&1 \
	  || { tail -n 20 $(4)/synth.log; exit 1; }
	@cat $(4)/summary.txt
endef

synth-build-%:
	$(call synth-run,scw_top,$(SYNTH_LIST_$*),$(SYNTH_PARAM_$*),$(SYNTH_DIR)/$*)

define synth-unit-rule
synth-unit-$(1)-$(2):
	$$(call synth-run,$(2),$$(SYNTH_LIST_$(1)),$$(SYNTH_PARAM_$(2)),$$(SYNTH_DIR)/$(1)-$(2))
endef

$(foreach build,reduced full,$(foreach unit,$(SYNTH_UNITS_$(build)),\
  $(eval $(call synth-unit-rule,$(build),$(unit)))))

# Processor 0 starts from the zero state, so it is measured apart.
.PHONY: synth-unit-reduced-scw_proc0

synth-unit-reduced-scw_proc0:
	$(call synth-run,scw_proc,$(SYNTH_LIST_reduced),PROC_INDEX=0,$(SYNTH_DIR)/reduced-scw_proc0)
