+incdir+rtl/include
rtl/bvr_sync.v
rtl/bvr_reset_sync.v
rtl/bvr_fe_chan.v
rtl/bvr_frontend.v
rtl/bvr_comp_mac.v
rtl/bvr_comp.v
rtl/bvr_dpwm_phase.v
rtl/bvr_dpwm.v
rtl/bvr_prot_share.v
rtl/bvr_protect.v
rtl/bvr_seq_rail.v
rtl/bvr_seq.v
rtl/bvr_dtopt_edge.v
rtl/bvr_dtopt_band.v
rtl/bvr_dtopt_ctrl.v
rtl/bvr_dtopt.v
rtl/bvr_pwrest_mul.v
rtl/bvr_pwrest_loadc.v
rtl/bvr_pwrest_stat.v
rtl/bvr_pwrest_offs.v
rtl/bvr_pwrest.v
rtl/bvr_regs_rail.v
rtl/bvr_regs_apb.v
rtl/bvr_regs_cfg.v
rtl/bvr_regs_status.v
rtl/bvr_regs.v
rtl/bvr_top.v
rtl/bvr_vrc_6p.v
