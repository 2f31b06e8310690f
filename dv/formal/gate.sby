# ============================================================================
# gate.sby : check processor gate enable and stop proof
# ============================================================================

[tasks]
prove
cover

[options]
# The prove task is unbounded, by PDR. The cover task looks for each cover
# trace within 40 steps.
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSCW_Z=1 -DSCW_N_PROC=2 scw_pkg.sv scw_proc_ctl.sv scw_gate_formal.sv --top scw_gate_formal
prep -top scw_gate_formal
opt -fast

[files]
../../rtl/scw_pkg.sv
../../rtl/scw_proc_ctl.sv
scw_gate_formal.sv
