// =============================================================================
// bvr_prot_share.v : per-rail current sharing and rail current
// =============================================================================

module bvr_prot_share #(
    parameter [5:0] PHASE_MASK = 6'b111111
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        period_i,
    input  wire        run_i,
    input  wire [ 5:0] phase_on_i,
    input  wire [59:0] iph_i,
    input  wire [ 3:0] shift_i,
    input  wire [ 3:0] pshift_i,
    input  wire [ 9:0] limit_i,
    output wire [59:0] trim_o,
    output wire [12:0] irail_o,
    output wire        irail_vld_o
);

  `include "bvr_defs.vh"

  localparam integer PAIR_W = BVR_IPH_W + 1;
  localparam integer NI_W = BVR_IRAIL_W;
  localparam integer DIFF_W = BVR_IRAIL_W + 1;
  localparam integer INTEG_W = 26;
  localparam [BVR_TRIM_W-1:0] TRIM_MAX = {1'b0, {(BVR_TRIM_W - 1) {1'b1}}};

  // ---------------------------------------------------------------------------
  // Stage valid chain, one token per period
  // ---------------------------------------------------------------------------
  reg [6:1] stage_vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_vld_q <= 6'd0;
    end else begin
      stage_vld_q <= {stage_vld_q[5:1], period_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 snapshot
  // ---------------------------------------------------------------------------
  reg  [ 5:0] on_s1_q;
  reg  [59:0] samp_s1_q;
  wire [ 5:0] on_now;
  wire [59:0] samp_masked;

  assign on_now = phase_on_i & PHASE_MASK;

  genvar j;
  generate
    for (j = 0; j < BVR_PHASES; j = j + 1) begin : g_mask
      assign samp_masked[j*BVR_IPH_W+:BVR_IPH_W] = iph_i[j*BVR_IPH_W+:BVR_IPH_W] &
                                                   {BVR_IPH_W{on_now[j]}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_s1_q   <= 6'd0;
      samp_s1_q <= 60'd0;
    end else if (period_i) begin
      on_s1_q   <= on_now;
      samp_s1_q <= samp_masked;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 pair sums and phase count
  // ---------------------------------------------------------------------------
  reg  [          59:0] samp_s2_q;
  reg  [  3*PAIR_W-1:0] pair_s2_q;
  reg  [BVR_NACT_W-1:0] count_s2_q;
  wire [  3*PAIR_W-1:0] pair_next;

  generate
    for (j = 0; j < 3; j = j + 1) begin : g_pair
      wire [BVR_IPH_W-1:0] even = samp_s1_q[(2*j)*BVR_IPH_W+:BVR_IPH_W];
      wire [BVR_IPH_W-1:0] odd = samp_s1_q[(2*j+1)*BVR_IPH_W+:BVR_IPH_W];

      assign pair_next[j*PAIR_W+:PAIR_W] = {even[BVR_IPH_W-1], even} + {odd[BVR_IPH_W-1], odd};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samp_s2_q  <= 60'd0;
      pair_s2_q  <= {3 * PAIR_W{1'b0}};
      count_s2_q <= {BVR_NACT_W{1'b0}};
    end else if (stage_vld_q[1]) begin
      samp_s2_q <= samp_s1_q;
      pair_s2_q <= pair_next;
      count_s2_q <= {2'b00, on_s1_q[0]} + {2'b00, on_s1_q[1]} + {2'b00, on_s1_q[2]} +
                    {2'b00, on_s1_q[3]} + {2'b00, on_s1_q[4]} + {2'b00, on_s1_q[5]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3 rail sum
  // ---------------------------------------------------------------------------
  localparam integer PAIR_PAD = BVR_IRAIL_W - PAIR_W;

  reg  [BVR_IRAIL_W-1:0] sum_s3_q;
  wire [     PAIR_W-1:0] pair0 = pair_s2_q[0+:PAIR_W];
  wire [     PAIR_W-1:0] pair1 = pair_s2_q[PAIR_W+:PAIR_W];
  wire [     PAIR_W-1:0] pair2 = pair_s2_q[2*PAIR_W+:PAIR_W];
  wire [BVR_IRAIL_W-1:0] sum_next;

  assign sum_next = {{PAIR_PAD{pair0[PAIR_W-1]}}, pair0} + {{PAIR_PAD{pair1[PAIR_W-1]}}, pair1} +
                    {{PAIR_PAD{pair2[PAIR_W-1]}}, pair2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s3_q <= {BVR_IRAIL_W{1'b0}};
    end else if (stage_vld_q[2]) begin
      sum_s3_q <= sum_next;
    end
  end

  assign irail_o     = sum_s3_q;
  assign irail_vld_o = stage_vld_q[3];

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  reg [BVR_TRIM_W-1:0] limit_q;
  reg [   INTEG_W-1:0] bound_q;

  // Trims are signed 10-bit, so the register limit is held to 511
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= {BVR_TRIM_W{1'b0}};
      bound_q <= {INTEG_W{1'b0}};
    end else begin
      limit_q <= limit_i[9] ? TRIM_MAX : limit_i;
      bound_q <= {{(INTEG_W - BVR_TRIM_W) {1'b0}}, limit_q} << shift_i;
    end
  end

  // ===========================================================================
  // Per-phase integrator
  // ===========================================================================
  genvar k;
  generate
    for (k = 0; k < BVR_PHASES; k = k + 1) begin : g_phase
      wire signed [ BVR_IPH_W-1:0] samp;
      wire signed [      NI_W-1:0] samp_ext;
      wire signed [      NI_W-1:0] ni_next;
      reg signed  [      NI_W-1:0] ni_s3_q;
      reg signed  [    DIFF_W-1:0] diff_s4_q;
      reg signed  [   INTEG_W-1:0] acc_s5_q;
      reg                          in_run_q;
      reg signed  [   INTEG_W-1:0] integ_q;
      wire signed [   INTEG_W-1:0] shifted;
      wire signed [   INTEG_W-1:0] prop;
      wire signed [   INTEG_W-1:0] total;
      wire signed [   INTEG_W-1:0] limit_ext;
      reg         [BVR_TRIM_W-1:0] trim_q;
      wire                         keep;

      assign samp = samp_s2_q[k*BVR_IPH_W+:BVR_IPH_W];
      assign samp_ext = {{(NI_W - BVR_IPH_W) {samp[BVR_IPH_W-1]}}, samp};

      // N is at most 6, so three shifted terms replace a multiplier
      assign ni_next  = (count_s2_q[2] ? (samp_ext <<< 2) : {NI_W{1'b0}}) +
                        (count_s2_q[1] ? (samp_ext <<< 1) : {NI_W{1'b0}}) +
                        (count_s2_q[0] ? samp_ext : {NI_W{1'b0}});

      // Stage 3 to 5, payload of the stage valids and left unreset
      always @(posedge clk) begin
        if (stage_vld_q[2]) begin
          ni_s3_q <= ni_next;
        end
        if (stage_vld_q[3]) begin
          diff_s4_q <= ni_s3_q - $signed(sum_s3_q);
        end
        if (stage_vld_q[4]) begin
          acc_s5_q <= integ_q + {{(INTEG_W - DIFF_W) {diff_s4_q[DIFF_W-1]}}, diff_s4_q};
        end
      end

      // Stage 6 clamp, stage 7 trim. The proportional term damps the loop,
      // because the phase current already integrates its trim.
      assign keep      = on_now[k] & run_i;
      assign shifted   = integ_q >>> shift_i;
      assign prop      = $signed({{(INTEG_W - DIFF_W) {diff_s4_q[DIFF_W-1]}}, diff_s4_q}) >>> pshift_i;
      assign total     = shifted + prop;
      assign limit_ext = {{(INTEG_W - BVR_TRIM_W) {1'b0}}, limit_q};

      // A run writes only a phase that was switching on a running rail in the
      // boundary cycle and has been since. A phase added later has no
      // difference in this run, and a phase cleared meanwhile stays cleared.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_run_q <= 1'b0;
          integ_q  <= {INTEG_W{1'b0}};
          trim_q   <= {BVR_TRIM_W{1'b0}};
        end else if (!keep) begin
          in_run_q <= 1'b0;
          integ_q  <= {INTEG_W{1'b0}};
          trim_q   <= {BVR_TRIM_W{1'b0}};
        end else begin
          if (period_i) begin
            in_run_q <= 1'b1;
          end

          if (stage_vld_q[5] && in_run_q) begin
            if (acc_s5_q > $signed(bound_q)) begin
              integ_q <= bound_q;
            end else if (acc_s5_q < -$signed(bound_q)) begin
              integ_q <= -bound_q;
            end else begin
              integ_q <= acc_s5_q;
            end
          end

          // Clamp again in case the shift or limit moved after the integral
          if (stage_vld_q[6] && in_run_q) begin
            if (total > limit_ext) begin
              trim_q <= -limit_q;
            end else if (total < -limit_ext) begin
              trim_q <= limit_q;
            end else begin
              trim_q <= -total[BVR_TRIM_W-1:0];
            end
          end
        end
      end

      assign trim_o[k*BVR_TRIM_W+:BVR_TRIM_W] = trim_q;
    end
  endgenerate

endmodule
