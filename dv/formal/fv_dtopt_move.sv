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
    input wire [     11:0] pending_backoff
);

  localparam [11:0] LH_EDGES = 12'b0101_0101_0101;
  localparam [11:0] HL_EDGES = 12'b1010_1010_1010;
  localparam [11:0] RAIL1_EDGES = (RAILS > 1) ? 12'hF00 : 12'h000;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* if (first_q) assume (!rst_n);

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
      assert ((opt_wr & ~group) == 12'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the optimizer control
  // ---------------------------------------------------------------------------
  // Proved with the properties, they close the induction step.
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SELECT = 3'd1;
  localparam [2:0] ST_PREP = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DECIDE = 3'd5;
  localparam [2:0] ST_LOAD = 3'd6;
  localparam [2:0] ST_WAIT = 3'd7;

  wire [ 2:0] ctrl_state = u_ctrl.state_q;
  wire [11:0] ctrl_member = u_ctrl.member_q;
  wire [11:0] ctrl_in_b = u_ctrl.in_b_q;
  wire        ctrl_accept = u_ctrl.accept_pend_q;
  wire        ctrl_open = u_ctrl.open_q;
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
      for (i = 0; i < 6; i = i + 1) begin
        if (pending_backoff[2*i] || pending_backoff[2*i+1]) assert (events_q[i]);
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
    .pending_backoff(pend_edge_q)
);
