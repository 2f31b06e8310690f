# ============================================================================
# M58.sby : vote under the reached register reset, k-induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SCW_Z=4 scw_pkg.sv scw_ohp_vote.sv m58_miter.sv --top m58_miter -G GATE_ANNOUNCE_RESET=@ANNOUNCE@ -G GATE_REACHED_RESET=@REACHED@
prep -top m58_miter
opt -fast
setundef -zero -init

[files]
scw_pkg.sv gold/scw_pkg.sv
scw_ohp_vote.sv gold/scw_ohp_vote.sv
m58_miter.sv m58_miter.sv
