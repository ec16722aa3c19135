+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/unit/seqopt
rtl/bvr_seq_rail.v
rtl/bvr_seq.v
rtl/bvr_dtopt_edge.v
rtl/bvr_dtopt_band.v
rtl/bvr_dtopt_ctrl.v
rtl/bvr_dtopt.v
dv/checkers/bvr_seq_chk.sv
dv/checkers/bvr_dtopt_chk.sv
dv/unit/seqopt/seqopt_harness.sv
dv/unit/seqopt/tb_seqopt.sv
