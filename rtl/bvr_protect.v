// =============================================================================
// bvr_protect.v : current sharing, overcurrent and voltage protection
// =============================================================================

module bvr_protect #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    // Samples
    input wire [        5:0] bvr_fe_iph_raw_vld_i,
    input wire [       59:0] bvr_fe_iph_raw_i,
    input wire [        5:0] bvr_fe_iph_raw_pre_i,
    input wire [        5:0] bvr_fe_iph_vld_i,
    input wire [       59:0] bvr_fe_iph_i,
    input wire [        5:0] bvr_fe_iph_pre_i,
    input wire [  RAILS-1:0] bvr_fe_err_vld_i,
    input wire [RAILS*8-1:0] bvr_fe_verr_i,
    input wire [        5:0] bvr_sync_stage_fault_i,
    input wire [        5:0] bvr_sync_shoot_i,

    // State
    input wire [        5:0] bvr_seq_phase_on_i,
    input wire [RAILS*3-1:0] bvr_seq_nactive_i,
    input wire [RAILS*2-1:0] bvr_seq_state_i,
    input wire               bvr_dpwm_period_i,

    // Configuration
    input wire [9:0] bvr_regs_oc_limit_i,
    input wire [3:0] bvr_regs_oc_persist_i,
    input wire [7:0] bvr_regs_ov_thr_i,
    input wire [7:0] bvr_regs_uv_thr_i,
    input wire [7:0] bvr_regs_uv_count_i,
    input wire [3:0] bvr_regs_share_shift_i,
    input wire [3:0] bvr_regs_share_pshift_i,
    input wire [9:0] bvr_regs_trim_limit_i,
    input wire       bvr_regs_cnt_clr_i,

    // Outputs
    output wire [         5:0] bvr_prot_oc_cut_o,
    output wire [        59:0] bvr_prot_trim_o,
    output wire [ RAILS*4-1:0] bvr_prot_fault_o,
    output wire [         5:0] bvr_prot_shoot_o,
    output wire [RAILS*13-1:0] bvr_prot_irail_o,
    output wire                bvr_prot_irail_vld_o,
    output wire [        15:0] bvr_prot_oc_cnt_o,
    output wire [        95:0] bvr_prot_shoot_cnt_o,
    output wire                bvr_prot_oc_evt_o
);

  `include "bvr_defs.vh"

  localparam [BVR_CNT16_W-1:0] CNT_MAX = {BVR_CNT16_W{1'b1}};

  // Phases of each rail
  localparam [5:0] RAIL0_MASK = (RAILS == 1) ? 6'b111111 : 6'b001111;
  localparam [5:0] RAIL1_MASK = (RAILS == 1) ? 6'b000000 : 6'b110000;

  // ===========================================================================
  // Per-phase checks
  // ===========================================================================
  reg  [ 5:0] oc_cut_q;
  reg  [ 5:0] oc_over_q;
  reg  [ 5:0] oc_persist_hit;
  reg  [59:0] mid_q;
  reg  [ 5:0] stage_d1_q;
  reg  [ 5:0] shoot_d1_q;
  reg  [ 5:0] shoot_qual_q;
  reg  [ 5:0] shoot_q;
  wire [ 5:0] stage_qual;
  wire [ 5:0] shoot_qual;

  assign stage_qual = bvr_sync_stage_fault_i & stage_d1_q;
  assign shoot_qual = bvr_sync_shoot_i & shoot_d1_q;

  genvar k;
  generate
    for (k = 0; k < BVR_PHASES; k = k + 1) begin : g_phase
      wire signed [  BVR_IPH_W-1:0] raw;
      wire signed [  BVR_IPH_W-1:0] filtered;
      wire                          raw_over;
      wire                          filtered_over;
      reg         [            3:0] persist_q;
      wire        [            3:0] persist_next;
      reg         [BVR_CNT16_W-1:0] shoot_cnt_q;

      assign raw           = bvr_fe_iph_raw_i[k*BVR_IPH_W+:BVR_IPH_W];
      assign filtered      = bvr_fe_iph_i[k*BVR_IPH_W+:BVR_IPH_W];
      assign raw_over      = bvr_fe_iph_raw_vld_i[k] && (raw > $signed(bvr_regs_oc_limit_i));
      assign filtered_over = bvr_fe_iph_vld_i[k] && (filtered > $signed(bvr_regs_oc_limit_i));

      // Persistent count steps at the period strobe from the period just ended
      assign persist_next  = !oc_over_q[k] ? 4'd0 : (persist_q == 4'hF) ? 4'hF : persist_q + 4'd1;

      always @(*) begin
        oc_persist_hit[k] = oc_over_q[k] && (persist_next >= bvr_regs_oc_persist_i);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          oc_cut_q[k]                   <= 1'b0;
          oc_over_q[k]                  <= 1'b0;
          persist_q                     <= 4'd0;
          mid_q[k*BVR_IPH_W+:BVR_IPH_W] <= {BVR_IPH_W{1'b0}};
          stage_d1_q[k]                 <= 1'b0;
          shoot_d1_q[k]                 <= 1'b0;
          shoot_qual_q[k]               <= 1'b0;
          shoot_q[k]                    <= 1'b0;
          shoot_cnt_q                   <= {BVR_CNT16_W{1'b0}};
        end else begin
          oc_cut_q[k] <= raw_over;

          if (bvr_dpwm_period_i) begin
            persist_q    <= persist_next;
            oc_over_q[k] <= filtered_over;
          end else if (filtered_over) begin
            oc_over_q[k] <= 1'b1;
          end

          if (bvr_fe_iph_vld_i[k] && !bvr_fe_iph_pre_i[k]) begin
            mid_q[k*BVR_IPH_W+:BVR_IPH_W] <= filtered;
          end

          stage_d1_q[k]   <= bvr_sync_stage_fault_i[k];
          shoot_d1_q[k]   <= bvr_sync_shoot_i[k];
          shoot_qual_q[k] <= shoot_qual[k];
          shoot_q[k]      <= shoot_qual[k] & ~shoot_qual_q[k];

          if (bvr_regs_cnt_clr_i) begin
            shoot_cnt_q <= {{(BVR_CNT16_W - 1) {1'b0}}, shoot_q[k]};
          end else if (shoot_q[k] && shoot_cnt_q != CNT_MAX) begin
            shoot_cnt_q <= shoot_cnt_q + 1'b1;
          end
        end
      end

      assign bvr_prot_shoot_cnt_o[k*BVR_CNT16_W+:BVR_CNT16_W] = shoot_cnt_q;
    end
  endgenerate

  assign bvr_prot_oc_cut_o = oc_cut_q;
  assign bvr_prot_shoot_o  = shoot_q;
  assign bvr_prot_oc_evt_o = |oc_cut_q;

  // Cut counter, several phases can be cut in one cycle
  reg  [BVR_CNT16_W-1:0] oc_cnt_q;
  wire [            2:0] oc_cuts;
  wire [  BVR_CNT16_W:0] oc_sum;

  assign oc_cuts = {2'b00, oc_cut_q[0]} + {2'b00, oc_cut_q[1]} + {2'b00, oc_cut_q[2]} +
                   {2'b00, oc_cut_q[3]} + {2'b00, oc_cut_q[4]} + {2'b00, oc_cut_q[5]};
  assign oc_sum  = {1'b0, bvr_regs_cnt_clr_i ? {BVR_CNT16_W{1'b0}} : oc_cnt_q} +
                   {{(BVR_CNT16_W - 2) {1'b0}}, oc_cuts};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oc_cnt_q <= {BVR_CNT16_W{1'b0}};
    end else begin
      oc_cnt_q <= oc_sum[BVR_CNT16_W] ? CNT_MAX : oc_sum[BVR_CNT16_W-1:0];
    end
  end

  assign bvr_prot_oc_cnt_o = oc_cnt_q;

  // ===========================================================================
  // Per-rail faults, sharing and rail current
  // ===========================================================================
  wire [RAILS-1:0] irail_vld;
  wire [     59:0] trim_rail [0:RAILS-1];

  genvar r;
  generate
    for (r = 0; r < RAILS; r = r + 1) begin : g_rail
      localparam [5:0] MASK = (r == 0) ? RAIL0_MASK : RAIL1_MASK;

      wire        [           1:0] state;
      wire                         running;
      wire                         err_vld;
      wire signed [ BVR_ERR_W-1:0] verr;
      wire                         over;
      wire                         under;
      wire        [           7:0] uv_next;
      reg                          ov_prev_q;
      reg         [           7:0] uv_cnt_q;
      reg         [BVR_PFLT_W-1:0] fault_q;

      assign state   = bvr_seq_state_i[r*2+:2];
      assign running = (state == BVR_RAIL_SOFT_START) || (state == BVR_RAIL_REGULATE);
      assign err_vld = bvr_fe_err_vld_i[r];
      assign verr    = bvr_fe_verr_i[r*BVR_ERR_W+:BVR_ERR_W];
      assign over    = verr > $signed(bvr_regs_ov_thr_i);
      assign under   = (verr < $signed(bvr_regs_uv_thr_i)) && (state == BVR_RAIL_REGULATE);
      assign uv_next = !under ? 8'd0 : (uv_cnt_q == 8'hFF) ? 8'hFF : uv_cnt_q + 8'd1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ov_prev_q <= 1'b0;
          uv_cnt_q  <= 8'd0;
          fault_q   <= {BVR_PFLT_W{1'b0}};
        end else begin
          if (err_vld) begin
            ov_prev_q <= over;
            uv_cnt_q  <= uv_next;
          end
          fault_q[BVR_PFLT_OC]    <= bvr_dpwm_period_i && |(oc_persist_hit & MASK);
          fault_q[BVR_PFLT_OV]    <= err_vld && over && ov_prev_q;
          fault_q[BVR_PFLT_UV]    <= err_vld && under && (uv_next >= bvr_regs_uv_count_i);
          fault_q[BVR_PFLT_STAGE] <= |(stage_qual & MASK);
        end
      end

      assign bvr_prot_fault_o[r*BVR_PFLT_W+:BVR_PFLT_W] = fault_q;

      bvr_prot_share #(
          .PHASE_MASK(MASK)
      ) u_share (
          .clk        (clk),
          .rst_n      (rst_n),
          .period_i   (bvr_dpwm_period_i),
          .run_i      (running),
          .phase_on_i (bvr_seq_phase_on_i),
          .iph_i      (mid_q),
          .shift_i    (bvr_regs_share_shift_i),
          .pshift_i   (bvr_regs_share_pshift_i),
          .limit_i    (bvr_regs_trim_limit_i),
          .trim_o     (trim_rail[r]),
          .irail_o    (bvr_prot_irail_o[r*BVR_IRAIL_W+:BVR_IRAIL_W]),
          .irail_vld_o(irail_vld[r])
      );
    end
  endgenerate

  // Rail masks are disjoint, so the trims merge by OR
  generate
    if (RAILS == 1) begin : g_trim_one
      assign bvr_prot_trim_o = trim_rail[0];
    end else begin : g_trim_two
      assign bvr_prot_trim_o = trim_rail[0] | trim_rail[1];
    end
  endgenerate

  // Every rail pipeline starts on the same strobe
  assign bvr_prot_irail_vld_o = irail_vld[0];

  // A raw sample cuts whether or not its phase is in the switching set, since a
  // phase shed at a boundary still finishes the pulse it started. The raw
  // pre-start tag is not needed, and the sharing count is taken from the
  // switching phases rather than the sequencer count.
  wire unused_inputs = &{1'b0, bvr_fe_iph_raw_pre_i, bvr_seq_nactive_i, irail_vld};

endmodule
