// =============================================================================
// bvr_dtopt_chk.sv : dead-time store and optimizer invariants
// =============================================================================

module bvr_dtopt_chk #(
    parameter int RAILS = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               bvr_dpwm_period_i,
    input logic [        5:0] bvr_regs_dt_wr_i,
    input logic [        5:0] bvr_regs_floor_wr_i,
    input logic [       47:0] bvr_opt_dt_lh_o,
    input logic [       47:0] bvr_opt_dt_hl_o,
    input logic [       47:0] bvr_opt_floor_lh_o,
    input logic [       47:0] bvr_opt_floor_hl_o,
    input logic [RAILS*2-1:0] bvr_opt_band_o,
    input logic [  RAILS-1:0] bvr_opt_shoot_fault_o,

    // Optimizer
    input logic        bvr_pe_verdict_vld_i,
    input logic        bvr_pe_group_flag_i,
    input logic [ 1:0] bvr_pe_verdict_i,
    input logic        bvr_opt_group_start_o,
    input logic        bvr_opt_group_first_o,
    input logic        bvr_opt_group_abort_o,
    input logic [11:0] opt_wr,
    input logic [11:0] opt_member,
    input logic [11:0] learn_wr,
    input logic        opt_use_b,
    input logic        opt_frozen,
    input logic        opt_decided,
    input logic        bvr_pe_apply_b_i,

    // Shoot-through hold and the edges an event backs off
    input logic [ 5:0] shoot_hold_q,
    input logic [11:0] backoff_edge
);

  localparam logic [7:0] DT_MAX = 8'd205;
  localparam logic [7:0] HARD_FLOOR = 8'd10;
  localparam logic [11:0] LH_EDGES = 12'b0101_0101_0101;
  localparam logic [11:0] HL_EDGES = 12'b1010_1010_1010;
  localparam logic [11:0] RAIL1_EDGES = (RAILS > 1) ? 12'hF00 : 12'h000;
  localparam logic [1:0] VERDICT_B = 2'd1;

  // ---------------------------------------------------------------------------
  // Boundary timing
  // ---------------------------------------------------------------------------
  a_sw_wr_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{bvr_regs_dt_wr_i, bvr_regs_floor_wr_i}) |-> bvr_dpwm_period_i);

  a_store_moves_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      bvr_dpwm_period_i
  ) |-> $stable(
      {bvr_opt_dt_lh_o, bvr_opt_dt_hl_o, bvr_opt_floor_lh_o, bvr_opt_floor_hl_o, bvr_opt_band_o}
  ));

  a_shoot_fault_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) (|bvr_opt_shoot_fault_o) |-> $past(
      bvr_dpwm_period_i
  ));

  a_opt_wr_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) (|opt_wr) |-> bvr_dpwm_period_i);

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // Kept in flops rather than with $past, which Verilator mis-samples inside
  // generate loops of a bound checker.
  logic [47:0] floor_lh_q;
  logic [47:0] floor_hl_q;
  logic [ 5:0] floor_wr_q;
  logic [11:0] group_edges_q;
  logic        in_flight_q;
  logic        flagged_q;
  logic [ 5:0] held_boundary_q;
  logic [11:0] floor_kept_q;

  always_ff @(posedge clk) begin
    floor_lh_q <= bvr_opt_floor_lh_o;
    floor_hl_q <= bvr_opt_floor_hl_o;
    floor_wr_q <= bvr_regs_floor_wr_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_edges_q   <= '0;
      in_flight_q     <= 1'b0;
      flagged_q       <= 1'b0;
      held_boundary_q <= '0;
      floor_kept_q    <= '0;
    end else begin
      held_boundary_q <= {6{bvr_dpwm_period_i}} & shoot_hold_q & ~bvr_regs_floor_wr_i;
      for (int e = 0; e < 12; e++) begin
        floor_kept_q[e] <= bvr_dpwm_period_i && !backoff_edge[e] && !bvr_regs_floor_wr_i[e/2];
      end
      if (bvr_opt_group_start_o) begin
        group_edges_q <= opt_member;
        in_flight_q   <= 1'b1;
        flagged_q     <= 1'b0;
      end else if (bvr_opt_group_abort_o) begin
        in_flight_q <= 1'b0;
      end else if (bvr_pe_verdict_vld_i && in_flight_q) begin
        in_flight_q <= 1'b0;
        flagged_q   <= bvr_pe_group_flag_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One edge group per decision
  // ---------------------------------------------------------------------------
  a_one_group_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) bvr_opt_group_start_o |-> !in_flight_q);

  a_group_shape :
  assert property (@(posedge clk) disable iff (!rst_n) bvr_opt_group_start_o |->
      ($onehot(opt_member) || ((opt_member & LH_EDGES) == '0) || ((opt_member & HL_EDGES) == '0))
      && ((opt_member & RAIL1_EDGES) == '0 || (opt_member & ~RAIL1_EDGES) == '0)
      && opt_member != '0);

  a_moves_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|opt_wr) |-> (opt_wr & ~group_edges_q) == '0);

  a_learn_with_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|learn_wr) |-> learn_wr == opt_wr && opt_use_b);

  // ---------------------------------------------------------------------------
  // Flagged windows
  // ---------------------------------------------------------------------------
  a_no_b_while_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((|opt_wr) && opt_use_b && learn_wr == '0) |-> !opt_frozen);

  a_no_accept_when_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|learn_wr) |-> !flagged_q && !in_flight_q);

  // ---------------------------------------------------------------------------
  // No move before a decision ends
  // ---------------------------------------------------------------------------
  // From its first group to its end a decision holds A on every edge. A
  // member edge may only switch between A and the one B the decision tests,
  // and to B only at a boundary where the estimator applies B. The boundary
  // after a pooled "B better" may only move members to that B. A band load, a
  // back-off or a software write takes an edge out of the check for that
  // boundary and makes its new value A. The restore of an abort is a move to
  // A. A drop between groups has no abort pulse, so only a start marked first
  // opens a decision.
  logic [95:0] live_all;
  logic [95:0] live_q;
  logic [95:0] a_ref_q;
  logic [95:0] b_ref_q;
  logic [11:0] b_seen_q;
  logic [11:0] exempt_q;
  logic [11:0] decision_edges_q;
  logic        decision_open_q;
  logic        restore_due_q;
  logic        accept_due_q;
  logic        accept_check_q;
  logic        pass_verdict_q;
  logic        boundary_q;
  logic        apply_b_q;
  logic [11:0] move_ok;

  always_comb begin
    for (int p = 0; p < 6; p++) begin
      live_all[16*p+:8]   = bvr_opt_dt_lh_o[p*8+:8];
      live_all[16*p+8+:8] = bvr_opt_dt_hl_o[p*8+:8];
    end
  end

  function automatic logic [11:0] rail_band_edges(input logic [RAILS*2-1:0] band,
                                                  input logic [RAILS*2-1:0] band_before);
    logic [11:0] edges = '0;
    for (int r = 0; r < RAILS; r++) begin
      if (band[r*2+:2] != band_before[r*2+:2]) edges |= (r == 1) ? RAIL1_EDGES : ~RAIL1_EDGES;
    end
    return edges;
  endfunction

  logic [RAILS*2-1:0] band_q;
  logic [       11:0] band_edges;

  assign band_edges = rail_band_edges(bvr_opt_band_o, band_q);

  always_comb begin
    for (int e = 0; e < 12; e++) begin
      logic [7:0] now_value;
      logic [7:0] old_value;
      now_value = live_all[e*8+:8];
      old_value = live_q[e*8+:8];
      if (exempt_q[e] || band_edges[e] || now_value == old_value) move_ok[e] = 1'b1;
      else if (accept_check_q) move_ok[e] = decision_edges_q[e] && b_seen_q[e] &&
          now_value == b_ref_q[e*8+:8];
      else if (decision_open_q) move_ok[e] = decision_edges_q[e] && (now_value == a_ref_q[e*8+:8] ||
          (apply_b_q && (!b_seen_q[e] || now_value == b_ref_q[e*8+:8])));
      else if (restore_due_q) move_ok[e] = decision_edges_q[e] && now_value == a_ref_q[e*8+:8];
      else move_ok[e] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q           <= {48{2'b0}};
      a_ref_q          <= '0;
      b_ref_q          <= '0;
      b_seen_q         <= '0;
      exempt_q         <= '0;
      decision_edges_q <= '0;
      decision_open_q  <= 1'b0;
      restore_due_q    <= 1'b0;
      accept_due_q     <= 1'b0;
      accept_check_q   <= 1'b0;
      pass_verdict_q   <= 1'b0;
      boundary_q       <= 1'b0;
      apply_b_q        <= 1'b0;
      band_q           <= '0;
    end else begin
      live_q     <= live_all;
      boundary_q <= bvr_dpwm_period_i;
      apply_b_q  <= bvr_dpwm_period_i && bvr_pe_apply_b_i;
      band_q     <= bvr_opt_band_o;

      // Exemptions of one boundary, checked in the cycle after it
      for (int e = 0; e < 12; e++) begin
        exempt_q[e] <= bvr_dpwm_period_i &&
            (backoff_edge[e] || bvr_regs_dt_wr_i[e/2] || bvr_regs_floor_wr_i[e/2]);
      end
      if (boundary_q) begin
        for (int e = 0; e < 12; e++) begin
          if (exempt_q[e] || band_edges[e]) begin
            a_ref_q[e*8+:8] <= live_all[e*8+:8];
            b_seen_q[e]     <= 1'b0;
          end else if (decision_open_q && live_all[e*8+:8] != a_ref_q[e*8+:8] && !b_seen_q[e]) begin
            b_ref_q[e*8+:8] <= live_all[e*8+:8];
            b_seen_q[e]     <= 1'b1;
          end
        end
        accept_check_q <= 1'b0;
      end

      // Decision bounds
      if (bvr_pe_verdict_vld_i && !bvr_pe_group_flag_i)
        pass_verdict_q <= (bvr_pe_verdict_i == VERDICT_B);
      if (bvr_opt_group_start_o && bvr_opt_group_first_o) begin
        decision_open_q  <= 1'b1;
        decision_edges_q <= opt_member;
        a_ref_q          <= live_all;
        b_seen_q         <= '0;
      end else if (bvr_opt_group_abort_o) begin
        decision_open_q <= 1'b0;
      end else if (opt_decided) begin
        decision_open_q <= 1'b0;
        accept_due_q    <= pass_verdict_q;
      end
      // An abort between boundaries restores A at the next one
      if (boundary_q) restore_due_q <= 1'b0;
      else if (bvr_opt_group_abort_o) restore_due_q <= 1'b1;
      if (bvr_dpwm_period_i && accept_due_q) begin
        accept_due_q   <= 1'b0;
        accept_check_q <= 1'b1;
      end
    end
  end

  a_no_move_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_q |-> &move_ok)
  else $error("dead times %b moved inside a decision", ~move_ok);

  // ---------------------------------------------------------------------------
  // Per-edge range
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < 6; p++) begin : g_phase
    wire [7:0] live_lh = bvr_opt_dt_lh_o[p*8+:8];
    wire [7:0] live_hl = bvr_opt_dt_hl_o[p*8+:8];
    wire [7:0] floor_lh = bvr_opt_floor_lh_o[p*8+:8];
    wire [7:0] floor_hl = bvr_opt_floor_hl_o[p*8+:8];

    a_floor_max :
    assert property (@(posedge clk) disable iff (!rst_n) floor_lh <= DT_MAX && floor_hl <= DT_MAX);

    a_live_range_lh :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_lh <= DT_MAX && live_lh >= floor_lh && live_lh >= HARD_FLOOR);

    a_live_range_hl :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_hl <= DT_MAX && live_hl >= floor_hl && live_hl >= HARD_FLOOR);

    // A held phase gets no floor raise
    a_held_phase_no_raise :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_boundary_q[p] |-> floor_lh == floor_lh_q[p*8+:8] && floor_hl == floor_hl_q[p*8+:8]);

    // Only the edges an event backs off get a floor raise
    a_floor_kept_lh :
    assert property (@(posedge clk) disable iff (!rst_n)
        floor_kept_q[2*p] |-> floor_lh == floor_lh_q[p*8+:8]);

    a_floor_kept_hl :
    assert property (@(posedge clk) disable iff (!rst_n)
        floor_kept_q[2*p+1] |-> floor_hl == floor_hl_q[p*8+:8]);

    // Hardware only raises a floor
    a_floor_lowered_by_sw_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        !floor_wr_q[p] |-> floor_lh >= floor_lh_q[p*8+:8] && floor_hl >= floor_hl_q[p*8+:8]);
  end

endmodule

bind bvr_dtopt bvr_dtopt_chk #(.RAILS(RAILS)) u_dtopt_chk (.*);
