# =============================================================================
# offset_bound.sby : first start on a new offset within 971 cycles
# =============================================================================
# One task per build and phase, as in offset.sby.

[tasks]
six_phase_0
six_phase_1
six_phase_2
six_phase_3
six_phase_4
six_phase_5
four_two_0
four_two_1
four_two_2
four_two_3
four_two_4
four_two_5

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
six_phase_0: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=1 -G PHASE=0
six_phase_1: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=1 -G PHASE=1
six_phase_2: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=1 -G PHASE=2
six_phase_3: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=1 -G PHASE=3
six_phase_4: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=1 -G PHASE=4
six_phase_5: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=1 -G PHASE=5
four_two_0: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=2 -G PHASE=0
four_two_1: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=2 -G PHASE=1
four_two_2: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=2 -G PHASE=2
four_two_3: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=2 -G PHASE=3
four_two_4: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=2 -G PHASE=4
four_two_5: read_slang -I include fv_offset_bound.sv bvr_dpwm_phase.v bvr_dpwm.v --top fv_offset_bound -G RAILS=2 -G PHASE=5
prep -top fv_offset_bound
memory_map
opt -fast

[files]
dv/formal/fv_offset_bound.sv
rtl/bvr_dpwm_phase.v
rtl/bvr_dpwm.v
rtl/include
