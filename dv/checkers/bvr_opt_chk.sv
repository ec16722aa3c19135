// =============================================================================
// bvr_opt_chk.sv : one edge group per decision, none after a flag
// =============================================================================

module bvr_opt_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        bvr_dpwm_period,
    input logic [47:0] bvr_opt_dt_lh,
    input logic [47:0] bvr_opt_dt_hl,
    input logic [47:0] bvr_opt_floor_lh,
    input logic [47:0] bvr_opt_floor_hl,
    input logic        bvr_pe_verdict_vld,
    input logic [ 1:0] bvr_pe_verdict,
    input logic        sw_dt_write,
    input logic        ref_group_end,
    input logic        ref_flagged
);

  localparam logic [11:0] LhEdges = 12'b0101_0101_0101;
  localparam logic [11:0] HlEdges = 12'b1010_1010_1010;

  function automatic bit one_group(input logic [11:0] edges);
    return edges == '0 || $onehot(edges) || (edges & LhEdges) == '0 || (edges & HlEdges) == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  logic        period_q;
  logic [47:0] lh_q;
  logic [47:0] hl_q;
  logic [47:0] floor_lh_q;
  logic [47:0] floor_hl_q;
  logic [11:0] union_q;
  logic        accept_due_q;
  logic        hold_q;
  logic [ 1:0] verdict_q;

  // Edges whose live value moved at this boundary, back-offs left out
  logic [11:0] moved;

  always_comb begin
    moved = '0;
    for (int p = 0; p < 6; p++) begin
      moved[2*p] = period_q && !sw_dt_write && bvr_opt_dt_lh[p*8+:8] != lh_q[p*8+:8] &&
                   bvr_opt_floor_lh[p*8+:8] == floor_lh_q[p*8+:8];
      moved[2*p+1] = period_q && !sw_dt_write && bvr_opt_dt_hl[p*8+:8] != hl_q[p*8+:8] &&
                     bvr_opt_floor_hl[p*8+:8] == floor_hl_q[p*8+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q     <= 1'b0;
      lh_q         <= '0;
      hl_q         <= '0;
      floor_lh_q   <= '0;
      floor_hl_q   <= '0;
      union_q      <= '0;
      accept_due_q <= 1'b0;
      hold_q       <= 1'b0;
      verdict_q    <= '0;
    end else begin
      period_q   <= bvr_dpwm_period;
      lh_q       <= bvr_opt_dt_lh;
      hl_q       <= bvr_opt_dt_hl;
      floor_lh_q <= bvr_opt_floor_lh;
      floor_hl_q <= bvr_opt_floor_hl;
      if (bvr_pe_verdict_vld) verdict_q <= bvr_pe_verdict;

      // The boundary after a verdict carries its accept and closes the decision
      if (period_q && accept_due_q) begin
        union_q      <= '0;
        accept_due_q <= 1'b0;
      end else begin
        union_q <= union_q | moved;
      end
      if (bvr_pe_verdict_vld) accept_due_q <= 1'b1;

      if (ref_group_end && ref_flagged) hold_q <= 1'b1;
      else if (period_q) hold_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // One edge group per decision
  // ---------------------------------------------------------------------------
  a_one_group_per_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) one_group(union_q | moved))
  else $error("bvr_opt_chk: edges %03h moved in one decision", union_q | moved);

  // ---------------------------------------------------------------------------
  // No verdict from a flagged group
  // ---------------------------------------------------------------------------
  a_flagged_inconclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      ref_group_end && ref_flagged |-> verdict_q == 2'd0)
  else $error("bvr_opt_chk: verdict %0d on a flagged group", verdict_q);

  a_no_move_after_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) hold_q |-> moved == '0)
  else $error("bvr_opt_chk: edges %03h moved after a flagged group", moved);

endmodule
