// =============================================================================
// fv_dtopt_move.sv : optimizer moves one group, back-offs one phase
// =============================================================================

module fv_dtopt_move #(
    parameter integer RAILS = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             period,
    input wire [      5:0] dt_wr,
    input wire [      5:0] floor_wr,
    input wire [      5:0] shoot,
    input wire [      5:0] shoot_hold,
    input wire [     47:0] live_lh,
    input wire [     47:0] live_hl,
    input wire [     47:0] floor_lh,
    input wire [     47:0] floor_hl,
    input wire [RAILS-1:0] band_load,
    input wire [     11:0] opt_wr,
    input wire [     11:0] member,
    input wire             group_start,
    input wire             group_first,
    input wire             group_abort,
    input wire [     11:0] pending_backoff,
    input wire             result,
    input wire             group_flag,
    input wire             pair_flag,
    input wire             pair_done,
    input wire [      1:0] verdict,
    input wire [      3:0] reruns
);

  localparam [11:0] LH_EDGES = 12'b0101_0101_0101;
  localparam [11:0] HL_EDGES = 12'b1010_1010_1010;
  localparam [11:0] RAIL1_EDGES = (RAILS > 1) ? 12'hF00 : 12'h000;
  localparam [1:0] VERDICT_B = 2'd1;

  // Optimizer control states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SELECT = 4'd1;
  localparam [3:0] ST_PREP = 4'd2;
  localparam [3:0] ST_CHECK = 4'd3;
  localparam [3:0] ST_RUN = 4'd4;
  localparam [3:0] ST_DECIDE = 4'd5;
  localparam [3:0] ST_LOAD = 4'd6;
  localparam [3:0] ST_WAIT = 4'd7;
  localparam [3:0] ST_DROP = 4'd8;

  wire [ 3:0] ctrl_state = u_ctrl.state_q;
  wire [11:0] ctrl_member = u_ctrl.member_q;
  wire [11:0] ctrl_in_b = u_ctrl.in_b_q;
  wire        ctrl_accept = u_ctrl.accept_pend_q;
  wire        ctrl_open = u_ctrl.open_q;
  wire [ 3:0] ctrl_reruns = u_ctrl.reruns_q;
  wire [ 1:0] ctrl_verdict = u_ctrl.verdict_q;
  wire [95:0] ctrl_a = u_ctrl.a_q;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* if (first_q) assume (!rst_n);

  // Boundaries come from the period counter, so a group is prepared between
  // two of them. Only a spacing of 8 cycles is taken, well below the period.
  reg [3:0] gap_q;

  always @(posedge clk) begin
    if (!rst_n) gap_q <= 4'd15;
    else if (period) gap_q <= 4'd0;
    else if (gap_q != 4'd15) gap_q <= gap_q + 4'd1;
  end

  always @* if (period) assume (gap_q >= 4'd7);

  // ---------------------------------------------------------------------------
  // Group of the running decision
  // ---------------------------------------------------------------------------
  // Every group of a decision runs on edges of its first group.
  reg [11:0] group_q;

  always @(posedge clk) begin
    if (!rst_n) group_q <= 12'd0;
    else if (group_start) group_q <= member;
  end

  wire [11:0] group = group_start ? member : group_q;

  function automatic legal_group(input [11:0] edges);
    legal_group = (edges != 12'd0) &&
        (((edges & RAIL1_EDGES) == 12'd0) || ((edges & ~RAIL1_EDGES) == 12'd0)) &&
        (((edges & (edges - 12'd1)) == 12'd0) || ((edges & LH_EDGES) == 12'd0) ||
         ((edges & HL_EDGES) == 12'd0));
  endfunction

  // ---------------------------------------------------------------------------
  // Events and the store one cycle after a boundary
  // ---------------------------------------------------------------------------
  // An event counts when its phase is not held, and the boundary that ends
  // its period applies it.
  reg  [ 5:0] events_q;
  reg  [ 5:0] flagged_q;
  reg         applied_q;
  reg  [ 5:0] dt_wr_q;
  reg  [ 5:0] floor_wr_q;
  reg  [11:0] opt_wr_q;
  reg  [RAILS-1:0] band_load_q;
  reg  [47:0] live_lh_q;
  reg  [47:0] live_hl_q;
  reg  [47:0] floor_lh_q;
  reg  [47:0] floor_hl_q;

  wire [ 5:0] event_now = shoot & ~shoot_hold;
  wire [ 5:0] events = events_q | event_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_q  <= 6'd0;
      flagged_q <= 6'd0;
      applied_q <= 1'b0;
    end else begin
      events_q  <= period ? 6'd0 : events;
      flagged_q <= events;
      applied_q <= period;
    end
    dt_wr_q     <= dt_wr;
    floor_wr_q  <= floor_wr;
    opt_wr_q    <= opt_wr;
    band_load_q <= band_load;
    live_lh_q   <= live_lh;
    live_hl_q   <= live_hl;
    floor_lh_q  <= floor_lh;
    floor_hl_q  <= floor_hl;
  end

  // ---------------------------------------------------------------------------
  // Decisions from the estimator's results
  // ---------------------------------------------------------------------------
  // A group is in flight from its start to its result or abort. A flagged
  // result finding RERUNS reruns already run drops the decision, and an
  // unflagged pair result with B better ends it with a move that lands by the
  // next start.
  reg        flight_q;
  reg  [3:0] rerun_count_q;
  reg        dropped_q;
  reg        verdict_b_q;
  reg        flight_edge_q;
  reg        verdict_b_edge_q;

  wire       flight = (group_start || flight_q) && !group_abort;
  wire       taken = flight && result;
  wire       flagged_result = taken && (group_flag || pair_flag);
  wire [3:0] rerun_count = (group_start && group_first) ? 4'd0 : rerun_count_q;
  wire       limit_drop = flagged_result && (rerun_count >= reruns);
  wire       verdict_b = taken && !group_flag && !pair_flag && pair_done && (verdict == VERDICT_B);

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_q         <= 1'b0;
      rerun_count_q    <= 4'd0;
      dropped_q        <= 1'b0;
      verdict_b_q      <= 1'b0;
      flight_edge_q    <= 1'b0;
      verdict_b_edge_q <= 1'b0;
    end else begin
      flight_q         <= flight && !result;
      rerun_count_q    <= (flagged_result && !limit_drop) ? rerun_count + 4'd1 : rerun_count;
      dropped_q        <= limit_drop || (dropped_q && !group_start);
      verdict_b_q      <= verdict_b || (verdict_b_q && !group_start);
      flight_edge_q    <= flight;
      verdict_b_edge_q <= verdict_b_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < 6; p = p + 1) begin : g_phase
      localparam integer RAIL = (RAILS > 1 && p >= 4) ? 1 : 0;

      wire [7:0] lh = live_lh[p*8+:8];
      wire [7:0] hl = live_hl[p*8+:8];
      wire [7:0] lh_before = live_lh_q[p*8+:8];
      wire [7:0] hl_before = live_hl_q[p*8+:8];
      wire       quiet = !dt_wr_q[p] && !floor_wr_q[p] && !band_load_q[RAIL];

      // Values at rest, which only a write, a band load, a back-off or the
      // move of a decision with B better may change
      reg  [7:0] rest_lh_q;
      reg  [7:0] rest_hl_q;
      wire       outside = !quiet || flagged_q[p];

      always @(posedge clk) begin
        if (!rst_n) begin
          rest_lh_q <= lh;
          rest_hl_q <= hl;
        end else if (applied_q) begin
          if (outside || (opt_wr_q[2*p] && verdict_b_edge_q)) rest_lh_q <= lh;
          if (outside || (opt_wr_q[2*p+1] && verdict_b_edge_q)) rest_hl_q <= hl;
        end
      end

      // Rest values equal A while the group runs and while the edge is at B,
      // and the live value otherwise
      wire       in_b_lh = ctrl_in_b[2*p];
      wire       in_b_hl = ctrl_in_b[2*p+1];
      wire       running = (ctrl_state == ST_CHECK) || (ctrl_state == ST_RUN);
      wire [7:0] a_lh = ctrl_a[16*p+:8];
      wire [7:0] a_hl = ctrl_a[16*p+8+:8];
      wire       a_lh_ok = (rest_lh_q == a_lh) && (a_lh <= 8'd205) && (a_lh >= 8'd10) &&
                           (a_lh >= floor_lh[p*8+:8]);
      wire       a_hl_ok = (rest_hl_q == a_hl) && (a_hl <= 8'd205) && (a_hl >= 8'd10) &&
                           (a_hl >= floor_hl[p*8+:8]);

      always @* begin
        if (rst_n && !first_q) begin
          if (in_b_lh || (running && ctrl_member[2*p])) assert (a_lh_ok);
          if (in_b_hl || (running && ctrl_member[2*p+1])) assert (a_hl_ok);
          if (!applied_q && !in_b_lh) assert (rest_lh_q == lh);
          if (!applied_q && !in_b_hl) assert (rest_hl_q == hl);
        end
      end

      // Outside a group in flight, a move of a quiet edge restores its rest
      // value unless a decision has just ended with B better
      always @* begin
        if (rst_n && !first_q && applied_q && !outside && !flight_edge_q &&
            !verdict_b_edge_q) begin
          if (opt_wr_q[2*p]) assert (lh == rest_lh_q);
          if (opt_wr_q[2*p+1]) assert (hl == rest_hl_q);
        end
      end

      // A store change that no move, load or write explains belongs to a
      // flagging phase
      always @* begin
        if (rst_n && !first_q && applied_q) begin
          if (quiet && !opt_wr_q[2*p] && lh != lh_before) assert (flagged_q[p]);
          if (quiet && !opt_wr_q[2*p+1] && hl != hl_before) assert (flagged_q[p]);
          if (!floor_wr_q[p] && floor_lh[p*8+:8] != floor_lh_q[p*8+:8]) assert (flagged_q[p]);
          if (!floor_wr_q[p] && floor_hl[p*8+:8] != floor_hl_q[p*8+:8]) assert (flagged_q[p]);
        end
      end
    end
  endgenerate

  always @* begin
    if (rst_n && !first_q) begin
      if (group_start) assert (legal_group(member));
      if (group_start && !group_first) assert ((member & ~group_q) == 12'd0);
      if (group_start && dropped_q) assert (group_first);
      assert ((opt_wr & ~group) == 12'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the optimizer control
  // ---------------------------------------------------------------------------
  // Proved with the properties, they close the induction step.
  wire        preparing = (ctrl_state == ST_SELECT || ctrl_state == ST_LOAD ||
                           ctrl_state == ST_PREP || ctrl_state == ST_CHECK);

  integer i;

  always @* begin
    if (rst_n && !first_q) begin
      if (ctrl_state == ST_RUN || ctrl_state == ST_DECIDE || ctrl_state == ST_WAIT ||
          ctrl_open || ctrl_accept || ctrl_in_b != 12'd0)
        assert (ctrl_member == group);
      if (group_q != 12'd0) assert (legal_group(group_q));
      if (ctrl_accept) assert (ctrl_state == ST_IDLE);
      if (preparing) assert (ctrl_in_b == 12'd0 && !ctrl_accept);
      if (ctrl_state == ST_RUN || ctrl_state == ST_WAIT || ctrl_state == ST_DECIDE)
        assert (ctrl_open);
      assert ((ctrl_in_b & ~ctrl_member) == 12'd0);
      assert (ctrl_in_b == 12'd0 || ctrl_in_b == ctrl_member);
      if (ctrl_member != 12'd0)
        assert (((ctrl_member & RAIL1_EDGES) != 12'd0) == u_ctrl.rail_q);
      assert ((ctrl_state == ST_RUN) == ((group_start || flight_q) && !group_abort));
      if (dropped_q && !group_start)
        assert (!flight_q && (ctrl_state == ST_DROP || !ctrl_open));
      if (ctrl_state == ST_DROP) assert (dropped_q);
      if (verdict_b_q && !group_start)
        assert (!flight_q && !dropped_q && ctrl_state != ST_WAIT);
      if (ctrl_state == ST_SELECT) assert (gap_q == 4'd0);
      if (ctrl_state == ST_LOAD) assert (gap_q == 4'd1);
      if (ctrl_state == ST_PREP) assert (gap_q == 4'd2);
      if (ctrl_state == ST_CHECK) assert (gap_q == 4'd3);
      if (ctrl_open && !(group_start && group_first)) assert (rerun_count_q == ctrl_reruns);
      if (ctrl_accept || (ctrl_state == ST_DECIDE && ctrl_verdict == VERDICT_B))
        assert (verdict_b_q);
      for (i = 0; i < 6; i = i + 1) begin
        assert ((pending_backoff[2*i] || pending_backoff[2*i+1]) == events_q[i]);
        assert (floor_lh[i*8+:8] <= 8'd205 && floor_hl[i*8+:8] <= 8'd205);
        assert (live_lh[i*8+:8] <= 8'd205 && live_lh[i*8+:8] >= floor_lh[i*8+:8]);
        assert (live_hl[i*8+:8] <= 8'd205 && live_hl[i*8+:8] >= floor_hl[i*8+:8]);
        assert (live_lh[i*8+:8] >= 8'd10 && live_hl[i*8+:8] >= 8'd10);
      end
    end
  end

endmodule

bind bvr_dtopt fv_dtopt_move #(
    .RAILS(RAILS)
) u_fv_dtopt_move (
    .clk        (clk),
    .rst_n      (rst_n),
    .period     (bvr_dpwm_period_i),
    .dt_wr      (bvr_regs_dt_wr_i),
    .floor_wr   (bvr_regs_floor_wr_i),
    .shoot      (bvr_prot_shoot_i),
    .shoot_hold (shoot_hold_q),
    .live_lh    (bvr_opt_dt_lh_o),
    .live_hl    (bvr_opt_dt_hl_o),
    .floor_lh   (bvr_opt_floor_lh_o),
    .floor_hl   (bvr_opt_floor_hl_o),
    .band_load  (band_load),
    .opt_wr     (opt_wr),
    .member     (opt_member),
    .group_start(bvr_opt_group_start_o),
    .group_first(bvr_opt_group_first_o),
    .group_abort(bvr_opt_group_abort_o),
    .pending_backoff(pend_edge_q),
    .result(bvr_pe_verdict_vld_i),
    .group_flag(bvr_pe_group_flag_i),
    .pair_flag(bvr_pe_pair_flag_i),
    .pair_done(bvr_pe_pair_done_i),
    .verdict(bvr_pe_verdict_i),
    .reruns(bvr_regs_opt_reruns_i)
);
