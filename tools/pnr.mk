# ============================================================================
# pnr.mk : gatesyn, laypnr and eqcheck runs of the layout units
# ============================================================================

PNR_DIR        ?= $(BUILD)/pnr
PNR_CONFIG     := syn/pnr/config.mk
PNR_SDC        := syn/pnr/scw_unit.sdc
PNR_CHECK      := python3 syn/pnr/check_reports.py
PNR_LIST       := $(SYNTH_LIST_reduced)
PNR_CORES      ?= 2
PNR_JOBS       ?= 1
PNR_EQ_WALL    ?= 3600

# An x of the RTL is free by default, the stricter reading. dont_care lets
# each x take the value that serves, which claims less, so such a run is a
# diagnosis: the target still fails, and its summary line says so.
PNR_EQ_GOLDEN_X ?= free

# Reset input and its active level for the equivalence check
PNR_RESET_scw_top := rst_n: 0

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# The units are the reduced build's layout partition where synthesis names
# one (SYNTH_PARTITION_reduced), else the units outside the window decoder.
# scw_top of the partition holds the other units as black boxes and has no
# layout of its own here. A unit MODULE.N is MODULE with its index parameter
# (SYNTH_INDEX_MODULE) set to N.
PNR_STABLE_UNITS := scw_regs scw_rxalign scw_ohp scw_stat scw_txfrm scw_enc
PNR_UNITS        ?= $(filter-out scw_top,$(or $(SYNTH_PARTITION_reduced),$(PNR_STABLE_UNITS)))

pnr-top    = $(basename $(1))
pnr-params = $(if $(suffix $(1)),-G $(SYNTH_INDEX_$(basename $(1)))=$(patsubst .%,%,$(suffix $(1))))
pnr-unit   = $(PNR_DIR)/$(1)
pnr-work   = $(abspath $(PNR_DIR)/$(1)/flow)
pnr-result = $(call pnr-work,$(1))/results/asap7/$(1)/base
pnr-report = $(call pnr-work,$(1))/reports/asap7/$(1)/base
pnr-log    = $(call pnr-work,$(1))/logs/asap7/$(1)/base

# Libraries as synthesis reads them, slow corner first for the time unit
PNR_SYNTH_LIBS = $(foreach lib,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS),--lib $(ASAP7_LIB_DIR)/$(lib))
PNR_EQ_LIBS    = $(foreach lib,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS),'$(ASAP7_LIB_DIR)/$(lib)')

# The longest units start first, so that a run of several jobs ends soonest.
# The window memory goes between the processors, so that with two jobs
# scw_proc.0 starts only when scw_wmem ends, about halfway through
# scw_proc.1, and the largest layout steps of the two processors (about 7
# and 5 GB) come at different times.
PNR_LONG_UNITS ?= scw_proc.1 scw_wmem scw_proc.0
PNR_ORDER       = $(foreach unit,$(PNR_LONG_UNITS),$(filter $(unit),$(PNR_UNITS))) \
                  $(filter-out $(PNR_LONG_UNITS),$(PNR_UNITS))

.PHONY: pnr pnr-units pnr-jobs

# Every unit runs even after one fails; the target fails if any did. Up to
# PNR_JOBS units, and the top netlist, run side by side, each with its own
# steps in order. A step that fails leaves its name in failed.txt.
pnr:
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/summary.txt $(PNR_DIR)/failed.txt
	@status=0; \
	$(MAKE) --no-print-directory -j$(PNR_JOBS) -Otarget pnr-jobs || status=$$?; \
	echo "== layout summary"; cat $(PNR_DIR)/summary.txt; \
	if [ $$status -ne 0 ]; then echo "layout jobs ended with exit $$status" >&2; exit 1; fi; \
	if [ -s $(PNR_DIR)/failed.txt ]; then echo "layout failed:" $$(cat $(PNR_DIR)/failed.txt) >&2; exit 1; fi

pnr-jobs: $(addprefix pnr-job-,$(PNR_ORDER)) pnr-job-netlist

pnr-job-netlist:
	@$(MAKE) --no-print-directory pnr-netlist || echo scw_top-netlist >> $(PNR_DIR)/failed.txt

pnr-job-%:
	@$(MAKE) --no-print-directory pnr-unit-$* || echo $* >> $(PNR_DIR)/failed.txt

pnr-units:
	@echo $(PNR_UNITS)

# The equivalence check runs even where the report check fails
pnr-unit-%:
	$(MAKE) --no-print-directory pnr-synth-$*
	$(MAKE) --no-print-directory pnr-flow-$*
	@status=0; \
	$(MAKE) --no-print-directory pnr-check-$* || status=1; \
	$(MAKE) --no-print-directory pnr-eq-$* || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis of one unit, with the stages that guide the equivalence check
# ----------------------------------------------------------------------------
# The encoder and the framer keep their registers under their RTL names, and
# only unread, constant and twin registers go, with the reason for each in
# removed.txt. With the registers free, the check of the routed encoder found
# no partner for 1,006 RTL registers and gave no answer, and the check of the
# routed framer left its gearbox registers unpaired in the same way.
# Retiming and state recoding are off by default.
PNR_SYNTH_ARGS_scw_enc   := --registers keep --removed $(PNR_DIR)/scw_enc/synth/removed.txt
PNR_SYNTH_ARGS_scw_txfrm := --registers keep --removed $(PNR_DIR)/scw_txfrm/synth/removed.txt

# One run: unit, output folder, extra options
define pnr-synth-run
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 libraries in '$(ASAP7_LIB_DIR)'" >&2; exit 1; }
	@rm -rf $(2) && mkdir -p $(2)
	grep -v $(SYNTH_SKIP_LIST) $(PNR_LIST) > $(2)/sources.f
	$(SYNTH) --run-record $(2)/run.json \
	  --top $(call pnr-top,$(1)) $(call pnr-params,$(1)) \
	  $(PNR_SYNTH_LIBS) --sdc $(PNR_SDC) \
	  $(foreach cell,$(ASAP7_DONT_USE),--dont-use '$(cell)') \
	  --same-polarity --threads $(PNR_CORES) $(3) \
	  --stat $(2)/cells.rpt -o $(2)/$(1).v \
	  -f $(2)/sources.f > $(2)/synth.log 2>&1 \
	  || { tail -n 20 $(2)/synth.log; exit 1; }
endef

pnr-synth-%: tool-check-$(SYNTH_TOOL)
	$(call pnr-synth-run,$*,$(call pnr-unit,$*)/synth,--stages $(call pnr-unit,$*)/synth/stages $(PNR_SYNTH_ARGS_$*))

# ----------------------------------------------------------------------------
# Layout under the OpenROAD flow scripts, with laypnr as OPENROAD_EXE
# ----------------------------------------------------------------------------
# The netlist and constraints are put in place by hand and passed with -o,
# because otherwise every make call of the flow runs every stage again. The
# flow's stages run one at a time (-j1), outside the job slots of make pnr.
#
# Every stage of the flow writes a database of the whole layout, and these
# copies took 25 of the 36 GB that a whole run of make pnr wrote. Such runs
# beside other work filled the disk, so only the final layout
# (6_final.*) is kept once the flow has finished. The report check reads only
# reports and logs, and the equivalence check only 6_final.v. A failed flow
# keeps every stage, and PNR_KEEP_STAGES=1 keeps them always.
PNR_KEEP_STAGES ?= 0

define pnr-drop-stages
@cd $(call pnr-result,$(1)) && \
	stages=$$(find . -maxdepth 1 -type f \( -name '[1-5]_*.odb' -o -name '6_1_*' -o -name route.guide \)); \
	if [ -n "$$stages" ]; then \
	  echo "$(1): $$(du -cm $$stages | tail -n 1 | cut -f 1) MB of stage files removed"; \
	  rm -f $$stages; \
	fi
endef

pnr-flow-%: tool-check-$(PNR_TOOL)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(call pnr-unit,$*)/synth/$*.v || { echo "no netlist for $*" >&2; exit 1; }
	rm -rf $(call pnr-work,$*)
	mkdir -p $(call pnr-result,$*)
	cp $(call pnr-unit,$*)/synth/$*.v $(call pnr-result,$*)/1_2_yosys.v
	cp $(PNR_SDC) $(call pnr-result,$*)/1_2_yosys.sdc
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  DESIGN_NAME=$(call pnr-top,$*) DESIGN_NICKNAME=$* \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr-unit,$*)/synth/$*.v) \
	  WORK_HOME=$(call pnr-work,$*) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) -j1 \
	  -o $(call pnr-result,$*)/1_2_yosys.v -o $(call pnr-result,$*)/1_2_yosys.sdc \
	  finish > $(call pnr-unit,$*)/flow.log 2>&1 \
	  || { tail -n 30 $(call pnr-unit,$*)/flow.log; exit 1; }
	$(if $(filter 1,$(PNR_KEEP_STAGES)),,$(call pnr-drop-stages,$*))

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist with the RTL
# ----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so
# it runs in the real folder with the inputs in in/ below it. The reference
# keeps the clock gate as a library cell, which eqcheck pairs with the gate of
# the netlist (clock_gates: as_cells, its default). A latch of the RTL has a
# latch cell of its own in the netlist, which the check might pair with it,
# so a latch among the findings of the reference fails the check before it
# runs.
pnr-eq-%: tool-check-$(EQUIV_TOOL)
	@test -f $(call pnr-result,$*)/6_final.v || { echo "no routed netlist for $*" >&2; exit 1; }
	rm -rf $(call pnr-unit,$*)/eq && mkdir -p $(call pnr-unit,$*)/eq/in
	cp $(call pnr-result,$*)/6_final.v $(call pnr-unit,$*)/eq/in/net.v
	cp -r $(call pnr-unit,$*)/synth/stages $(call pnr-unit,$*)/eq/in/stages
	$(SYNTH) ref --top $(call pnr-top,$*) $(call pnr-params,$*) $(PNR_SYNTH_LIBS) \
	  -o $(call pnr-unit,$*)/eq/in/ref.v --findings $(call pnr-unit,$*)/eq/in/ref.found \
	  -f $(call pnr-unit,$*)/synth/sources.f > $(call pnr-unit,$*)/eq/ref.log 2>&1 \
	  || { tail -n 20 $(call pnr-unit,$*)/eq/ref.log; exit 1; }
	@if grep -q '^latch' $(call pnr-unit,$*)/eq/in/ref.found; then \
	  grep '^latch' $(call pnr-unit,$*)/eq/in/ref.found | head -n 5; \
	  echo "$*: equivalence FAIL (latch in the RTL)" | tee -a $(PNR_DIR)/summary.txt; exit 1; \
	fi
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(call pnr-top,$*)'" \
	  "verilog_design2_top: '$(call pnr-top,$*)'" \
	  "liberty_files: [$(subst $(space),$(comma) ,$(strip $(PNR_EQ_LIBS)))]" \
	  "mode: replace" \
	  "golden_x: $(PNR_EQ_GOLDEN_X)" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "reset: {$(or $(PNR_RESET_$(call pnr-top,$*)),rst: 1)}" \
	  "reset_cycles: 2" \
	  "hints: ['in/stages']" \
	  "budget_wall_s: $(PNR_EQ_WALL)" \
	  "threads: $(PNR_CORES)" \
	  "report_json: 'report.json'" \
	  "log_file: 'eqcheck.log'" > $(call pnr-unit,$*)/eq/job.yaml
	@mkdir -p $(PNR_DIR)
	@status=0; cd $$(realpath $(call pnr-unit,$*)/eq) && $(EQUIV) --config job.yaml > run.log 2>&1 || status=$$?; \
	tail -n 3 run.log; \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict="FAIL (exit $$status)"; fi; \
	if [ "$(PNR_EQ_GOLDEN_X)" != free ]; then \
	  verdict="$$verdict with golden_x $(PNR_EQ_GOLDEN_X), diagnosis only"; status=1; \
	fi; \
	cd $(CURDIR) && echo "$*: equivalence $$verdict" | tee -a $(PNR_DIR)/summary.txt; \
	exit $$status

# ----------------------------------------------------------------------------
# Top netlist in the simulator: top-level tests, and reset from X
# ----------------------------------------------------------------------------
# The whole reduced top is synthesized flat, renamed scw_top_gates and run
# inside syn/pnr/netlist/scw_top_shell.sv, which gives the testbench the
# parameters that it sets. The cell models run without their specify blocks.
# The platform's models hold the clock gate cell too, so the project's model
# of it is left out of the netlist's file list.
# Each test comes from the top-level test list and must be one of the
# reduced build's, which is the build that the netlist holds.
PNR_NETLIST_DIR   := $(PNR_DIR)/netlist
PNR_NETLIST_BUILD := z40p3
PNR_NETLIST_TESTS ?= regs_basic_z40p3 e2e_awgn_z40p3
PNR_CELL_MODELS    = $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/*RVT*.v) \
                     $(ASAP7_PLATFORM)/verilog/stdcell/empty.v
PNR_SIM_ARGS       = -nospecify --timescale-override 1ps/1ps \
                     -f $(PNR_NETLIST_DIR)/netlist.f $(PNR_CELL_MODELS)

# Field of a test list line: test name, field number
pnr-test-field     = $$(awk -F'|' -v name=$(1) \
                       '{gsub(/^ +| +$$/, "", $$1)} $$1 == name {gsub(/^ +| +$$/, "", $$$(2)); print $$$(2)}' $(TB_LIST))

.PHONY: pnr-netlist pnr-netlist-synth pnr-netlist-files pnr-netlist-test pnr-netlist-reset

# The reset check runs even where a test fails
pnr-netlist:
	$(MAKE) --no-print-directory pnr-netlist-synth
	@status=0; \
	$(MAKE) --no-print-directory pnr-netlist-test || status=1; \
	$(MAKE) --no-print-directory pnr-netlist-reset || status=1; \
	exit $$status

pnr-netlist-synth: tool-check-$(SYNTH_TOOL)
	$(call pnr-synth-run,scw_top,$(PNR_NETLIST_DIR)/synth,)

pnr-netlist-files:
	@test -f $(PNR_NETLIST_DIR)/synth/scw_top.v || { echo "no top netlist" >&2; exit 1; }
	sed -E 's/^module scw_top([ (])/module scw_top_gates\1/' $(PNR_NETLIST_DIR)/synth/scw_top.v \
	  > $(PNR_NETLIST_DIR)/scw_top_gates.v
	@test "$$(grep -c '^module scw_top_gates[ (]' $(PNR_NETLIST_DIR)/scw_top_gates.v)" = 1 \
	  || { echo "netlist top not renamed" >&2; exit 1; }
	{ grep '^+define' $(PNR_LIST); echo rtl/scw_pkg.sv rtl/scw_regmap_pkg.sv; \
	  grep -v '/$(ASAP7_CLOCK_GATE)\.sv$$' $(SYNTH_SKIP_LIST); \
	  echo $(PNR_NETLIST_DIR)/scw_top_gates.v syn/pnr/netlist/scw_top_shell.sv; } \
	  > $(PNR_NETLIST_DIR)/netlist.f

# Every test runs even after one fails; the target fails if any did
pnr-netlist-test: pnr-netlist-files
	@failed=""; \
	for test in $(PNR_NETLIST_TESTS); do \
	  $(MAKE) --no-print-directory pnr-netlist-run-$$test || failed="$$failed $$test"; \
	done; \
	if [ -n "$$failed" ]; then echo "netlist tests failed:$$failed" >&2; exit 1; fi

pnr-netlist-run-%: tool-check-$(SIM_TOOL)
	@test -f $(PNR_NETLIST_DIR)/netlist.f || { echo "no netlist file list" >&2; exit 1; }
	@test -n "$(call pnr-test-field,$*,1)" || { echo "test $* not in $(TB_LIST)" >&2; exit 1; }
	@test "$(call pnr-test-field,$*,5)" = $(PNR_NETLIST_BUILD) \
	  || { echo "test $* is not a test of build $(PNR_NETLIST_BUILD)" >&2; exit 1; }
	@mkdir -p $(PNR_DIR)
	@status=0; \
	$(SIM) --top tb_top +incdir+$(TB_DIR) --c-include dv/model --c-include sw \
	  $(PNR_SIM_ARGS) $(TB_SV) $(TB_C) \
	  $(call pnr-test-field,$*,3) +seed=$(call pnr-test-field,$*,2) +watchdog=$(call pnr-test-field,$*,4) \
	  > $(PNR_NETLIST_DIR)/test-$*.log 2>&1 || status=$$?; \
	tail -n 5 $(PNR_NETLIST_DIR)/test-$*.log; \
	if [ $$status -eq 0 ] && grep -q '^PASS ' $(PNR_NETLIST_DIR)/test-$*.log; then verdict=PASS; else verdict=FAIL; fi; \
	echo "scw_top netlist: $* $$verdict" | tee -a $(PNR_DIR)/summary.txt; \
	test $$verdict = PASS

pnr-netlist-reset: tool-check-$(SIM_TOOL) pnr-netlist-files
	@mkdir -p $(PNR_DIR)
	@status=0; \
	$(SIM) --top tb_reset_x $(PNR_SIM_ARGS) syn/pnr/netlist/tb_reset_x.sv \
	  > $(PNR_NETLIST_DIR)/reset.log 2>&1 || status=$$?; \
	tail -n 3 $(PNR_NETLIST_DIR)/reset.log; \
	if [ $$status -eq 0 ] && grep -q '^PASS reset_x' $(PNR_NETLIST_DIR)/reset.log; then verdict=PASS; else verdict=FAIL; fi; \
	echo "scw_top netlist: reset from X $$verdict" | tee -a $(PNR_DIR)/summary.txt; \
	test $$verdict = PASS

# ----------------------------------------------------------------------------
# Report check and summary line
# ----------------------------------------------------------------------------
pnr-check-%:
	@mkdir -p $(PNR_DIR)
	@cells=$$(awk '$$3 == "cells" {print $$1; exit}' $(call pnr-unit,$*)/synth/cells.rpt 2>/dev/null); \
	status=0; line=$$($(PNR_CHECK) $* $(call pnr-report,$*) $(call pnr-log,$*)/6_report.json) || status=$$?; \
	echo "$$line" | sed "1s/\$$/ synth_cells=$${cells:-unknown}/" | tee -a $(PNR_DIR)/summary.txt; \
	exit $$status

comma := ,
empty :=
space := $(empty) $(empty)
