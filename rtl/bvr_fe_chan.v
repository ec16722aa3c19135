// =============================================================================
// bvr_fe_chan.v : one ADC channel with checks and hold
// =============================================================================

module bvr_fe_chan #(
    parameter integer WIDTH  = 8,
    parameter integer SIGNED = 1,
    parameter integer RUN_W  = 8
) (
    input wire clk,
    input wire rst_n,

    // Request and port
    input wire             req_i,
    input wire             tag_i,
    input wire             vld_i,
    input wire [WIDTH-1:0] data_i,

    // Configuration
    input wire [WIDTH-1:0] min_i,
    input wire [WIDTH-1:0] max_i,
    input wire             med_i,
    input wire [      7:0] stuck_i,
    input wire [      7:0] stale_i,

    // Raw sample, one cycle after the port
    output wire             raw_vld_o,
    output wire [WIDTH-1:0] raw_o,
    output wire             raw_tag_o,

    // Checked sample, D side of the output register
    output wire             next_vld_o,
    output wire [WIDTH-1:0] next_o,

    // Checked sample, two cycles after the port
    output wire             smp_vld_o,
    output wire [WIDTH-1:0] smp_o,
    output wire             smp_tag_o,
    output wire             rej_o,
    output wire             stale_o
);

  localparam integer AGE_W = 8;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};

  // Flipping the sign bit turns a signed compare into an unsigned one
  localparam [WIDTH-1:0] BIAS = (SIGNED != 0) ? {1'b1, {(WIDTH - 1) {1'b0}}} : {WIDTH{1'b0}};

  // ---------------------------------------------------------------------------
  // Conversion tracking
  // ---------------------------------------------------------------------------
  reg              busy_q;
  reg  [AGE_W-1:0] age_q;
  reg              tag_q;

  wire             answer;
  wire             timeout;
  wire             finish;

  // A valid in the cycle of a new request still answers the old conversion
  assign answer  = vld_i & busy_q;
  assign timeout = busy_q & ~vld_i & (req_i | (age_q >= stale_i));
  assign finish  = answer | timeout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      age_q  <= {AGE_W{1'b0}};
      tag_q  <= 1'b0;
    end else if (req_i) begin
      busy_q <= 1'b1;
      age_q  <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      tag_q  <= tag_i;
    end else if (finish) begin
      busy_q <= 1'b0;
    end else if (busy_q && age_q != AGE_MAX) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 capture
  // ---------------------------------------------------------------------------
  reg             evt_s1_q;
  reg             stale_s1_q;
  reg             tag_s1_q;
  reg [WIDTH-1:0] code_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_s1_q   <= 1'b0;
      stale_s1_q <= 1'b0;
      tag_s1_q   <= 1'b0;
      code_s1_q  <= {WIDTH{1'b0}};
    end else begin
      evt_s1_q   <= finish;
      stale_s1_q <= timeout;
      if (finish) begin
        tag_s1_q <= tag_q;
      end
      if (answer) begin
        code_s1_q <= data_i;
      end
    end
  end

  assign raw_vld_o = evt_s1_q & ~stale_s1_q;
  assign raw_o     = code_s1_q;
  assign raw_tag_o = tag_s1_q;

  // ---------------------------------------------------------------------------
  // Stage 2 checks
  // ---------------------------------------------------------------------------
  reg              seen_q;
  reg  [WIDTH-1:0] last_q;
  reg  [RUN_W-1:0] run_q;
  reg  [WIDTH-1:0] hist0_q;
  reg  [WIDTH-1:0] hist1_q;
  reg  [      1:0] fill_q;

  wire             data_evt;
  wire             repeat_code;
  wire [RUN_W-1:0] run_next;
  wire             stuck;
  wire [WIDTH-1:0] key_code;
  wire [WIDTH-1:0] key_hist0;
  wire [WIDTH-1:0] key_hist1;
  wire             in_range;
  wire             accept;

  assign data_evt = evt_s1_q & ~stale_s1_q;
  assign repeat_code = seen_q & (code_s1_q == last_q);
  assign run_next    = !repeat_code ? {{(RUN_W - 1) {1'b0}}, 1'b1} :
                       (run_q == RUN_MAX) ? RUN_MAX : run_q + 1'b1;
  assign stuck = (stuck_i != 8'd0) && (run_next >= {{(RUN_W - 8) {1'b0}}, stuck_i});

  assign key_code = code_s1_q ^ BIAS;
  assign key_hist0 = hist0_q ^ BIAS;
  assign key_hist1 = hist1_q ^ BIAS;
  assign in_range = (key_code >= (min_i ^ BIAS)) && (key_code <= (max_i ^ BIAS));
  assign accept = data_evt & ~stuck & in_range;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      last_q <= {WIDTH{1'b0}};
      run_q  <= {RUN_W{1'b0}};
    end else if (data_evt) begin
      seen_q <= 1'b1;
      last_q <= code_s1_q;
      run_q  <= run_next;
    end
  end

  // Median of three
  wire             code_ge_hist0;
  wire             code_ge_hist1;
  wire             hist0_ge_hist1;
  reg  [WIDTH-1:0] median;
  wire [WIDTH-1:0] filtered;

  assign code_ge_hist0  = key_code >= key_hist0;
  assign code_ge_hist1  = key_code >= key_hist1;
  assign hist0_ge_hist1 = key_hist0 >= key_hist1;

  always @(*) begin
    if (code_ge_hist0 == code_ge_hist1) begin
      median = hist0_ge_hist1 == code_ge_hist0 ? hist0_q : hist1_q;
    end else begin
      median = code_s1_q;
    end
  end

  // Until two codes have been accepted the newest code passes unfiltered
  assign filtered = (med_i && fill_q == 2'd2) ? median : code_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist0_q <= {WIDTH{1'b0}};
      hist1_q <= {WIDTH{1'b0}};
      fill_q  <= 2'd0;
    end else if (accept) begin
      hist0_q <= code_s1_q;
      hist1_q <= hist0_q;
      if (fill_q != 2'd2) begin
        fill_q <= fill_q + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output hold
  // ---------------------------------------------------------------------------
  reg             smp_vld_q;
  reg [WIDTH-1:0] smp_q;
  reg             smp_tag_q;
  reg             rej_q;
  reg             stale_q;

  assign next_vld_o = evt_s1_q;
  assign next_o     = accept ? filtered : smp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_vld_q <= 1'b0;
      smp_q     <= {WIDTH{1'b0}};
      smp_tag_q <= 1'b0;
      rej_q     <= 1'b0;
      stale_q   <= 1'b0;
    end else begin
      smp_vld_q <= evt_s1_q;
      rej_q <= evt_s1_q & ~accept;
      stale_q <= evt_s1_q & stale_s1_q;
      if (evt_s1_q) begin
        smp_q     <= next_o;
        smp_tag_q <= tag_s1_q;
      end
    end
  end

  assign smp_vld_o = smp_vld_q;
  assign smp_o     = smp_q;
  assign smp_tag_o = smp_tag_q;
  assign rej_o     = rej_q;
  assign stale_o   = stale_q;

endmodule
