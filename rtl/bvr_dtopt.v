// =============================================================================
// bvr_dtopt.v : dead-time store, floors, bands and optimizer
// =============================================================================

module bvr_dtopt #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire bvr_dpwm_period_i,

    // Software writes, applied at the period boundary
    input wire [ 5:0] bvr_regs_dt_wr_i,
    input wire [47:0] bvr_regs_dt_lh_i,
    input wire [47:0] bvr_regs_dt_hl_i,
    input wire [ 5:0] bvr_regs_floor_wr_i,
    input wire [47:0] bvr_regs_floor_lh_i,
    input wire [47:0] bvr_regs_floor_hl_i,

    // Configuration
    input wire [RAILS*64-1:0] bvr_regs_table_i,
    input wire [RAILS*39-1:0] bvr_regs_band_thr_i,
    input wire [RAILS*13-1:0] bvr_regs_band_hyst_i,
    input wire [         7:0] bvr_regs_backoff_i,

    // Measurements and state
    input wire [RAILS*13-1:0] bvr_prot_irail_i,
    input wire                bvr_prot_irail_vld_i,
    input wire [         5:0] bvr_prot_shoot_i,
    input wire [ RAILS*2-1:0] bvr_seq_state_i,

    // Outputs
    output wire [       47:0] bvr_opt_dt_lh_o,
    output wire [       47:0] bvr_opt_dt_hl_o,
    output wire [       47:0] bvr_opt_floor_lh_o,
    output wire [       47:0] bvr_opt_floor_hl_o,
    output wire [RAILS*2-1:0] bvr_opt_band_o,
    output wire [  RAILS-1:0] bvr_opt_shoot_fault_o
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLE_W = 2 * BVR_DT_W;
  localparam integer RAIL_TABLE_W = BVR_BANDS * TABLE_W;

  // ---------------------------------------------------------------------------
  // Load band per rail
  // ---------------------------------------------------------------------------
  wire [RAILS*2-1:0] band;
  wire [RAILS*2-1:0] band_next;
  wire [  RAILS-1:0] band_load;

  genvar r;
  generate
    for (r = 0; r < RAILS; r = r + 1) begin : g_rail
      bvr_dtopt_band #(
          .IRAIL_W(BVR_IRAIL_W)
      ) u_band (
          .clk        (clk),
          .rst_n      (rst_n),
          .update_i   (bvr_dpwm_period_i),
          .irail_i    (bvr_prot_irail_i[r*BVR_IRAIL_W+:BVR_IRAIL_W]),
          .irail_vld_i(bvr_prot_irail_vld_i),
          .thr_i      (bvr_regs_band_thr_i[r*3*BVR_IRAIL_W+:3*BVR_IRAIL_W]),
          .hyst_i     (bvr_regs_band_hyst_i[r*BVR_IRAIL_W+:BVR_IRAIL_W]),
          .band_o     (band[r*2+:2]),
          .band_next_o(band_next[r*2+:2]),
          .band_load_o(band_load[r])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Shoot-through events held to the boundary
  // ---------------------------------------------------------------------------
  reg  [BVR_PHASES-1:0] shoot_pend_q;
  wire [BVR_PHASES-1:0] shoot_now = shoot_pend_q | bvr_prot_shoot_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_pend_q <= {BVR_PHASES{1'b0}};
    end else if (bvr_dpwm_period_i) begin
      shoot_pend_q <= {BVR_PHASES{1'b0}};
    end else begin
      shoot_pend_q <= shoot_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Edges, two per phase
  // ---------------------------------------------------------------------------
  wire [BVR_PHASES-1:0] floor_full_lh;
  wire [BVR_PHASES-1:0] floor_full_hl;
  wire [BVR_PHASES-1:0] shoot_stuck;

  genvar p;
  generate
    for (p = 0; p < BVR_PHASES; p = p + 1) begin : g_phase
      localparam integer RAIL = (RAILS > 1 && p >= 4) ? 1 : 0;

      wire [RAIL_TABLE_W-1:0] rail_table = bvr_regs_table_i[RAIL*RAIL_TABLE_W+:RAIL_TABLE_W];
      reg  [     TABLE_W-1:0] entry;

      always @(*) begin
        case (band_next[RAIL*2+:2])
          2'd0:    entry = rail_table[0*TABLE_W+:TABLE_W];
          2'd1:    entry = rail_table[1*TABLE_W+:TABLE_W];
          2'd2:    entry = rail_table[2*TABLE_W+:TABLE_W];
          default: entry = rail_table[3*TABLE_W+:TABLE_W];
        endcase
      end

      bvr_dtopt_edge #(
          .DT_W(BVR_DT_W)
      ) u_edge_lh (
          .clk          (clk),
          .rst_n        (rst_n),
          .update_i     (bvr_dpwm_period_i),
          .band_load_i  (band_load[RAIL]),
          .table_i      (entry[BVR_DT_W-1:0]),
          .sw_dt_wr_i   (bvr_regs_dt_wr_i[p]),
          .sw_dt_i      (bvr_regs_dt_lh_i[p*BVR_DT_W+:BVR_DT_W]),
          .sw_floor_wr_i(bvr_regs_floor_wr_i[p]),
          .sw_floor_i   (bvr_regs_floor_lh_i[p*BVR_DT_W+:BVR_DT_W]),
          .shoot_i      (shoot_now[p]),
          .backoff_i    (bvr_regs_backoff_i),
          .live_o       (bvr_opt_dt_lh_o[p*BVR_DT_W+:BVR_DT_W]),
          .floor_o      (bvr_opt_floor_lh_o[p*BVR_DT_W+:BVR_DT_W]),
          .floor_full_o (floor_full_lh[p])
      );

      bvr_dtopt_edge #(
          .DT_W(BVR_DT_W)
      ) u_edge_hl (
          .clk          (clk),
          .rst_n        (rst_n),
          .update_i     (bvr_dpwm_period_i),
          .band_load_i  (band_load[RAIL]),
          .table_i      (entry[TABLE_W-1:BVR_DT_W]),
          .sw_dt_wr_i   (bvr_regs_dt_wr_i[p]),
          .sw_dt_i      (bvr_regs_dt_hl_i[p*BVR_DT_W+:BVR_DT_W]),
          .sw_floor_wr_i(bvr_regs_floor_wr_i[p]),
          .sw_floor_i   (bvr_regs_floor_hl_i[p*BVR_DT_W+:BVR_DT_W]),
          .shoot_i      (shoot_now[p]),
          .backoff_i    (bvr_regs_backoff_i),
          .live_o       (bvr_opt_dt_hl_o[p*BVR_DT_W+:BVR_DT_W]),
          .floor_o      (bvr_opt_floor_hl_o[p*BVR_DT_W+:BVR_DT_W]),
          .floor_full_o (floor_full_hl[p])
      );

      assign shoot_stuck[p] = shoot_now[p] & floor_full_lh[p] & floor_full_hl[p];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Shoot-through with no room left, per rail
  // ---------------------------------------------------------------------------
  reg [RAILS-1:0] shoot_fault_q;
  reg [RAILS-1:0] shoot_fault_d;

  integer i;

  always @(*) begin
    shoot_fault_d = {RAILS{1'b0}};
    for (i = 0; i < BVR_PHASES; i = i + 1) begin
      if (RAILS > 1 && i >= 4) shoot_fault_d[RAILS-1] = shoot_fault_d[RAILS-1] | shoot_stuck[i];
      else shoot_fault_d[0] = shoot_fault_d[0] | shoot_stuck[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_fault_q <= {RAILS{1'b0}};
    end else begin
      shoot_fault_q <= bvr_dpwm_period_i ? shoot_fault_d : {RAILS{1'b0}};
    end
  end

  assign bvr_opt_band_o        = band;
  assign bvr_opt_shoot_fault_o = shoot_fault_q;

  // The store does not depend on rail state.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_state = |bvr_seq_state_i;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
