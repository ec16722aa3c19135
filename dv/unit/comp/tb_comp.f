+incdir+rtl/include
rtl/bvr_comp_mac.v
rtl/bvr_comp.v
dv/checkers/bvr_comp_chk.sv
dv/unit/comp/tb_comp.sv
