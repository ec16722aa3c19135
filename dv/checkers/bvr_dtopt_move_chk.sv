// =============================================================================
// bvr_dtopt_move_chk.sv : optimizer moves one group, back-offs one phase
// =============================================================================

module bvr_dtopt_move_chk #(
    parameter int RAILS = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             period,
    input logic [      5:0] dt_wr,
    input logic [      5:0] floor_wr,
    input logic [      5:0] shoot,
    input logic [      5:0] shoot_hold,
    input logic [     47:0] live_lh,
    input logic [     47:0] live_hl,
    input logic [     47:0] floor_lh,
    input logic [     47:0] floor_hl,
    input logic [RAILS-1:0] band_load,
    input logic [     11:0] opt_wr,
    input logic [     11:0] member,
    input logic             group_start,
    input logic             group_first,
    input logic             group_abort,
    input logic             result,
    input logic             group_flag,
    input logic             pair_flag,
    input logic             pair_done,
    input logic [      1:0] verdict,
    input logic [      3:0] reruns
);

  localparam logic [1:0] VerdictB = 2'd1;

  // ---------------------------------------------------------------------------
  // Group of the running decision
  // ---------------------------------------------------------------------------
  logic [11:0] group_q;

  wire  [11:0] group = group_start ? member : group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_q <= '0;
    else if (group_start) group_q <= member;
  end

  // Every group of a decision runs on edges of its first group
  one_group_per_decision :
  assert property (@(posedge clk) disable iff (!rst_n) group_start && !group_first |->
      (member & ~group_q) == '0)
  else $error("bvr_dtopt_move_chk: group %03h inside a decision on group %03h", member, group_q);

  moves_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) (|opt_wr) |-> (opt_wr & ~group) == '0)
  else $error("bvr_dtopt_move_chk: move on edges %03h outside the group %03h", opt_wr, group);

  // ---------------------------------------------------------------------------
  // Events and the store one cycle after a boundary
  // ---------------------------------------------------------------------------
  // An event counts when its phase is not held, and the boundary that ends
  // its period applies it.
  logic [      5:0] events_q;
  logic [      5:0] flagged_q;
  logic             applied_q;
  logic [      5:0] dt_wr_q;
  logic [      5:0] floor_wr_q;
  logic [     11:0] opt_wr_q;
  logic [RAILS-1:0] band_load_q;
  logic [     47:0] live_lh_q;
  logic [     47:0] live_hl_q;
  logic [     47:0] floor_lh_q;
  logic [     47:0] floor_hl_q;

  wire  [      5:0] events = events_q | (shoot & ~shoot_hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q  <= '0;
      flagged_q <= '0;
      applied_q <= 1'b0;
    end else begin
      events_q  <= period ? '0 : events;
      flagged_q <= events;
      applied_q <= period;
    end
  end

  always_ff @(posedge clk) begin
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
  logic       flight_q;
  logic [3:0] rerun_count_q;
  logic       dropped_q;
  logic       verdict_b_q;
  logic       flight_edge_q;
  logic       verdict_b_edge_q;

  wire        flight = (group_start || flight_q) && !group_abort;
  wire        taken = flight && result;
  wire        flagged_result = taken && (group_flag || pair_flag);
  wire  [3:0] rerun_count = (group_start && group_first) ? 4'd0 : rerun_count_q;
  wire        limit_drop = flagged_result && (rerun_count >= reruns);
  wire        verdict_b = taken && !group_flag && !pair_flag && pair_done && (verdict == VerdictB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q         <= 1'b0;
      rerun_count_q    <= '0;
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

  // A decision dropped at the rerun limit is over, so the next start opens a
  // new one
  drop_ends_decision :
  assert property (@(posedge clk) disable iff (!rst_n) group_start && dropped_q |-> group_first)
  else $error("bvr_dtopt_move_chk: start after a drop at the rerun limit not marked first");

  // ---------------------------------------------------------------------------
  // Back-off on the flagging phase only
  // ---------------------------------------------------------------------------
  // A store change that no optimizer move, band load or software write
  // explains is a back-off, and its phase must have flagged.
  for (genvar p = 0; p < 6; p++) begin : g_phase
    localparam int Rail = (RAILS > 1 && p >= 4) ? 1 : 0;

    wire quiet = applied_q && !dt_wr_q[p] && !floor_wr_q[p] && !band_load_q[Rail];
    wire lh_moved = live_lh[p*8+:8] != live_lh_q[p*8+:8];
    wire hl_moved = live_hl[p*8+:8] != live_hl_q[p*8+:8];
    wire floor_moved = applied_q && !floor_wr_q[p] &&
        (floor_lh[p*8+:8] != floor_lh_q[p*8+:8] || floor_hl[p*8+:8] != floor_hl_q[p*8+:8]);

    backoff_live_flagging_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        quiet && ((lh_moved && !opt_wr_q[2*p]) || (hl_moved && !opt_wr_q[2*p+1])) |->
        flagged_q[p])
    else $error("bvr_dtopt_move_chk: phase %0d dead time moved without a move or a flag", p);

    // Values at rest, which only a write, a band load, a back-off or the
    // move of a decision with B better may change. Outside a group in flight
    // a move of a quiet edge restores its rest value.
    wire outside = dt_wr_q[p] || floor_wr_q[p] || band_load_q[Rail] || flagged_q[p];
    logic [7:0] rest_lh_q;
    logic [7:0] rest_hl_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rest_lh_q <= live_lh[p*8+:8];
        rest_hl_q <= live_hl[p*8+:8];
      end else if (applied_q) begin
        if (outside || (opt_wr_q[2*p] && verdict_b_edge_q)) rest_lh_q <= live_lh[p*8+:8];
        if (outside || (opt_wr_q[2*p+1] && verdict_b_edge_q)) rest_hl_q <= live_hl[p*8+:8];
      end
    end

    wire idle_move = applied_q && !outside && !flight_edge_q && !verdict_b_edge_q;

    no_move_without_verdict_lh :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle_move && opt_wr_q[2*p] |-> live_lh[p*8+:8] == rest_lh_q)
    else $error("bvr_dtopt_move_chk: phase %0d LH moved to %0d from %0d with no verdict", p,
                live_lh[p*8+:8], rest_lh_q);

    no_move_without_verdict_hl :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle_move && opt_wr_q[2*p+1] |-> live_hl[p*8+:8] == rest_hl_q)
    else $error("bvr_dtopt_move_chk: phase %0d HL moved to %0d from %0d with no verdict", p,
                live_hl[p*8+:8], rest_hl_q);

    backoff_floor_flagging_phase :
    assert property (@(posedge clk) disable iff (!rst_n) floor_moved |-> flagged_q[p])
    else $error("bvr_dtopt_move_chk: phase %0d floor moved without a write or a flag", p);
  end

endmodule
