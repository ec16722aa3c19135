// =============================================================================
// bvr_pwrest_chk.sv : bound assertions for the power estimator
// =============================================================================

module bvr_pwrest_chk #(
    parameter int RAILS = 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       bvr_dpwm_period_i,
    input logic       bvr_opt_group_start_i,
    input logic       bvr_opt_group_abort_i,
    input logic       bvr_pe_win_start_o,
    input logic       bvr_pe_apply_b_o,
    input logic       bvr_pe_apply_a_o,
    input logic       bvr_pe_busy_o,
    input logic       bvr_pe_win_done_o,
    input logic       bvr_pe_verdict_vld_o,
    input logic [1:0] bvr_pe_verdict_o,
    input logic       bvr_pe_group_flag_o,
    input logic       bvr_pe_pair_done_o,
    input logic       bvr_pe_pair_flag_o,
    input logic       bvr_pe_group_begin_o,
    input logic       bvr_pe_lead_o
);

  // Registered history instead of $past, which Verilator 5.052 mishandles
  // in bound checkers.
  logic accept_q;
  logic b_seen_q;
  logic verdict_q;
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q  <= 1'b0;
      b_seen_q  <= 1'b0;
      verdict_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      accept_q  <= bvr_opt_group_start_i & ~bvr_pe_busy_o;
      verdict_q <= bvr_pe_verdict_vld_o;
      done_q    <= bvr_pe_win_done_o;
      if (bvr_pe_apply_b_o) b_seen_q <= 1'b1;
      else if (bvr_pe_apply_a_o || !bvr_pe_busy_o) b_seen_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary pulses
  // ---------------------------------------------------------------------------
  a_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bvr_pe_win_start_o | bvr_pe_apply_b_o | bvr_pe_apply_a_o) |-> bvr_dpwm_period_i)
  else $error("estimator pulse outside a period boundary");

  a_apply_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(bvr_pe_apply_b_o && bvr_pe_apply_a_o))
  else $error("apply B and apply A together");

  a_apply_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bvr_pe_apply_b_o | bvr_pe_apply_a_o) |-> bvr_pe_busy_o)
  else $error("apply pulse with no group running");

  a_a_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) bvr_pe_apply_a_o |-> b_seen_q)
  else $error("return to A without a preceding apply B");

  // ---------------------------------------------------------------------------
  // Group handshake
  // ---------------------------------------------------------------------------
  a_accept_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_q && !bvr_opt_group_abort_i |-> bvr_pe_busy_o)
  else $error("accepted start did not raise busy");

  a_verdict_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bvr_pe_verdict_vld_o |-> bvr_pe_busy_o)
  else $error("verdict with no group running");

  a_verdict_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(verdict_q && bvr_pe_verdict_vld_o))
  else $error("verdict valid longer than one cycle");

  a_verdict_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvr_pe_verdict_vld_o |-> bvr_pe_verdict_o != 2'd3)
  else $error("reserved verdict code");

  a_flagged_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvr_pe_verdict_vld_o && bvr_pe_group_flag_o |-> bvr_pe_verdict_o == 2'd0)
  else $error("flagged group with a verdict");

  a_pair_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvr_pe_verdict_vld_o && bvr_pe_pair_done_o |-> !bvr_pe_group_flag_o)
  else $error("pooled test on a flagged group");

  a_verdict_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvr_pe_verdict_vld_o && bvr_pe_verdict_o != 2'd0 |-> bvr_pe_pair_done_o)
  else $error("verdict from a group that completed no pair");

  a_pair_flag_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvr_pe_verdict_vld_o && bvr_pe_pair_flag_o |->
      !bvr_pe_pair_done_o && !bvr_pe_group_flag_o && bvr_pe_verdict_o == 2'd0)
  else $error("flagged pair with a test, a group flag or a verdict");

  // ---------------------------------------------------------------------------
  // Lead-in
  // ---------------------------------------------------------------------------
  a_begin_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvr_pe_group_begin_o |-> bvr_dpwm_period_i && bvr_pe_lead_o && bvr_pe_busy_o)
  else $error("group begins off a boundary or outside a lead-in");

  a_lead_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bvr_pe_lead_o |-> bvr_pe_busy_o)
  else $error("lead-in with the estimator idle");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(done_q && bvr_pe_win_done_o))
  else $error("window done longer than one cycle");

endmodule
