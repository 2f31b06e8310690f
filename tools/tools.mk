# ============================================================================
# tools.mk : commands of the synthesis, layout, simulation and equivalence tools
# ============================================================================

# Synthesis front end as design-rule check
SYNTH_LINT        ?= gatesyn lint --rules chip --no-latches
SYNTH_LINT_OURS   ?= --ours
SYNTH_LINT_BOX    ?= --blackbox
SYNTH_VERSION     ?= gatesyn --version

# Synthesis
SYNTH             ?= gatesyn

# Event simulator for the netlist and the SystemVerilog-only runs
SIM               ?= poppy sim
SIM_VERSION       ?= poppy --version

# Simulator run of a testbench with bound assertions, compiled and run at once
SIM_SVA_RUN       ?= poppy sim --timescale 1ps/1ps --build-threads 2 --threads 1
SIM_SVA_TOP       ?= --top
SIM_SVA_SEED      ?= --seed
SIM_SVA_C_INCLUDE ?= --c-include

# Place and route, driven through the OpenROAD flow scripts
PNR_EXE           ?= $(shell command -v laypnr)

# Equivalence
EQUIV             ?= eqcheck

# A missing tool fails the target that needs it
tool-check-%:
	@command -v $* >/dev/null 2>&1 || { echo "missing tool: $*" >&2; exit 1; }

SYNTH_TOOL        := gatesyn
SIM_TOOL          := poppy
PNR_TOOL          := laypnr
EQUIV_TOOL        := eqcheck
