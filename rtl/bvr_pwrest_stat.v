// =============================================================================
// bvr_pwrest_stat.v : group contrasts, running variance and verdict
// =============================================================================

module bvr_pwrest_stat #(
    parameter integer SUM_W = 35
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start_i,
    input  wire             flagged_i,
    input  wire             cancel_i,
    input  wire [SUM_W-1:0] sum_a1_i,
    input  wire [SUM_W-1:0] sum_b1_i,
    input  wire [SUM_W-1:0] sum_b2_i,
    input  wire [SUM_W-1:0] sum_a2_i,
    input  wire [      7:0] k_i,
    input  wire [      3:0] var_shift_i,
    input  wire [     31:0] var_init_i,
    input  wire             var_load_i,
    output wire             verdict_vld_o,
    output wire [      1:0] verdict_o,
    output wire             flagged_o,
    output wire [     23:0] dp_o,
    output wire [     23:0] z_o,
    output wire [     45:0] var_o
);

  // ---------------------------------------------------------------------------
  // Widths and codes
  // ---------------------------------------------------------------------------
  localparam integer PAIR_W = SUM_W + 1;
  localparam integer DP_W = SUM_W + 2;
  localparam integer Z3_W = SUM_W + 3;
  localparam integer Z_W = SUM_W + 4;
  localparam integer TRUNC_W = 24;
  localparam integer MAG_W = TRUNC_W - 1;
  localparam integer TRUNC_SHIFT = 8;
  localparam integer SQ_W = 2 * MAG_W;
  localparam integer VAR_W = SQ_W;
  localparam integer VDIFF_W = VAR_W + 1;
  localparam integer K_W = 8;
  localparam integer K2_W = 2 * K_W;
  localparam integer K_FRAC2 = 8;
  localparam integer KV_W = K2_W + VAR_W;
  localparam integer FIVE_W = SQ_W + 3;
  localparam integer LHS_W = FIVE_W + K_FRAC2;
  localparam integer MUL_A_W = VAR_W;
  localparam integer MUL_B_W = 24;
  localparam integer MUL_P_W = MUL_A_W + MUL_B_W;
  localparam integer STEP_W = 4;

  localparam [1:0] VERDICT_NONE = 2'd0;
  localparam [1:0] VERDICT_B = 2'd1;
  localparam [1:0] VERDICT_A = 2'd2;

  localparam [STEP_W-1:0] ST_IDLE = 4'd0;
  localparam [STEP_W-1:0] ST_PAIRS = 4'd1;
  localparam [STEP_W-1:0] ST_DIFF = 4'd2;
  localparam [STEP_W-1:0] ST_Z = 4'd3;
  localparam [STEP_W-1:0] ST_TRUNC = 4'd4;
  localparam [STEP_W-1:0] ST_SQ_DP = 4'd5;
  localparam [STEP_W-1:0] ST_SQ_Z = 4'd6;
  localparam [STEP_W-1:0] ST_SQ_K = 4'd7;
  localparam [STEP_W-1:0] ST_KV = 4'd8;
  localparam [STEP_W-1:0] ST_FIVE = 4'd9;
  localparam [STEP_W-1:0] ST_TEST = 4'd10;
  localparam [STEP_W-1:0] ST_DONE = 4'd11;

  localparam [TRUNC_W-1:0] TRUNC_MAX = {1'b0, {(TRUNC_W - 1) {1'b1}}};
  localparam [TRUNC_W-1:0] TRUNC_MIN = {1'b1, {(TRUNC_W - 2) {1'b0}}, 1'b1};
  localparam [Z_W-1:0] TRUNC_MAX_EXT = {{(Z_W - TRUNC_W) {1'b0}}, TRUNC_MAX};
  localparam [Z_W-1:0] TRUNC_MIN_EXT = {{(Z_W - TRUNC_W) {1'b1}}, TRUNC_MIN};

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  reg  [STEP_W-1:0] step_q;
  reg               flagged_q;
  reg               mul_start_q;
  wire              mul_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q      <= ST_IDLE;
      flagged_q   <= 1'b0;
      mul_start_q <= 1'b0;
    end else if (cancel_i) begin
      step_q      <= ST_IDLE;
      mul_start_q <= 1'b0;
    end else begin
      mul_start_q <= 1'b0;
      case (step_q)
        ST_IDLE: begin
          if (start_i) begin
            step_q    <= ST_PAIRS;
            flagged_q <= flagged_i;
          end
        end
        ST_PAIRS: step_q <= ST_DIFF;
        ST_DIFF:  step_q <= ST_Z;
        ST_Z:     step_q <= ST_TRUNC;
        ST_TRUNC: begin
          step_q      <= ST_SQ_DP;
          mul_start_q <= 1'b1;
        end
        ST_SQ_DP, ST_SQ_Z, ST_SQ_K: begin
          if (mul_done) begin
            step_q      <= step_q + 1'b1;
            mul_start_q <= 1'b1;
          end
        end
        ST_KV: begin
          if (mul_done) step_q <= ST_FIVE;
        end
        ST_FIVE:  step_q <= ST_TEST;
        ST_TEST:  step_q <= ST_DONE;
        default:  step_q <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Contrasts
  // ===========================================================================
  // The adds are spread over three steps to keep each under 40 bits.
  reg [PAIR_W-1:0] sum_b_q;
  reg [PAIR_W-1:0] sum_a_q;
  reg [PAIR_W-1:0] diff_b_q;
  reg [PAIR_W-1:0] diff_a_q;
  reg [  DP_W-1:0] dp_q;
  reg [  Z3_W-1:0] diff_b3_q;
  reg [   Z_W-1:0] z_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_b_q   <= {PAIR_W{1'b0}};
      sum_a_q   <= {PAIR_W{1'b0}};
      diff_b_q  <= {PAIR_W{1'b0}};
      diff_a_q  <= {PAIR_W{1'b0}};
      dp_q      <= {DP_W{1'b0}};
      diff_b3_q <= {Z3_W{1'b0}};
      z_q       <= {Z_W{1'b0}};
    end else begin
      if (step_q == ST_PAIRS) begin
        sum_b_q  <= {1'b0, sum_b1_i} + {1'b0, sum_b2_i};
        sum_a_q  <= {1'b0, sum_a1_i} + {1'b0, sum_a2_i};
        diff_b_q <= {1'b0, sum_b2_i} - {1'b0, sum_b1_i};
        diff_a_q <= {1'b0, sum_a1_i} - {1'b0, sum_a2_i};
      end
      if (step_q == ST_DIFF) begin
        dp_q      <= {1'b0, sum_b_q} - {1'b0, sum_a_q};
        diff_b3_q <= {{2{diff_b_q[PAIR_W-1]}}, diff_b_q} + {diff_b_q[PAIR_W-1], diff_b_q, 1'b0};
      end
      if (step_q == ST_Z) begin
        z_q <= {{3{diff_a_q[PAIR_W-1]}}, diff_a_q} + {diff_b3_q[Z3_W-1], diff_b3_q};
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
  reg [  MAG_W-1:0] dp_mag_q;
  reg [  MAG_W-1:0] z_mag_q;
  reg [TRUNC_W-1:0] dp_status_q;
  reg [TRUNC_W-1:0] z_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_t_q   <= {TRUNC_W{1'b0}};
      z_t_q    <= {TRUNC_W{1'b0}};
      dp_mag_q <= {MAG_W{1'b0}};
      z_mag_q  <= {MAG_W{1'b0}};
    end else if (step_q == ST_TRUNC) begin
      dp_t_q   <= truncate({{(Z_W - DP_W) {dp_q[DP_W-1]}}, dp_q});
      z_t_q    <= truncate(z_q);
      dp_mag_q <= magnitude(truncate({{(Z_W - DP_W) {dp_q[DP_W-1]}}, dp_q}));
      z_mag_q  <= magnitude(truncate(z_q));
    end
  end

  // ===========================================================================
  // Squares and k^2 V on one serial multiplier
  // ===========================================================================
  reg  [MUL_A_W-1:0] mul_a;
  reg  [MUL_B_W-1:0] mul_b;
  wire [MUL_P_W-1:0] mul_prod;
  wire [  VAR_W-1:0] var_now;
  reg  [   SQ_W-1:0] dp2_q;
  reg  [   SQ_W-1:0] z2_q;
  reg  [   K2_W-1:0] k2_q;
  reg  [   KV_W-1:0] kv_q;

  always @(*) begin
    case (step_q)
      ST_SQ_DP: begin
        mul_a = {{(MUL_A_W - MAG_W) {1'b0}}, dp_mag_q};
        mul_b = {{(MUL_B_W - MAG_W) {1'b0}}, dp_mag_q};
      end
      ST_SQ_Z: begin
        mul_a = {{(MUL_A_W - MAG_W) {1'b0}}, z_mag_q};
        mul_b = {{(MUL_B_W - MAG_W) {1'b0}}, z_mag_q};
      end
      ST_SQ_K: begin
        mul_a = {{(MUL_A_W - K_W) {1'b0}}, k_i};
        mul_b = {{(MUL_B_W - K_W) {1'b0}}, k_i};
      end
      default: begin
        mul_a = var_now;
        mul_b = {{(MUL_B_W - K2_W) {1'b0}}, k2_q};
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
      dp2_q <= {SQ_W{1'b0}};
      z2_q  <= {SQ_W{1'b0}};
      k2_q  <= {K2_W{1'b0}};
      kv_q  <= {KV_W{1'b0}};
    end else if (mul_done) begin
      case (step_q)
        ST_SQ_DP: dp2_q <= mul_prod[SQ_W-1:0];
        ST_SQ_Z:  z2_q <= mul_prod[SQ_W-1:0];
        ST_SQ_K:  k2_q <= mul_prod[K2_W-1:0];
        ST_KV:    kv_q <= mul_prod[KV_W-1:0];
        default:  ;
      endcase
    end
  end

  // ===========================================================================
  // Significance test and variance update
  // ===========================================================================
  // k carries 4 fractional bits, so k^2 V has 8 and 5 dP^2 is shifted to match.
  reg  [ FIVE_W-1:0] five_q;
  reg  [VDIFF_W-1:0] vdiff_q;
  reg                beats_q;
  reg  [  VAR_W-1:0] var_next_q;
  wire [  LHS_W-1:0] lhs;
  wire [VDIFF_W-1:0] vstep;

  wire               unused_bits = &{1'b0, mul_prod[MUL_P_W-1:KV_W], vstep[VDIFF_W-1]};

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
        five_q  <= {3'b000, dp2_q} + {1'b0, dp2_q, 2'b00};
        vdiff_q <= {1'b0, z2_q} - {1'b0, var_now};
      end
      if (step_q == ST_TEST) begin
        beats_q    <= {{(KV_W - LHS_W) {1'b0}}, lhs} > kv_q;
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

  assign finish  = (step_q == ST_DONE);
  assign var_now = var_set_q ? var_q : {{(VAR_W - 32) {1'b0}}, var_init_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_q     <= {VAR_W{1'b0}};
      var_set_q <= 1'b0;
    end else if (var_load_i) begin
      var_set_q <= 1'b0;
    end else if (finish && !cancel_i && !flagged_q) begin
      var_q     <= var_next_q;
      var_set_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  reg       verdict_vld_q;
  reg [1:0] verdict_q;
  reg       flag_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_vld_q <= 1'b0;
      verdict_q     <= VERDICT_NONE;
      flag_out_q    <= 1'b0;
      dp_status_q   <= {TRUNC_W{1'b0}};
      z_status_q    <= {TRUNC_W{1'b0}};
    end else begin
      verdict_vld_q <= finish & ~cancel_i;
      if (finish && !cancel_i) begin
        flag_out_q  <= flagged_q;
        dp_status_q <= dp_t_q;
        z_status_q  <= z_t_q;
        if (flagged_q || !beats_q || dp_t_q == {TRUNC_W{1'b0}}) verdict_q <= VERDICT_NONE;
        else if (dp_t_q[TRUNC_W-1]) verdict_q <= VERDICT_B;
        else verdict_q <= VERDICT_A;
      end
    end
  end

  assign verdict_vld_o = verdict_vld_q;
  assign verdict_o     = verdict_q;
  assign flagged_o     = flag_out_q;
  assign dp_o          = dp_status_q;
  assign z_o           = z_status_q;
  assign var_o         = var_now;

endmodule
