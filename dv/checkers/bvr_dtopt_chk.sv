// =============================================================================
// bvr_dtopt_chk.sv : dead-time store invariants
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
    input logic [  RAILS-1:0] bvr_opt_shoot_fault_o
);

  localparam logic [7:0] DT_MAX = 8'd205;
  localparam logic [7:0] HARD_FLOOR = 8'd10;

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

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // Kept in flops rather than with $past, which Verilator mis-samples inside
  // generate loops of a bound checker.
  logic [47:0] floor_lh_q;
  logic [47:0] floor_hl_q;
  logic [ 5:0] floor_wr_q;

  always_ff @(posedge clk) begin
    floor_lh_q <= bvr_opt_floor_lh_o;
    floor_hl_q <= bvr_opt_floor_hl_o;
    floor_wr_q <= bvr_regs_floor_wr_i;
  end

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

    // Hardware only raises a floor
    a_floor_lowered_by_sw_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        !floor_wr_q[p] |-> floor_lh >= floor_lh_q[p*8+:8] && floor_hl >= floor_hl_q[p*8+:8]);
  end

endmodule

bind bvr_dtopt bvr_dtopt_chk #(.RAILS(RAILS)) u_dtopt_chk (.*);
