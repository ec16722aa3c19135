// =============================================================================
// bvr_regs_status.v : status words, interrupt, commit and clear pulses
// =============================================================================

module bvr_regs_status #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    // Write side
    input wire [     31:0] pwdata_i,
    input wire [     31:0] strobe_mask_i,
    input wire             write_i,
    input wire             clear_write_i,
    input wire [      7:0] clear_data_i,
    input wire [RAILS-1:0] wsel_fault_i,
    input wire             wsel_irq_status_i,
    input wire             wsel_irq_enable_i,
    input wire             wsel_commit_i,
    input wire             wsel_cnt_clear_i,
    input wire             period_i,
    input wire             update_pending_i,

    // Events and status from the units
    input wire [RAILS*2-1:0] bvr_seq_state_i,
    input wire [RAILS*3-1:0] bvr_seq_nactive_i,
    input wire [  RAILS-1:0] bvr_seq_fault_evt_i,
    input wire [  RAILS-1:0] bvr_comp_commit_done_i,
    input wire               bvr_prot_oc_evt_i,
    input wire [        5:0] bvr_prot_shoot_i,
    input wire               bvr_fe_rej_evt_i,
    input wire               bvr_pe_verdict_vld_i,
    input wire [        1:0] bvr_pe_verdict_i,
    input wire               bvr_pe_group_flag_i,
    input wire               bvr_pe_busy_i,
    input wire               bvr_pe_flag_i,
    input wire               bvr_pe_pair_done_i,
    input wire               bvr_pe_pair_flag_i,
    input wire               bvr_pe_order_i,
    input wire               bvr_pe_lead_i,
    input wire [        4:0] bvr_pe_pool_n_i,
    input wire [        4:0] bvr_pe_groups_i,
    input wire [  RAILS-1:0] bvr_opt_stalled_i,

    // Read words
    output wire [     31:0] status_word_o,
    output wire [      5:0] irq_status_o,
    output wire [      5:0] irq_enable_o,
    output wire [RAILS-1:0] commit_read_o,
    output wire [     31:0] pe_status_word_o,

    // Pulses and levels to the units
    output wire               bvr_irq_o,
    output wire [  RAILS-1:0] commit_o,
    output wire [RAILS*8-1:0] fault_clr_o,
    output wire               cnt_clr_o
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"

  // Interrupt bits that exist in this build
  localparam [31:0] IRQ_MASK          = (RAILS > 1) ? BVR_MASK_IRQ :
                                        (BVR_MASK_IRQ & ~(32'd1 << BVR_IRQ_FAULT1));

  // ===========================================================================
  // Coefficient commit
  // ===========================================================================
  reg  [RAILS-1:0] commit_pend_q;
  reg  [RAILS-1:0] commit_armed_q;
  wire [RAILS-1:0] commit_set;
  wire [RAILS-1:0] commit_arm;
  wire [RAILS-1:0] commit_read;

  // A commit written while armed, or in the cycle it arms, is absorbed because
  // the copy that follows already takes the current shadow bank.
  assign commit_set  = {RAILS{write_i & wsel_commit_i & strobe_mask_i[0]}} & pwdata_i[RAILS-1:0];
  assign commit_arm  = {RAILS{period_i}} & commit_pend_q;
  assign commit_read = commit_pend_q | commit_armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pend_q  <= {RAILS{1'b0}};
      commit_armed_q <= {RAILS{1'b0}};
    end else begin
      commit_pend_q <= (commit_pend_q & ~commit_arm) | (commit_set & ~commit_armed_q & ~commit_arm);
      commit_armed_q <= commit_arm | (commit_armed_q & ~bvr_comp_commit_done_i);
    end
  end

  assign commit_o      = commit_armed_q;
  assign commit_read_o = commit_read;

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  reg  [BVR_IRQ_W-1:0] irq_status_q;
  reg  [BVR_IRQ_W-1:0] irq_enable_q;
  reg                  irq_q;
  reg  [    RAILS-1:0] stalled_q;
  wire [BVR_IRQ_W-1:0] irq_set;
  wire [BVR_IRQ_W-1:0] irq_clear;
  wire [BVR_IRQ_W-1:0] irq_status_next;
  wire [BVR_IRQ_W-1:0] irq_enable_next;
  wire [BVR_IRQ_W-1:0] irq_enable_write;

  assign irq_set[BVR_IRQ_FAULT0] = bvr_seq_fault_evt_i[0];
  assign irq_set[BVR_IRQ_FAULT1] = (RAILS > 1) & bvr_seq_fault_evt_i[RAILS-1];
  assign irq_set[BVR_IRQ_SHOOT] = |bvr_prot_shoot_i;
  assign irq_set[BVR_IRQ_OC_CUT] = bvr_prot_oc_evt_i;
  assign irq_set[BVR_IRQ_REJECT] = bvr_fe_rej_evt_i;
  assign irq_set[BVR_IRQ_STALLED] = |(bvr_opt_stalled_i & ~stalled_q);

  assign irq_clear       = {BVR_IRQ_W{write_i & wsel_irq_status_i}} &
                           pwdata_i[BVR_IRQ_W-1:0] & strobe_mask_i[BVR_IRQ_W-1:0];
  assign irq_status_next = ((irq_status_q & ~irq_clear) | irq_set) & IRQ_MASK[BVR_IRQ_W-1:0];
  assign irq_enable_write = {BVR_IRQ_W{write_i & wsel_irq_enable_i}} &
                            strobe_mask_i[BVR_IRQ_W-1:0] & IRQ_MASK[BVR_IRQ_W-1:0];
  assign irq_enable_next  = (irq_enable_q & ~irq_enable_write) |
                            (pwdata_i[BVR_IRQ_W-1:0] & irq_enable_write);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {BVR_IRQ_W{1'b0}};
      irq_enable_q <= {BVR_IRQ_W{1'b0}};
      irq_q        <= 1'b0;
      stalled_q    <= {RAILS{1'b0}};
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
      stalled_q    <= bvr_opt_stalled_i;
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign bvr_irq_o    = irq_q;

  // ===========================================================================
  // Fault clear and counter clear pulses
  // ===========================================================================
  genvar g;

  generate
    for (g = 0; g < RAILS; g = g + 1) begin : g_fault_clr
      assign fault_clr_o[g*8+:8] = {8{clear_write_i & wsel_fault_i[g]}} & clear_data_i &
                                   BVR_MASK_FAULT[7:0];
    end
  endgenerate

  assign cnt_clr_o = clear_write_i & wsel_cnt_clear_i & clear_data_i[0];

  // ===========================================================================
  // Status
  // ===========================================================================
  reg     [31:0] status_comb;
  integer        rail;

  // The loop index is private to this block, because a shared one reads as
  // multiply driven in Yosys.
  always @* begin
    status_comb = 32'd0;
    for (rail = 0; rail < RAILS; rail = rail + 1) begin
      status_comb[BVR_STATUS_STATE_LSB+BVR_STATUS_STATE_STEP*rail+:2] = bvr_seq_state_i[rail*2+:2];
      status_comb[BVR_STATUS_N_LSB+BVR_STATUS_N_STEP*rail+:BVR_NACT_W] =
          bvr_seq_nactive_i[rail*BVR_NACT_W+:BVR_NACT_W];
      status_comb[BVR_STATUS_COMMIT_LSB+rail] = commit_read[rail];
    end
    status_comb[BVR_STATUS_UPDATE_PENDING] = update_pending_i;
  end

  assign status_word_o = status_comb;

  // ===========================================================================
  // Estimator status
  // ===========================================================================
  reg [BVR_VERDICT_W-1:0] verdict_q;
  reg                     group_flag_q;
  reg                     pair_q;
  reg                     pair_flag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= {BVR_VERDICT_W{1'b0}};
      group_flag_q <= 1'b0;
      pair_q       <= 1'b0;
      pair_flag_q  <= 1'b0;
    end else if (bvr_pe_verdict_vld_i) begin
      verdict_q    <= bvr_pe_verdict_i;
      group_flag_q <= bvr_pe_group_flag_i;
      pair_q       <= bvr_pe_pair_done_i;
      pair_flag_q  <= bvr_pe_pair_flag_i;
    end
  end

  assign pe_status_word_o = ({30'd0, verdict_q} << BVR_PE_VERDICT_LSB) |
                            ({31'd0, group_flag_q} << BVR_PE_GROUP_FLAG) |
                            ({31'd0, bvr_pe_busy_i} << BVR_PE_BUSY) |
                            ({31'd0, bvr_pe_flag_i} << BVR_PE_WIN_FLAG) |
                            ({31'd0, bvr_pe_order_i} << BVR_PE_ORDER) |
                            ({31'd0, bvr_pe_lead_i} << BVR_PE_LEAD) |
                            ({31'd0, pair_q} << BVR_PE_PAIR) |
                            ({27'd0, bvr_pe_pool_n_i} << BVR_PE_POOL_N_LSB) |
                            ({27'd0, bvr_pe_groups_i} << BVR_PE_GROUPS_LSB) |
                            ({31'd0, pair_flag_q} << BVR_PE_PAIR_FLAG);

  // Only the interrupt bits of the write data and strobes are read here
  wire unused_data = ^{pwdata_i[31:BVR_IRQ_W], strobe_mask_i[31:BVR_IRQ_W]};

endmodule
