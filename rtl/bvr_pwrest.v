// =============================================================================
// bvr_pwrest.v : input power estimator, A-B-B-A windows and flags
// =============================================================================

module bvr_pwrest #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    // -------------------------------------------------------------------------
    // Time base and input samples
    // -------------------------------------------------------------------------
    input wire        bvr_dpwm_period_i,
    input wire        bvr_fe_vi_vld_i,
    input wire [11:0] bvr_fe_vin_i,
    input wire [11:0] bvr_fe_iin_i,
    input wire [15:0] bvr_fe_win_rej_i,

    // -------------------------------------------------------------------------
    // Flag sources
    // -------------------------------------------------------------------------
    input wire [RAILS*13-1:0] bvr_prot_irail_i,
    input wire                bvr_prot_irail_vld_i,
    input wire [   RAILS-1:0] bvr_fe_err_vld_i,
    input wire [ RAILS*8-1:0] bvr_fe_verr_i,
    input wire [ RAILS*2-1:0] bvr_seq_state_i,
    input wire [RAILS*10-1:0] bvr_seq_vset_i,
    input wire [ RAILS*3-1:0] bvr_seq_nactive_i,
    input wire [ RAILS*2-1:0] bvr_opt_band_i,
    input wire [         5:0] bvr_prot_shoot_i,
    input wire [         5:0] bvr_regs_dt_wr_i,
    input wire [         5:0] bvr_regs_floor_wr_i,

    // -------------------------------------------------------------------------
    // Optimizer
    // -------------------------------------------------------------------------
    input wire        bvr_opt_group_start_i,
    input wire        bvr_opt_group_order_i,
    input wire        bvr_opt_group_first_i,
    input wire        bvr_opt_group_rail_i,
    input wire        bvr_opt_group_type_i,
    input wire [11:0] bvr_opt_group_delta_i,
    input wire        bvr_opt_group_abort_i,

    // -------------------------------------------------------------------------
    // Configuration
    // -------------------------------------------------------------------------
    input wire [        4:0] bvr_regs_pe_win_i,
    input wire [        7:0] bvr_regs_pe_settle_i,
    input wire [        3:0] bvr_regs_pe_var_shift_i,
    input wire [        7:0] bvr_regs_pe_k_i,
    input wire [       31:0] bvr_regs_pe_var_init_i,
    input wire               bvr_regs_pe_var_load_i,
    input wire [       15:0] bvr_regs_pe_rej_limit_i,
    input wire [        9:0] bvr_regs_pe_load_delta_i,
    input wire [       15:0] bvr_regs_pe_contrast_i,
    input wire [       15:0] bvr_regs_pe_pair_limit_i,
    input wire [        3:0] bvr_regs_pe_offs_shift_i,
    input wire [        3:0] bvr_regs_opt_pairs_i,
    input wire [RAILS*8-1:0] bvr_regs_err_band_i,

    // -------------------------------------------------------------------------
    // Schedule, flags and results
    // -------------------------------------------------------------------------
    output wire        bvr_pe_win_start_o,
    output wire        bvr_pe_lead_o,
    output wire        bvr_pe_group_begin_o,
    output wire        bvr_pe_order_o,
    output wire        bvr_pe_apply_b_o,
    output wire        bvr_pe_apply_a_o,
    output wire        bvr_pe_busy_o,
    output wire        bvr_pe_flag_o,
    output wire        bvr_pe_win_done_o,
    output wire        bvr_pe_win_flag_o,
    output wire        bvr_pe_verdict_vld_o,
    output wire [ 1:0] bvr_pe_verdict_o,
    output wire        bvr_pe_group_flag_o,
    output wire        bvr_pe_pair_done_o,
    output wire        bvr_pe_pair_flag_o,
    output wire [23:0] bvr_pe_dp_o,
    output wire [23:0] bvr_pe_z_o,
    output wire [28:0] bvr_pe_sum_o,
    output wire [ 4:0] bvr_pe_pool_n_o,
    output wire [ 4:0] bvr_pe_groups_o,
    output wire [31:0] bvr_pe_contrast_o,
    output wire [45:0] bvr_pe_var_o,
    output wire [45:0] bvr_pe_var_d_o,
    output wire [23:0] bvr_pe_d_o,
    output wire [63:0] bvr_pe_offs_o,
    output wire [31:0] bvr_pe_pair_c_o,
    output wire [31:0] bvr_pe_pair_o_o
);

  `include "bvr_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths, segments and windows
  // ---------------------------------------------------------------------------
  localparam integer PROD_W = BVR_VIN_W + BVR_IIN_W;
  localparam integer SUM_W = PROD_W + 11;
  localparam integer CNT_W = 10;
  localparam integer BLK_W = 5;
  localparam integer LOAD_W = 24;
  localparam integer LIMIT_W = 21;
  localparam integer BAND_W = 8;
  localparam integer WINDOWS = 4;

  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_MON = 2'd1;
  localparam [1:0] SEQ_SETTLE = 2'd2;
  localparam [1:0] SEQ_ACC = 2'd3;

  localparam [1:0] WIN_1 = 2'd0;
  localparam [1:0] WIN_2 = 2'd1;
  localparam [1:0] WIN_3 = 2'd2;
  localparam [1:0] WIN_4 = 2'd3;

  localparam integer LEAD_W = 10;
  localparam integer SPAN_W = 11;
  localparam integer LFSR_W = BVR_PE_LFSR_W;
  localparam integer POOL_W = BVR_PE_POOL_W;
  localparam integer DELTA_W = 12;

  // ===========================================================================
  // Group control
  // ===========================================================================
  reg  [       1:0] seq_q;
  reg  [       1:0] win_q;
  reg  [ CNT_W-1:0] count_q;
  reg               pend_q;
  reg               busy_q;
  reg  [LEAD_W-1:0] lead_q;
  reg               order_q;
  wire              lead_done;
  wire              abort;
  wire              accept;
  wire              win_end;
  wire              settle_end;
  wire              settle_zero;
  wire              verdict_vld;

  assign abort       = bvr_opt_group_abort_i & busy_q;
  assign accept      = bvr_opt_group_start_i & ~busy_q;
  assign win_end     = count_q >= {bvr_regs_pe_win_i, {BLK_W{1'b1}}};
  assign settle_end  = {1'b0, count_q} + 1'b1 >= {3'b000, bvr_regs_pe_settle_i};
  assign settle_zero = (bvr_regs_pe_settle_i == 8'd0);
  assign lead_done   = (lead_q == {LEAD_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Segment decision at the period boundary
  // ---------------------------------------------------------------------------
  reg [      1:0] seq_d;
  reg [      1:0] win_d;
  reg [CNT_W-1:0] count_d;
  reg             open;
  reg             start_acc;
  reg             close;
  reg             apply_b;
  reg             apply_a;
  reg             group_begin;

  always @(*) begin
    seq_d       = seq_q;
    win_d       = win_q;
    count_d     = count_q;
    open        = 1'b0;
    start_acc   = 1'b0;
    close       = 1'b0;
    apply_b     = 1'b0;
    apply_a     = 1'b0;
    group_begin = 1'b0;
    if (abort) begin
      seq_d   = SEQ_IDLE;
      count_d = {CNT_W{1'b0}};
    end else if (bvr_dpwm_period_i) begin
      count_d = count_q + 1'b1;
      if (pend_q && lead_done) begin
        group_begin = 1'b1;
        open        = 1'b1;
        apply_b     = order_q;
        win_d       = WIN_1;
        count_d     = {CNT_W{1'b0}};
        seq_d       = settle_zero ? SEQ_ACC : SEQ_SETTLE;
        start_acc   = settle_zero;
      end else begin
        case (seq_q)
          SEQ_IDLE: begin
            seq_d     = SEQ_MON;
            count_d   = {CNT_W{1'b0}};
            open      = 1'b1;
            start_acc = 1'b1;
          end
          SEQ_MON: begin
            if (win_end) begin
              close     = 1'b1;
              count_d   = {CNT_W{1'b0}};
              open      = 1'b1;
              start_acc = 1'b1;
            end
          end
          SEQ_SETTLE: begin
            if (settle_end) begin
              seq_d     = SEQ_ACC;
              count_d   = {CNT_W{1'b0}};
              start_acc = 1'b1;
            end
          end
          default: begin
            if (win_end) begin
              close   = 1'b1;
              count_d = {CNT_W{1'b0}};
              open    = 1'b1;
              apply_b = order_q ? (win_q == WIN_3) : (win_q == WIN_1);
              apply_a = order_q ? (win_q == WIN_1 || win_q == WIN_4) : (win_q == WIN_3);
              if (win_q == WIN_4) begin
                seq_d     = SEQ_MON;
                start_acc = 1'b1;
              end else begin
                win_d     = win_q + 1'b1;
                seq_d     = settle_zero ? SEQ_ACC : SEQ_SETTLE;
                start_acc = settle_zero;
              end
            end
          end
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q   <= SEQ_IDLE;
      win_q   <= WIN_1;
      count_q <= {CNT_W{1'b0}};
    end else begin
      seq_q   <= seq_d;
      win_q   <= win_d;
      count_q <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Start, lead-in, pending and busy
  // ---------------------------------------------------------------------------
  // Sixteen LFSR steps per accepted start, so every lead-in is drawn from
  // fresh sequence bits.
  function [LFSR_W-1:0] lfsr_advance;
    input [LFSR_W-1:0] state;
    reg [LFSR_W-1:0] next;
    integer step;
    begin
      next = state;
      for (step = 0; step < LFSR_W; step = step + 1) begin
        next = {next[0] ^ next[2] ^ next[3] ^ next[5], next[LFSR_W-1:1]};
      end
      lfsr_advance = next;
    end
  endfunction

  reg [LFSR_W-1:0] lfsr_q;
  reg [POOL_W-1:0] groups_q;
  reg rail_q;
  reg type_q;
  reg [DELTA_W-1:0] delta_q;
  wire [LFSR_W-1:0] lfsr_next = lfsr_advance(lfsr_q);
  wire [SPAN_W-1:0] span = {bvr_regs_pe_win_i + 6'd1, {BLK_W{1'b0}}} +
      {3'b000, bvr_regs_pe_settle_i};
  wire [SPAN_W-1:0] smear1 = span | {1'b0, span[SPAN_W-1:1]};
  wire [SPAN_W-1:0] smear2 = smear1 | {2'b00, smear1[SPAN_W-1:2]};
  wire [SPAN_W-1:0] smear4 = smear2 | {4'h0, smear2[SPAN_W-1:4]};
  wire [SPAN_W-1:0] smear8 = smear4 | {8'h00, smear4[SPAN_W-1:8]};
  wire [LEAD_W-1:0] lead_mask = smear8[SPAN_W-1:1];
  wire unused_span = smear8[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= 1'b0;
      busy_q   <= 1'b0;
      lead_q   <= {LEAD_W{1'b0}};
      order_q  <= 1'b0;
      lfsr_q   <= BVR_PE_LFSR_SEED;
      groups_q <= {POOL_W{1'b0}};
      rail_q   <= 1'b0;
      type_q   <= 1'b0;
      delta_q  <= {DELTA_W{1'b0}};
    end else if (abort) begin
      pend_q <= 1'b0;
      busy_q <= 1'b0;
    end else if (accept) begin
      pend_q  <= 1'b1;
      busy_q  <= 1'b1;
      lead_q  <= lfsr_next[LEAD_W-1:0] & lead_mask;
      order_q <= bvr_opt_group_order_i;
      rail_q  <= bvr_opt_group_rail_i;
      type_q  <= bvr_opt_group_type_i;
      delta_q <= bvr_opt_group_delta_i;
      lfsr_q  <= lfsr_next;
      if (bvr_opt_group_first_i) groups_q <= {{(POOL_W - 1) {1'b0}}, 1'b1};
      else if (groups_q != {POOL_W{1'b1}}) groups_q <= groups_q + 1'b1;
    end else begin
      if (group_begin) pend_q <= 1'b0;
      else if (pend_q && bvr_dpwm_period_i) lead_q <= lead_q - 1'b1;
      if (verdict_vld) busy_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Window flags
  // ===========================================================================
  reg [ RAILS*2-1:0] state_q;
  reg [ RAILS*3-1:0] nactive_q;
  reg [ RAILS*2-1:0] band_q;
  reg [RAILS*10-1:0] vset_q;
  reg                hist_vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= {RAILS * 2{1'b0}};
      nactive_q  <= {RAILS * 3{1'b0}};
      band_q     <= {RAILS * 2{1'b0}};
      vset_q     <= {RAILS * 10{1'b0}};
      hist_vld_q <= 1'b0;
    end else begin
      state_q    <= bvr_seq_state_i;
      nactive_q  <= bvr_seq_nactive_i;
      band_q     <= bvr_opt_band_i;
      vset_q     <= bvr_seq_vset_i;
      hist_vld_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rail events
  // ---------------------------------------------------------------------------
  wire [RAILS-1:0] rail_evt;
  wire [RAILS-1:0] regulate;

  genvar r;
  generate
    for (r = 0; r < RAILS; r = r + 1) begin : g_rail
      wire [       1:0] state;
      wire [BAND_W-1:0] verr;
      wire [BAND_W-1:0] verr_neg;
      wire [BAND_W-1:0] verr_mag;
      wire              out_of_band;
      wire              changed;
      wire              set_point;

      assign state = bvr_seq_state_i[2*r+:2];
      assign verr = bvr_fe_verr_i[BAND_W*r+:BAND_W];
      assign verr_neg = -verr;
      assign verr_mag = verr[BAND_W-1] ? verr_neg : verr;
      assign out_of_band = bvr_fe_err_vld_i[r] && (state == BVR_RAIL_REGULATE) &&
          (verr_mag > bvr_regs_err_band_i[BAND_W*r+:BAND_W]);
      assign changed     = hist_vld_q && ((state != state_q[2*r+:2]) ||
          (bvr_seq_nactive_i[3*r+:3] != nactive_q[3*r+:3]) ||
          (bvr_opt_band_i[2*r+:2] != band_q[2*r+:2]));

      assign set_point   = hist_vld_q && (state == BVR_RAIL_REGULATE) &&
          (bvr_seq_vset_i[BVR_VSET_W*r+:BVR_VSET_W] != vset_q[BVR_VSET_W*r+:BVR_VSET_W]);

      assign rail_evt[r] = out_of_band | changed | set_point | (state == BVR_RAIL_SOFT_START);
      assign regulate[r] = (state == BVR_RAIL_REGULATE);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sticky flag of the current window
  // ---------------------------------------------------------------------------
  // The reject count is checked only from the cycle after the window start,
  // because the front end shows the old window's count in the start cycle.
  // An abort leaves its window current, flag included, up to the next
  // boundary, so an event in the abort cycle or after it still sets the hold.
  // A group's begin drops the monitor window unreported, so a reject count
  // that first crosses the limit in that boundary cycle flags W1 instead.
  // No window is current from reset to the first boundary.
  reg  flag_q;
  reg  rej_en_q;
  reg  current_q;
  wire events;
  wire rej_over;
  wire close_flag;

  assign events = (|rail_evt) | (|bvr_prot_shoot_i) | (|bvr_regs_dt_wr_i) | (|bvr_regs_floor_wr_i);
  assign rej_over = rej_en_q && (bvr_fe_win_rej_i > bvr_regs_pe_rej_limit_i);
  assign close_flag = flag_q | rej_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q    <= 1'b0;
      rej_en_q  <= 1'b0;
      current_q <= 1'b0;
    end else begin
      rej_en_q <= (seq_d == SEQ_MON) || (seq_d == SEQ_ACC);
      if (open) begin
        current_q <= 1'b1;
        flag_q    <= events | (group_begin & rej_over & ~flag_q);
      end else if (current_q) begin
        flag_q <= flag_q | events | rej_over;
      end
    end
  end

  // ===========================================================================
  // Load current per window
  // ===========================================================================
  reg  [      LIMIT_W-1:0] limit_q;
  reg  [ RAILS*LOAD_W-1:0] load_acc_q;
  reg  [ RAILS*LOAD_W-1:0] load_prev_q;
  reg                      prev_ok_q;
  wire                     load_now;
  wire [          BLK_W:0] limit_blocks;
  wire [LIMIT_W-BLK_W-1:0] limit_product;

  assign load_now = bvr_prot_irail_vld_i && ((seq_d == SEQ_MON) || (seq_d == SEQ_ACC));

  // Limit is the load delta times W
  assign limit_blocks = {1'b0, bvr_regs_pe_win_i} + 1'b1;
  assign limit_product = bvr_regs_pe_load_delta_i * limit_blocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= {LIMIT_W{1'b0}};
    end else begin
      limit_q <= {limit_product, {BLK_W{1'b0}}};
    end
  end

  integer i;
  integer rail;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_acc_q  <= {RAILS * LOAD_W{1'b0}};
      load_prev_q <= {RAILS * LOAD_W{1'b0}};
      prev_ok_q   <= 1'b0;
    end else begin
      for (i = 0; i < RAILS; i = i + 1) begin
        if (start_acc) begin
          load_acc_q[i*LOAD_W+:LOAD_W] <= load_now ?
              {{(LOAD_W - BVR_IRAIL_W) {bvr_prot_irail_i[i*BVR_IRAIL_W+BVR_IRAIL_W-1]}},
               bvr_prot_irail_i[i*BVR_IRAIL_W+:BVR_IRAIL_W]} : {LOAD_W{1'b0}};
        end else if (load_now) begin
          load_acc_q[i*LOAD_W+:LOAD_W] <= load_acc_q[i*LOAD_W+:LOAD_W] +
              {{(LOAD_W - BVR_IRAIL_W) {bvr_prot_irail_i[i*BVR_IRAIL_W+BVR_IRAIL_W-1]}},
               bvr_prot_irail_i[i*BVR_IRAIL_W+:BVR_IRAIL_W]};
        end
      end
      if (close) load_prev_q <= load_acc_q;
      if (abort || group_begin) prev_ok_q <= 1'b0;
      else if (close) prev_ok_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window close, three stages
  // ---------------------------------------------------------------------------
  reg                     c1_vld_q;
  reg                     c1_group_q;
  reg                     c1_flag_q;
  reg                     c1_cmp_q;
  reg  [RAILS*LOAD_W-1:0] c1_end_q;
  reg  [RAILS*LOAD_W-1:0] c1_prev_q;
  reg                     c2_vld_q;
  reg                     c2_group_q;
  reg                     c2_flag_q;
  reg                     c2_cmp_q;
  reg  [RAILS*LOAD_W-1:0] c2_diff_q;
  reg                     done_q;
  reg                     done_flag_q;
  reg                     group_flag_q;
  reg                     stat_start_q;
  reg                     stat_flag_q;
  reg  [       RAILS-1:0] reg_start_q;
  reg                     reg_lost_q;
  wire                    last_close;
  wire                    loadc_vld;
  wire                    loadc_flag;
  wire [            31:0] loadc_value;
  reg  [       RAILS-1:0] over;
  wire [      LOAD_W-1:0] limit_pos;
  wire [      LOAD_W-1:0] limit_neg;

  // Optimizer hold, rebuilt from the same window reports. A boundary that
  // applies B while the hold stands finds B withheld, so the group is flagged
  // even when every one of its own windows is clean.
  reg  hold_q;
  wire b_held = apply_b & (hold_q | flag_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= 1'b0;
    else if (flag_q || (done_q && done_flag_q)) hold_q <= 1'b1;
    else if (done_q) hold_q <= 1'b0;
  end

  assign limit_pos = {{(LOAD_W - LIMIT_W) {1'b0}}, limit_q};
  assign limit_neg = -limit_pos;

  integer j;
  always @(*) begin
    for (j = 0; j < RAILS; j = j + 1) begin
      over[j] = ($signed(c2_diff_q[j*LOAD_W+:LOAD_W]) > $signed(limit_pos)) ||
          ($signed(c2_diff_q[j*LOAD_W+:LOAD_W]) < $signed(limit_neg));
    end
  end

  // Window-close payload, qualified by the stage valids and left unreset
  always @(posedge clk) begin
    // Stage 1: capture at the boundary
    if (close) begin
      c1_group_q <= (seq_q == SEQ_ACC);
      c1_flag_q  <= close_flag;
      c1_cmp_q   <= prev_ok_q;
      c1_end_q   <= load_acc_q;
      c1_prev_q  <= load_prev_q;
    end

    // Stage 2: load differences
    if (c1_vld_q) begin
      c2_group_q <= c1_group_q;
      c2_flag_q  <= c1_flag_q;
      c2_cmp_q   <= c1_cmp_q;
      for (rail = 0; rail < RAILS; rail = rail + 1) begin
        c2_diff_q[rail*LOAD_W+:LOAD_W] <= c1_end_q[rail*LOAD_W+:LOAD_W] -
                                          c1_prev_q[rail*LOAD_W+:LOAD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_vld_q     <= 1'b0;
      c2_vld_q     <= 1'b0;
      done_q       <= 1'b0;
      done_flag_q  <= 1'b0;
      group_flag_q <= 1'b0;
      stat_start_q <= 1'b0;
      stat_flag_q  <= 1'b0;
      reg_start_q  <= {RAILS{1'b0}};
      reg_lost_q   <= 1'b0;
    end else begin
      // Stage valids. Reports go on through an abort, because a flagged
      // report is all that sets the hold for a window flagged by its load test.
      c1_vld_q <= close;
      c2_vld_q <= c1_vld_q;

      // Stage 3: report the window
      done_q   <= c2_vld_q;
      if (c2_vld_q) done_flag_q <= c2_flag_q | (c2_cmp_q & (|over));
      if (group_begin) group_flag_q <= b_held;
      else group_flag_q <= group_flag_q | b_held |
                           (c2_vld_q & c2_group_q & (c2_flag_q | (c2_cmp_q & (|over))));

      // Rails regulating at the group's start and its end
      if (group_begin) reg_start_q <= regulate;
      if (last_close) reg_lost_q <= |(reg_start_q & ~regulate);

      // Start the statistics once the load contrast is known
      stat_start_q <= loadc_vld & busy_q & ~abort;
      if (loadc_vld) stat_flag_q <= group_flag_q | reg_lost_q | loadc_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // Load contrast of the group
  // ---------------------------------------------------------------------------
  wire b_window = order_q ? (win_d == WIN_1 || win_d == WIN_4) : (win_d == WIN_2 || win_d == WIN_3);

  assign last_close = close && (seq_q == SEQ_ACC) && (win_q == WIN_4);

  bvr_pwrest_loadc #(
      .RAILS(RAILS)
  ) u_loadc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear_i   (group_begin),
      .add_i     (load_now && (seq_d == SEQ_ACC)),
      .b_window_i(b_window),
      .irail_i   (bvr_prot_irail_i),
      .close_i   (last_close),
      .cancel_i  (abort),
      .vset_i    (bvr_seq_vset_i),
      .regulate_i(regulate),
      .limit_i   (bvr_regs_pe_contrast_i),
      .win_i     (bvr_regs_pe_win_i),
      .vld_o     (loadc_vld),
      .flag_o    (loadc_flag),
      .contrast_o(loadc_value)
  );

  // ===========================================================================
  // Power accumulation
  // ===========================================================================
  reg                      vld_s1_q;
  reg  [              1:0] win_s1_q;
  reg  [    BVR_VIN_W-1:0] vin_s1_q;
  reg  [    BVR_IIN_W-1:0] iin_s1_q;
  reg                      vld_s2_q;
  reg  [              1:0] win_s2_q;
  reg  [       PROD_W-1:0] prod_s2_q;
  reg  [WINDOWS*SUM_W-1:0] sum_q;
  wire [        SUM_W-1:0] sum_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1_q  <= 1'b0;
      win_s1_q  <= WIN_1;
      vin_s1_q  <= {BVR_VIN_W{1'b0}};
      iin_s1_q  <= {BVR_IIN_W{1'b0}};
      vld_s2_q  <= 1'b0;
      win_s2_q  <= WIN_1;
      prod_s2_q <= {PROD_W{1'b0}};
    end else begin
      vld_s1_q <= bvr_fe_vi_vld_i && (seq_d == SEQ_ACC);
      win_s1_q <= win_d;
      vld_s2_q <= vld_s1_q;
      win_s2_q <= win_s1_q;
      if (bvr_fe_vi_vld_i) begin
        vin_s1_q <= bvr_fe_vin_i;
        iin_s1_q <= bvr_fe_iin_i;
      end
      if (vld_s1_q) prod_s2_q <= vin_s1_q * iin_s1_q;
    end
  end

  assign sum_sel = sum_q[win_s2_q*SUM_W+:SUM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= {WINDOWS * SUM_W{1'b0}};
    end else if (group_begin) begin
      sum_q <= {WINDOWS * SUM_W{1'b0}};
    end else if (vld_s2_q) begin
      sum_q[win_s2_q*SUM_W+:SUM_W] <= sum_sel + {{(SUM_W - PROD_W) {1'b0}}, prod_s2_q};
    end
  end

  // ===========================================================================
  // Statistics and pair load test
  // ===========================================================================
  wire pair_flag;
  wire pair_hold;
  wire pair_commit;

  bvr_pwrest_stat #(
      .SUM_W(SUM_W)
  ) u_stat (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (stat_start_q),
      .flagged_i    (stat_flag_q),
      .order_i      (order_q),
      .cancel_i     (abort),
      .clear_i      (accept & bvr_opt_group_first_i),
      .sum_w1_i     (sum_q[WIN_1*SUM_W+:SUM_W]),
      .sum_w2_i     (sum_q[WIN_2*SUM_W+:SUM_W]),
      .sum_w3_i     (sum_q[WIN_3*SUM_W+:SUM_W]),
      .sum_w4_i     (sum_q[WIN_4*SUM_W+:SUM_W]),
      .contrast_i   (loadc_value),
      .k_i          (bvr_regs_pe_k_i),
      .pairs_i      (bvr_regs_opt_pairs_i),
      .var_shift_i  (bvr_regs_pe_var_shift_i),
      .var_init_i   (bvr_regs_pe_var_init_i),
      .var_load_i   (bvr_regs_pe_var_load_i),
      .pair_flag_i  (pair_flag),
      .hold_o       (pair_hold),
      .commit_o     (pair_commit),
      .verdict_vld_o(verdict_vld),
      .verdict_o    (bvr_pe_verdict_o),
      .flagged_o    (bvr_pe_group_flag_o),
      .pair_o       (bvr_pe_pair_done_o),
      .pair_flag_o  (bvr_pe_pair_flag_o),
      .dp_o         (bvr_pe_dp_o),
      .z_o          (bvr_pe_z_o),
      .sum_o        (bvr_pe_sum_o),
      .pool_n_o     (bvr_pe_pool_n_o),
      .contrast_o   (bvr_pe_contrast_o),
      .var_o        (bvr_pe_var_o),
      .var_d_o      (bvr_pe_var_d_o),
      .d_o          (bvr_pe_d_o)
  );

  bvr_pwrest_offs #(
      .RAILS(RAILS)
  ) u_offs (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (stat_start_q),
      .cancel_i  (abort),
      .hold_i    (pair_hold),
      .commit_i  (pair_commit),
      .rail_i    (rail_q),
      .type_i    (type_q),
      .delta_i   (delta_q),
      .contrast_i(loadc_value),
      .win_i     (bvr_regs_pe_win_i),
      .limit_i   (bvr_regs_pe_pair_limit_i),
      .shift_i   (bvr_regs_pe_offs_shift_i),
      .flag_o    (pair_flag),
      .offs_o    (bvr_pe_offs_o),
      .pair_c_o  (bvr_pe_pair_c_o),
      .pair_o_o  (bvr_pe_pair_o_o)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The boundary pulses are decoded in the period-boundary cycle itself, so
  // the optimizer and the front end act on the same boundary.
  assign bvr_pe_win_start_o   = start_acc;
  assign bvr_pe_lead_o        = pend_q;
  assign bvr_pe_group_begin_o = group_begin;
  assign bvr_pe_order_o       = order_q;
  assign bvr_pe_groups_o      = groups_q;
  assign bvr_pe_apply_b_o     = apply_b;
  assign bvr_pe_apply_a_o     = apply_a;
  assign bvr_pe_busy_o        = busy_q;
  assign bvr_pe_flag_o        = flag_q;
  assign bvr_pe_win_done_o    = done_q;
  assign bvr_pe_win_flag_o    = done_flag_q;
  assign bvr_pe_verdict_vld_o = verdict_vld;

endmodule
