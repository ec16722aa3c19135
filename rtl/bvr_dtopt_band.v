// =============================================================================
// bvr_dtopt_band.v : load band selection with hysteresis
// =============================================================================

module bvr_dtopt_band #(
    parameter integer IRAIL_W = 13
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 update_i,
    input  wire [  IRAIL_W-1:0] irail_i,
    input  wire                 irail_vld_i,
    input  wire [3*IRAIL_W-1:0] thr_i,
    input  wire [  IRAIL_W-1:0] hyst_i,
    output wire [          1:0] band_o,
    output wire [          1:0] band_next_o,
    output wire                 band_load_o
);

  localparam integer CMP_W = IRAIL_W + 2;

  // ---------------------------------------------------------------------------
  // Switching points
  // ---------------------------------------------------------------------------
  // Registered every cycle because the thresholds only move at a boundary.
  reg signed [CMP_W-1:0] up_point_q[1:3];
  reg signed [CMP_W-1:0] down_point_q[1:3];

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 1; k <= 3; k = k + 1) begin
        up_point_q[k]   <= {CMP_W{1'b0}};
        down_point_q[k] <= {CMP_W{1'b0}};
      end
    end else begin
      for (k = 1; k <= 3; k = k + 1) begin
        up_point_q[k] <= $signed({2'b00, thr_i[(k-1)*IRAIL_W+:IRAIL_W]}) + $signed({2'b00, hyst_i});
        down_point_q[k] <= $signed(
            {2'b00, thr_i[(k-1)*IRAIL_W+:IRAIL_W]}
        ) - $signed(
            {2'b00, hyst_i}
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Band decision per current sample
  // ---------------------------------------------------------------------------
  // The band moves to the count of switching points passed, so a large load
  // step crosses several bands with one table load.
  wire signed [CMP_W-1:0] current = {{2{irail_i[IRAIL_W-1]}}, irail_i};

  integer                 point;
  reg         [      1:0] up_count;
  reg         [      1:0] down_count;
  reg         [      1:0] pending_q;
  reg         [      1:0] band_q;

  always @(*) begin
    up_count   = 2'd0;
    down_count = 2'd0;
    for (point = 1; point <= 3; point = point + 1) begin
      if (current > up_point_q[point]) up_count = up_count + 2'd1;
      if (current >= down_point_q[point]) down_count = down_count + 2'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 2'd0;
    end else if (irail_vld_i) begin
      if (up_count > pending_q) pending_q <= up_count;
      else if (down_count < pending_q) pending_q <= down_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Apply at the period boundary
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_q <= 2'd0;
    end else if (update_i) begin
      band_q <= pending_q;
    end
  end

  assign band_o      = band_q;
  assign band_next_o = pending_q;
  assign band_load_o = update_i && (pending_q != band_q);

endmodule
