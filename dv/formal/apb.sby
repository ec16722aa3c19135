# =============================================================================
# apb.sby : APB slave writes, reset and error responses
# =============================================================================

[tasks]
six_phase
four_two

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
six_phase: read_slang -I include bvr_regs_rail.v bvr_regs_apb.v bvr_regs_cfg.v bvr_regs_status.v bvr_regs.v fv_apb.sv --top bvr_regs -G RAILS=1
four_two:  read_slang -I include bvr_regs_rail.v bvr_regs_apb.v bvr_regs_cfg.v bvr_regs_status.v bvr_regs.v fv_apb.sv --top bvr_regs -G RAILS=2
prep -top bvr_regs

[files]
dv/formal/fv_apb.sv
rtl/bvr_regs_rail.v
rtl/bvr_regs_apb.v
rtl/bvr_regs_cfg.v
rtl/bvr_regs_status.v
rtl/bvr_regs.v
rtl/include
