# ============================================================================
# M31.sby : window control after a flush, bounded search
# ============================================================================

[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
read_slang -D SCW_Z=4 -D SCW_N_PROC=1 --unroll-limit=10000000 scw_pkg.sv scw_frame_pkg.sv scw_cfg_if.sv scw_rxword_if.sv scw_arm_if.sv scw_rxctl_if.sv scw_event_if.sv scw_entry_if.sv scw_ram_1r1w.sv scw_wctl.sv scw_wctl_mutant.sv m31_miter.sv --top m31_miter
prep -top m31_miter
memory_map
opt -fast
setundef -zero -init

[files]
scw_pkg.sv gold/scw_pkg.sv
scw_frame_pkg.sv gold/scw_frame_pkg.sv
scw_cfg_if.sv gold/scw_cfg_if.sv
scw_rxword_if.sv gold/scw_rxword_if.sv
scw_arm_if.sv gold/scw_arm_if.sv
scw_rxctl_if.sv gold/scw_rxctl_if.sv
scw_event_if.sv gold/scw_event_if.sv
scw_entry_if.sv gold/scw_entry_if.sv
scw_ram_1r1w.sv gold/scw_ram_1r1w.sv
scw_wctl.sv gold/scw_wctl.sv
scw_wctl_mutant.sv gate/scw_wctl.sv
m31_miter.sv m31_miter.sv
