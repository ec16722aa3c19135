# =============================================================================
# dead_time.sby : dead times at the gates against their floors
# =============================================================================
# held_fault proves the floors with all-off lasting two cycles or more.
# short_fault drops that assumption, so a one-cycle all-off can restart the
# phase before DT_HL has passed since HS went off.

[tasks]
held_fault
short_fault

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
held_fault:  read_slang -I include fv_dead_time.sv bvr_dpwm_phase.v bvr_dtopt_edge.v --top fv_dead_time
short_fault: read_slang -I include -D FV_SHORT_ALL_OFF fv_dead_time.sv bvr_dpwm_phase.v bvr_dtopt_edge.v --top fv_dead_time
prep -top fv_dead_time

[files]
dv/formal/fv_dead_time.sv
rtl/bvr_dpwm_phase.v
rtl/bvr_dtopt_edge.v
rtl/include
