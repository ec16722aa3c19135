// =============================================================================
// bvr_seq.v : rail sequencer, soft start, shedding and fault latch
// =============================================================================

module bvr_seq #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    // Enables and configuration
    input wire [   RAILS-1:0] bvr_sync_rail_en_i,
    input wire [   RAILS-1:0] bvr_regs_rail_en_i,
    input wire [RAILS*10-1:0] bvr_regs_vset_i,
    input wire [ RAILS*8-1:0] bvr_regs_slew_i,
    input wire [ RAILS*3-1:0] bvr_regs_force_n_i,
    input wire [   RAILS-1:0] bvr_regs_auto_shed_i,
    input wire [ RAILS*8-1:0] bvr_regs_dwell_i,
    input wire [RAILS*10-1:0] bvr_regs_add_thr_i,
    input wire [RAILS*10-1:0] bvr_regs_shed_thr_i,
    input wire [ RAILS*8-1:0] bvr_regs_err_band_i,
    input wire [ RAILS*8-1:0] bvr_regs_fault_clr_i,

    // Measurements and fault events
    input wire [RAILS*13-1:0] bvr_prot_irail_i,
    input wire                bvr_prot_irail_vld_i,
    input wire [   RAILS-1:0] bvr_fe_err_vld_i,
    input wire [ RAILS*8-1:0] bvr_fe_verr_i,
    input wire [ RAILS*4-1:0] bvr_prot_fault_i,
    input wire [   RAILS-1:0] bvr_fe_err_stale_i,
    input wire [RAILS*14-1:0] bvr_comp_duty_i,
    input wire [        15:0] bvr_regs_err_frozen_i,
    input wire [   RAILS-1:0] bvr_opt_shoot_fault_i,
    input wire                bvr_dpwm_period_i,
    input wire                bvr_fe_vi_vld_i,
    input wire [        11:0] bvr_fe_vin_i,
    // Only DT_LH of the first phase of each rail is read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [        47:0] bvr_opt_dt_lh_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Outputs
    output wire [ RAILS*2-1:0] bvr_seq_state_o,
    output wire [RAILS*10-1:0] bvr_seq_vset_o,
    output wire [         5:0] bvr_seq_phase_on_o,
    output wire [ RAILS*3-1:0] bvr_seq_nactive_o,
    output wire [   RAILS-1:0] bvr_seq_run_o,
    output wire [   RAILS-1:0] bvr_seq_all_off_o,
    output wire [   RAILS-1:0] bvr_seq_crowbar_o,
    output wire [ RAILS*8-1:0] bvr_seq_fault_o,
    output wire [   RAILS-1:0] bvr_seq_fault_evt_o,
    output wire [   RAILS-1:0] bvr_seq_preset_o,
    output wire [RAILS*14-1:0] bvr_seq_preset_duty_o
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bvr_recip.vh"

  // ---------------------------------------------------------------------------
  // Input-voltage reciprocal
  // ---------------------------------------------------------------------------
  // 1 / vin_code = recip * 2^-(16 + lead), with lead the leading-one position
  // and recip from the table over the next seven bits. The rails multiply by
  // 5 vset and shift right by 6 + lead. A zero sample gives the largest
  // reciprocal and no shift, so the preset of a nonzero code saturates. The
  // reciprocal is valid once the first sample since reset has passed the pipeline.
  localparam integer LEAD_W = 4;
  localparam integer SHIFT_BASE = 6;
  localparam [LEAD_W-1:0] LEAD_MAX = 4'd11;

  reg     [        BVR_VIN_W-1:0] vin_q;
  reg     [           LEAD_W-1:0] lead;
  reg     [BVR_RECIP_INDEX_W-1:0] index_q;
  reg     [           LEAD_W-1:0] lead_q;
  reg                             vin_zero_q;
  reg     [      BVR_RECIP_W-1:0] recip_q;
  reg     [                  4:0] recip_shift_q;
  reg     [                  2:0] recip_seen_q;
  integer                         b;

  // The leading one and the bits below the table index are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [        BVR_VIN_W-1:0] mantissa;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    lead = {LEAD_W{1'b0}};
    for (b = 0; b < BVR_VIN_W; b = b + 1) begin
      if (vin_q[b]) lead = b[LEAD_W-1:0];
    end
    mantissa = vin_q << (LEAD_MAX - lead);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_q         <= {BVR_VIN_W{1'b0}};
      index_q       <= {BVR_RECIP_INDEX_W{1'b0}};
      lead_q        <= {LEAD_W{1'b0}};
      vin_zero_q    <= 1'b1;
      recip_q       <= {BVR_RECIP_W{1'b1}};
      recip_shift_q <= 5'd0;
      recip_seen_q  <= 3'd0;
    end else begin
      if (bvr_fe_vi_vld_i) vin_q <= bvr_fe_vin_i;
      recip_seen_q <= {recip_seen_q[1:0], recip_seen_q[0] | bvr_fe_vi_vld_i};

      index_q    <= mantissa[BVR_VIN_W-2-:BVR_RECIP_INDEX_W];
      lead_q     <= lead;
      vin_zero_q <= (vin_q == {BVR_VIN_W{1'b0}});

      if (vin_zero_q) begin
        recip_q       <= {BVR_RECIP_W{1'b1}};
        recip_shift_q <= 5'd0;
      end else begin
        recip_q       <= BVR_RECIP_TABLE[index_q*BVR_RECIP_W+:BVR_RECIP_W];
        recip_shift_q <= SHIFT_BASE[4:0] + {1'b0, lead_q};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rails
  // ---------------------------------------------------------------------------
  genvar r;
  generate
    for (r = 0; r < RAILS; r = r + 1) begin : g_rail
      localparam integer N_FULL = (RAILS == 1) ? BVR_PHASES : ((r == 0) ? 4 : 2);
      localparam integer FIRST = (r == 0) ? 0 : 4;

      wire [BVR_FAULTS-1:0] cause;

      assign cause[BVR_FLT_OC]         = bvr_prot_fault_i[r*BVR_PFLT_W+BVR_PFLT_OC];
      assign cause[BVR_FLT_OV]         = bvr_prot_fault_i[r*BVR_PFLT_W+BVR_PFLT_OV];
      assign cause[BVR_FLT_UV]         = bvr_prot_fault_i[r*BVR_PFLT_W+BVR_PFLT_UV];
      assign cause[BVR_FLT_STAGE]      = bvr_prot_fault_i[r*BVR_PFLT_W+BVR_PFLT_STAGE];
      assign cause[BVR_FLT_ERR_STALE]  = bvr_fe_err_stale_i[r];
      assign cause[BVR_FLT_ERR_FROZEN] = 1'b0;
      assign cause[BVR_FLT_SHOOT]      = bvr_opt_shoot_fault_i[r];
      assign cause[BVR_FLT_RSVD]       = 1'b0;

      bvr_seq_rail #(
          .N_FULL(N_FULL)
      ) u_rail (
          .clk        (clk),
          .rst_n      (rst_n),
          .period_i   (bvr_dpwm_period_i),
          .enable_i   (bvr_sync_rail_en_i[r] & bvr_regs_rail_en_i[r]),
          .target_i   (bvr_regs_vset_i[r*BVR_VSET_W+:BVR_VSET_W]),
          .slew_i     (bvr_regs_slew_i[r*8+:8]),
          .force_n_i  (bvr_regs_force_n_i[r*BVR_NACT_W+:BVR_NACT_W]),
          .auto_i     (bvr_regs_auto_shed_i[r]),
          .dwell_i    (bvr_regs_dwell_i[r*8+:8]),
          .add_thr_i  (bvr_regs_add_thr_i[r*10+:10]),
          .shed_thr_i (bvr_regs_shed_thr_i[r*10+:10]),
          .err_band_i (bvr_regs_err_band_i[r*8+:8]),
          .fault_clr_i(bvr_regs_fault_clr_i[r*BVR_FAULTS+:BVR_FAULTS]),
          .irail_i    (bvr_prot_irail_i[r*BVR_IRAIL_W+:BVR_IRAIL_W]),
          .irail_vld_i(bvr_prot_irail_vld_i),
          .err_vld_i  (bvr_fe_err_vld_i[r]),
          .verr_i     (bvr_fe_verr_i[r*BVR_ERR_W+:BVR_ERR_W]),
          .duty_i     (bvr_comp_duty_i[r*BVR_DUTY_W+:BVR_DUTY_W]),
          .frozen_i   (bvr_regs_err_frozen_i),
          .cause_i    (cause),
          .recip_i      (recip_q),
          .recip_shift_i(recip_shift_q),
          .recip_vld_i  (recip_seen_q[2]),
          .dead_lh_i    (bvr_opt_dt_lh_i[FIRST*BVR_DT_W+:BVR_DT_W]),
          .state_o    (bvr_seq_state_o[r*2+:2]),
          .vset_o     (bvr_seq_vset_o[r*BVR_VSET_W+:BVR_VSET_W]),
          .nactive_o  (bvr_seq_nactive_o[r*BVR_NACT_W+:BVR_NACT_W]),
          .run_o      (bvr_seq_run_o[r]),
          .all_off_o  (bvr_seq_all_off_o[r]),
          .crowbar_o  (bvr_seq_crowbar_o[r]),
          .fault_o    (bvr_seq_fault_o[r*BVR_FAULTS+:BVR_FAULTS]),
          .fault_evt_o(bvr_seq_fault_evt_o[r]),
          .preset_o     (bvr_seq_preset_o[r]),
          .preset_duty_o(bvr_seq_preset_duty_o[r*BVR_DUTY_W+:BVR_DUTY_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Phase enables, lowest-numbered phases of each rail
  // ---------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < BVR_PHASES; p = p + 1) begin : g_phase
      localparam integer RAIL = (RAILS > 1 && p >= 4) ? 1 : 0;
      localparam [BVR_NACT_W-1:0] RANK = (RAIL == 1) ? p - 4 : p;

      assign bvr_seq_phase_on_o[p] = bvr_seq_nactive_o[RAIL*BVR_NACT_W+:BVR_NACT_W] > RANK;
    end
  endgenerate

endmodule
