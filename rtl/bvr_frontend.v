// =============================================================================
// bvr_frontend.v : sample front end, checks and filters
// =============================================================================

module bvr_frontend #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    // ADC ports
    input wire [  RAILS-1:0] bvr_err_vld_i,
    input wire [RAILS*8-1:0] bvr_err_data_i,
    input wire [        5:0] bvr_iph_vld_i,
    input wire [       59:0] bvr_iph_data_i,
    input wire               bvr_vin_vld_i,
    input wire [       11:0] bvr_vin_data_i,
    input wire               bvr_iin_vld_i,
    input wire [       11:0] bvr_iin_data_i,

    // Requests and state
    input wire [  RAILS-1:0] bvr_dpwm_err_req_i,
    input wire [        5:0] bvr_dpwm_iph_req_i,
    input wire [        5:0] bvr_dpwm_iph_pre_i,
    input wire               bvr_dpwm_vi_req_i,
    input wire [RAILS*3-1:0] bvr_seq_nactive_i,
    input wire [  RAILS-1:0] bvr_seq_run_i,
    input wire [RAILS*2-1:0] bvr_seq_state_i,
    input wire               bvr_pe_win_start_i,

    // Per-channel configuration
    input wire [  2:0] bvr_regs_err_soft_shift_i,
    input wire [119:0] bvr_regs_fe_min_i,
    input wire [119:0] bvr_regs_fe_max_i,
    input wire [  9:0] bvr_regs_fe_med_i,
    input wire [ 79:0] bvr_regs_fe_stuck_i,
    input wire [ 79:0] bvr_regs_fe_stale_i,
    input wire         bvr_regs_cnt_clr_i,

    // Error to compensator and protection
    output wire [RAILS-1:0]    bvr_fe_err_vld_o,
    output wire [RAILS*16-1:0] bvr_fe_err_o,
    output wire [RAILS*8-1:0]  bvr_fe_verr_o,

    // Phase current, raw and filtered
    output wire [ 5:0] bvr_fe_iph_raw_vld_o,
    output wire [59:0] bvr_fe_iph_raw_o,
    output wire [ 5:0] bvr_fe_iph_raw_pre_o,
    output wire [ 5:0] bvr_fe_iph_vld_o,
    output wire [59:0] bvr_fe_iph_o,
    output wire [ 5:0] bvr_fe_iph_pre_o,

    // Input voltage and current pair
    output wire        bvr_fe_vi_vld_o,
    output wire [11:0] bvr_fe_vin_o,
    output wire [11:0] bvr_fe_iin_o,
    output wire [15:0] bvr_fe_win_rej_o,

    // Counters and events
    output wire [    159:0] bvr_fe_rej_cnt_o,
    output wire [RAILS-1:0] bvr_fe_err_stale_o,
    output wire             bvr_fe_rej_evt_o
);

  `include "bvr_defs.vh"

  localparam integer CHANNELS = 10;
  localparam integer CH_IPH = 2;
  localparam integer CH_VIN = 8;
  localparam integer CH_IIN = 9;
  localparam integer CODE_W = 12;
  localparam integer FIELD_W = 8;
  localparam integer SCALE_W = 7;

  // Reject pulses by counter index
  wire [CHANNELS-1:0] rej;

  // Channel outputs that a channel type does not use are named unused_ so
  // that lint skips them, because the channel module is shared by all types.

  // ===========================================================================
  // Error channels
  // ===========================================================================
  wire [RAILS-1:0] err_rej;

  genvar r;
  generate
    for (r = 0; r < RAILS; r = r + 1) begin : g_err
      localparam integer NFULL = (RAILS == 1) ? 6 : ((r == 0) ? 4 : 2);

      wire                 next_vld;
      wire [BVR_ERR_W-1:0] next;
      wire                 stale;
      wire                 unused_raw_vld;
      wire [BVR_ERR_W-1:0] unused_raw;
      wire                 unused_raw_tag;
      wire                 unused_smp_tag;

      bvr_fe_chan #(
          .WIDTH (BVR_ERR_W),
          .SIGNED(1),
          .RUN_W (8)
      ) u_chan (
          .clk       (clk),
          .rst_n     (rst_n),
          .req_i     (bvr_dpwm_err_req_i[r]),
          .tag_i     (1'b0),
          .vld_i     (bvr_err_vld_i[r]),
          .data_i    (bvr_err_data_i[r*BVR_ERR_W+:BVR_ERR_W]),
          .min_i     (bvr_regs_fe_min_i[r*CODE_W+:BVR_ERR_W]),
          .max_i     (bvr_regs_fe_max_i[r*CODE_W+:BVR_ERR_W]),
          .med_i     (bvr_regs_fe_med_i[r]),
          .stuck_i   (bvr_regs_fe_stuck_i[r*FIELD_W+:FIELD_W]),
          .stale_i   (bvr_regs_fe_stale_i[r*FIELD_W+:FIELD_W]),
          .raw_vld_o (unused_raw_vld),
          .raw_o     (unused_raw),
          .raw_tag_o (unused_raw_tag),
          .next_vld_o(next_vld),
          .next_o    (next),
          .smp_vld_o (bvr_fe_err_vld_o[r]),
          .smp_o     (bvr_fe_verr_o[r*BVR_ERR_W+:BVR_ERR_W]),
          .smp_tag_o (unused_smp_tag),
          .rej_o     (err_rej[r]),
          .stale_o   (stale)
      );

      // Phase-count scaling
      reg  [SCALE_W-1:0]    scale;
      reg  [BVR_ERRS_W-1:0] err_q;
      wire [BVR_ERRS_W-1:0] product;

      always @(*) begin
        scale = 7'd16;
        case (NFULL)
          6: begin
            case (bvr_seq_nactive_i[r*BVR_NACT_W+:BVR_NACT_W])
              3'd1: scale = 7'd32;
              3'd2: scale = 7'd48;
              3'd3: scale = 7'd32;
              3'd4: scale = 7'd24;
              3'd5: scale = 7'd19;
              default: scale = 7'd16;
            endcase
          end
          4: begin
            case (bvr_seq_nactive_i[r*BVR_NACT_W+:BVR_NACT_W])
              3'd1: scale = 7'd21;
              3'd2: scale = 7'd32;
              3'd3: scale = 7'd21;
              default: scale = 7'd16;
            endcase
          end
          default: begin
            case (bvr_seq_nactive_i[r*BVR_NACT_W+:BVR_NACT_W])
              3'd1: scale = 7'd11;
              default: scale = 7'd16;
            endcase
          end
        endcase
      end

      assign product = $signed(next) * $signed({1'b0, scale});

      // Soft start runs at reduced gain. At full gain the loop pumps the
      // output against the minimum-duty clamp while the set point is low.
      // Samples taken before the rail starts are reduced too, so the first
      // sample of a start does not kick the derivative term.
      wire [1:0] state = bvr_seq_state_i[r*2+:2];
      wire reduced = (state != BVR_RAIL_REGULATE);
      wire signed [BVR_ERRS_W-1:0] soft_product = $signed(product) >>> bvr_regs_err_soft_shift_i;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_q <= {BVR_ERRS_W{1'b0}};
        end else if (next_vld) begin
          err_q <= reduced ? soft_product : product;
        end
      end

      assign bvr_fe_err_o[r*BVR_ERRS_W+:BVR_ERRS_W] = err_q;
      assign bvr_fe_err_stale_o[r]                  = stale & bvr_seq_run_i[r];
    end
  endgenerate

  assign rej[0] = err_rej[0];
  generate
    if (RAILS > 1) begin : g_rej_err1
      assign rej[1] = err_rej[1];
    end else begin : g_rej_err1_none
      assign rej[1] = 1'b0;
    end
  endgenerate

  // ===========================================================================
  // Phase-current channels
  // ===========================================================================
  genvar k;
  generate
    for (k = 0; k < BVR_PHASES; k = k + 1) begin : g_iph
      wire                 unused_next_vld;
      wire [BVR_IPH_W-1:0] unused_next;
      wire                 unused_stale;

      bvr_fe_chan #(
          .WIDTH (BVR_IPH_W),
          .SIGNED(1),
          .RUN_W (8)
      ) u_chan (
          .clk       (clk),
          .rst_n     (rst_n),
          .req_i     (bvr_dpwm_iph_req_i[k]),
          .tag_i     (bvr_dpwm_iph_pre_i[k]),
          .vld_i     (bvr_iph_vld_i[k]),
          .data_i    (bvr_iph_data_i[k*BVR_IPH_W+:BVR_IPH_W]),
          .min_i     (bvr_regs_fe_min_i[(CH_IPH+k)*CODE_W+:BVR_IPH_W]),
          .max_i     (bvr_regs_fe_max_i[(CH_IPH+k)*CODE_W+:BVR_IPH_W]),
          .med_i     (bvr_regs_fe_med_i[CH_IPH+k]),
          .stuck_i   (bvr_regs_fe_stuck_i[(CH_IPH+k)*FIELD_W+:FIELD_W]),
          .stale_i   (bvr_regs_fe_stale_i[(CH_IPH+k)*FIELD_W+:FIELD_W]),
          .raw_vld_o (bvr_fe_iph_raw_vld_o[k]),
          .raw_o     (bvr_fe_iph_raw_o[k*BVR_IPH_W+:BVR_IPH_W]),
          .raw_tag_o (bvr_fe_iph_raw_pre_o[k]),
          .next_vld_o(unused_next_vld),
          .next_o    (unused_next),
          .smp_vld_o (bvr_fe_iph_vld_o[k]),
          .smp_o     (bvr_fe_iph_o[k*BVR_IPH_W+:BVR_IPH_W]),
          .smp_tag_o (bvr_fe_iph_pre_o[k]),
          .rej_o     (rej[CH_IPH+k]),
          .stale_o   (unused_stale)
      );
    end
  endgenerate

  // ===========================================================================
  // Input voltage and current
  // ===========================================================================
  wire                 vin_vld;
  wire                 iin_vld;
  wire                 unused_vin_raw_vld;
  wire [BVR_VIN_W-1:0] unused_vin_raw;
  wire                 unused_vin_raw_tag;
  wire                 unused_vin_next_vld;
  wire [BVR_VIN_W-1:0] unused_vin_next;
  wire                 unused_vin_tag;
  wire                 unused_vin_stale;
  wire                 unused_iin_raw_vld;
  wire [BVR_IIN_W-1:0] unused_iin_raw;
  wire                 unused_iin_raw_tag;
  wire                 unused_iin_next_vld;
  wire [BVR_IIN_W-1:0] unused_iin_next;
  wire                 unused_iin_tag;
  wire                 unused_iin_stale;

  bvr_fe_chan #(
      .WIDTH (BVR_VIN_W),
      .SIGNED(0),
      .RUN_W (8)
  ) u_vin (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_i     (bvr_dpwm_vi_req_i),
      .tag_i     (1'b0),
      .vld_i     (bvr_vin_vld_i),
      .data_i    (bvr_vin_data_i),
      .min_i     (bvr_regs_fe_min_i[CH_VIN*CODE_W+:BVR_VIN_W]),
      .max_i     (bvr_regs_fe_max_i[CH_VIN*CODE_W+:BVR_VIN_W]),
      .med_i     (bvr_regs_fe_med_i[CH_VIN]),
      .stuck_i   (bvr_regs_fe_stuck_i[CH_VIN*FIELD_W+:FIELD_W]),
      .stale_i   (bvr_regs_fe_stale_i[CH_VIN*FIELD_W+:FIELD_W]),
      .raw_vld_o (unused_vin_raw_vld),
      .raw_o     (unused_vin_raw),
      .raw_tag_o (unused_vin_raw_tag),
      .next_vld_o(unused_vin_next_vld),
      .next_o    (unused_vin_next),
      .smp_vld_o (vin_vld),
      .smp_o     (bvr_fe_vin_o),
      .smp_tag_o (unused_vin_tag),
      .rej_o     (rej[CH_VIN]),
      .stale_o   (unused_vin_stale)
  );

  bvr_fe_chan #(
      .WIDTH (BVR_IIN_W),
      .SIGNED(0),
      .RUN_W (8)
  ) u_iin (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_i     (bvr_dpwm_vi_req_i),
      .tag_i     (1'b0),
      .vld_i     (bvr_iin_vld_i),
      .data_i    (bvr_iin_data_i),
      .min_i     (bvr_regs_fe_min_i[CH_IIN*CODE_W+:BVR_IIN_W]),
      .max_i     (bvr_regs_fe_max_i[CH_IIN*CODE_W+:BVR_IIN_W]),
      .med_i     (bvr_regs_fe_med_i[CH_IIN]),
      .stuck_i   (bvr_regs_fe_stuck_i[CH_IIN*FIELD_W+:FIELD_W]),
      .stale_i   (bvr_regs_fe_stale_i[CH_IIN*FIELD_W+:FIELD_W]),
      .raw_vld_o (unused_iin_raw_vld),
      .raw_o     (unused_iin_raw),
      .raw_tag_o (unused_iin_raw_tag),
      .next_vld_o(unused_iin_next_vld),
      .next_o    (unused_iin_next),
      .smp_vld_o (iin_vld),
      .smp_o     (bvr_fe_iin_o),
      .smp_tag_o (unused_iin_tag),
      .rej_o     (rej[CH_IIN]),
      .stale_o   (unused_iin_stale)
  );

  // Pair the two samples of one request
  reg  vin_done_q;
  reg  iin_done_q;
  wire vin_have;
  wire iin_have;
  wire pair;

  assign vin_have = vin_vld | vin_done_q;
  assign iin_have = iin_vld | iin_done_q;
  assign pair     = vin_have & iin_have;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_done_q <= 1'b0;
      iin_done_q <= 1'b0;
    end else begin
      vin_done_q <= vin_have & ~pair;
      iin_done_q <= iin_have & ~pair;
    end
  end

  assign bvr_fe_vi_vld_o = pair;

  // ===========================================================================
  // Reject counters
  // ===========================================================================
  localparam [BVR_CNT16_W-1:0] CNT_MAX = {BVR_CNT16_W{1'b1}};

  genvar c;
  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_rej_cnt
      reg [BVR_CNT16_W-1:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {BVR_CNT16_W{1'b0}};
        end else if (bvr_regs_cnt_clr_i) begin
          count_q <= {{(BVR_CNT16_W - 1) {1'b0}}, rej[c]};
        end else if (rej[c] && count_q != CNT_MAX) begin
          count_q <= count_q + 1'b1;
        end
      end

      assign bvr_fe_rej_cnt_o[c*BVR_CNT16_W+:BVR_CNT16_W] = count_q;
    end
  endgenerate

  // Window rejects, input V and I only
  reg  [BVR_CNT16_W-1:0] win_rej_q;
  wire [            1:0] win_add;
  wire [BVR_CNT16_W-1:0] win_base;
  wire [  BVR_CNT16_W:0] win_sum;

  assign win_add  = {1'b0, rej[CH_VIN]} + {1'b0, rej[CH_IIN]};
  assign win_base = bvr_pe_win_start_i ? {BVR_CNT16_W{1'b0}} : win_rej_q;
  assign win_sum  = {1'b0, win_base} + {{(BVR_CNT16_W - 1) {1'b0}}, win_add};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rej_q <= {BVR_CNT16_W{1'b0}};
    end else begin
      win_rej_q <= win_sum[BVR_CNT16_W] ? CNT_MAX : win_sum[BVR_CNT16_W-1:0];
    end
  end

  assign bvr_fe_win_rej_o = win_rej_q;
  assign bvr_fe_rej_evt_o = |rej;

  // The upper bits of the narrower channels' range fields, and with one rail
  // the words of channel 1, are read nowhere
  wire unused_config = ^{bvr_regs_fe_min_i, bvr_regs_fe_max_i, bvr_regs_fe_med_i,
                         bvr_regs_fe_stuck_i, bvr_regs_fe_stale_i};

endmodule
