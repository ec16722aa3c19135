// =============================================================================
// bvr_comp_mac.v : two-stage 16 x 24 multiplier for the compensator
// =============================================================================

module bvr_comp_mac #(
    parameter integer RAILS  = 1,
    parameter integer RAIL_W = 1,
    parameter integer TAG_W  = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire        [ RAILS-1:0] bvr_seq_run_i,
    input  wire                     mac_vld_i,
    input  wire        [RAIL_W-1:0] mac_rail_i,
    input  wire        [ TAG_W-1:0] mac_tag_i,
    input  wire signed [      15:0] mac_coef_i,
    input  wire signed [      23:0] mac_data_i,
    output wire                     mac_vld_o,
    output wire        [RAIL_W-1:0] mac_rail_o,
    output wire        [ TAG_W-1:0] mac_tag_o,
    output wire signed [      39:0] mac_prod_o
);

  localparam integer HALF_W = 12;
  localparam integer LO_W = 29;
  localparam integer HI_W = 28;
  localparam integer PROD_W = 40;

  // ---------------------------------------------------------------------------
  // Stage 1: partial products on the two halves of the data operand
  // ---------------------------------------------------------------------------
  reg                      vld_s1;
  reg         [RAIL_W-1:0] rail_s1;
  reg         [ TAG_W-1:0] tag_s1;
  reg signed  [  LO_W-1:0] lo_s1;
  reg signed  [  HI_W-1:0] hi_s1;

  wire signed [  HALF_W:0] data_lo = $signed({1'b0, mac_data_i[HALF_W-1:0]});
  wire signed [HALF_W-1:0] data_hi = mac_data_i[2*HALF_W-1:HALF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1  <= 1'b0;
      rail_s1 <= {RAIL_W{1'b0}};
      tag_s1  <= {TAG_W{1'b0}};
    end else begin
      vld_s1  <= mac_vld_i & bvr_seq_run_i[mac_rail_i];
      rail_s1 <= mac_rail_i;
      tag_s1  <= mac_tag_i;
    end
  end

  always @(posedge clk) begin
    lo_s1 <= mac_coef_i * data_lo;
    hi_s1 <= mac_coef_i * data_hi;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: recombine
  // ---------------------------------------------------------------------------
  reg vld_s2;
  reg [RAIL_W-1:0] rail_s2;
  reg [TAG_W-1:0] tag_s2;
  reg signed [PROD_W-1:0] prod_s2;

  wire signed [PROD_W-1:0] hi_shifted = {
    {(PROD_W - HI_W - HALF_W) {hi_s1[HI_W-1]}}, hi_s1, {HALF_W{1'b0}}
  };
  wire signed [PROD_W-1:0] lo_extended = {{(PROD_W - LO_W) {lo_s1[LO_W-1]}}, lo_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2  <= 1'b0;
      rail_s2 <= {RAIL_W{1'b0}};
      tag_s2  <= {TAG_W{1'b0}};
    end else begin
      vld_s2  <= vld_s1 & bvr_seq_run_i[rail_s1];
      rail_s2 <= rail_s1;
      tag_s2  <= tag_s1;
    end
  end

  always @(posedge clk) begin
    prod_s2 <= hi_shifted + lo_extended;
  end

  assign mac_vld_o  = vld_s2;
  assign mac_rail_o = rail_s2;
  assign mac_tag_o  = tag_s2;
  assign mac_prod_o = prod_s2;

endmodule
