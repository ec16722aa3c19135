// =============================================================================
// bvr_comp.v : three-pole two-zero compensator, shared MAC
// =============================================================================

module bvr_comp #(
    parameter integer RAILS = 1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   RAILS-1:0] bvr_fe_err_vld_i,
    input  wire [RAILS*16-1:0] bvr_fe_err_i,
    input  wire [   RAILS-1:0] bvr_seq_run_i,
    input  wire [   RAILS-1:0] bvr_seq_preset_i,
    input  wire [RAILS*14-1:0] bvr_seq_preset_duty_i,
    input  wire [RAILS*96-1:0] bvr_regs_coef_i,
    input  wire [ RAILS*5-1:0] bvr_regs_shift_i,
    input  wire [   RAILS-1:0] bvr_regs_commit_i,
    input  wire [        13:0] bvr_regs_umin_i,
    input  wire [        13:0] bvr_regs_umax_i,
    output wire [   RAILS-1:0] bvr_comp_commit_done_o,
    output wire [RAILS*14-1:0] bvr_comp_duty_o,
    output wire [   RAILS-1:0] bvr_comp_duty_vld_o
);

  `include "bvr_defs.vh"
  `include "bvr_coef_reset.vh"

  // ---------------------------------------------------------------------------
  // Widths and fields
  // ---------------------------------------------------------------------------
  localparam integer RAIL_W = (RAILS > 1) ? $clog2(RAILS) : 1;
  localparam integer BANK_W = BVR_COEFS * BVR_COEF_W;
  localparam integer PROD_W = BVR_COEF_W + BVR_U_W;
  localparam integer ACC_W = PROD_W + 2;
  localparam integer TERM_W = 3;
  localparam integer TAG_W = TERM_W + 1;

  // Coefficient slots within a bank, 16 bits each from bit 0
  localparam integer COEF_B0 = 0;
  localparam integer COEF_B1 = 1;
  localparam integer COEF_B2 = 2;
  localparam integer COEF_A1 = 3;
  localparam integer COEF_A2 = 4;
  localparam integer COEF_A3 = 5;

  // Background terms in issue order
  localparam [TERM_W-1:0] TERM_B1E1 = 3'd0;
  localparam [TERM_W-1:0] TERM_B2E2 = 3'd1;
  localparam [TERM_W-1:0] TERM_A1U1 = 3'd2;
  localparam [TERM_W-1:0] TERM_A2U2 = 3'd3;
  localparam [TERM_W-1:0] TERM_A3U3 = 3'd4;
  localparam [TERM_W-1:0] TERM_LAST = TERM_A3U3;

  // ---------------------------------------------------------------------------
  // Per-rail state, flattened for the shared datapath
  // ---------------------------------------------------------------------------
  wire    [     RAILS*BANK_W-1:0] live_coef;
  wire    [RAILS*BVR_SHIFT_W-1:0] live_shift;
  wire    [ RAILS*BVR_ERRS_W-1:0] err_d1;
  wire    [ RAILS*BVR_ERRS_W-1:0] err_d2;
  wire    [    RAILS*BVR_U_W-1:0] u_d1;
  wire    [    RAILS*BVR_U_W-1:0] u_d2;
  wire    [    RAILS*BVR_U_W-1:0] u_d3;
  wire    [      RAILS*ACC_W-1:0] partial;
  wire    [            RAILS-1:0] pend;
  wire    [ RAILS*BVR_ERRS_W-1:0] pend_err;
  wire    [            RAILS-1:0] job_ready;

  // ---------------------------------------------------------------------------
  // Fast-path arbitration
  // ---------------------------------------------------------------------------
  // A waiting sample and a new one of the same rail cannot meet, because
  // samples of one rail are far apart, so the waiting sample is taken first.
  wire    [            RAILS-1:0] fast_req = pend | (bvr_fe_err_vld_i & bvr_seq_run_i);
  reg     [           RAIL_W-1:0] fast_rail;
  reg     [            RAILS-1:0] fast_grant;
  integer                         fr;

  always @(*) begin
    fast_rail  = {RAIL_W{1'b0}};
    fast_grant = {RAILS{1'b0}};
    for (fr = RAILS - 1; fr >= 0; fr = fr - 1) begin
      if (fast_req[fr]) begin
        fast_rail      = fr[RAIL_W-1:0];
        fast_grant     = {RAILS{1'b0}};
        fast_grant[fr] = 1'b1;
      end
    end
  end

  wire fast_any = |fast_req;
  wire signed [BVR_ERRS_W-1:0]   fast_err = pend[fast_rail] ?
      pend_err[fast_rail*BVR_ERRS_W+:BVR_ERRS_W] :
      bvr_fe_err_i[fast_rail*BVR_ERRS_W+:BVR_ERRS_W];

  // ---------------------------------------------------------------------------
  // Background partial-sum job
  // ---------------------------------------------------------------------------
  reg job_busy_q;
  reg [RAIL_W-1:0] job_rail_q;
  reg [TERM_W-1:0] job_term_q;
  reg [RAIL_W-1:0] job_pick;
  reg [RAILS-1:0] job_take;
  integer jr;

  always @(*) begin
    job_pick = {RAIL_W{1'b0}};
    job_take = {RAILS{1'b0}};
    for (jr = RAILS - 1; jr >= 0; jr = jr - 1) begin
      if (job_ready[jr]) begin
        job_pick    = jr[RAIL_W-1:0];
        job_take    = {RAILS{1'b0}};
        job_take[jr] = 1'b1;
      end
    end
    if (job_busy_q) job_take = {RAILS{1'b0}};
  end

  wire job_alive = job_busy_q & bvr_seq_run_i[job_rail_q];
  wire bg_issue = job_alive & ~fast_any;
  wire bg_done = bg_issue & (job_term_q == TERM_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_busy_q <= 1'b0;
      job_rail_q <= {RAIL_W{1'b0}};
      job_term_q <= {TERM_W{1'b0}};
    end else if (!job_alive) begin
      job_busy_q <= |job_take;
      job_rail_q <= job_pick;
      job_term_q <= TERM_B1E1;
    end else if (bg_issue) begin
      job_busy_q <= ~bg_done;
      job_term_q <= job_term_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // MAC operand select
  // ---------------------------------------------------------------------------
  wire signed [BVR_COEF_W-1:0] fast_b0 = live_coef[fast_rail*BANK_W+COEF_B0*BVR_COEF_W+:BVR_COEF_W];
  wire signed [BVR_ERRS_W-1:0] job_e1 = err_d1[job_rail_q*BVR_ERRS_W+:BVR_ERRS_W];
  wire signed [BVR_ERRS_W-1:0] job_e2 = err_d2[job_rail_q*BVR_ERRS_W+:BVR_ERRS_W];
  reg signed [BVR_COEF_W-1:0] job_coef;
  reg signed [BVR_U_W-1:0] job_data;

  always @(*) begin
    case (job_term_q)
      TERM_B1E1: begin
        job_coef = live_coef[job_rail_q*BANK_W+COEF_B1*BVR_COEF_W+:BVR_COEF_W];
        job_data = {{(BVR_U_W - BVR_ERRS_W) {job_e1[BVR_ERRS_W-1]}}, job_e1};
      end
      TERM_B2E2: begin
        job_coef = live_coef[job_rail_q*BANK_W+COEF_B2*BVR_COEF_W+:BVR_COEF_W];
        job_data = {{(BVR_U_W - BVR_ERRS_W) {job_e2[BVR_ERRS_W-1]}}, job_e2};
      end
      TERM_A1U1: begin
        job_coef = live_coef[job_rail_q*BANK_W+COEF_A1*BVR_COEF_W+:BVR_COEF_W];
        job_data = u_d1[job_rail_q*BVR_U_W+:BVR_U_W];
      end
      TERM_A2U2: begin
        job_coef = live_coef[job_rail_q*BANK_W+COEF_A2*BVR_COEF_W+:BVR_COEF_W];
        job_data = u_d2[job_rail_q*BVR_U_W+:BVR_U_W];
      end
      default: begin
        job_coef = live_coef[job_rail_q*BANK_W+COEF_A3*BVR_COEF_W+:BVR_COEF_W];
        job_data = u_d3[job_rail_q*BVR_U_W+:BVR_U_W];
      end
    endcase
  end

  wire mac_vld = fast_any | bg_issue;
  wire [RAIL_W-1:0] mac_rail = fast_any ? fast_rail : job_rail_q;
  wire [TAG_W-1:0] mac_tag = fast_any ? {1'b1, TERM_B1E1} : {1'b0, job_term_q};
  wire signed [BVR_COEF_W-1:0] mac_coef = fast_any ? fast_b0 : job_coef;
  wire signed [BVR_U_W-1:0]      mac_data = fast_any ?
      {{(BVR_U_W - BVR_ERRS_W) {fast_err[BVR_ERRS_W-1]}}, fast_err} : job_data;

  // ---------------------------------------------------------------------------
  // Shared MAC, two stages
  // ---------------------------------------------------------------------------
  wire prod_vld;
  wire [RAIL_W-1:0] prod_rail;
  wire [TAG_W-1:0] prod_tag;
  wire signed [PROD_W-1:0] prod;

  bvr_comp_mac #(
      .RAILS (RAILS),
      .RAIL_W(RAIL_W),
      .TAG_W (TAG_W)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .bvr_seq_run_i(bvr_seq_run_i),
      .mac_vld_i    (mac_vld),
      .mac_rail_i   (mac_rail),
      .mac_tag_i    (mac_tag),
      .mac_coef_i   (mac_coef),
      .mac_data_i   (mac_data),
      .mac_vld_o    (prod_vld),
      .mac_rail_o   (prod_rail),
      .mac_tag_o    (prod_tag),
      .mac_prod_o   (prod)
  );

  // ---------------------------------------------------------------------------
  // Add stage: fast sum, or background accumulate
  // ---------------------------------------------------------------------------
  wire                     prod_live = prod_vld & bvr_seq_run_i[prod_rail];
  wire                     prod_fast = prod_tag[TERM_W];
  wire        [TERM_W-1:0] prod_term = prod_tag[TERM_W-1:0];
  wire signed [ ACC_W-1:0] prod_ext = {{(ACC_W - PROD_W) {prod[PROD_W-1]}}, prod};
  wire signed [ ACC_W-1:0] prod_partial = partial[prod_rail*ACC_W+:ACC_W];

  reg                      sum_vld_q;
  reg         [RAIL_W-1:0] sum_rail_q;
  reg signed  [ ACC_W-1:0] sum_q;
  reg signed  [ ACC_W-1:0] acc_q;

  wire signed [ ACC_W-1:0] acc_base = (prod_term == TERM_B1E1) ? {ACC_W{1'b0}} : acc_q;
  wire signed [ ACC_W-1:0] acc_next = acc_base + prod_ext;
  wire                     part_wr = prod_live & ~prod_fast & (prod_term == TERM_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_vld_q  <= 1'b0;
      sum_rail_q <= {RAIL_W{1'b0}};
    end else begin
      sum_vld_q  <= prod_live & prod_fast;
      sum_rail_q <= prod_rail;
    end
  end

  always @(posedge clk) begin
    sum_q <= prod_ext + prod_partial;
    if (prod_live & ~prod_fast) acc_q <= acc_next;
  end

  // ---------------------------------------------------------------------------
  // Output shift and clamp
  // ---------------------------------------------------------------------------
  reg                          sh_vld_q;
  reg        [     RAIL_W-1:0] sh_rail_q;
  reg signed [      ACC_W-1:0] sh_q;

  wire       [BVR_SHIFT_W-1:0] sum_shift = live_shift[sum_rail_q*BVR_SHIFT_W+:BVR_SHIFT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_vld_q  <= 1'b0;
      sh_rail_q <= {RAIL_W{1'b0}};
    end else begin
      sh_vld_q  <= sum_vld_q & bvr_seq_run_i[sum_rail_q];
      sh_rail_q <= sum_rail_q;
    end
  end

  always @(posedge clk) begin
    sh_q <= sum_q >>> sum_shift;
  end

  wire signed [ACC_W-1:0] clamp_lo = {
    {(ACC_W - BVR_DUTY_W - BVR_U_FRAC) {1'b0}}, bvr_regs_umin_i, {BVR_U_FRAC{1'b0}}
  };
  wire signed [ACC_W-1:0] clamp_hi = {
    {(ACC_W - BVR_DUTY_W - BVR_U_FRAC) {1'b0}}, bvr_regs_umax_i, {BVR_U_FRAC{1'b0}}
  };
  wire signed [BVR_U_W-1:0]      u_new = (sh_q < clamp_lo) ? clamp_lo[BVR_U_W-1:0] :
                                         (sh_q > clamp_hi) ? clamp_hi[BVR_U_W-1:0] :
                                         sh_q[BVR_U_W-1:0];
  wire u_wr = sh_vld_q & bvr_seq_run_i[sh_rail_q];

  // ---------------------------------------------------------------------------
  // Per-rail history, partial sum, duty and live bank
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < RAILS; g = g + 1) begin : g_rail
      wire                         run = bvr_seq_run_i[g];
      wire                         fast_here = fast_grant[g];
      wire                         u_here = u_wr & (sh_rail_q == g);
      wire                         part_here = part_wr & (prod_rail == g);
      wire                         pend_set = fast_req[g] & ~fast_grant[g];
      wire                         preset_here = bvr_seq_preset_i[g];

      reg signed [ BVR_ERRS_W-1:0] err_d1_q;
      reg signed [ BVR_ERRS_W-1:0] err_d2_q;
      reg signed [    BVR_U_W-1:0] u_d1_q;
      reg signed [    BVR_U_W-1:0] u_d2_q;
      reg signed [    BVR_U_W-1:0] u_d3_q;
      reg signed [      ACC_W-1:0] partial_q;
      reg                          pend_q;
      reg signed [ BVR_ERRS_W-1:0] pend_err_q;
      reg                          job_ready_q;
      reg        [ BVR_DUTY_W-1:0] duty_q;
      reg                          duty_vld_q;
      reg        [     BANK_W-1:0] coef_q;
      reg        [BVR_SHIFT_W-1:0] shift_q;
      reg                          done_q;

      // Preset at the start of running
      wire       [ BVR_DUTY_W-1:0] preset_raw = bvr_seq_preset_duty_i[g*BVR_DUTY_W+:BVR_DUTY_W];
      wire       [ BVR_DUTY_W-1:0] preset_duty = (preset_raw < bvr_regs_umin_i) ? bvr_regs_umin_i :
                                                 (preset_raw > bvr_regs_umax_i) ? bvr_regs_umax_i :
                                                 preset_raw;
      wire signed [   BVR_U_W-1:0] preset_u = {
        {(BVR_U_W - BVR_DUTY_W - BVR_U_FRAC) {1'b0}}, preset_duty, {BVR_U_FRAC{1'b0}}
      };
      wire signed [     ACC_W-1:0] preset_partial =
          {{(ACC_W - BVR_U_W) {1'b0}}, preset_u} << shift_q;

      // History and duty
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_d1_q    <= {BVR_ERRS_W{1'b0}};
          err_d2_q    <= {BVR_ERRS_W{1'b0}};
          u_d1_q      <= {BVR_U_W{1'b0}};
          u_d2_q      <= {BVR_U_W{1'b0}};
          u_d3_q      <= {BVR_U_W{1'b0}};
          partial_q   <= {ACC_W{1'b0}};
          pend_q      <= 1'b0;
          pend_err_q  <= {BVR_ERRS_W{1'b0}};
          job_ready_q <= 1'b0;
          duty_q      <= {BVR_DUTY_W{1'b0}};
          duty_vld_q  <= 1'b0;
        end else if (!run) begin
          err_d1_q    <= {BVR_ERRS_W{1'b0}};
          err_d2_q    <= {BVR_ERRS_W{1'b0}};
          u_d1_q      <= {BVR_U_W{1'b0}};
          u_d2_q      <= {BVR_U_W{1'b0}};
          u_d3_q      <= {BVR_U_W{1'b0}};
          partial_q   <= {ACC_W{1'b0}};
          pend_q      <= 1'b0;
          job_ready_q <= 1'b0;
          duty_q      <= {BVR_DUTY_W{1'b0}};
          duty_vld_q  <= 1'b0;
        end else begin
          if (fast_here) begin
            err_d1_q <= fast_err;
            err_d2_q <= err_d1_q;
          end

          pend_q <= pend_set;
          if (!pend_q) pend_err_q <= bvr_fe_err_i[g*BVR_ERRS_W+:BVR_ERRS_W];

          if (preset_here) begin
            u_d1_q <= preset_u;
            u_d2_q <= preset_u;
            u_d3_q <= preset_u;
            duty_q <= preset_duty;
          end else if (u_here) begin
            u_d1_q <= u_new;
            u_d2_q <= u_d1_q;
            u_d3_q <= u_d2_q;
            duty_q <= u_new[BVR_U_FRAC+:BVR_DUTY_W];
          end
          duty_vld_q <= u_here;

          if (preset_here) partial_q <= preset_partial;
          else if (part_here) partial_q <= acc_next;

          if (duty_vld_q) job_ready_q <= 1'b1;
          else if (job_take[g]) job_ready_q <= 1'b0;
        end
      end

      // Reset bank of the rail's full phase count
      localparam [BVR_RST_BANK_W-1:0] RESET_BANK = (RAILS == 1) ? BVR_RST_BANK_6P :
                                                   (g == 0) ? BVR_RST_BANK_4P : BVR_RST_BANK_2P;

      // Live bank: copied at the start of the partial sum, or at once while
      // the rail is stopped, because its partial sum is then zero in any bank.
      wire copy = bvr_regs_commit_i[g] & ~done_q & (run ? duty_vld_q : 1'b1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          coef_q  <= RESET_BANK[BANK_W-1:0];
          shift_q <= RESET_BANK[BANK_W+:BVR_SHIFT_W];
          done_q  <= 1'b0;
        end else begin
          if (copy) begin
            coef_q  <= bvr_regs_coef_i[g*BANK_W+:BANK_W];
            shift_q <= bvr_regs_shift_i[g*BVR_SHIFT_W+:BVR_SHIFT_W];
          end
          done_q <= copy;
        end
      end

      assign live_coef[g*BANK_W+:BANK_W]               = coef_q;
      assign live_shift[g*BVR_SHIFT_W+:BVR_SHIFT_W]    = shift_q;
      assign err_d1[g*BVR_ERRS_W+:BVR_ERRS_W]          = err_d1_q;
      assign err_d2[g*BVR_ERRS_W+:BVR_ERRS_W]          = err_d2_q;
      assign u_d1[g*BVR_U_W+:BVR_U_W]                  = u_d1_q;
      assign u_d2[g*BVR_U_W+:BVR_U_W]                  = u_d2_q;
      assign u_d3[g*BVR_U_W+:BVR_U_W]                  = u_d3_q;
      assign partial[g*ACC_W+:ACC_W]                   = partial_q;
      assign pend[g]                                   = pend_q;
      assign pend_err[g*BVR_ERRS_W+:BVR_ERRS_W]        = pend_err_q;
      assign job_ready[g]                              = job_ready_q;
      assign bvr_comp_duty_o[g*BVR_DUTY_W+:BVR_DUTY_W] = duty_q;
      assign bvr_comp_duty_vld_o[g]                    = duty_vld_q;
      assign bvr_comp_commit_done_o[g]                 = done_q;
    end
  endgenerate

endmodule
