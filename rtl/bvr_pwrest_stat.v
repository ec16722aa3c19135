// =============================================================================
// bvr_pwrest_stat.v : group contrasts, variance and pooled test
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
    input  wire [      3:0] var_shift_i,
    input  wire [     31:0] var_init_i,
    input  wire             var_load_i,
    output wire             verdict_vld_o,
    output wire [      1:0] verdict_o,
    output wire             flagged_o,
    output wire             pair_o,
    output wire [     23:0] dp_o,
    output wire [     23:0] z_o,
    output wire [     28:0] sum_o,
    output wire [      4:0] pool_n_o,
    output wire [     31:0] contrast_o,
    output wire [     45:0] var_o
);

  `include "bvr_defs.vh"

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
  localparam integer K_W = 8;
  localparam integer K2_W = 2 * K_W;
  localparam integer K_FRAC2 = 8;
  localparam integer S_W = BVR_PE_SUM_W;
  localparam integer S_MAG_W = S_W - 1;
  localparam integer S2_W = 2 * S_MAG_W;
  localparam integer N_W = BVR_PE_POOL_W;
  localparam integer NK2_W = K2_W + N_W;
  localparam integer KV_W = NK2_W + VAR_W;
  localparam integer FIVE_W = S2_W + 3;
  localparam integer LHS_W = FIVE_W + K_FRAC2;
  localparam integer MUL_A_W = VAR_W;
  localparam integer MUL_B_W = 28;
  localparam integer MUL_P_W = MUL_A_W + MUL_B_W;
  localparam integer STEP_W = 4;
  localparam integer AGE_W = 7;

  // The result leaves at a fixed distance from the boundary that ends W4:
  // 5 cycles of close pipeline, then this many cycles of steps.
  localparam integer DONE_CYCLES = BVR_PE_RESULT_LAT - 8;
  localparam [AGE_W-1:0] DONE_AGE = DONE_CYCLES[AGE_W-1:0];

  localparam [1:0] VERDICT_NONE = 2'd0;
  localparam [1:0] VERDICT_B = 2'd1;
  localparam [1:0] VERDICT_A = 2'd2;

  localparam [STEP_W-1:0] ST_IDLE = 4'd0;
  localparam [STEP_W-1:0] ST_PAIRS = 4'd1;
  localparam [STEP_W-1:0] ST_DIFF = 4'd2;
  localparam [STEP_W-1:0] ST_Z = 4'd3;
  localparam [STEP_W-1:0] ST_TRUNC = 4'd4;
  localparam [STEP_W-1:0] ST_POOL = 4'd5;
  localparam [STEP_W-1:0] ST_SQ_Z = 4'd6;
  localparam [STEP_W-1:0] ST_SQ_K = 4'd7;
  localparam [STEP_W-1:0] ST_NK2 = 4'd8;
  localparam [STEP_W-1:0] ST_KV = 4'd9;
  localparam [STEP_W-1:0] ST_SQ_S = 4'd10;
  localparam [STEP_W-1:0] ST_FIVE = 4'd11;
  localparam [STEP_W-1:0] ST_TEST = 4'd12;
  localparam [STEP_W-1:0] ST_WAIT = 4'd13;
  localparam [STEP_W-1:0] ST_DONE = 4'd14;

  localparam [TRUNC_W-1:0] TRUNC_MAX = {1'b0, {(TRUNC_W - 1) {1'b1}}};
  localparam [TRUNC_W-1:0] TRUNC_MIN = {1'b1, {(TRUNC_W - 2) {1'b0}}, 1'b1};
  localparam [Z_W-1:0] TRUNC_MAX_EXT = {{(Z_W - TRUNC_W) {1'b0}}, TRUNC_MAX};
  localparam [Z_W-1:0] TRUNC_MIN_EXT = {{(Z_W - TRUNC_W) {1'b1}}, TRUNC_MIN};
  localparam [N_W-1:0] N_MAX = {N_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  reg  [STEP_W-1:0] step_q;
  reg  [ AGE_W-1:0] age_q;
  reg               flagged_q;
  reg               order_q;
  reg               mul_start_q;
  wire              mul_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q      <= ST_IDLE;
      age_q       <= {AGE_W{1'b0}};
      flagged_q   <= 1'b0;
      order_q     <= 1'b0;
      mul_start_q <= 1'b0;
    end else if (cancel_i) begin
      step_q      <= ST_IDLE;
      mul_start_q <= 1'b0;
    end else begin
      mul_start_q <= 1'b0;
      age_q       <= age_q + 1'b1;
      case (step_q)
        ST_IDLE: begin
          age_q <= {AGE_W{1'b0}};
          if (start_i) begin
            step_q    <= ST_PAIRS;
            flagged_q <= flagged_i;
            order_q   <= order_i;
          end
        end
        ST_PAIRS: step_q <= ST_DIFF;
        ST_DIFF:  step_q <= ST_Z;
        ST_Z:     step_q <= ST_TRUNC;
        ST_TRUNC: step_q <= ST_POOL;
        ST_POOL: begin
          step_q      <= ST_SQ_Z;
          mul_start_q <= 1'b1;
        end
        ST_SQ_Z, ST_SQ_K, ST_NK2, ST_KV: begin
          if (mul_done) begin
            step_q      <= step_q + 1'b1;
            mul_start_q <= 1'b1;
          end
        end
        ST_SQ_S: begin
          if (mul_done) step_q <= ST_FIVE;
        end
        ST_FIVE:  step_q <= ST_TEST;
        ST_TEST:  step_q <= ST_WAIT;
        ST_WAIT: begin
          if (age_q >= DONE_AGE) step_q <= ST_DONE;
        end
        default:  step_q <= ST_IDLE;
      endcase
    end
  end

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
      if (step_q == ST_PAIRS) begin
        sum_mid_q  <= {1'b0, sum_w2_i} + {1'b0, sum_w3_i};
        sum_out_q  <= {1'b0, sum_w1_i} + {1'b0, sum_w4_i};
        diff_mid_q <= {1'b0, sum_w3_i} - {1'b0, sum_w2_i};
        diff_out_q <= {1'b0, sum_w1_i} - {1'b0, sum_w4_i};
      end
      if (step_q == ST_DIFF) begin
        dp_q <= order_q ? ({1'b0, sum_out_q} - {1'b0, sum_mid_q}) :
            ({1'b0, sum_mid_q} - {1'b0, sum_out_q});
        diff_mid3_q <= {{2{diff_mid_q[PAIR_W-1]}}, diff_mid_q} +
            {diff_mid_q[PAIR_W-1], diff_mid_q, 1'b0};
      end
      if (step_q == ST_Z) begin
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
    end else if (step_q == ST_TRUNC) begin
      dp_t_q   <= truncate({{(Z_W - DP_W) {dp_q[DP_W-1]}}, dp_q});
      z_t_q    <= truncate(z_q);
      z_norm_q <= magnitude(truncate(z_q));
    end
  end

  // ===========================================================================
  // Pooled sum of the decision
  // ===========================================================================
  reg  [    S_W-1:0] s_q;
  reg  [    N_W-1:0] n_q;
  reg  [    S_W-1:0] s_new_q;
  reg  [    N_W-1:0] n_new_q;
  reg  [S_MAG_W-1:0] s_mag_q;
  reg                test_q;
  wire               pool_add = !flagged_q && (n_q != N_MAX);
  wire [    S_W-1:0] s_sum = s_q + {{(S_W - TRUNC_W) {dp_t_q[TRUNC_W-1]}}, dp_t_q};
  wire [    S_W-1:0] s_pool = pool_add ? s_sum : s_q;
  wire [    S_W-1:0] s_neg = -s_pool;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_new_q <= {S_W{1'b0}};
      n_new_q <= {N_W{1'b0}};
      s_mag_q <= {S_MAG_W{1'b0}};
      test_q  <= 1'b0;
    end else if (step_q == ST_POOL) begin
      s_new_q <= s_pool;
      n_new_q <= pool_add ? n_q + 1'b1 : n_q;
      s_mag_q <= s_pool[S_W-1] ? s_neg[S_MAG_W-1:0] : s_pool[S_MAG_W-1:0];
      test_q  <= !flagged_q && order_q;
    end
  end

  // ===========================================================================
  // Squares and n k^2 V on one serial multiplier
  // ===========================================================================
  reg  [MUL_A_W-1:0] mul_a;
  reg  [MUL_B_W-1:0] mul_b;
  wire [MUL_P_W-1:0] mul_prod;
  wire [  VAR_W-1:0] var_now;
  reg  [   SQ_W-1:0] z2_q;
  reg  [   K2_W-1:0] k2_q;
  reg  [  NK2_W-1:0] nk2_q;
  reg  [   KV_W-1:0] kv_q;
  reg  [   S2_W-1:0] s2_q;

  always @(*) begin
    case (step_q)
      ST_SQ_Z: begin
        mul_a = {{(MUL_A_W - MAG_W) {1'b0}}, z_norm_q};
        mul_b = {{(MUL_B_W - MAG_W) {1'b0}}, z_norm_q};
      end
      ST_SQ_K: begin
        mul_a = {{(MUL_A_W - K_W) {1'b0}}, k_i};
        mul_b = {{(MUL_B_W - K_W) {1'b0}}, k_i};
      end
      ST_NK2: begin
        mul_a = {{(MUL_A_W - K2_W) {1'b0}}, k2_q};
        mul_b = {{(MUL_B_W - N_W) {1'b0}}, n_new_q};
      end
      ST_KV: begin
        mul_a = var_now;
        mul_b = {{(MUL_B_W - NK2_W) {1'b0}}, nk2_q};
      end
      default: begin
        mul_a = {{(MUL_A_W - S_MAG_W) {1'b0}}, s_mag_q};
        mul_b = s_mag_q;
      end
    endcase
  end

  bvr_pwrest_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(mul_start_q),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .done_o (mul_done),
      .prod_o (mul_prod)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z2_q  <= {SQ_W{1'b0}};
      k2_q  <= {K2_W{1'b0}};
      nk2_q <= {NK2_W{1'b0}};
      kv_q  <= {KV_W{1'b0}};
      s2_q  <= {S2_W{1'b0}};
    end else if (mul_done) begin
      case (step_q)
        ST_SQ_Z: z2_q <= mul_prod[SQ_W-1:0];
        ST_SQ_K: k2_q <= mul_prod[K2_W-1:0];
        ST_NK2:  nk2_q <= mul_prod[NK2_W-1:0];
        ST_KV:   kv_q <= mul_prod[KV_W-1:0];
        ST_SQ_S: s2_q <= mul_prod[S2_W-1:0];
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Pooled test and variance update
  // ===========================================================================
  // k carries 4 fractional bits, so n k^2 V has 8 and 5 S^2 is shifted to match.
  reg [FIVE_W-1:0] five_q;
  reg [VDIFF_W-1:0] vdiff_q;
  reg beats_q;
  reg [VAR_W-1:0] var_next_q;
  wire [LHS_W-1:0] lhs;
  wire [VDIFF_W-1:0] vstep;

  wire unused_bits = &{1'b0, mul_prod[MUL_P_W-1:KV_W], vstep[VDIFF_W-1], s_neg[S_W-1]};

  assign lhs   = {five_q, {K_FRAC2{1'b0}}};
  assign vstep = $signed(vdiff_q) >>> var_shift_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      five_q     <= {FIVE_W{1'b0}};
      vdiff_q    <= {VDIFF_W{1'b0}};
      beats_q    <= 1'b0;
      var_next_q <= {VAR_W{1'b0}};
    end else begin
      if (step_q == ST_FIVE) begin
        five_q  <= {3'b000, s2_q} + {1'b0, s2_q, 2'b00};
        vdiff_q <= {1'b0, z2_q} - {1'b0, var_now};
      end
      if (step_q == ST_TEST) begin
        beats_q    <= lhs > kv_q;
        var_next_q <= var_now + vstep[VAR_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Variance register
  // ---------------------------------------------------------------------------
  // Until the first clean group after reset or a load, the variance reads as
  // the register value, which avoids a reset value taken from an input.
  reg  [VAR_W-1:0] var_q;
  reg              var_set_q;
  wire             finish;

  assign finish  = (step_q == ST_DONE) && !cancel_i;
  assign var_now = var_set_q ? var_q : {{(VAR_W - 32) {1'b0}}, var_init_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_q     <= {VAR_W{1'b0}};
      var_set_q <= 1'b0;
    end else if (var_load_i) begin
      var_set_q <= 1'b0;
    end else if (finish && !flagged_q) begin
      var_q     <= var_next_q;
      var_set_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pool registers, cleared by the first group of a decision
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_q <= {S_W{1'b0}};
      n_q <= {N_W{1'b0}};
    end else if (clear_i) begin
      s_q <= {S_W{1'b0}};
      n_q <= {N_W{1'b0}};
    end else if (finish) begin
      s_q <= s_new_q;
      n_q <= n_new_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  reg                verdict_vld_q;
  reg  [        1:0] verdict_q;
  reg                flag_out_q;
  reg                pair_q;
  reg  [TRUNC_W-1:0] dp_status_q;
  reg  [TRUNC_W-1:0] z_status_q;
  reg  [       31:0] contrast_q;
  wire               s_zero = (s_new_q == {S_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_vld_q <= 1'b0;
      verdict_q     <= VERDICT_NONE;
      flag_out_q    <= 1'b0;
      pair_q        <= 1'b0;
      dp_status_q   <= {TRUNC_W{1'b0}};
      z_status_q    <= {TRUNC_W{1'b0}};
      contrast_q    <= 32'd0;
    end else begin
      verdict_vld_q <= finish;
      if (finish) begin
        flag_out_q  <= flagged_q;
        pair_q      <= test_q;
        dp_status_q <= dp_t_q;
        z_status_q  <= z_t_q;
        contrast_q  <= contrast_i;
        if (!test_q || !beats_q || s_zero) verdict_q <= VERDICT_NONE;
        else if (s_new_q[S_W-1]) verdict_q <= VERDICT_B;
        else verdict_q <= VERDICT_A;
      end
    end
  end

  assign verdict_vld_o = verdict_vld_q;
  assign verdict_o     = verdict_q;
  assign flagged_o     = flag_out_q;
  assign pair_o        = pair_q;
  assign dp_o          = dp_status_q;
  assign z_o           = z_status_q;
  assign sum_o         = s_q;
  assign pool_n_o      = n_q;
  assign contrast_o    = contrast_q;
  assign var_o         = var_now;

endmodule
