# ============================================================================
# conveyor.sby : two-processor conveyor and rule 5 proof
# ============================================================================

[tasks]
prove
rule5
cover
rule5_cover

[options]
# Both prove tasks are unbounded, by k-induction. Over 20 steps the induction
# reaches from the last read cell, 41, to the exit. Over 44 steps it reaches
# back from position 0 of the next frame to the rule 5 decision and the
# delivery of its word. The cover tasks look for each trace within 64 and 110
# steps.
prove: mode prove
prove: depth 20
rule5: mode prove
rule5: depth 44
cover: mode cover
cover: depth 64
rule5_cover: mode cover
rule5_cover: depth 110

[engines]
prove: smtbmc yices
rule5: smtbmc yices
cover: smtbmc yices
rule5_cover: smtbmc yices

[script]
prove: read_slang -DSCW_Z=1 -DSCW_N_PROC=2 -DCONVEYOR_DATA scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_rxword_if.sv scw_arm_if.sv scw_rxctl_if.sv scw_event_if.sv scw_exit_if.sv scw_entry_if.sv scw_ram_1r1w.sv scw_wmem_seg.sv scw_wmem.sv scw_wctl.sv scw_window_harness.sv scw_conveyor_formal.sv --top scw_conveyor_formal
rule5: read_slang -DSCW_Z=1 -DSCW_N_PROC=2 -DCONVEYOR_RULE5 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_rxword_if.sv scw_arm_if.sv scw_rxctl_if.sv scw_event_if.sv scw_exit_if.sv scw_entry_if.sv scw_ram_1r1w.sv scw_wmem_seg.sv scw_wmem.sv scw_wctl.sv scw_window_harness.sv scw_conveyor_formal.sv --top scw_conveyor_formal
cover: read_slang -DSCW_Z=1 -DSCW_N_PROC=2 -DCONVEYOR_DATA scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_rxword_if.sv scw_arm_if.sv scw_rxctl_if.sv scw_event_if.sv scw_exit_if.sv scw_entry_if.sv scw_ram_1r1w.sv scw_wmem_seg.sv scw_wmem.sv scw_wctl.sv scw_window_harness.sv scw_conveyor_formal.sv --top scw_conveyor_formal
rule5_cover: read_slang -DSCW_Z=1 -DSCW_N_PROC=2 -DCONVEYOR_RULE5 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_rxword_if.sv scw_arm_if.sv scw_rxctl_if.sv scw_event_if.sv scw_exit_if.sv scw_entry_if.sv scw_ram_1r1w.sv scw_wmem_seg.sv scw_wmem.sv scw_wctl.sv scw_window_harness.sv scw_conveyor_formal.sv --top scw_conveyor_formal
prep -top scw_conveyor_formal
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
scw_conveyor_formal.sv
