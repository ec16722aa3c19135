// =============================================================================
// bvr_pwrest_stat.v : group contrasts, pairs, variances and pooled test
// =============================================================================

module bvr_pwrest_stat #(
    parameter integer SUM_W = 35
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start_i,
    input  wire             flagged_i,
    input  wire             order_i,
    input  wire             cancel_i,
    input  wire             clear_i,
    input  wire [SUM_W-1:0] sum_w1_i,
    input  wire [SUM_W-1:0] sum_w2_i,
    input  wire [SUM_W-1:0] sum_w3_i,
    input  wire [SUM_W-1:0] sum_w4_i,
    input  wire [     31:0] contrast_i,
    input  wire [      7:0] k_i,
    input  wire [      3:0] pairs_i,
    input  wire [      3:0] var_shift_i,
    input  wire [     31:0] var_init_i,
    input  wire             var_load_i,
    input  wire             pair_flag_i,
    output wire             hold_o,
    output wire             commit_o,
    output wire             verdict_vld_o,
    output wire [      1:0] verdict_o,
    output wire             flagged_o,
    output wire             pair_o,
    output wire             pair_flag_o,
    output wire [     23:0] dp_o,
    output wire [     23:0] z_o,
    output wire [     28:0] sum_o,
    output wire [      4:0] pool_n_o,
    output wire [     31:0] contrast_o,
    output wire [     45:0] var_o,
    output wire [     45:0] var_d_o,
    output wire [     23:0] d_o
);

  `include "bvr_defs.vh"
  `include "bvr_look.vh"

  // ---------------------------------------------------------------------------
  // Widths and codes
  // ---------------------------------------------------------------------------
  localparam integer PAIR_W = SUM_W + 1;
  localparam integer DP_W = SUM_W + 2;
  localparam integer Z3_W = SUM_W + 3;
  localparam integer Z_W = SUM_W + 4;
  localparam integer TRUNC_W = BVR_PE_TRUNC_W;
  localparam integer MAG_W = TRUNC_W - 1;
  localparam integer TRUNC_SHIFT = 8;
  localparam integer SQ_W = 2 * MAG_W;
  localparam integer VAR_W = SQ_W;
  localparam integer VDIFF_W = VAR_W + 1;
  localparam integer FIVE_D_W = VAR_W + 3;
  localparam integer TARGET_W = FIVE_D_W - 1;
  localparam integer VDDIFF_W = TARGET_W + 1;
  localparam integer K_W = 8;
  localparam integer KT_W = K_W + BVR_LOOK_W;
  localparam integer KT2_W = 2 * KT_W;
  localparam integer KT_FRAC2 = 4 * BVR_LOOK_FRAC;
  localparam integer S_W = BVR_PE_SUM_W;
  localparam integer S_MAG_W = S_W - 1;
  localparam integer S2_W = 2 * S_MAG_W;
  localparam integer N_W = BVR_PE_POOL_W;
  localparam integer NKT2_W = KT2_W + N_W;
  localparam integer FIVE_W = S2_W + 3;
  localparam integer D_W = TRUNC_W + 1;
  localparam integer LOOK_IDX_W = 4;
  localparam integer M1_A_W = VAR_W;
  localparam integer M1_B_W = 40;
  localparam integer M1_P_W = M1_A_W + M1_B_W;
  localparam integer M2_A_W = 24;
  localparam integer M2_B_W = 24;
  localparam integer M2_P_W = M2_A_W + M2_B_W;
  localparam integer KV_W = NKT2_W + VAR_W;
  localparam integer AGE_W = 7;

  // Steps count from the cycle after the start, which comes 5 cycles after
  // the boundary that ends W4, and the result shows one cycle after finish.
  localparam integer DONE_CYCLES = BVR_PE_RESULT_LAT - 7;
  localparam [AGE_W-1:0] FINISH_AGE = DONE_CYCLES[AGE_W-1:0];

  localparam [AGE_W-1:0] AGE_PAIRS = 7'd0;
  localparam [AGE_W-1:0] AGE_DIFF = 7'd1;
  localparam [AGE_W-1:0] AGE_Z = 7'd2;
  localparam [AGE_W-1:0] AGE_TRUNC = 7'd3;
  localparam [AGE_W-1:0] AGE_POOL = 7'd4;
  localparam [AGE_W-1:0] AGE_POOL2 = 7'd5;

  localparam [1:0] VERDICT_NONE = 2'd0;
  localparam [1:0] VERDICT_B = 2'd1;
  localparam [1:0] VERDICT_A = 2'd2;

  localparam [TRUNC_W-1:0] TRUNC_MAX = {1'b0, {(TRUNC_W - 1) {1'b1}}};
  localparam [TRUNC_W-1:0] TRUNC_MIN = {1'b1, {(TRUNC_W - 2) {1'b0}}, 1'b1};
  localparam [Z_W-1:0] TRUNC_MAX_EXT = {{(Z_W - TRUNC_W) {1'b0}}, TRUNC_MAX};
  localparam [Z_W-1:0] TRUNC_MIN_EXT = {{(Z_W - TRUNC_W) {1'b1}}, TRUNC_MIN};
  localparam [D_W-1:0] D_MAX = {{(D_W - TRUNC_W) {1'b0}}, TRUNC_MAX};
  localparam [D_W-1:0] D_MIN = {{(D_W - TRUNC_W) {1'b1}}, TRUNC_MIN};
  localparam [N_W-1:0] N_MAX = {N_W{1'b1}};
  localparam [N_W-1:0] J_MAX = {N_W{1'b1}};
  localparam [LOOK_IDX_W-1:0] LOOK_LAST = {LOOK_IDX_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Step timing
  // ---------------------------------------------------------------------------
  reg  [AGE_W-1:0] age_q;
  reg              run_q;
  reg              flagged_q;
  reg              order_q;
  wire             finish;

  assign finish = run_q && (age_q == FINISH_AGE) && !cancel_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q     <= {AGE_W{1'b0}};
      run_q     <= 1'b0;
      flagged_q <= 1'b0;
      order_q   <= 1'b0;
    end else if (cancel_i) begin
      run_q <= 1'b0;
    end else if (start_i) begin
      age_q     <= {AGE_W{1'b0}};
      run_q     <= 1'b1;
      flagged_q <= flagged_i;
      order_q   <= order_i;
    end else if (run_q) begin
      age_q <= age_q + 1'b1;
      if (finish) run_q <= 1'b0;
    end
  end

  wire at_pairs = run_q && (age_q == AGE_PAIRS);
  wire at_diff = run_q && (age_q == AGE_DIFF);
  wire at_z = run_q && (age_q == AGE_Z);
  wire at_trunc = run_q && (age_q == AGE_TRUNC);
  wire at_pool = run_q && (age_q == AGE_POOL);
  wire at_pool2 = run_q && (age_q == AGE_POOL2);

  // ===========================================================================
  // Contrasts
  // ===========================================================================
  // The adds are spread over three steps to keep each under 40 bits. W2 and
  // W3 are the B windows of order 0 and the A windows of order 1.
  reg [PAIR_W-1:0] sum_mid_q;
  reg [PAIR_W-1:0] sum_out_q;
  reg [PAIR_W-1:0] diff_mid_q;
  reg [PAIR_W-1:0] diff_out_q;
  reg [  DP_W-1:0] dp_q;
  reg [  Z3_W-1:0] diff_mid3_q;
  reg [   Z_W-1:0] z_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_mid_q   <= {PAIR_W{1'b0}};
      sum_out_q   <= {PAIR_W{1'b0}};
      diff_mid_q  <= {PAIR_W{1'b0}};
      diff_out_q  <= {PAIR_W{1'b0}};
      dp_q        <= {DP_W{1'b0}};
      diff_mid3_q <= {Z3_W{1'b0}};
      z_q         <= {Z_W{1'b0}};
    end else begin
      if (at_pairs) begin
        sum_mid_q  <= {1'b0, sum_w2_i} + {1'b0, sum_w3_i};
        sum_out_q  <= {1'b0, sum_w1_i} + {1'b0, sum_w4_i};
        diff_mid_q <= {1'b0, sum_w3_i} - {1'b0, sum_w2_i};
        diff_out_q <= {1'b0, sum_w1_i} - {1'b0, sum_w4_i};
      end
      if (at_diff) begin
        dp_q <= order_q ? ({1'b0, sum_out_q} - {1'b0, sum_mid_q}) :
            ({1'b0, sum_mid_q} - {1'b0, sum_out_q});
        diff_mid3_q <= {{2{diff_mid_q[PAIR_W-1]}}, diff_mid_q} +
            {diff_mid_q[PAIR_W-1], diff_mid_q, 1'b0};
      end
      if (at_z) begin
        z_q <= {{3{diff_out_q[PAIR_W-1]}}, diff_out_q} + {diff_mid3_q[Z3_W-1], diff_mid3_q};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Truncate to 24 bits
  // ---------------------------------------------------------------------------
  // Shift right arithmetically by TRUNC_SHIFT, then saturate to the symmetric
  // range so that the magnitude and its square fit 23 and 46 bits.
  function [TRUNC_W-1:0] truncate;
    input [Z_W-1:0] value;
    reg [Z_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> TRUNC_SHIFT;
      if ($signed(shifted) > $signed(TRUNC_MAX_EXT)) truncate = TRUNC_MAX;
      else if ($signed(shifted) < $signed(TRUNC_MIN_EXT)) truncate = TRUNC_MIN;
      else truncate = shifted[TRUNC_W-1:0];
    end
  endfunction

  function [MAG_W-1:0] magnitude;
    input [TRUNC_W-1:0] value;
    begin
      magnitude = value[TRUNC_W-1] ? (~value[MAG_W-1:0] + 1'b1) : value[MAG_W-1:0];
    end
  endfunction

  reg [TRUNC_W-1:0] dp_t_q;
  reg [TRUNC_W-1:0] z_t_q;
  reg [  MAG_W-1:0] z_norm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_t_q   <= {TRUNC_W{1'b0}};
      z_t_q    <= {TRUNC_W{1'b0}};
      z_norm_q <= {MAG_W{1'b0}};
    end else if (at_trunc) begin
      dp_t_q   <= truncate({{(Z_W - DP_W) {dp_q[DP_W-1]}}, dp_q});
      z_t_q    <= truncate(z_q);
      z_norm_q <= magnitude(truncate(z_q));
    end
  end

  // ===========================================================================
  // Order-0 group held pending
  // ===========================================================================
  reg  [TRUNC_W-1:0] dp_held_q;
  reg  [   SQ_W-1:0] z2_held_q;
  reg                held_q;
  reg  [   SQ_W-1:0] z2_q;
  wire               clean = !flagged_q;
  wire               hold = finish && clean && !order_q;
  wire               complete = finish && clean && order_q && held_q;
  wire               pair_clean = complete && !pair_flag_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      dp_held_q <= {TRUNC_W{1'b0}};
      z2_held_q <= {SQ_W{1'b0}};
    end else if (clear_i) begin
      held_q <= 1'b0;
    end else if (hold) begin
      held_q    <= 1'b1;
      dp_held_q <= dp_t_q;
      z2_held_q <= z2_q;
    end else if (complete) begin
      held_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Pooled sum, pair difference and look factor
  // ===========================================================================
  reg [S_W-1:0] s_q;
  reg [N_W-1:0] n_q;
  reg [N_W-1:0] j_q;
  reg [S_W-1:0] s_one_q;
  reg [N_W-1:0] n_one_q;
  reg [S_W-1:0] s_new_q;
  reg [N_W-1:0] n_new_q;
  reg [S_MAG_W-1:0] s_mag_q;
  reg [D_W-1:0] d_full_q;
  reg [TRUNC_W-1:0] d_new_q;
  reg [MAG_W-1:0] d_mag_q;
  reg [KT_W-1:0] kt_q;
  wire [S_W-1:0] s_one = s_q + {{(S_W - TRUNC_W) {dp_held_q[TRUNC_W-1]}}, dp_held_q};
  wire [S_W-1:0] s_two = s_one_q + {{(S_W - TRUNC_W) {dp_t_q[TRUNC_W-1]}}, dp_t_q};
  wire [S_W-1:0] s_pool = (n_one_q != N_MAX) ? s_two : s_one_q;
  wire [S_W-1:0] s_neg = -s_pool;
  wire [D_W-1:0] d_sat = ($signed(
      d_full_q
  ) > $signed(
      D_MAX
  )) ? D_MAX : ($signed(
      d_full_q
  ) < $signed(
      D_MIN
  )) ? D_MIN : d_full_q;
  wire [D_W-1:0] d_neg = -d_sat;
  wire [MAG_W-1:0] d_mag = d_sat[D_W-1] ? d_neg[MAG_W-1:0] : d_sat[MAG_W-1:0];
  wire [N_W-1:0] j_next = (j_q != J_MAX) ? j_q + 1'b1 : j_q;
  wire [N_W-1:0] pairs = (pairs_i == 4'd0) ? 5'd1 : {1'b0, pairs_i};
  wire [N_W-1:0] look_ahead = j_next - pairs;
  wire [LOOK_IDX_W-1:0] look_index = (j_next <= pairs) ? {LOOK_IDX_W{1'b0}} :
      (look_ahead > {1'b0, LOOK_LAST}) ? LOOK_LAST : look_ahead[LOOK_IDX_W-1:0];
  wire [BVR_LOOK_W-1:0] look = BVR_LOOK_K[look_index*BVR_LOOK_W+:BVR_LOOK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_one_q  <= {S_W{1'b0}};
      n_one_q  <= {N_W{1'b0}};
      s_new_q  <= {S_W{1'b0}};
      n_new_q  <= {N_W{1'b0}};
      s_mag_q  <= {S_MAG_W{1'b0}};
      d_full_q <= {D_W{1'b0}};
      d_new_q  <= {TRUNC_W{1'b0}};
      d_mag_q  <= {MAG_W{1'b0}};
      kt_q     <= {KT_W{1'b0}};
    end else begin
      if (at_trunc) kt_q <= k_i * look;

      // The held group first, then this one, each only while n < 31
      if (at_pool) begin
        s_one_q  <= (n_q != N_MAX) ? s_one : s_q;
        n_one_q  <= (n_q != N_MAX) ? n_q + 1'b1 : n_q;
        d_full_q <= {dp_held_q[TRUNC_W-1], dp_held_q} - {dp_t_q[TRUNC_W-1], dp_t_q};
      end
      if (at_pool2) begin
        s_new_q <= s_pool;
        n_new_q <= (n_one_q != N_MAX) ? n_one_q + 1'b1 : n_one_q;
        s_mag_q <= s_pool[S_W-1] ? s_neg[S_MAG_W-1:0] : s_pool[S_MAG_W-1:0];
        d_new_q <= d_sat[TRUNC_W-1:0];
        d_mag_q <= d_mag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Variances as read
  // ---------------------------------------------------------------------------
  // Until the first clean pair after reset or a load, the variances read as
  // the register value, which avoids a reset value taken from an input.
  reg  [VAR_W-1:0] var_q;
  reg              var_set_q;
  reg  [VAR_W-1:0] var_d_q;
  reg              var_d_set_q;
  wire [VAR_W-1:0] var_now;
  wire [VAR_W-1:0] var_d_now;

  assign var_now   = var_set_q ? var_q : {{(VAR_W - 32) {1'b0}}, var_init_i};
  assign var_d_now = var_d_set_q ? var_d_q : {{(VAR_W - 32) {1'b0}}, var_init_i};

  // ===========================================================================
  // Two serial multipliers
  // ===========================================================================
  // The first takes Z^2, S^2 and Vmax n (K T)^2 in turn, and the second
  // (K T)^2 and D^2, so both finish well inside the result latency.
  reg  [       1:0] m1_seq_q;
  reg               m1_start_q;
  reg  [M1_A_W-1:0] m1_a;
  reg  [M1_B_W-1:0] m1_b;
  wire [M1_P_W-1:0] m1_prod;
  wire              m1_done;
  reg               m2_seq_q;
  reg               m2_start_q;
  reg  [M2_A_W-1:0] m2_a;
  reg  [M2_B_W-1:0] m2_b;
  wire [M2_P_W-1:0] m2_prod;
  wire              m2_done;
  reg  [NKT2_W-1:0] nkt2_q;
  reg  [ VAR_W-1:0] vmax_q;
  reg  [ KT2_W-1:0] kt2_q;
  reg  [  SQ_W-1:0] d2_q;
  reg  [  S2_W-1:0] s2_q;
  reg  [  KV_W-1:0] kv_q;
  reg  [       2:0] post_q;
  reg               kv_vld_q;

  always @(*) begin
    case (m1_seq_q)
      2'd0: begin
        m1_a = {{(M1_A_W - MAG_W) {1'b0}}, z_norm_q};
        m1_b = {{(M1_B_W - MAG_W) {1'b0}}, z_norm_q};
      end
      2'd1: begin
        m1_a = {{(M1_A_W - S_MAG_W) {1'b0}}, s_mag_q};
        m1_b = {{(M1_B_W - S_MAG_W) {1'b0}}, s_mag_q};
      end
      default: begin
        m1_a = vmax_q;
        m1_b = {{(M1_B_W - NKT2_W) {1'b0}}, nkt2_q};
      end
    endcase
    if (!m2_seq_q) begin
      m2_a = {{(M2_A_W - KT_W) {1'b0}}, kt_q};
      m2_b = {{(M2_B_W - KT_W) {1'b0}}, kt_q};
    end else begin
      m2_a = {{(M2_A_W - MAG_W) {1'b0}}, d_mag_q};
      m2_b = {{(M2_B_W - MAG_W) {1'b0}}, d_mag_q};
    end
  end

  bvr_pwrest_mul #(
      .A_W(M1_A_W),
      .B_W(M1_B_W)
  ) u_mul_test (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(m1_start_q),
      .a_i    (m1_a),
      .b_i    (m1_b),
      .done_o (m1_done),
      .prod_o (m1_prod)
  );

  bvr_pwrest_mul #(
      .A_W(M2_A_W),
      .B_W(M2_B_W)
  ) u_mul_pair (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(m2_start_q),
      .a_i    (m2_a),
      .b_i    (m2_b),
      .done_o (m2_done),
      .prod_o (m2_prod)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_seq_q   <= 2'd0;
      m1_start_q <= 1'b0;
      m2_seq_q   <= 1'b0;
      m2_start_q <= 1'b0;
      z2_q       <= {SQ_W{1'b0}};
      s2_q       <= {S2_W{1'b0}};
      kv_q       <= {KV_W{1'b0}};
      kt2_q      <= {KT2_W{1'b0}};
      d2_q       <= {SQ_W{1'b0}};
      nkt2_q     <= {NKT2_W{1'b0}};
      vmax_q     <= {VAR_W{1'b0}};
      post_q     <= 3'd0;
      kv_vld_q   <= 1'b0;
    end else if (cancel_i) begin
      m1_start_q <= 1'b0;
      m2_start_q <= 1'b0;
      post_q     <= 3'd0;
      kv_vld_q   <= 1'b0;
    end else begin
      m1_start_q <= 1'b0;
      m2_start_q <= 1'b0;
      post_q     <= {post_q[1:0], 1'b0};
      kv_vld_q   <= m1_done && (m1_seq_q == 2'd2);

      // Both multipliers start once the truncated values are known
      if (at_trunc) begin
        m1_seq_q   <= 2'd0;
        m2_seq_q   <= 1'b0;
        m1_start_q <= 1'b1;
        m2_start_q <= 1'b1;
        vmax_q     <= (var_d_now > var_now) ? var_d_now : var_now;
      end

      if (m1_done) begin
        case (m1_seq_q)
          2'd0: begin
            z2_q       <= m1_prod[SQ_W-1:0];
            m1_seq_q   <= 2'd1;
            m1_start_q <= 1'b1;
          end
          2'd1: begin
            s2_q       <= m1_prod[S2_W-1:0];
            m1_seq_q   <= 2'd2;
            m1_start_q <= 1'b1;
          end
          default: kv_q <= m1_prod[KV_W-1:0];
        endcase
      end

      if (m2_done) begin
        if (!m2_seq_q) begin
          kt2_q      <= m2_prod[KT2_W-1:0];
          m2_seq_q   <= 1'b1;
          m2_start_q <= 1'b1;
        end else begin
          d2_q   <= m2_prod[SQ_W-1:0];
          post_q <= {post_q[1:0], 1'b1};
        end
      end
      if (m2_start_q && m2_seq_q) nkt2_q <= n_new_q * kt2_q;
    end
  end

  // ===========================================================================
  // Variance updates and pooled test
  // ===========================================================================
  // V takes two steps, Z1^2 from the held group and then Z2^2, and V_D one
  // step from D^2, each as floor((u - v) / 2^VAR_SHIFT) added to v.
  reg  [ VDIFF_W-1:0] vdiff_q;
  reg  [   VAR_W-1:0] var_one_q;
  reg  [   VAR_W-1:0] var_new_q;
  reg  [TARGET_W-1:0] target_q;
  reg  [VDDIFF_W-1:0] vddiff_q;
  reg  [   VAR_W-1:0] var_d_new_q;
  reg  [  FIVE_W-1:0] five_q;
  reg                 beats_q;
  reg                 z2_vld_q;
  reg                 var_step_q;
  reg                 five_vld_q;
  wire [ VDIFF_W-1:0] vstep = $signed(vdiff_q) >>> var_shift_i;
  wire [VDDIFF_W-1:0] vdstep = $signed(vddiff_q) >>> var_shift_i;
  wire [FIVE_D_W-1:0] d2_five = {3'b000, d2_q} + {1'b0, d2_q, 2'b00};
  wire [TARGET_W-1:0] var_d_sum = {{(TARGET_W - VAR_W) {1'b0}}, var_d_now} + vdstep[TARGET_W-1:0];
  wire [    KV_W-1:0] kv_cut = kv_q >> KT_FRAC2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vdiff_q     <= {VDIFF_W{1'b0}};
      var_one_q   <= {VAR_W{1'b0}};
      var_new_q   <= {VAR_W{1'b0}};
      target_q    <= {TARGET_W{1'b0}};
      vddiff_q    <= {VDDIFF_W{1'b0}};
      var_d_new_q <= {VAR_W{1'b0}};
      five_q      <= {FIVE_W{1'b0}};
      beats_q     <= 1'b0;
      z2_vld_q    <= 1'b0;
      var_step_q  <= 1'b0;
      five_vld_q  <= 1'b0;
    end else begin
      z2_vld_q   <= m1_done && (m1_seq_q == 2'd0) && !cancel_i;
      five_vld_q <= m1_done && (m1_seq_q == 2'd1) && !cancel_i;
      var_step_q <= z2_vld_q;

      // V, step with the held Z1^2
      if (at_pool) vdiff_q <= {1'b0, z2_held_q} - {1'b0, var_now};
      if (at_pool2) var_one_q <= var_now + vstep[VAR_W-1:0];

      // V, step with this group's Z2^2
      if (z2_vld_q) vdiff_q <= {1'b0, z2_q} - {1'b0, var_one_q};
      if (var_step_q) var_new_q <= var_one_q + vstep[VAR_W-1:0];

      // V_D towards floor(5 D^2 / 2), the result limited to 46 bits
      if (post_q[0]) begin
        target_q <= d2_five[FIVE_D_W-1:1];
      end
      if (post_q[1]) vddiff_q <= {1'b0, target_q} - {{(VDDIFF_W - VAR_W) {1'b0}}, var_d_now};
      if (post_q[2]) begin
        var_d_new_q <= (var_d_sum[TARGET_W-1:VAR_W] != {(TARGET_W - VAR_W) {1'b0}}) ?
            {VAR_W{1'b1}} : var_d_sum[VAR_W-1:0];
      end

      // 5 S^2 2^16 against n (K T)^2 Vmax, with the low 16 bits dropped
      if (five_vld_q) five_q <= {3'b000, s2_q} + {1'b0, s2_q, 2'b00};
      if (kv_vld_q) beats_q <= {{(KV_W - FIVE_W) {1'b0}}, five_q} > kv_cut;
    end
  end

  // ---------------------------------------------------------------------------
  // Variance registers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_q       <= {VAR_W{1'b0}};
      var_set_q   <= 1'b0;
      var_d_q     <= {VAR_W{1'b0}};
      var_d_set_q <= 1'b0;
    end else if (var_load_i) begin
      var_set_q   <= 1'b0;
      var_d_set_q <= 1'b0;
    end else if (pair_clean) begin
      var_q       <= var_new_q;
      var_set_q   <= 1'b1;
      var_d_q     <= var_d_new_q;
      var_d_set_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision registers, cleared by the first group of a decision
  // ---------------------------------------------------------------------------
  reg [TRUNC_W-1:0] d_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_q <= {S_W{1'b0}};
      n_q <= {N_W{1'b0}};
      j_q <= {N_W{1'b0}};
      d_q <= {TRUNC_W{1'b0}};
    end else begin
      if (clear_i) begin
        s_q <= {S_W{1'b0}};
        n_q <= {N_W{1'b0}};
        j_q <= {N_W{1'b0}};
      end else if (pair_clean) begin
        s_q <= s_new_q;
        n_q <= n_new_q;
        j_q <= j_next;
      end
      if (pair_clean) d_q <= d_new_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  reg verdict_vld_q;
  reg [1:0] verdict_q;
  reg flag_out_q;
  reg pair_q;
  reg pair_flag_q;
  reg [TRUNC_W-1:0] dp_status_q;
  reg [TRUNC_W-1:0] z_status_q;
  reg [31:0] contrast_q;
  wire s_zero = (s_new_q == {S_W{1'b0}});

  wire unused_bits = &{1'b0, m1_prod[M1_P_W-1:KV_W], m2_prod[M2_P_W-1:SQ_W], s_neg[S_W-1],
      vstep[VDIFF_W-1:VAR_W], vdstep[VDDIFF_W-1:TARGET_W], d2_five[0],
      look_ahead[N_W-1:LOOK_IDX_W], kv_cut[KV_W-1:FIVE_W], d_sat[D_W-1], d_neg[D_W-1:MAG_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_vld_q <= 1'b0;
      verdict_q     <= VERDICT_NONE;
      flag_out_q    <= 1'b0;
      pair_q        <= 1'b0;
      pair_flag_q   <= 1'b0;
      dp_status_q   <= {TRUNC_W{1'b0}};
      z_status_q    <= {TRUNC_W{1'b0}};
      contrast_q    <= 32'd0;
    end else begin
      verdict_vld_q <= finish;
      if (finish) begin
        flag_out_q  <= flagged_q;
        pair_q      <= pair_clean;
        pair_flag_q <= complete && pair_flag_i;
        dp_status_q <= dp_t_q;
        z_status_q  <= z_t_q;
        contrast_q  <= contrast_i;
        if (!pair_clean || !beats_q || s_zero) verdict_q <= VERDICT_NONE;
        else if (s_new_q[S_W-1]) verdict_q <= VERDICT_B;
        else verdict_q <= VERDICT_A;
      end
    end
  end

  assign hold_o        = hold;
  assign commit_o      = complete;
  assign verdict_vld_o = verdict_vld_q;
  assign verdict_o     = verdict_q;
  assign flagged_o     = flag_out_q;
  assign pair_o        = pair_q;
  assign pair_flag_o   = pair_flag_q;
  assign dp_o          = dp_status_q;
  assign z_o           = z_status_q;
  assign sum_o         = s_q;
  assign pool_n_o      = n_q;
  assign contrast_o    = contrast_q;
  assign var_o         = var_now;
  assign var_d_o       = var_d_now;
  assign d_o           = d_q;

endmodule
