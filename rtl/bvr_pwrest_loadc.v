// =============================================================================
// bvr_pwrest_loadc.v : group load contrast in output power units
// =============================================================================

module bvr_pwrest_loadc #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                clear_i,
    input wire                add_i,
    input wire                b_window_i,
    input wire [RAILS*13-1:0] irail_i,
    input wire                close_i,
    input wire                cancel_i,
    input wire [RAILS*10-1:0] vset_i,
    input wire [   RAILS-1:0] regulate_i,
    input wire [        15:0] limit_i,
    input wire [         4:0] win_i,

    output wire        vld_o,
    output wire        flag_o,
    output wire [31:0] contrast_o
);

  `include "bvr_defs.vh"

  localparam integer CON_W = 26;
  localparam integer PROD_W = CON_W + BVR_VSET_W + 1;
  localparam integer TOTAL_W = PROD_W + 1;
  localparam integer LIMIT_W = BVR_PE_LOADC_LIM_W + 6 + 6;
  localparam integer OUT_W = BVR_PE_LOADC_W;

  localparam [TOTAL_W-1:0] OUT_MAX = {{(TOTAL_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam [TOTAL_W-1:0] OUT_MIN = {{(TOTAL_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // B less A rail current per rail
  // ---------------------------------------------------------------------------
  reg [RAILS*CON_W-1:0] con_q;

  integer rail;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      con_q <= {RAILS * CON_W{1'b0}};
    end else if (clear_i) begin
      con_q <= {RAILS * CON_W{1'b0}};
    end else if (add_i) begin
      for (rail = 0; rail < RAILS; rail = rail + 1) begin
        if (b_window_i)
          con_q[rail*CON_W+:CON_W] <= con_q[rail*CON_W+:CON_W] +
              {{(CON_W - BVR_IRAIL_W) {irail_i[rail*BVR_IRAIL_W+BVR_IRAIL_W-1]}},
               irail_i[rail*BVR_IRAIL_W+:BVR_IRAIL_W]};
        else
          con_q[rail*CON_W+:CON_W] <= con_q[rail*CON_W+:CON_W] -
              {{(CON_W - BVR_IRAIL_W) {irail_i[rail*BVR_IRAIL_W+BVR_IRAIL_W-1]}},
               irail_i[rail*BVR_IRAIL_W+:BVR_IRAIL_W]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Limit, 2W times LIMIT
  // ---------------------------------------------------------------------------
  reg  [LIMIT_W-1:0] limit_q;
  wire [        5:0] blocks = {1'b0, win_i} + 1'b1;
  wire [LIMIT_W-7:0] limit_product = limit_i * blocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) limit_q <= {LIMIT_W{1'b0}};
    else limit_q <= {limit_product, 6'd0};
  end

  // ---------------------------------------------------------------------------
  // Close pipeline: capture, weight by set point, sum, compare
  // ---------------------------------------------------------------------------
  reg     [             3:0] vld_q;
  reg     [ RAILS*CON_W-1:0] s1_con_q;
  reg     [    RAILS*10-1:0] s1_vset_q;
  reg     [RAILS*PROD_W-1:0] s2_prod_q;
  reg     [     TOTAL_W-1:0] s3_total_q;
  reg                        s4_flag_q;
  reg     [       OUT_W-1:0] s4_out_q;
  reg     [     TOTAL_W-1:0] total;
  wire    [     TOTAL_W-1:0] limit_pos = {{(TOTAL_W - LIMIT_W) {1'b0}}, limit_q};
  wire    [     TOTAL_W-1:0] limit_neg = -limit_pos;

  integer                    term;
  always @(*) begin
    total = {TOTAL_W{1'b0}};
    for (term = 0; term < RAILS; term = term + 1) begin
      total = total + {s2_prod_q[term*PROD_W+PROD_W-1], s2_prod_q[term*PROD_W+:PROD_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= 4'd0;
    end else if (cancel_i) begin
      vld_q <= 4'd0;
    end else begin
      vld_q <= {vld_q[2:0], close_i};
    end
  end

  integer lane;

  // Datapath stages are qualified by the valid shift register and left unreset
  always @(posedge clk) begin
    if (close_i) begin
      s1_con_q <= con_q;
      for (lane = 0; lane < RAILS; lane = lane + 1) begin
        s1_vset_q[lane*BVR_VSET_W+:BVR_VSET_W] <= regulate_i[lane] ?
            vset_i[lane*BVR_VSET_W+:BVR_VSET_W] : {BVR_VSET_W{1'b0}};
      end
    end
    if (vld_q[0]) begin
      for (lane = 0; lane < RAILS; lane = lane + 1) begin
        s2_prod_q[lane*PROD_W+:PROD_W] <= $signed(s1_con_q[lane*CON_W+:CON_W]) *
            $signed({1'b0, s1_vset_q[lane*BVR_VSET_W+:BVR_VSET_W]});
      end
    end
    if (vld_q[1]) s3_total_q <= total;
    if (vld_q[2]) begin
      s4_flag_q <= ($signed(
          s3_total_q
      ) > $signed(
          limit_pos
      )) || ($signed(
          s3_total_q
      ) < $signed(
          limit_neg
      ));
      if ($signed(s3_total_q) > $signed(OUT_MAX)) s4_out_q <= OUT_MAX[OUT_W-1:0];
      else if ($signed(s3_total_q) < $signed(OUT_MIN)) s4_out_q <= OUT_MIN[OUT_W-1:0];
      else s4_out_q <= s3_total_q[OUT_W-1:0];
    end
  end

  assign vld_o      = vld_q[3];
  assign flag_o     = s4_flag_q;
  assign contrast_o = s4_out_q;

endmodule
