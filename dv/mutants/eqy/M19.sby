# ============================================================================
# M19.sby : satisfied flag under whole slots, k-induction
# ============================================================================

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -D SCW_Z=8 --unroll-limit=10000000 scw_pkg.sv scw_cnp.sv scw_cnp_mutant.sv m19_miter.sv --top m19_miter
prep -top m19_miter
memory_map
opt -fast

[files]
scw_pkg.sv gold/scw_pkg.sv
scw_cnp.sv gold/scw_cnp.sv
scw_cnp_mutant.sv gate/scw_cnp.sv
m19_miter.sv m19_miter.sv
