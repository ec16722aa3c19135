+incdir+rtl/include
rtl/bvr_sync.v
rtl/bvr_reset_sync.v
rtl/bvr_frontend.v
rtl/bvr_comp.v
rtl/bvr_dpwm.v
rtl/bvr_protect.v
rtl/bvr_seq.v
rtl/bvr_dtopt.v
rtl/bvr_regs.v
rtl/bvr_top.v
rtl/bvr_vrc_6p.v
