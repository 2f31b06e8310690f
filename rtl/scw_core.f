rtl/scw_pkg.sv
rtl/scw_regmap_pkg.sv
rtl/scw_frame_pkg.sv
rtl/scw_apb_if.sv
rtl/scw_cfg_if.sv
rtl/scw_txctl_if.sv
rtl/scw_rxctl_if.sv
rtl/scw_txword_if.sv
rtl/scw_axis_if.sv
rtl/scw_rxword_if.sv
rtl/scw_arm_if.sv
rtl/scw_proc_if.sv
rtl/scw_link_if.sv
rtl/scw_exit_if.sv
rtl/scw_event_if.sv
rtl/scw_statrd_if.sv
rtl/scw_entry_if.sv
rtl/scw_ram_1r1w.sv
rtl/scw_clkgate.sv
rtl/scw_delay.sv
rtl/scw_regs_load.sv
rtl/scw_regs.sv
rtl/scw_rxalign_prbs.sv
rtl/scw_rxalign_search.sv
rtl/scw_rxalign.sv
rtl/scw_perm.sv
rtl/scw_cnp_msg.sv
rtl/scw_cnp.sv
rtl/scw_proc_ctl.sv
rtl/scw_proc.sv
rtl/scw_wmem_seg.sv
rtl/scw_wmem.sv
rtl/scw_wctl.sv
rtl/scw_dec.sv
rtl/scw_ohp_syn.sv
rtl/scw_ohp_crc.sv
rtl/scw_ohp_vote.sv
rtl/scw_ohp_asm.sv
rtl/scw_ohp.sv
rtl/scw_stat_counter.sv
rtl/scw_stat_hist.sv
rtl/scw_stat.sv
rtl/scw_top.sv
