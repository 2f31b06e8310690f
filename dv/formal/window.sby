# ============================================================================
# window.sby : window control and conveyor schedule proof
# ============================================================================

[tasks]
prove
cover

[options]
# The prove task is unbounded, by k-induction over 44 steps. The cover task
# looks for each cover trace within 110 steps.
prove: mode prove
prove: depth 44
cover: mode cover
cover: depth 110

[engines]
# Bitwuzla closes both halves of the induction in under a third of the
# processor time that yices takes. Yices finds the cover traces faster.
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSCW_Z=1 -DSCW_N_PROC=1 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_rxword_if.sv scw_arm_if.sv scw_rxctl_if.sv scw_event_if.sv scw_exit_if.sv scw_entry_if.sv scw_ram_1r1w.sv scw_wmem_seg.sv scw_wmem.sv scw_wctl.sv scw_window_harness.sv scw_window_formal.sv --top scw_window_formal
prep -top scw_window_formal
memory_map
opt -fast

[files]
../../rtl/scw_pkg.sv
../../rtl/scw_frame_pkg.sv
../../rtl/scw_cfg_if.sv
../../rtl/scw_rxword_if.sv
../../rtl/scw_arm_if.sv
../../rtl/scw_rxctl_if.sv
../../rtl/scw_event_if.sv
../../rtl/scw_exit_if.sv
../../rtl/scw_entry_if.sv
../../rtl/scw_ram_1r1w.sv
../../rtl/scw_wmem_seg.sv
../../rtl/scw_wmem.sv
../../rtl/scw_wctl.sv
scw_window_harness.sv
scw_window_formal.sv
