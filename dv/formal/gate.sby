# =============================================================================
# gate.sby : the two gates of a phase never overlap
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I include fv_gate.sv bvr_dpwm_phase.v --top fv_gate
prep -top fv_gate

[files]
dv/formal/fv_gate.sv
rtl/bvr_dpwm_phase.v
rtl/include
