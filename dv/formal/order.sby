# ============================================================================
# order.sby : deframer client block order proof
# ============================================================================

[tasks]
prove
bmc
cover
full
full_cover

[options]
# The prove task is unbounded, by k-induction over 3 steps with the lemmas of
# the harness. The bmc task is bounded, at 88 steps from reset, and checks the
# unprimed case that the prove task leaves out. The cover task looks for each
# cover trace within 82 steps. The full and full_cover tasks repeat bmc and
# cover at Z = 160, where several blocks end in one position, to 84 and 78
# steps. They take several minutes each and are run by make formal-full only.
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 88
cover: mode cover
cover: depth 82
full: mode bmc
full: depth 84
full_cover: mode cover
full_cover: depth 78
# A trace at Z = 160 takes minutes to write as VCD, so only its witness file is written
full_cover: vcd off

[engines]
# Yices did not decide the induction step within 10 minutes
prove: smtbmc bitwuzla
# The bit-level BMC of ABC reaches the same depth in a sixth of the time
bmc: abc bmc3
cover: smtbmc yices
full: smtbmc bitwuzla
full_cover: smtbmc bitwuzla

[script]
prove: read_slang -DSCW_Z=40 -DSCW_N_PROC=1 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_exit_if.sv scw_arm_if.sv scw_axis_if.sv scw_rxctl_if.sv scw_event_if.sv fakeregfile_32x46.sv fakeregfile_64x64.sv scw_ram_1r1w.sv scw_ohp_syn.sv scw_ohp_crc.sv scw_ohp_vote.sv scw_ohp_asm.sv scw_ohp.sv scw_order_formal.sv --top scw_order_formal
bmc: read_slang -DSCW_Z=40 -DSCW_N_PROC=1 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_exit_if.sv scw_arm_if.sv scw_axis_if.sv scw_rxctl_if.sv scw_event_if.sv fakeregfile_32x46.sv fakeregfile_64x64.sv scw_ram_1r1w.sv scw_ohp_syn.sv scw_ohp_crc.sv scw_ohp_vote.sv scw_ohp_asm.sv scw_ohp.sv scw_order_formal.sv --top scw_order_formal -G PRIMED=0
cover: read_slang -DSCW_Z=40 -DSCW_N_PROC=1 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_exit_if.sv scw_arm_if.sv scw_axis_if.sv scw_rxctl_if.sv scw_event_if.sv fakeregfile_32x46.sv fakeregfile_64x64.sv scw_ram_1r1w.sv scw_ohp_syn.sv scw_ohp_crc.sv scw_ohp_vote.sv scw_ohp_asm.sv scw_ohp.sv scw_order_formal.sv --top scw_order_formal -G PRIMED=0
full: read_slang -DSCW_Z=160 -DSCW_N_PROC=1 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_exit_if.sv scw_arm_if.sv scw_axis_if.sv scw_rxctl_if.sv scw_event_if.sv fakeregfile_32x46.sv fakeregfile_64x64.sv scw_ram_1r1w.sv scw_ohp_syn.sv scw_ohp_crc.sv scw_ohp_vote.sv scw_ohp_asm.sv scw_ohp.sv scw_order_formal.sv --top scw_order_formal -G PRIMED=0
full_cover: read_slang -DSCW_Z=160 -DSCW_N_PROC=1 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_exit_if.sv scw_arm_if.sv scw_axis_if.sv scw_rxctl_if.sv scw_event_if.sv fakeregfile_32x46.sv fakeregfile_64x64.sv scw_ram_1r1w.sv scw_ohp_syn.sv scw_ohp_crc.sv scw_ohp_vote.sv scw_ohp_asm.sv scw_ohp.sv scw_order_formal.sv --top scw_order_formal -G PRIMED=0
prep -top scw_order_formal
memory_map
opt -fast
splitcells
bmc: chformal -assert -remove c:*lemma_*
full: chformal -assert -remove c:*lemma_*
full_cover: chformal -assert -remove c:*lemma_*
opt_clean

[files]
../../rtl/scw_pkg.sv
../../rtl/scw_frame_pkg.sv
../../rtl/scw_cfg_if.sv
../../rtl/scw_exit_if.sv
../../rtl/scw_arm_if.sv
../../rtl/scw_axis_if.sv
../../rtl/scw_rxctl_if.sv
../../rtl/scw_event_if.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/scw_ram_1r1w.sv
../../rtl/scw_ohp_syn.sv
../../rtl/scw_ohp_crc.sv
../../rtl/scw_ohp_vote.sv
../../rtl/scw_ohp_asm.sv
../../rtl/scw_ohp.sv
scw_order_formal.sv
