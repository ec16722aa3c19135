# =============================================================================
# dtopt_move.sby : optimizer moves one group, back-offs one phase
# =============================================================================

[tasks]
six_phase
four_two

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
six_phase: read_slang -I include bvr_dtopt_edge.v bvr_dtopt_band.v bvr_dtopt_ctrl.v bvr_dtopt.v fv_dtopt_move.sv --top bvr_dtopt -G RAILS=1
four_two:  read_slang -I include bvr_dtopt_edge.v bvr_dtopt_band.v bvr_dtopt_ctrl.v bvr_dtopt.v fv_dtopt_move.sv --top bvr_dtopt -G RAILS=2
prep -top bvr_dtopt
memory_map
opt -fast

[files]
dv/formal/fv_dtopt_move.sv
rtl/bvr_dtopt_edge.v
rtl/bvr_dtopt_band.v
rtl/bvr_dtopt_ctrl.v
rtl/bvr_dtopt.v
rtl/include
