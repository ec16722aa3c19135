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
    input logic             group_first
);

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

    backoff_floor_flagging_phase :
    assert property (@(posedge clk) disable iff (!rst_n) floor_moved |-> flagged_q[p])
    else $error("bvr_dtopt_move_chk: phase %0d floor moved without a write or a flag", p);
  end

endmodule
