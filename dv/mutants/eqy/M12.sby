# ============================================================================
# M12.sby : row-block syndromes under whole positions, k-induction
# ============================================================================

[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -D SCW_Z=4 --unroll-limit=10000000 scw_pkg.sv scw_ohp_syn.sv scw_ohp_syn_mutant.sv m12_miter.sv --top m12_miter
prep -top m12_miter
memory_map
opt -fast
setundef -zero -init

[files]
scw_pkg.sv gold/scw_pkg.sv
scw_ohp_syn.sv gold/scw_ohp_syn.sv
scw_ohp_syn_mutant.sv gate/scw_ohp_syn.sv
m12_miter.sv m12_miter.sv
