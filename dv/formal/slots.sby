# ============================================================================
# slots.sby : profile slot ownership proof
# ============================================================================

[tasks]
prove
profile
cover

[options]
# The prove task is unbounded, by PDR. The profile task is unbounded, by
# k-induction over 4 steps, with two load engine lemmas proved alongside.
# The cover task looks for each cover trace within 12 steps.
prove: mode prove
profile: mode prove
profile: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
profile: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSCW_Z=1 -DSCW_N_PROC=1 scw_pkg.sv scw_regmap_pkg.sv scw_apb_if.sv scw_cfg_if.sv scw_txctl_if.sv scw_rxctl_if.sv scw_statrd_if.sv scw_regs_load.sv scw_regs.sv scw_slots_formal.sv --top scw_slots_formal
prep -top scw_slots_formal
memory_map
opt -fast
prove: chformal -assert -remove c:*held_profile c:*lemma_*
profile: chformal -assert -remove c:*refused c:*held_valid

[files]
../../rtl/scw_pkg.sv
../../rtl/scw_regmap_pkg.sv
../../rtl/scw_apb_if.sv
../../rtl/scw_cfg_if.sv
../../rtl/scw_txctl_if.sv
../../rtl/scw_rxctl_if.sv
../../rtl/scw_statrd_if.sv
../../rtl/scw_regs_load.sv
../../rtl/scw_regs.sv
scw_slots_formal.sv
