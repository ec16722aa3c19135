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
    input wire [         5:0] bvr_dpwm_latch_i,
    input wire [         5:0] bvr_dpwm_start_i,
    input wire [ RAILS*2-1:0] bvr_seq_state_i,
    input wire [         5:0] bvr_seq_phase_on_i,

    // Optimizer configuration
    input wire        bvr_regs_opt_en_i,
    input wire [15:0] bvr_regs_opt_settle_i,
    input wire [ 7:0] bvr_regs_opt_step_i,
    input wire [ 7:0] bvr_regs_opt_step_max_i,
    input wire [ 7:0] bvr_regs_opt_trim_step_max_i,
    input wire [ 3:0] bvr_regs_opt_pairs_i,
    input wire [ 3:0] bvr_regs_opt_pairs_max_i,
    input wire [ 3:0] bvr_regs_opt_reruns_i,
    input wire [ 7:0] bvr_regs_opt_conv_i,
    input wire [ 4:0] bvr_regs_learn_sel_i,

    // Estimator
    input wire       bvr_pe_busy_i,
    input wire       bvr_pe_apply_b_i,
    input wire       bvr_pe_apply_a_i,
    input wire       bvr_pe_flag_i,
    input wire       bvr_pe_win_done_i,
    input wire       bvr_pe_win_flag_i,
    input wire       bvr_pe_verdict_vld_i,
    input wire       bvr_pe_group_flag_i,
    input wire       bvr_pe_pair_done_i,
    input wire       bvr_pe_pair_flag_i,
    input wire [1:0] bvr_pe_verdict_i,

    // Outputs
    output wire [       47:0] bvr_opt_dt_lh_o,
    output wire [       47:0] bvr_opt_dt_hl_o,
    output wire [       47:0] bvr_opt_floor_lh_o,
    output wire [       47:0] bvr_opt_floor_hl_o,
    output wire [RAILS*2-1:0] bvr_opt_band_o,
    output wire [  RAILS-1:0] bvr_opt_shoot_fault_o,

    // Optimizer handshake and status
    output wire             bvr_opt_group_start_o,
    output wire             bvr_opt_group_order_o,
    output wire             bvr_opt_group_first_o,
    output wire             bvr_opt_group_abort_o,
    output wire             bvr_opt_group_rail_o,
    output wire             bvr_opt_group_type_o,
    output wire [     11:0] bvr_opt_group_delta_o,
    output wire [RAILS-1:0] bvr_opt_converged_o,
    output wire [RAILS-1:0] bvr_opt_trim_settled_o,
    output wire [RAILS-1:0] bvr_opt_stalled_o,
    output wire [     15:0] bvr_opt_decisions_o,
    output wire [     15:0] bvr_opt_drops_o,
    output wire [     17:0] bvr_opt_learn_o,
    output wire [      4:0] bvr_opt_group_o,
    output wire [      7:0] bvr_opt_step_o
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"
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
  // A phase is held from the boundary that applies its event until it starts a
  // cycle latched after that boundary. The cycle it had already latched still
  // runs with the old dead times and may flag again.
  reg  [BVR_PHASES-1:0] shoot_hold_q;
  reg  [BVR_PHASES-1:0] hold_latched_q;
  wire [BVR_PHASES-1:0] shoot_pend;
  wire [BVR_PHASES-1:0] shoot_event = bvr_prot_shoot_i & ~shoot_hold_q;
  wire [BVR_PHASES-1:0] shoot_now = shoot_pend | shoot_event;
  wire [BVR_PHASES-1:0] hold_set = bvr_dpwm_period_i ? shoot_now : {BVR_PHASES{1'b0}};
  wire [BVR_PHASES-1:0] hold_end = shoot_hold_q & hold_latched_q & bvr_dpwm_start_i;
  wire [BVR_PHASES-1:0] hold_latch = shoot_hold_q & bvr_dpwm_latch_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_hold_q   <= {BVR_PHASES{1'b0}};
      hold_latched_q <= {BVR_PHASES{1'b0}};
    end else begin
      shoot_hold_q   <= (shoot_hold_q & ~hold_end) | hold_set;
      hold_latched_q <= (hold_latched_q | hold_latch) & ~hold_end & ~hold_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle records for charging shoot-through events
  // ---------------------------------------------------------------------------
  // The running record takes over from the latched one 4 cycles after the
  // start, which matches the synchronizer and qualification delay of a flag.
  // A flag from the HL edge of one cycle can reach here after the next cycle
  // has latched or even started, and must still be charged to its own cycle.
  localparam integer START_DELAY = 3;

  reg [START_DELAY*BVR_PHASES-1:0] start_delay_q;
  reg [BVR_EDGES-1:0] latch_short_q;
  reg [BVR_EDGES*BVR_DT_W-1:0] latch_dt_q;
  reg [BVR_EDGES-1:0] run_short_q;
  reg [BVR_EDGES*BVR_DT_W-1:0] run_dt_q;
  reg [BVR_EDGES-1:0] pend_edge_q;
  reg [BVR_EDGES*BVR_DT_W-1:0] pend_dt_q;

  wire [BVR_EDGES-1:0] opt_short;
  wire [BVR_EDGES*BVR_DT_W-1:0] live_all;
  wire [BVR_PHASES-1:0] run_started = start_delay_q[(START_DELAY-1)*BVR_PHASES+:BVR_PHASES];
  wire [BVR_EDGES-1:0] event_edge;
  wire [BVR_EDGES-1:0] backoff_edge;
  wire [BVR_EDGES*BVR_DT_W-1:0] backoff_dt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= {START_DELAY * BVR_PHASES{1'b0}};
    end else begin
      start_delay_q <= {start_delay_q[(START_DELAY-1)*BVR_PHASES-1:0], bvr_dpwm_start_i};
    end
  end

  genvar e;
  generate
    for (e = 0; e < BVR_EDGES; e = e + 1) begin : g_record
      localparam integer PHASE = e / 2;
      localparam integer OTHER = e ^ 1;

      wire [BVR_DT_W-1:0] run_dt = run_dt_q[e*BVR_DT_W+:BVR_DT_W];
      wire [BVR_DT_W-1:0] pend_dt = pend_dt_q[e*BVR_DT_W+:BVR_DT_W];

      // Shortened edges of a B cycle, both edges otherwise
      assign event_edge[e] = shoot_event[PHASE] & (run_short_q[e] | ~run_short_q[OTHER]);

      // Events meeting at one boundary keep the larger raise
      wire take_run = event_edge[e] & (~pend_edge_q[e] | (run_dt > pend_dt));
      assign backoff_edge[e] = pend_edge_q[e] | event_edge[e];
      assign backoff_dt[e*BVR_DT_W+:BVR_DT_W] = take_run ? run_dt : pend_dt;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          latch_short_q[e]                 <= 1'b0;
          latch_dt_q[e*BVR_DT_W+:BVR_DT_W] <= BVR_RST_DT;
          run_short_q[e]                   <= 1'b0;
          run_dt_q[e*BVR_DT_W+:BVR_DT_W]   <= BVR_RST_DT;
          pend_edge_q[e]                   <= 1'b0;
          pend_dt_q[e*BVR_DT_W+:BVR_DT_W]  <= {BVR_DT_W{1'b0}};
        end else begin
          if (bvr_dpwm_latch_i[PHASE]) begin
            latch_short_q[e]                 <= opt_short[e];
            latch_dt_q[e*BVR_DT_W+:BVR_DT_W] <= live_all[e*BVR_DT_W+:BVR_DT_W];
          end
          if (run_started[PHASE]) begin
            run_short_q[e]                 <= latch_short_q[e];
            run_dt_q[e*BVR_DT_W+:BVR_DT_W] <= latch_dt_q[e*BVR_DT_W+:BVR_DT_W];
          end
          pend_edge_q[e]                  <= bvr_dpwm_period_i ? 1'b0 : backoff_edge[e];
          pend_dt_q[e*BVR_DT_W+:BVR_DT_W] <= backoff_dt[e*BVR_DT_W+:BVR_DT_W];
        end
      end

      if (e % 2 == 0) begin : g_phase_pend
        assign shoot_pend[PHASE] = pend_edge_q[e] | pend_edge_q[OTHER];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Optimizer
  // ---------------------------------------------------------------------------
  wire [BVR_EDGES*BVR_DT_W-1:0] floor_all;
  wire [BVR_EDGES*BVR_DT_W-1:0] opt_val;
  wire [         BVR_EDGES-1:0] opt_wr;
  wire [         BVR_EDGES-1:0] learn_wr;
  // Group members and freeze are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         BVR_EDGES-1:0] opt_member;
  wire                          opt_use_b;
  wire                          opt_frozen;
  wire                          opt_decided;
  /* verilator lint_on UNUSEDSIGNAL */

  bvr_dtopt_ctrl #(
      .RAILS(RAILS)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .period_i       (bvr_dpwm_period_i),
      .enable_i       (bvr_regs_opt_en_i),
      .settle_i       (bvr_regs_opt_settle_i),
      .step_start_i   (bvr_regs_opt_step_i),
      .step_max_i     (bvr_regs_opt_step_max_i),
      .trim_max_i     (bvr_regs_opt_trim_step_max_i),
      .pairs_i        (bvr_regs_opt_pairs_i),
      .pairs_max_i    (bvr_regs_opt_pairs_max_i),
      .reruns_i       (bvr_regs_opt_reruns_i),
      .conv_count_i   (bvr_regs_opt_conv_i),
      .rail_state_i   (bvr_seq_state_i),
      .phase_on_i     (bvr_seq_phase_on_i),
      .band_load_i    (band_load),
      .live_i         (live_all),
      .floor_i        (floor_all),
      .sw_dt_wr_i     (bvr_regs_dt_wr_i),
      .sw_floor_wr_i  (bvr_regs_floor_wr_i),
      .shoot_i        (shoot_now),
      .pe_busy_i      (bvr_pe_busy_i),
      .pe_apply_b_i   (bvr_pe_apply_b_i),
      .pe_apply_a_i   (bvr_pe_apply_a_i),
      .pe_flag_i      (bvr_pe_flag_i),
      .pe_win_done_i  (bvr_pe_win_done_i),
      .pe_win_flag_i  (bvr_pe_win_flag_i),
      .pe_result_i    (bvr_pe_verdict_vld_i),
      .pe_group_flag_i(bvr_pe_group_flag_i),
      .pe_pair_done_i (bvr_pe_pair_done_i),
      .pe_pair_flag_i (bvr_pe_pair_flag_i),
      .pe_verdict_i   (bvr_pe_verdict_i),
      .opt_wr_o       (opt_wr),
      .opt_val_o      (opt_val),
      .learn_wr_o     (learn_wr),
      .short_o        (opt_short),
      .member_o       (opt_member),
      .use_b_o        (opt_use_b),
      .frozen_o       (opt_frozen),
      .group_start_o  (bvr_opt_group_start_o),
      .group_order_o  (bvr_opt_group_order_o),
      .group_first_o  (bvr_opt_group_first_o),
      .group_abort_o  (bvr_opt_group_abort_o),
      .group_rail_o   (bvr_opt_group_rail_o),
      .group_type_o   (bvr_opt_group_type_o),
      .group_delta_o  (bvr_opt_group_delta_o),
      .decided_o      (opt_decided),
      .converged_o    (bvr_opt_converged_o),
      .trim_settled_o (bvr_opt_trim_settled_o),
      .stalled_o      (bvr_opt_stalled_o),
      .decisions_o    (bvr_opt_decisions_o),
      .drops_o        (bvr_opt_drops_o),
      .group_o        (bvr_opt_group_o),
      .step_o         (bvr_opt_step_o)
  );

  // ---------------------------------------------------------------------------
  // Edges, two per phase
  // ---------------------------------------------------------------------------
  wire [BVR_PHASES-1:0] floor_full_lh;
  wire [BVR_PHASES-1:0] floor_full_hl;
  wire [BVR_PHASES-1:0] shoot_stuck;
  wire [BVR_PHASES*4*BVR_DT_W-1:0] learned_lh;
  wire [BVR_PHASES*4*BVR_DT_W-1:0] learned_hl;
  wire [BVR_PHASES*4-1:0] learned_vld_lh;
  wire [BVR_PHASES*4-1:0] learned_vld_hl;

  genvar p;
  generate
    for (p = 0; p < BVR_PHASES; p = p + 1) begin : g_phase
      localparam integer RAIL = (RAILS > 1 && p >= 4) ? 1 : 0;
      localparam integer LH = 2 * p;
      localparam integer HL = 2 * p + 1;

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

      wire backoff_lh = backoff_edge[LH];
      wire backoff_hl = backoff_edge[HL];

      bvr_dtopt_edge #(
          .DT_W(BVR_DT_W)
      ) u_edge_lh (
          .clk          (clk),
          .rst_n        (rst_n),
          .update_i     (bvr_dpwm_period_i),
          .opt_wr_i     (opt_wr[LH]),
          .opt_val_i    (opt_val[LH*BVR_DT_W+:BVR_DT_W]),
          .band_load_i  (band_load[RAIL]),
          .band_next_i  (band_next[RAIL*2+:2]),
          .table_i      (entry[BVR_DT_W-1:0]),
          .sw_dt_wr_i   (bvr_regs_dt_wr_i[p]),
          .sw_dt_i      (bvr_regs_dt_lh_i[p*BVR_DT_W+:BVR_DT_W]),
          .sw_floor_wr_i(bvr_regs_floor_wr_i[p]),
          .sw_floor_i   (bvr_regs_floor_lh_i[p*BVR_DT_W+:BVR_DT_W]),
          .shoot_i      (backoff_lh),
          .shoot_dt_i   (backoff_dt[LH*BVR_DT_W+:BVR_DT_W]),
          .backoff_i    (bvr_regs_backoff_i),
          .learn_wr_i   (learn_wr[LH]),
          .band_i       (band[RAIL*2+:2]),
          .live_o       (live_all[LH*BVR_DT_W+:BVR_DT_W]),
          .floor_o      (floor_all[LH*BVR_DT_W+:BVR_DT_W]),
          .floor_full_o (floor_full_lh[p]),
          .learned_o    (learned_lh[p*4*BVR_DT_W+:4*BVR_DT_W]),
          .learned_vld_o(learned_vld_lh[p*4+:4])
      );

      bvr_dtopt_edge #(
          .DT_W(BVR_DT_W)
      ) u_edge_hl (
          .clk          (clk),
          .rst_n        (rst_n),
          .update_i     (bvr_dpwm_period_i),
          .opt_wr_i     (opt_wr[HL]),
          .opt_val_i    (opt_val[HL*BVR_DT_W+:BVR_DT_W]),
          .band_load_i  (band_load[RAIL]),
          .band_next_i  (band_next[RAIL*2+:2]),
          .table_i      (entry[TABLE_W-1:BVR_DT_W]),
          .sw_dt_wr_i   (bvr_regs_dt_wr_i[p]),
          .sw_dt_i      (bvr_regs_dt_hl_i[p*BVR_DT_W+:BVR_DT_W]),
          .sw_floor_wr_i(bvr_regs_floor_wr_i[p]),
          .sw_floor_i   (bvr_regs_floor_hl_i[p*BVR_DT_W+:BVR_DT_W]),
          .shoot_i      (backoff_hl),
          .shoot_dt_i   (backoff_dt[HL*BVR_DT_W+:BVR_DT_W]),
          .backoff_i    (bvr_regs_backoff_i),
          .learn_wr_i   (learn_wr[HL]),
          .band_i       (band[RAIL*2+:2]),
          .live_o       (live_all[HL*BVR_DT_W+:BVR_DT_W]),
          .floor_o      (floor_all[HL*BVR_DT_W+:BVR_DT_W]),
          .floor_full_o (floor_full_hl[p]),
          .learned_o    (learned_hl[p*4*BVR_DT_W+:4*BVR_DT_W]),
          .learned_vld_o(learned_vld_hl[p*4+:4])
      );

      assign bvr_opt_dt_lh_o[p*BVR_DT_W+:BVR_DT_W] = live_all[LH*BVR_DT_W+:BVR_DT_W];
      assign bvr_opt_dt_hl_o[p*BVR_DT_W+:BVR_DT_W] = live_all[HL*BVR_DT_W+:BVR_DT_W];
      assign bvr_opt_floor_lh_o[p*BVR_DT_W+:BVR_DT_W] = floor_all[LH*BVR_DT_W+:BVR_DT_W];
      assign bvr_opt_floor_hl_o[p*BVR_DT_W+:BVR_DT_W] = floor_all[HL*BVR_DT_W+:BVR_DT_W];

      // Every edge to be backed off already sits at the ceiling
      assign shoot_stuck[p] = shoot_now[p] & (~backoff_lh | floor_full_lh[p]) &
          (~backoff_hl | floor_full_hl[p]);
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

  // ---------------------------------------------------------------------------
  // Learned optimum readback
  // ---------------------------------------------------------------------------
  // Select is {band, phase}; phases 6 and 7 read as zero.
  wire    [         1:0] learn_band = bvr_regs_learn_sel_i[4:3];
  wire    [         2:0] learn_phase = bvr_regs_learn_sel_i[2:0];
  reg     [        17:0] learn_q;
  reg     [BVR_DT_W-1:0] learn_lh;
  reg     [BVR_DT_W-1:0] learn_hl;
  reg                    learn_vld_lh;
  reg                    learn_vld_hl;

  integer                phase_index;

  always @(*) begin
    learn_lh     = {BVR_DT_W{1'b0}};
    learn_hl     = {BVR_DT_W{1'b0}};
    learn_vld_lh = 1'b0;
    learn_vld_hl = 1'b0;
    for (phase_index = 0; phase_index < BVR_PHASES; phase_index = phase_index + 1) begin
      if (learn_phase == phase_index[2:0]) begin
        learn_lh     = learned_lh[(phase_index*4+{30'd0, learn_band})*BVR_DT_W+:BVR_DT_W];
        learn_hl     = learned_hl[(phase_index*4+{30'd0, learn_band})*BVR_DT_W+:BVR_DT_W];
        learn_vld_lh = learned_vld_lh[phase_index*4+{30'd0, learn_band}];
        learn_vld_hl = learned_vld_hl[phase_index*4+{30'd0, learn_band}];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_q <= 18'd0;
    end else begin
      learn_q <= {learn_vld_hl, learn_vld_lh, learn_hl, learn_lh};
    end
  end

  assign bvr_opt_band_o        = band;
  assign bvr_opt_shoot_fault_o = shoot_fault_q;
  assign bvr_opt_learn_o       = learn_q;

endmodule
