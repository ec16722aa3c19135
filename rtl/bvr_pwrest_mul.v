// =============================================================================
// bvr_pwrest_mul.v : serial unsigned multiplier, four bits per cycle
// =============================================================================

module bvr_pwrest_mul #(
    parameter integer A_W = 46,
    parameter integer B_W = 24
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start_i,
    input  wire [    A_W-1:0] a_i,
    input  wire [    B_W-1:0] b_i,
    output wire               done_o,
    output wire [A_W+B_W-1:0] prod_o
);

  localparam integer DIGIT_W = 4;
  localparam integer STEPS = B_W / DIGIT_W;
  localparam integer STEP_W = $clog2(STEPS + 1);
  localparam integer UPPER_W = A_W + DIGIT_W;
  localparam integer PROD_W = A_W + B_W;

  // ---------------------------------------------------------------------------
  // Step control
  // ---------------------------------------------------------------------------
  reg [STEP_W-1:0] steps_left_q;
  reg              done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_left_q <= {STEP_W{1'b0}};
      done_q       <= 1'b0;
    end else if (start_i) begin
      steps_left_q <= STEPS[STEP_W-1:0];
      done_q       <= 1'b0;
    end else begin
      if (steps_left_q != {STEP_W{1'b0}}) steps_left_q <= steps_left_q - 1'b1;
      done_q <= (steps_left_q == {{(STEP_W - 1) {1'b0}}, 1'b1});
    end
  end

  // ---------------------------------------------------------------------------
  // Shift and add, low digit first
  // ---------------------------------------------------------------------------
  // The multiplier operand sits in the low bits of the product register and
  // is shifted out as the partial sums are shifted in.
  reg  [    A_W-1:0] a_q;
  reg  [ PROD_W-1:0] prod_q;
  wire [UPPER_W-1:0] partial;
  wire [UPPER_W-1:0] upper;

  assign partial = a_q * prod_q[DIGIT_W-1:0];
  assign upper   = {{DIGIT_W{1'b0}}, prod_q[PROD_W-1:B_W]} + partial;

  // Operand and product registers are datapath and left unreset
  always @(posedge clk) begin
    if (start_i) begin
      a_q    <= a_i;
      prod_q <= {{A_W{1'b0}}, b_i};
    end else if (steps_left_q != {STEP_W{1'b0}}) begin
      prod_q <= {upper, prod_q[B_W-1:DIGIT_W]};
    end
  end

  assign done_o = done_q;
  assign prod_o = prod_q;

endmodule
