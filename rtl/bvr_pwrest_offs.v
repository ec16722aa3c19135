// =============================================================================
// bvr_pwrest_offs.v : pair load test and reading-offset learning
// =============================================================================

module bvr_pwrest_offs #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire start_i,
    input wire cancel_i,
    input wire hold_i,
    input wire commit_i,

    input wire        rail_i,
    input wire        type_i,
    input wire [11:0] delta_i,
    input wire [31:0] contrast_i,
    input wire [ 4:0] win_i,
    input wire [15:0] limit_i,
    input wire [ 3:0] shift_i,

    output wire        flag_o,
    output wire [63:0] offs_o,
    output wire [31:0] pair_c_o,
    output wire [31:0] pair_o_o
);

  `include "bvr_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths and reset coefficients
  // ---------------------------------------------------------------------------
  localparam integer DELTA_W = 12;
  localparam integer X_W = DELTA_W + 1;
  localparam integer XMAG_W = X_W - 1;
  localparam integer BLK_W = 6;
  localparam integer XW_W = X_W + BLK_W;
  localparam integer XWMAG_W = 20;
  localparam integer COEF_W = 16;
  localparam integer COEF_FRAC = 8;
  localparam integer COEFS = 2 * RAILS;
  localparam integer OFFS_W = 64;
  localparam integer C_W = BVR_PE_LOADC_W;
  localparam integer CSUM_W = C_W + 1;
  localparam integer PROD_W = COEF_W + XWMAG_W;
  localparam integer O_W = PROD_W + 1;
  localparam integer E_W = O_W + 1;
  localparam integer LIMIT_W = 16 + BLK_W + 6;
  localparam integer LEN_W = 4;
  localparam integer H_W = 5;
  localparam integer NEW_W = E_W + 1;
  localparam integer OUT_W = 32;
  localparam integer STAGES = 3;
  localparam integer LX_MIN = 8;
  localparam integer FRAC_ADJ = COEF_FRAC - 6;

  // Reset coefficients in 0.1 mW per tick of x, 8 fractional bits
  localparam [COEF_W-1:0] OFFS_RESET_LH = 16'hFEF4;
  localparam [COEF_W-1:0] OFFS_RESET_HL = 16'h01EA;

  localparam [COEF_W-1:0] COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam [COEF_W-1:0] COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam [NEW_W-1:0] NEW_MAX = {{(NEW_W - COEF_W) {1'b0}}, COEF_MAX};
  localparam [NEW_W-1:0] NEW_MIN = {{(NEW_W - COEF_W) {1'b1}}, COEF_MIN};
  localparam [E_W-1:0] OUT_MAX = {{(E_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam [E_W-1:0] OUT_MIN = {{(E_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}};

  function [LEN_W-1:0] bitlen;
    input [XMAG_W-1:0] value;
    integer bit_index;
    begin
      bitlen = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < XMAG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) bitlen = bit_index[LEN_W-1:0] + 1'b1;
      end
    end
  endfunction

  function [E_W-1:0] clamp_out;
    input [E_W-1:0] value;
    begin
      if ($signed(value) > $signed(OUT_MAX)) clamp_out = OUT_MAX;
      else if ($signed(value) < $signed(OUT_MIN)) clamp_out = OUT_MIN;
      else clamp_out = value;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficients, one per rail and edge type
  // ---------------------------------------------------------------------------
  reg  [COEFS*COEF_W-1:0] coef_q;
  wire [             1:0] index;
  reg  [             1:0] index_q;
  reg  [      COEF_W-1:0] coef_new_q;

  assign index = {rail_i & (RAILS > 1), type_i};

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < COEFS; slot = slot + 1) begin
        coef_q[slot*COEF_W+:COEF_W] <= (slot % 2 == 0) ? OFFS_RESET_LH : OFFS_RESET_HL;
      end
    end else if (commit_i) begin
      coef_q[index_q*COEF_W+:COEF_W] <= coef_new_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Order-0 group held pending
  // ---------------------------------------------------------------------------
  reg [C_W-1:0] c_now_q;
  reg [DELTA_W-1:0] delta_now_q;
  reg [C_W-1:0] c_held_q;
  reg [DELTA_W-1:0] delta_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_now_q      <= {C_W{1'b0}};
      delta_now_q  <= {DELTA_W{1'b0}};
      c_held_q     <= {C_W{1'b0}};
      delta_held_q <= {DELTA_W{1'b0}};
    end else begin
      if (start_i) begin
        c_now_q     <= contrast_i;
        delta_now_q <= delta_i;
      end
      if (hold_i) begin
        c_held_q     <= c_now_q;
        delta_held_q <= delta_now_q;
      end
    end
  end

  // ===========================================================================
  // Stage control
  // ===========================================================================
  reg  [STAGES-1:0] stage_q;
  reg  [       3:0] tail_q;
  wire              mul_start = stage_q[2];
  wire              mul_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{1'b0}};
      tail_q  <= 4'd0;
    end else if (cancel_i) begin
      stage_q <= {STAGES{1'b0}};
      tail_q  <= 4'd0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], start_i};
      tail_q  <= {tail_q[2:0], mul_done};
    end
  end

  // ---------------------------------------------------------------------------
  // Operands: x, x (WIN + 1), magnitudes and the shift
  // ---------------------------------------------------------------------------
  reg  [    X_W-1:0] x_q;
  reg  [ CSUM_W-1:0] csum_q;
  reg  [LIMIT_W-1:0] limit_q;
  reg  [  BLK_W-1:0] blocks_q;
  reg  [  LEN_W-1:0] win_len_q;
  reg  [   XW_W-1:0] xw_q;
  reg  [ XMAG_W-1:0] x_mag_q;
  reg  [ COEF_W-1:0] a_q;
  reg  [ COEF_W-1:0] a_mag_q;
  reg  [XWMAG_W-1:0] xw_mag_q;
  reg                a_neg_q;
  reg                prod_neg_q;
  reg  [  LEN_W-1:0] x_len_q;
  reg  [    H_W-1:0] shift_q;
  wire [  BLK_W-1:0] blocks = {1'b0, win_i} + 1'b1;
  wire [LIMIT_W-7:0] limit_blocks = limit_i * blocks;
  wire [ XMAG_W-1:0] x_less = x_mag_q - 1'b1;
  wire [  LEN_W-1:0] x_bits = bitlen(x_less);
  wire [  LEN_W-1:0] win_bits = bitlen({{(XMAG_W - 5) {1'b0}}, win_i});
  wire [    X_W-1:0] x_neg = -x_q;
  wire [   XW_W-1:0] xw_neg = -xw_q;
  wire [ COEF_W-1:0] a_sel = coef_q[index*COEF_W+:COEF_W];
  wire [ COEF_W-1:0] a_neg = -a_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q        <= {X_W{1'b0}};
      csum_q     <= {CSUM_W{1'b0}};
      limit_q    <= {LIMIT_W{1'b0}};
      blocks_q   <= {BLK_W{1'b0}};
      win_len_q  <= {LEN_W{1'b0}};
      index_q    <= 2'd0;
      a_q        <= {COEF_W{1'b0}};
      xw_q       <= {XW_W{1'b0}};
      x_mag_q    <= {XMAG_W{1'b0}};
      a_mag_q    <= {COEF_W{1'b0}};
      a_neg_q    <= 1'b0;
      xw_mag_q   <= {XWMAG_W{1'b0}};
      prod_neg_q <= 1'b0;
      x_len_q    <= {LEN_W{1'b0}};
      shift_q    <= {H_W{1'b0}};
    end else begin
      // Pair sums and the selected coefficient
      if (start_i) begin
        x_q       <= {delta_held_q[DELTA_W-1], delta_held_q} + {delta_i[DELTA_W-1], delta_i};
        csum_q    <= {c_held_q[C_W-1], c_held_q} + {contrast_i[C_W-1], contrast_i};
        limit_q   <= {limit_blocks, 6'd0};
        blocks_q  <= blocks;
        win_len_q <= win_bits;
        index_q   <= index;
        a_q       <= a_sel;
      end

      // Scaled x and magnitudes
      if (stage_q[0]) begin
        xw_q    <= $signed(x_q) * $signed({1'b0, blocks_q});
        x_mag_q <= x_q[X_W-1] ? x_neg[XMAG_W-1:0] : x_q[XMAG_W-1:0];
        a_mag_q <= a_q[COEF_W-1] ? a_neg : a_q;
        a_neg_q <= a_q[COEF_W-1];
      end

      // Multiplier operands and the learning shift
      if (stage_q[1]) begin
        xw_mag_q   <= xw_q[XW_W-1] ? {{(XWMAG_W - XW_W) {1'b0}}, xw_neg} :
            {{(XWMAG_W - XW_W) {1'b0}}, xw_q};
        prod_neg_q <= a_neg_q ^ xw_q[XW_W-1];
        x_len_q <= (x_bits > LX_MIN[LEN_W-1:0]) ? x_bits : LX_MIN[LEN_W-1:0];
      end
      if (stage_q[2]) begin
        shift_q <= {1'b0, shift_i} + {1'b0, x_len_q} + {1'b0, win_len_q} - FRAC_ADJ[H_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // O = floor(a x (WIN + 1) / 4) on a serial multiplier
  // ---------------------------------------------------------------------------
  wire [PROD_W-1:0] mul_prod;

  bvr_pwrest_mul #(
      .A_W(COEF_W),
      .B_W(XWMAG_W)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(mul_start),
      .a_i    (a_mag_q),
      .b_i    (xw_mag_q),
      .done_o (mul_done),
      .prod_o (mul_prod)
  );

  // ---------------------------------------------------------------------------
  // Offset, error, pair flag and learning step
  // ---------------------------------------------------------------------------
  reg  [  O_W-1:0] o_q;
  reg  [  E_W-1:0] e_q;
  reg              flag_q;
  reg  [  E_W-1:0] step_q;
  reg  [NEW_W-1:0] sum_q;
  wire [  O_W-1:0] prod_ext = {1'b0, mul_prod};
  wire [  O_W-1:0] prod_signed = prod_neg_q ? -prod_ext : prod_ext;
  wire [  E_W-1:0] e_neg = -e_q;
  wire [  E_W-1:0] e_mag = e_q[E_W-1] ? e_neg : e_q;
  wire [  E_W-1:0] step_neg = -step_q;
  wire [  E_W-1:0] step_signed = x_q[X_W-1] ? step_neg : step_q;
  wire             x_zero = (x_q == {X_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_q        <= {O_W{1'b0}};
      e_q        <= {E_W{1'b0}};
      flag_q     <= 1'b0;
      step_q     <= {E_W{1'b0}};
      sum_q      <= {NEW_W{1'b0}};
      coef_new_q <= {COEF_W{1'b0}};
    end else begin
      if (mul_done) o_q <= $signed(prod_signed) >>> 2;
      if (tail_q[0]) e_q <= {{(E_W - CSUM_W) {csum_q[CSUM_W-1]}}, csum_q} - {o_q[O_W-1], o_q};
      if (tail_q[1]) begin
        flag_q <= e_mag > {{(E_W - LIMIT_W) {1'b0}}, limit_q};
        step_q <= $signed(e_q) >>> shift_q;
      end
      if (tail_q[2]) begin
        sum_q <= {{(NEW_W - COEF_W) {a_q[COEF_W-1]}}, a_q} +
            (x_zero ? {NEW_W{1'b0}} : {step_signed[E_W-1], step_signed});
      end
      if (tail_q[3]) begin
        if ($signed(sum_q) > $signed(NEW_MAX)) coef_new_q <= COEF_MAX;
        else if ($signed(sum_q) < $signed(NEW_MIN)) coef_new_q <= COEF_MIN;
        else coef_new_q <= sum_q[COEF_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pair status
  // ---------------------------------------------------------------------------
  reg  [OUT_W-1:0] pair_c_q;
  reg  [OUT_W-1:0] pair_o_q;
  wire [  E_W-1:0] csum_out = clamp_out({{(E_W - CSUM_W) {csum_q[CSUM_W-1]}}, csum_q});
  wire [  E_W-1:0] o_out = clamp_out({o_q[O_W-1], o_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_c_q <= {OUT_W{1'b0}};
      pair_o_q <= {OUT_W{1'b0}};
    end else if (commit_i) begin
      pair_c_q <= csum_out[OUT_W-1:0];
      pair_o_q <= o_out[OUT_W-1:0];
    end
  end

  wire unused_bits = &{1'b0, x_neg[X_W-1], csum_out[E_W-1:OUT_W], o_out[E_W-1:OUT_W]};

  assign flag_o = flag_q;
  generate
    if (RAILS > 1) begin : g_offs_two
      assign offs_o = coef_q;
    end else begin : g_offs_one
      assign offs_o = {{(OFFS_W - COEFS * COEF_W) {1'b0}}, coef_q};
    end
  endgenerate
  assign pair_c_o = pair_c_q;
  assign pair_o_o = pair_o_q;

endmodule
