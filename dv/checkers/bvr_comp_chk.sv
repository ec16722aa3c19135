// =============================================================================
// bvr_comp_chk.sv : bound assertions for the compensator
// =============================================================================

module bvr_comp_chk #(
    parameter int RAILS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   RAILS-1:0] bvr_fe_err_vld_i,
    // Bound with .* to every port of bvr_comp, so some inputs go unread
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [RAILS*16-1:0] bvr_fe_err_i,
    input logic [RAILS*96-1:0] bvr_regs_coef_i,
    input logic [ RAILS*5-1:0] bvr_regs_shift_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [   RAILS-1:0] bvr_seq_run_i,
    input logic [   RAILS-1:0] bvr_regs_commit_i,
    input logic [        13:0] bvr_regs_umin_i,
    input logic [        13:0] bvr_regs_umax_i,
    input logic [   RAILS-1:0] bvr_comp_commit_done_o,
    input logic [RAILS*14-1:0] bvr_comp_duty_o,
    input logic [   RAILS-1:0] bvr_comp_duty_vld_o
);

  localparam int LATENCY = 5;
  localparam int MIN_GAP = 24;
  localparam int GAP_W = 5;

  // Registered history: $past inside a generate loop is not used here,
  // because Verilator 5.052 shares its history between loop iterations.
  logic [13:0] umin_q;
  logic [13:0] umax_q;

  always_ff @(posedge clk) begin
    umin_q <= bvr_regs_umin_i;
    umax_q <= bvr_regs_umax_i;
  end

  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    logic [  GAP_W-1:0] since_sample_q;
    logic [LATENCY+1:1] sample_q;
    logic               commit_q;
    logic [       13:0] duty;
    logic               sample;

    assign duty   = bvr_comp_duty_o[r*14+:14];
    assign sample = bvr_fe_err_vld_i[r] & bvr_seq_run_i[r];

    // Cycles since the last sample, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) since_sample_q <= GAP_W'(MIN_GAP);
      else if (sample) since_sample_q <= '0;
      else if (since_sample_q != GAP_W'(MIN_GAP)) since_sample_q <= since_sample_q + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sample_q <= '0;
        commit_q <= 1'b0;
      end else begin
        sample_q <= {sample_q[LATENCY:1], sample};
        commit_q <= bvr_regs_commit_i[r];
      end
    end

    // Input rule: one rail's samples are at least MIN_GAP cycles apart
    a_sample_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample |-> since_sample_q >= GAP_W'(MIN_GAP - 1))
    else $error("rail %0d: samples closer than %0d cycles", r, MIN_GAP);

    // Commit handshake
    a_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_comp_commit_done_o[r] |=> !bvr_comp_commit_done_o[r])
    else $error("rail %0d: commit done longer than one cycle", r);

    a_done_armed :
    assert property (@(posedge clk) disable iff (!rst_n) bvr_comp_commit_done_o[r] |-> commit_q)
    else $error("rail %0d: commit done without an armed commit", r);

    // Stopped rail
    a_stop_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bvr_seq_run_i[r] |=> duty == '0 && !bvr_comp_duty_vld_o[r])
    else $error("rail %0d: duty not zero while stopped", r);

    // Update timing: no wait, or one cycle behind the other rail
    a_update_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_comp_duty_vld_o[r] |-> sample_q[LATENCY] || sample_q[LATENCY+1])
    else
      $error(
          "rail %0d: duty update without a sample %0d or %0d cycles earlier",
          r,
          LATENCY,
          LATENCY + 1
      );

    // Clamp, while the bounds are ordered and steady
    a_clamp :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_comp_duty_vld_o[r] && umin_q == bvr_regs_umin_i && umax_q == bvr_regs_umax_i
        && bvr_regs_umin_i <= bvr_regs_umax_i
        |-> duty >= bvr_regs_umin_i && duty <= bvr_regs_umax_i)
    else $error("rail %0d: duty %0d outside the clamp", r, duty);

    c_update :
    cover property (@(posedge clk) disable iff (!rst_n) bvr_comp_duty_vld_o[r]);

    c_commit :
    cover property (@(posedge clk) disable iff (!rst_n) bvr_comp_commit_done_o[r]);
  end

  if (RAILS > 1) begin : g_pair
    c_both_sample :
    cover property (@(posedge clk) disable iff (!rst_n) &(bvr_fe_err_vld_i & bvr_seq_run_i));
  end

endmodule
