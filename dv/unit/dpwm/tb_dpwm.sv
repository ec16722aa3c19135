// =============================================================================
// tb_dpwm.sv : DPWM unit testbench top, both builds
// =============================================================================

`timescale 1ns / 1ps

module tb_dpwm;

  logic clk = 1'b0;
  int   rails;

  // 320 MHz
  always #1.5625 clk = ~clk;

  initial begin
    if (!$value$plusargs("RAILS=%d", rails)) rails = 1;
  end

  tb_dpwm_env #(
      .RAILS(1)
  ) u_env_6p (
      .clk   (clk),
      .enable(rails == 1)
  );

  tb_dpwm_env #(
      .RAILS(2)
  ) u_env_4p2 (
      .clk   (clk),
      .enable(rails == 2)
  );

endmodule

bind bvr_dpwm bvr_dpwm_chk #(
    .RAILS(RAILS)
) u_dpwm_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .period  (bvr_dpwm_period_o),
    .cnt     (bvr_dpwm_cnt_o),
    .gate_hs (bvr_dpwm_gate_hs_o),
    .gate_ls (bvr_dpwm_gate_ls_o),
    .fine_hs (bvr_dpwm_fine_hs_o),
    .fine_ls (bvr_dpwm_fine_ls_o),
    .start   (bvr_dpwm_start_o),
    .state   (bvr_dpwm_state_o),
    .latch   (bvr_dpwm_latch_o),
    .phase_on(bvr_seq_phase_on_i),
    .all_off (bvr_seq_all_off_i),
    .crowbar (bvr_seq_crowbar_i),
    .oc_cut  (bvr_prot_oc_cut_i),
    .err_req (bvr_dpwm_err_req_o),
    .err_adv (bvr_regs_err_adv_i)
);
