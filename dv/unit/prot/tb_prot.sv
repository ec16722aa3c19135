// =============================================================================
// tb_prot.sv : directed undervoltage count checks on bvr_protect
// =============================================================================

`include "bvr_protect_chk.sv"

module tb_prot;

  localparam int UV_COUNT = 3;
  localparam int UV_CODE  = -100;
  localparam int OK_CODE  = -2;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        err_vld;
  logic [ 7:0] verr;
  logic [ 3:0] fault;
  logic [ 5:0] oc_cut;
  logic [59:0] trim;
  logic [ 5:0] shoot;
  logic [12:0] irail;
  logic        irail_vld;
  logic [15:0] oc_cnt;
  logic [95:0] shoot_cnt;
  logic        oc_evt;
  int          errors;
  string       test;

  always #5 clk = ~clk;

  bvr_protect #(
      .RAILS(1)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bvr_fe_iph_raw_vld_i   (6'd0),
      .bvr_fe_iph_raw_i       (60'd0),
      .bvr_fe_iph_raw_pre_i   (6'd0),
      .bvr_fe_iph_vld_i       (6'd0),
      .bvr_fe_iph_i           (60'd0),
      .bvr_fe_iph_pre_i       (6'd0),
      .bvr_fe_err_vld_i       (err_vld),
      .bvr_fe_verr_i          (verr),
      .bvr_sync_stage_fault_i (6'd0),
      .bvr_sync_shoot_i       (6'd0),
      .bvr_seq_phase_on_i     (6'h3F),
      .bvr_seq_nactive_i      (3'd6),
      .bvr_seq_state_i        (2'd2),
      .bvr_dpwm_period_i      (1'b0),
      .bvr_regs_oc_limit_i    (10'd400),
      .bvr_regs_oc_persist_i  (4'd8),
      .bvr_regs_ov_thr_i      (8'd50),
      .bvr_regs_uv_thr_i      (8'hC4),
      .bvr_regs_uv_count_i    (8'(UV_COUNT)),
      .bvr_regs_share_shift_i (4'd6),
      .bvr_regs_share_pshift_i(4'd1),
      .bvr_regs_trim_limit_i  (10'd256),
      .bvr_regs_cnt_clr_i     (1'b0),
      .bvr_prot_oc_cut_o      (oc_cut),
      .bvr_prot_trim_o        (trim),
      .bvr_prot_fault_o       (fault),
      .bvr_prot_shoot_o       (shoot),
      .bvr_prot_irail_o       (irail),
      .bvr_prot_irail_vld_o   (irail_vld),
      .bvr_prot_oc_cnt_o      (oc_cnt),
      .bvr_prot_shoot_cnt_o   (shoot_cnt),
      .bvr_prot_oc_evt_o      (oc_evt)
  );

  // ---------------------------------------------------------------------------
  // One error sample, then the fault bit one cycle later
  // ---------------------------------------------------------------------------
  task automatic sample(int code, bit expect_uv, string what);
    @(negedge clk);
    verr    = 8'(code);
    err_vld = 1'b1;
    @(negedge clk);
    err_vld = 1'b0;
    if (fault[2] !== expect_uv) begin
      errors++;
      $display("ERROR %s: UV fault %b, expected %b", what, fault[2], expect_uv);
    end
    repeat (8) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // The count starts at zero after every reset, even in regulation
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "prot_uv_count";
    errors  = 0;
    err_vld = 1'b0;
    verr    = 8'd0;
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;

    for (int round = 0; round < 4; round++) begin
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      for (int i = 1; i < UV_COUNT; i++) sample(UV_CODE, 1'b0, $sformatf("round %0d sample %0d", round, i));
      sample(UV_CODE, 1'b1, $sformatf("round %0d sample %0d", round, UV_COUNT));
      sample(OK_CODE, 1'b0, $sformatf("round %0d recovery", round));

      // A reset in the middle of a count clears it
      sample(UV_CODE, 1'b0, $sformatf("round %0d before reset", round));
      @(negedge clk);
      rst_n = 1'b0;
    end

    if (errors == 0) $display("TEST %s PASSED", test);
    else $display("TEST %s FAILED: %0d mismatches", test, errors);
    $finish;
  end

endmodule
