// =============================================================================
// bvr_dtopt_edge.v : live dead time, floor and learned optima of one edge
// =============================================================================

module bvr_dtopt_edge #(
    parameter integer DT_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire update_i,

    // Loads, in order of precedence at one boundary
    input wire            opt_wr_i,
    input wire [DT_W-1:0] opt_val_i,
    input wire            band_load_i,
    input wire [     1:0] band_next_i,
    input wire [DT_W-1:0] table_i,
    input wire            sw_dt_wr_i,
    input wire [DT_W-1:0] sw_dt_i,
    input wire            sw_floor_wr_i,
    input wire [DT_W-1:0] sw_floor_i,
    input wire            shoot_i,
    input wire [DT_W-1:0] shoot_dt_i,
    input wire [DT_W-1:0] backoff_i,

    // Learned optimum of the band in use
    input wire       learn_wr_i,
    input wire [1:0] band_i,

    output wire [  DT_W-1:0] live_o,
    output wire [  DT_W-1:0] floor_o,
    output wire              floor_full_o,
    output wire [4*DT_W-1:0] learned_o,
    output wire [       3:0] learned_vld_o
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [DT_W-1:0] DT_MAX = BVR_DT_MAX[DT_W-1:0];
  localparam [DT_W-1:0] HARD_FLOOR = BVR_DT_HARD_FLOOR[DT_W-1:0];

  // ---------------------------------------------------------------------------
  // Clamp helpers
  // ---------------------------------------------------------------------------
  function automatic [DT_W-1:0] clamp_dt;
    input [DT_W-1:0] value;
    input [DT_W-1:0] floor;
    reg [DT_W-1:0] low;
    reg [DT_W-1:0] high;
    begin
      low      = (floor > HARD_FLOOR) ? floor : HARD_FLOOR;
      high     = (value > DT_MAX) ? DT_MAX : value;
      clamp_dt = (high < low) ? low : high;
    end
  endfunction

  function automatic [DT_W-1:0] add_sat;
    input [DT_W-1:0] value;
    input [DT_W-1:0] step;
    reg [DT_W:0] sum;
    begin
      sum     = {1'b0, value} + {1'b0, step};
      add_sat = (sum > {1'b0, DT_MAX}) ? DT_MAX : sum[DT_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg [DT_W-1:0] live_q;
  reg [DT_W-1:0] floor_q;
  reg [DT_W-1:0] learned_q[0:3];
  reg [3:0] learned_vld_q;

  // ---------------------------------------------------------------------------
  // Ordered update chain
  // ---------------------------------------------------------------------------
  // Optimizer move, lowest precedence
  wire [DT_W-1:0] live_opt = opt_wr_i ? opt_val_i : live_q;

  // Band load from the learned optimum or the table, then software load
  wire [DT_W-1:0] band_val = learned_vld_q[band_next_i] ? learned_q[band_next_i] : table_i;
  wire [DT_W-1:0] live_load = sw_dt_wr_i ? sw_dt_i : (band_load_i ? band_val : live_opt);

  // Software floor write. Loads are clamped to the floor that stands after it,
  // so one update can lower a floor and write a value below the old one.
  wire [DT_W-1:0] floor_sw = sw_floor_wr_i ?
      ((sw_floor_i > DT_MAX) ? DT_MAX : sw_floor_i) : floor_q;
  wire [DT_W-1:0] live_sw = clamp_dt(live_load, floor_sw);

  // Shoot-through back-off and floor raise. The raise starts from the value
  // the flagging cycle ran with, which may differ from the live value by now.
  wire [DT_W-1:0] floor_raise = add_sat(shoot_dt_i, backoff_i);
  wire [DT_W-1:0] floor_shoot = (floor_raise > floor_sw) ? floor_raise : floor_sw;
  wire [DT_W-1:0] floor_next = shoot_i ? floor_shoot : floor_sw;
  wire [DT_W-1:0] live_next = shoot_i ? clamp_dt(add_sat(live_sw, backoff_i), floor_next) : live_sw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= BVR_RST_DT;
      floor_q <= BVR_RST_FLOOR;
    end else if (update_i) begin
      live_q  <= live_next;
      floor_q <= floor_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Learned optima
  // ---------------------------------------------------------------------------
  // An accepted value is stored as the optimizer stage left it, clamped, and
  // before any band load of the same boundary replaces the live value.
  integer band;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (band = 0; band < 4; band = band + 1) learned_q[band] <= BVR_RST_DT;
      learned_vld_q <= 4'd0;
    end else if (update_i && learn_wr_i) begin
      learned_q[band_i]     <= clamp_dt(opt_val_i, floor_sw);
      learned_vld_q[band_i] <= 1'b1;
    end
  end

  assign live_o        = live_q;
  assign floor_o       = floor_q;
  assign floor_full_o  = (floor_sw == DT_MAX);
  assign learned_o     = {learned_q[3], learned_q[2], learned_q[1], learned_q[0]};
  assign learned_vld_o = learned_vld_q;

endmodule
