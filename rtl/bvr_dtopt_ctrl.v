// =============================================================================
// bvr_dtopt_ctrl.v : perturb-and-observe sequencing and step control
// =============================================================================

module bvr_dtopt_ctrl #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire period_i,

    // Configuration
    input wire        enable_i,
    input wire [15:0] settle_i,
    input wire [ 7:0] step_start_i,
    input wire [ 7:0] step_max_i,
    input wire [ 7:0] trim_max_i,
    input wire [ 3:0] pairs_i,
    input wire [ 3:0] pairs_max_i,
    input wire [ 3:0] reruns_i,
    input wire [ 7:0] conv_count_i,

    // Rails and store
    input wire [RAILS*2-1:0] rail_state_i,
    input wire [        5:0] phase_on_i,
    input wire [  RAILS-1:0] band_load_i,
    input wire [       95:0] live_i,
    input wire [       95:0] floor_i,
    input wire [        5:0] sw_dt_wr_i,
    input wire [        5:0] sw_floor_wr_i,
    input wire [        5:0] shoot_i,

    // Estimator
    input wire       pe_busy_i,
    input wire       pe_apply_b_i,
    input wire       pe_apply_a_i,
    input wire       pe_flag_i,
    input wire       pe_win_done_i,
    input wire       pe_win_flag_i,
    input wire       pe_result_i,
    input wire       pe_group_flag_i,
    input wire       pe_pair_done_i,
    input wire       pe_pair_flag_i,
    input wire [1:0] pe_verdict_i,

    // Moves into the store
    output wire [11:0] opt_wr_o,
    output wire [95:0] opt_val_o,
    output wire [11:0] learn_wr_o,
    output wire [11:0] short_o,
    output wire [11:0] member_o,
    output wire        use_b_o,
    output wire        frozen_o,

    // Estimator handshake and status
    output wire             group_start_o,
    output wire             group_order_o,
    output wire             group_first_o,
    output wire             group_abort_o,
    output wire             group_rail_o,
    output wire             group_type_o,
    output wire [     11:0] group_delta_o,
    output wire             decided_o,
    output wire [RAILS-1:0] converged_o,
    output wire [RAILS-1:0] trim_settled_o,
    output wire [RAILS-1:0] stalled_o,
    output wire [     15:0] decisions_o,
    output wire [     15:0] drops_o,
    output wire [      4:0] group_o,
    output wire [      7:0] step_o
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DT_W = BVR_DT_W;
  localparam integer EDGES = BVR_EDGES;
  localparam integer GROUPS = 2 * RAILS + EDGES;
  localparam integer SLOT_W = 4;
  localparam integer EDGE_W = 4;
  localparam integer STEP_W = 8;
  localparam integer RUN_W = 8;
  localparam integer SETTLE_W = 16;
  localparam integer COUNT_W = 16;
  localparam integer PAIR_W = 4;
  localparam integer RERUN_W = 4;
  localparam integer STALL_W = 8;
  localparam integer DIFF_W = DT_W + 1;
  localparam integer DELTA_W = 12;

  localparam [DT_W-1:0] DT_MAX = BVR_DT_MAX[DT_W-1:0];
  localparam [DT_W-1:0] HARD_FLOOR = BVR_DT_HARD_FLOOR[DT_W-1:0];

  // Edge e is phase e/2, low-to-high for even e and high-to-low for odd e
  localparam [EDGES-1:0] LH_EDGES = 12'b0101_0101_0101;
  localparam [EDGES-1:0] HL_EDGES = 12'b1010_1010_1010;
  localparam [EDGES-1:0] RAIL0_EDGES = (RAILS > 1) ? 12'b0000_1111_1111 : 12'b1111_1111_1111;
  localparam [EDGES-1:0] RAIL1_EDGES = (RAILS > 1) ? 12'b1111_0000_0000 : 12'b0000_0000_0000;

  localparam integer TRIM_SLOT = 2 * RAILS;
  localparam [SLOT_W-1:0] TRIM_BASE = TRIM_SLOT[SLOT_W-1:0];
  localparam [EDGE_W:0] EDGE_COUNT = 5'd12;
  localparam [EDGE_W-1:0] LAST_EDGE = 4'd11;
  localparam [EDGES-1:0] ONE_EDGE = 12'b0000_0000_0001;

  localparam [1:0] VERDICT_B = 2'd1;
  localparam [1:0] VERDICT_A = 2'd2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SELECT = 3'd1;
  localparam [2:0] ST_PREP = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DECIDE = 3'd5;
  localparam [2:0] ST_LOAD = 3'd6;
  localparam [2:0] ST_WAIT = 3'd7;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic [EDGES-1:0] rail_edges;
    input rail;
    begin
      rail_edges = rail ? RAIL1_EDGES : RAIL0_EDGES;
    end
  endfunction

  function automatic integer slot_rail;
    input integer slot;
    begin
      if (slot < 2 * RAILS) slot_rail = slot >> 1;
      else slot_rail = (RAILS > 1 && ((slot - 2 * RAILS) >> 1) >= 4) ? 1 : 0;
    end
  endfunction

  // First set bit of mask at or after start, wrapping; start when mask is empty
  function automatic [EDGE_W-1:0] first_from;
    input [EDGES-1:0] mask;
    input [EDGE_W-1:0] start;
    reg [EDGE_W:0] index;
    reg found;
    integer offset;
    begin
      first_from = start;
      found      = 1'b0;
      for (offset = 0; offset < EDGES; offset = offset + 1) begin
        index = {1'b0, start} + offset[EDGE_W:0];
        if (index >= EDGE_COUNT) index = index - EDGE_COUNT;
        if (!found && mask[index[EDGE_W-1:0]]) begin
          found      = 1'b1;
          first_from = index[EDGE_W-1:0];
        end
      end
    end
  endfunction

  function automatic [EDGE_W-1:0] next_edge;
    input [EDGE_W-1:0] edge_index;
    begin
      next_edge = (edge_index == LAST_EDGE) ? {EDGE_W{1'b0}} : edge_index + 1'b1;
    end
  endfunction

  function automatic [STEP_W-1:0] double_step;
    input [STEP_W-1:0] step;
    input [STEP_W-1:0] limit;
    reg [STEP_W:0] twice;
    begin
      twice       = {step, 1'b0};
      double_step = (twice > {1'b0, limit}) ? limit : twice[STEP_W-1:0];
    end
  endfunction

  // Non-member edges hold B equal to A, so the six edges of the group's type
  // are enough. A three-level tree keeps the check cycle short.
  function automatic [DELTA_W-1:0] type_delta;
    input [EDGES*DT_W-1:0] a;
    input [EDGES*DT_W-1:0] b;
    input type_hl;
    reg [DIFF_W-1:0] diff[0:5];
    reg [DELTA_W-1:0] pair_sum[0:2];
    integer p;
    begin
      for (p = 0; p < 6; p = p + 1) begin
        diff[p] = {1'b0, b[(2*p+type_hl)*DT_W+:DT_W]} - {1'b0, a[(2*p+type_hl)*DT_W+:DT_W]};
      end
      for (p = 0; p < 3; p = p + 1) begin
        pair_sum[p] = {{(DELTA_W - DIFF_W) {diff[2*p][DIFF_W-1]}}, diff[2*p]} +
            {{(DELTA_W - DIFF_W) {diff[2*p+1][DIFF_W-1]}}, diff[2*p+1]};
      end
      type_delta = pair_sum[0] + pair_sum[1] + pair_sum[2];
    end
  endfunction

  // ===========================================================================
  // Rail readiness
  // ===========================================================================
  wire [EDGES-1:0] active_now = {
    {2{phase_on_i[5]}},
    {2{phase_on_i[4]}},
    {2{phase_on_i[3]}},
    {2{phase_on_i[2]}},
    {2{phase_on_i[1]}},
    {2{phase_on_i[0]}}
  };
  wire [STEP_W-1:0] step_first = (step_start_i == 8'd0) ? 8'd1 : step_start_i;
  wire [STEP_W-1:0] common_limit = (step_max_i == 8'd0) ? 8'd1 : step_max_i;
  wire [STEP_W-1:0] trim_limit = (trim_max_i == 8'd0) ? 8'd1 : trim_max_i;
  wire [PAIR_W-1:0] pair_limit = (pairs_i == 4'd0) ? 4'd1 : pairs_i;
  wire [PAIR_W-1:0] long_limit = (pairs_max_i > pair_limit) ? pairs_max_i : pair_limit;

  reg [SETTLE_W-1:0] settle_q[0:RAILS-1];
  reg [RAILS-1:0] regulate;
  reg [RAILS-1:0] ready;
  reg [RAILS-1:0] reinit;
  reg [RAILS-1:0] ready_q;
  reg [EDGES-1:0] active_q;

  integer rail_index;
  integer rail_count;

  always @(*) begin
    for (rail_index = 0; rail_index < RAILS; rail_index = rail_index + 1) begin
      regulate[rail_index] = (rail_state_i[2*rail_index+:2] == BVR_RAIL_REGULATE);
      ready[rail_index] = enable_i && regulate[rail_index] && (settle_q[rail_index] >= settle_i) &&
          (|(active_now & rail_edges(rail_index[0])));
      reinit[rail_index] = period_i && (!enable_i || !regulate[rail_index] || band_load_i[rail_index]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rail_count = 0; rail_count < RAILS; rail_count = rail_count + 1) begin
        settle_q[rail_count] <= {SETTLE_W{1'b0}};
      end
      ready_q  <= {RAILS{1'b0}};
      active_q <= {EDGES{1'b0}};
    end else if (period_i) begin
      for (rail_count = 0; rail_count < RAILS; rail_count = rail_count + 1) begin
        if (!regulate[rail_count]) settle_q[rail_count] <= {SETTLE_W{1'b0}};
        else if (settle_q[rail_count] != {SETTLE_W{1'b1}})
          settle_q[rail_count] <= settle_q[rail_count] + 1'b1;
      end
      ready_q  <= ready;
      active_q <= active_now;
    end
  end

  // ===========================================================================
  // Freeze on flagged windows
  // ===========================================================================
  reg  freeze_q;
  wire frozen = freeze_q | pe_flag_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_q <= 1'b0;
    end else if (pe_flag_i || (pe_win_done_i && pe_win_flag_i)) begin
      freeze_q <= 1'b1;
    end else if (pe_win_done_i) begin
      freeze_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Group state, one slot per group
  // ===========================================================================
  // A fresh slot reads as the start step, direction shorter and no history,
  // so the start step register needs no copy at reset.
  reg [GROUPS-1:0] fresh_q;
  reg [STEP_W-1:0] step_q[0:GROUPS-1];
  reg [GROUPS-1:0] down_q;
  reg [GROUPS-1:0] early_q;
  reg [GROUPS-1:0] counting_q;
  reg [GROUPS-1:0] moved_q;
  reg [RUN_W-1:0] run_q[0:GROUPS-1];
  reg [GROUPS-1:0] conv_q;

  // Per-rail sequence
  reg [RAILS-1:0] common_q;
  reg [RAILS-1:0] cm_hl_q;
  reg [EDGE_W-1:0] trim_ptr_q[0:RAILS-1];
  reg turn_q;

  // Group in hand
  reg [2:0] state_q;
  reg rail_q;
  reg [SLOT_W-1:0] slot_q;
  reg [EDGE_W-1:0] edge_q;
  reg [4:0] code_q;
  reg [EDGES-1:0] member_q;
  reg [STEP_W-1:0] step_cur_q;
  reg down_cur_q;
  reg early_cur_q;
  reg counting_cur_q;
  reg moved_cur_q;
  reg [RUN_W-1:0] run_cur_q;
  reg [EDGES*DT_W-1:0] a_q;
  reg [EDGES*DT_W-1:0] b_q;
  reg [EDGES-1:0] in_b_q;
  reg accept_pend_q;
  reg [1:0] verdict_q;
  reg start_q;
  reg abort_q;

  // Decision in hand
  reg open_q;
  reg order_q;
  reg first_q;
  reg [PAIR_W-1:0] pairs_q;
  reg [RERUN_W-1:0] reruns_q;
  reg drop_q;
  reg [DELTA_W-1:0] delta_q;
  reg held_q;
  reg [COUNT_W-1:0] decisions_q;
  reg [COUNT_W-1:0] drops_q;
  reg [RAILS-1:0] trim_settled_q;
  reg [STALL_W-1:0] stall_count_q[0:RAILS-1];
  reg [RAILS-1:0] stalled_q;

  // Trim groups have their own largest step
  wire is_trim = (slot_q >= TRIM_BASE);
  wire [STEP_W-1:0] step_limit = is_trim ? trim_limit : common_limit;
  wire [STEP_W-1:0] step_fresh = (is_trim && step_first > trim_limit) ? trim_limit : step_first;

  // Common mode at its largest step pools up to PAIRS_MAX pairs
  wire long_pool = !is_trim && (step_cur_q >= common_limit);
  wire [PAIR_W-1:0] pool_limit = long_pool ? long_limit : pair_limit;

  // ===========================================================================
  // Selection
  // ===========================================================================
  wire rail_pick = (RAILS > 1) ? (ready_q[turn_q] ? turn_q : ~turn_q) : 1'b0;
  wire [EDGES-1:0] pick_edges = active_q & rail_edges(rail_pick);
  wire [EDGE_W-1:0] pick_edge = first_from(pick_edges, trim_ptr_q[rail_pick]);
  wire pick_common = common_q[rail_pick];
  wire pick_hl = cm_hl_q[rail_pick];
  wire [SLOT_W-1:0] pick_slot = pick_common ? {2'b00, rail_pick, pick_hl} : TRIM_BASE + pick_edge;
  wire [     EDGES-1:0] pick_member = pick_common ?
      (pick_edges & (pick_hl ? HL_EDGES : LH_EDGES)) : (ONE_EDGE << pick_edge);

  // ===========================================================================
  // B settings, one move per member edge
  // ===========================================================================
  reg [EDGES*DT_W-1:0] b_next;
  reg [EDGES-1:0] moving;
  reg [EDGES-1:0] shorter;
  reg [EDGES-1:0] pinned;

  integer e;

  always @(*) begin
    for (e = 0; e < EDGES; e = e + 1) begin : b_calc
      reg [DT_W:0] low;
      reg [DT_W:0] sum;
      reg [DT_W:0] diff;
      low  = (floor_i[e*DT_W+:DT_W] > HARD_FLOOR) ? {1'b0, floor_i[e*DT_W+:DT_W]} :
          {1'b0, HARD_FLOOR};
      sum = {1'b0, live_i[e*DT_W+:DT_W]} + {1'b0, step_cur_q};
      diff = {1'b0, live_i[e*DT_W+:DT_W]} - {1'b0, step_cur_q};
      if (!member_q[e]) b_next[e*DT_W+:DT_W] = live_i[e*DT_W+:DT_W];
      else if (down_cur_q)
        b_next[e*DT_W+:DT_W] = (diff[DT_W] || diff < low) ? low[DT_W-1:0] : diff[DT_W-1:0];
      else b_next[e*DT_W+:DT_W] = (sum > {1'b0, DT_MAX}) ? DT_MAX : sum[DT_W-1:0];
      // At 205 with the floor at 205, so clamped in both directions
      pinned[e]  = !member_q[e] || (live_i[e*DT_W+:DT_W] == DT_MAX && low == {1'b0, DT_MAX});
      moving[e]  = member_q[e] && (b_q[e*DT_W+:DT_W] != a_q[e*DT_W+:DT_W]);
      shorter[e] = b_q[e*DT_W+:DT_W] < a_q[e*DT_W+:DT_W];
    end
  end

  // ===========================================================================
  // Decision end and clamp skip
  // ===========================================================================
  // A decision holds its A and B, so a later group of it never finds B equal
  // to A and a clamp skip only happens at a decision's first group.
  wire               skip = (state_q == ST_CHECK) && !(|moving);
  wire               decided = (state_q == ST_DECIDE) && !drop_q;
  wire               dropped = (state_q == ST_DECIDE) && drop_q;
  wire               group_done = skip || decided || dropped;

  // ===========================================================================
  // Summed B - A of the group, formed with the start
  // ===========================================================================
  wire               group_type = code_q[0];
  wire [DELTA_W-1:0] delta_next = type_delta(a_q, b_q, group_type);

  // ===========================================================================
  // Decision arithmetic for the group in hand
  // ===========================================================================
  reg  [ STEP_W-1:0] new_step;
  reg                new_down;
  reg                new_early;
  reg                new_counting;
  reg                new_moved;
  reg  [  RUN_W-1:0] new_run;
  reg                new_conv;
  wire [  RUN_W-1:0] run_inc = (run_cur_q == {RUN_W{1'b1}}) ? run_cur_q : run_cur_q + 1'b1;

  always @(*) begin
    new_step     = step_cur_q;
    new_down     = down_cur_q;
    new_early    = early_cur_q;
    new_counting = counting_cur_q;
    new_moved    = moved_cur_q;
    new_run      = run_cur_q;
    if (skip) begin
      // Clamp skip: reverse only
      new_down  = ~down_cur_q;
      new_moved = 1'b0;
    end else if (dropped) begin
      // Rerun limit: smaller step, no reversal, convergence count kept
      new_step = (step_cur_q > 8'd1) ? {1'b0, step_cur_q[STEP_W-1:1]} : 8'd1;
    end else if (verdict_q == VERDICT_B) begin
      if (moved_cur_q) new_step = double_step(step_cur_q, step_limit);
      new_moved = 1'b1;
      new_run   = {RUN_W{1'b0}};
    end else if (verdict_q == VERDICT_A || !early_cur_q || step_cur_q >= step_limit) begin
      // Inconclusive after the first reversal, or at the largest step, is
      // taken as a reversal, or a step straddling the minimum or a flat loss
      // would repeat one setting unchanged.
      new_step     = (step_cur_q > 8'd1) ? {1'b0, step_cur_q[STEP_W-1:1]} : 8'd1;
      new_down     = ~down_cur_q;
      new_early    = 1'b0;
      new_moved    = 1'b0;
      new_counting = 1'b1;
      new_run      = counting_cur_q ? run_inc : {{(RUN_W - 1) {1'b0}}, 1'b1};
    end else begin
      new_step = double_step(step_cur_q, step_limit);
    end
    // A group clamped both ways has nowhere left to go
    if (skip) new_conv = conv_q[slot_q] || held_q;
    else if (dropped) new_conv = conv_q[slot_q];
    else new_conv = new_counting && (new_run >= conv_count_i);
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  wire start_ok = enable_i && (|ready) && !frozen && !pe_busy_i;
  wire next_ok = enable_i && (RAILS > 1 ? ready[rail_q] : ready[0]) && !frozen && !pe_busy_i;
  wire [EDGES-1:0] sw_edges = {
    {2{sw_dt_wr_i[5] | sw_floor_wr_i[5]}},
    {2{sw_dt_wr_i[4] | sw_floor_wr_i[4]}},
    {2{sw_dt_wr_i[3] | sw_floor_wr_i[3]}},
    {2{sw_dt_wr_i[2] | sw_floor_wr_i[2]}},
    {2{sw_dt_wr_i[1] | sw_floor_wr_i[1]}},
    {2{sw_dt_wr_i[0] | sw_floor_wr_i[0]}}
  };

  // OPT_EN goes live at a boundary and is seen from the next cycle, so a
  // clear drops the decision at once and the restore of A waits for the next
  // boundary. The other events are boundary events.
  wire drop_now = !enable_i || (period_i && ((|shoot_i) || (|(sw_edges & member_q)) ||
      (RAILS > 1 ? band_load_i[rail_q] : band_load_i[0]) ||
      !(RAILS > 1 ? regulate[rail_q] : regulate[0])));
  wire last_pair = (pairs_q + 1'b1) >= pool_limit;
  wire result_flag = pe_group_flag_i || pe_pair_flag_i;

  // Boundary moves
  reg [EDGES-1:0] opt_wr;
  reg use_b;
  reg [EDGES-1:0] learn_wr;

  always @(*) begin
    opt_wr   = {EDGES{1'b0}};
    use_b    = 1'b0;
    learn_wr = {EDGES{1'b0}};
    if (period_i) begin
      if (state_q == ST_RUN && !drop_now) begin
        if (pe_apply_b_i && !frozen) begin
          opt_wr = member_q;
          use_b  = 1'b1;
        end else if (pe_apply_a_i || frozen) begin
          opt_wr = in_b_q;
        end
      end else if (accept_pend_q) begin
        opt_wr   = member_q;
        use_b    = 1'b1;
        learn_wr = member_q;
      end else begin
        opt_wr = in_b_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      rail_q         <= 1'b0;
      slot_q         <= {SLOT_W{1'b0}};
      edge_q         <= {EDGE_W{1'b0}};
      code_q         <= 5'd0;
      member_q       <= {EDGES{1'b0}};
      step_cur_q     <= {STEP_W{1'b0}};
      down_cur_q     <= 1'b1;
      early_cur_q    <= 1'b1;
      counting_cur_q <= 1'b0;
      moved_cur_q    <= 1'b0;
      run_cur_q      <= {RUN_W{1'b0}};
      a_q            <= {EDGES * DT_W{1'b0}};
      b_q            <= {EDGES * DT_W{1'b0}};
      in_b_q         <= {EDGES{1'b0}};
      held_q         <= 1'b0;
      accept_pend_q  <= 1'b0;
      verdict_q      <= 2'd0;
      start_q        <= 1'b0;
      abort_q        <= 1'b0;
      open_q         <= 1'b0;
      order_q        <= 1'b0;
      first_q        <= 1'b0;
      pairs_q        <= {PAIR_W{1'b0}};
      reruns_q       <= {RERUN_W{1'b0}};
      drop_q         <= 1'b0;
      delta_q        <= {DELTA_W{1'b0}};
    end else begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
      if (period_i) begin
        accept_pend_q <= 1'b0;
        if (state_q != ST_RUN || drop_now) in_b_q <= {EDGES{1'b0}};
      end

      case (state_q)
        ST_IDLE: begin
          if (period_i && start_ok) state_q <= ST_SELECT;
        end

        // Group in hand and its working state, kept through a decision
        ST_SELECT: begin
          if (!open_q) begin
            rail_q   <= rail_pick;
            slot_q   <= pick_slot;
            edge_q   <= pick_edge;
            code_q   <= pick_common ? {3'b000, rail_pick, pick_hl} : {1'b1, pick_edge};
            member_q <= pick_member;
          end
          state_q <= ST_LOAD;
        end

        ST_LOAD: begin
          if (!open_q) begin
            step_cur_q     <= fresh_q[slot_q] ? step_fresh : step_q[slot_q];
            down_cur_q     <= fresh_q[slot_q] | down_q[slot_q];
            early_cur_q    <= fresh_q[slot_q] | early_q[slot_q];
            counting_cur_q <= ~fresh_q[slot_q] & counting_q[slot_q];
            moved_cur_q    <= ~fresh_q[slot_q] & moved_q[slot_q];
            run_cur_q      <= fresh_q[slot_q] ? {RUN_W{1'b0}} : run_q[slot_q];
          end
          state_q <= ST_PREP;
        end

        ST_PREP: begin
          a_q     <= live_i;
          b_q     <= b_next;
          held_q  <= &pinned;
          state_q <= ST_CHECK;
        end

        ST_CHECK: begin
          delta_q <= delta_next;
          if (|moving) begin
            start_q <= 1'b1;
            first_q <= !open_q;
            state_q <= ST_RUN;
            if (!open_q) begin
              open_q   <= 1'b1;
              order_q  <= 1'b0;
              pairs_q  <= {PAIR_W{1'b0}};
              reruns_q <= {RERUN_W{1'b0}};
            end
          end else begin
            state_q <= ST_IDLE;
          end
        end

        ST_RUN: begin
          if (drop_now) begin
            abort_q <= 1'b1;
            open_q  <= 1'b0;
            state_q <= ST_IDLE;
          end else begin
            if (period_i) begin
              if (pe_apply_b_i && !frozen) in_b_q <= member_q;
              else if (pe_apply_a_i || frozen) in_b_q <= {EDGES{1'b0}};
            end

            // A flagged group runs again in its own order and a flagged
            // pair from its first group, up to RERUNS times
            if (pe_result_i) begin
              if (result_flag) begin
                if (pe_pair_flag_i) order_q <= 1'b0;
                if (reruns_q >= reruns_i) begin
                  verdict_q <= 2'd0;
                  drop_q    <= 1'b1;
                  state_q   <= ST_DECIDE;
                end else begin
                  reruns_q <= reruns_q + 1'b1;
                  state_q  <= ST_WAIT;
                end
              end else begin
                order_q <= ~order_q;
                if (pe_pair_done_i) pairs_q <= pairs_q + 1'b1;
                if (pe_pair_done_i && (pe_verdict_i != 2'd0 || last_pair)) begin
                  verdict_q <= pe_verdict_i;
                  state_q   <= ST_DECIDE;
                end else begin
                  state_q <= ST_WAIT;
                end
              end
            end
          end
        end

        // Between the groups of a decision
        ST_WAIT: begin
          if (drop_now) begin
            open_q  <= 1'b0;
            state_q <= ST_IDLE;
          end else if (period_i && next_ok) begin
            state_q <= ST_SELECT;
          end
        end

        // A drop at the rerun limit ends the decision with no verdict
        ST_DECIDE: begin
          accept_pend_q <= (verdict_q == VERDICT_B);
          drop_q        <= 1'b0;
          open_q        <= 1'b0;
          state_q       <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Slot and sequence updates
  // ---------------------------------------------------------------------------
  integer g;
  integer rail_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q    <= {GROUPS{1'b1}};
      down_q     <= {GROUPS{1'b1}};
      early_q    <= {GROUPS{1'b1}};
      counting_q <= {GROUPS{1'b0}};
      moved_q    <= {GROUPS{1'b0}};
      conv_q     <= {GROUPS{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        step_q[g] <= {STEP_W{1'b0}};
        run_q[g]  <= {RUN_W{1'b0}};
      end
      common_q <= {RAILS{1'b1}};
      cm_hl_q  <= {RAILS{1'b1}};
      for (rail_reset = 0; rail_reset < RAILS; rail_reset = rail_reset + 1) begin
        trim_ptr_q[rail_reset] <= {EDGE_W{1'b0}};
      end
      turn_q <= 1'b0;
    end else begin
      // Write back the group in hand
      if (group_done) begin
        fresh_q[slot_q]    <= 1'b0;
        step_q[slot_q]     <= new_step;
        down_q[slot_q]     <= new_down;
        early_q[slot_q]    <= new_early;
        counting_q[slot_q] <= new_counting;
        moved_q[slot_q]    <= new_moved;
        run_q[slot_q]      <= new_run;
        conv_q[slot_q]     <= new_conv;
        if (RAILS > 1) turn_q <= ~rail_q;
        if (common_q[rail_q]) begin
          cm_hl_q[rail_q] <= ~cm_hl_q[rail_q];
          if (!dropped && new_conv && conv_q[slot_q^1]) common_q[rail_q] <= 1'b0;
        end else begin
          trim_ptr_q[rail_q] <= next_edge(edge_q);
        end
      end

      // Restart a rail that stops, changes band or loses the optimizer
      for (rail_reset = 0; rail_reset < RAILS; rail_reset = rail_reset + 1) begin
        if (reinit[rail_reset]) begin
          for (g = 0; g < GROUPS; g = g + 1) begin
            if (slot_rail(g) == rail_reset) begin
              fresh_q[g] <= 1'b1;
              conv_q[g]  <= 1'b0;
            end
          end
          common_q[rail_reset]   <= 1'b1;
          cm_hl_q[rail_reset]    <= 1'b1;
          trim_ptr_q[rail_reset] <= {EDGE_W{1'b0}};
        end
      end
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================
  wire [EDGES-1:0] trim_conv = conv_q[GROUPS-1:2*RAILS];

  integer rail_status;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decisions_q <= {COUNT_W{1'b0}};
      drops_q <= {COUNT_W{1'b0}};
      trim_settled_q <= {RAILS{1'b0}};
    end else begin
      if (decided && decisions_q != {COUNT_W{1'b1}}) decisions_q <= decisions_q + 1'b1;
      if (dropped && drops_q != {COUNT_W{1'b1}}) drops_q <= drops_q + 1'b1;
      for (rail_status = 0; rail_status < RAILS; rail_status = rail_status + 1) begin
        trim_settled_q[rail_status] <= !common_q[rail_status] &&
            (&(trim_conv | ~(active_q & rail_edges(rail_status[0])))) &&
            (|(active_q & rail_edges(rail_status[0])));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drops in a row per rail
  // ---------------------------------------------------------------------------
  integer rail_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rail_stall = 0; rail_stall < RAILS; rail_stall = rail_stall + 1) begin
        stall_count_q[rail_stall] <= {STALL_W{1'b0}};
      end
      stalled_q <= {RAILS{1'b0}};
    end else begin
      for (rail_stall = 0; rail_stall < RAILS; rail_stall = rail_stall + 1) begin : stall_rail
        reg [STALL_W-1:0] count_next;
        count_next = (stall_count_q[rail_stall] == {STALL_W{1'b1}}) ? stall_count_q[rail_stall] :
            stall_count_q[rail_stall] + 1'b1;
        if (reinit[rail_stall]) begin
          stall_count_q[rail_stall] <= {STALL_W{1'b0}};
          stalled_q[rail_stall]     <= 1'b0;
        end else if (dropped && rail_q == rail_stall[0]) begin
          stall_count_q[rail_stall] <= count_next;
          if (count_next >= conv_count_i) stalled_q[rail_stall] <= 1'b1;
        end else if (decided && rail_q == rail_stall[0]) begin
          stall_count_q[rail_stall] <= {STALL_W{1'b0}};
          stalled_q[rail_stall]     <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign opt_wr_o       = opt_wr;
  assign opt_val_o      = use_b ? b_q : a_q;
  assign learn_wr_o     = learn_wr;
  assign short_o        = in_b_q & shorter;
  assign member_o       = member_q;
  assign use_b_o        = use_b;
  assign frozen_o       = frozen;
  assign group_start_o  = start_q;
  assign group_order_o  = order_q;
  assign group_first_o  = first_q;
  assign group_abort_o  = abort_q;
  assign group_rail_o   = rail_q;
  assign group_type_o   = group_type;
  assign group_delta_o  = delta_q;
  assign decided_o      = decided;
  assign converged_o    = ~common_q;
  assign trim_settled_o = trim_settled_q;
  assign stalled_o      = stalled_q;
  assign decisions_o    = decisions_q;
  assign drops_o        = drops_q;
  assign group_o        = code_q;
  assign step_o         = step_cur_q;

endmodule
