// =============================================================================
// bvr_protect_chk.sv : balance and protection invariants
// =============================================================================

module bvr_protect_chk #(
    parameter int RAILS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         5:0] bvr_fe_iph_raw_vld_i,
    input logic [        59:0] bvr_fe_iph_raw_i,
    input logic [         5:0] bvr_sync_stage_fault_i,
    input logic [         5:0] bvr_sync_shoot_i,
    input logic [         5:0] bvr_seq_phase_on_i,
    input logic [ RAILS*2-1:0] bvr_seq_state_i,
    input logic                bvr_dpwm_period_i,
    input logic [         9:0] bvr_regs_oc_limit_i,
    input logic                bvr_regs_cnt_clr_i,
    input logic [         5:0] bvr_prot_oc_cut_o,
    input logic [        59:0] bvr_prot_trim_o,
    input logic [ RAILS*4-1:0] bvr_prot_fault_o,
    input logic [         5:0] bvr_prot_shoot_o,
    input logic [RAILS*13-1:0] bvr_prot_irail_o,
    input logic                bvr_prot_irail_vld_o,
    input logic [        15:0] bvr_prot_oc_cnt_o,
    input logic [        95:0] bvr_prot_shoot_cnt_o,
    input logic                bvr_prot_oc_evt_o
);

  localparam int IRAIL_DELAY = 3;
  localparam int TRIM_DELAY = 7;
  localparam int FAULT_STAGE = 3;
  localparam int TRIM_MAX = 511;

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        bvr_prot_oc_cut_o,
        bvr_prot_trim_o,
        bvr_prot_fault_o,
        bvr_prot_shoot_o,
        bvr_prot_irail_o,
        bvr_prot_irail_vld_o,
        bvr_prot_oc_cnt_o,
        bvr_prot_shoot_cnt_o,
        bvr_prot_oc_evt_o
      }
  ));

  // Period history kept in flops cleared by reset, so the cycles right after
  // reset do not compare against strobes seen while in reset
  logic [TRIM_DELAY-1:0] period_hist;
  logic [           5:0] snapshot_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) period_hist <= '0;
    else period_hist <= {period_hist[TRIM_DELAY-2:0], bvr_dpwm_period_i};
  end

  // Phases of the sharing run in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snapshot_on <= '0;
    else if (bvr_dpwm_period_i) snapshot_on <= bvr_seq_phase_on_i;
  end

  a_irail_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvr_prot_irail_vld_o == period_hist[IRAIL_DELAY-1]);

  a_oc_evt :
  assert property (@(posedge clk) disable iff (!rst_n) bvr_prot_oc_evt_o == |bvr_prot_oc_cut_o);

  a_oc_cnt_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      bvr_regs_cnt_clr_i
  ) && $past(
      bvr_prot_oc_cnt_o
  ) < 16'hFFF0 |-> bvr_prot_oc_cnt_o == $past(
      bvr_prot_oc_cnt_o
  ) + 16'($countones(
      $past(bvr_prot_oc_cut_o)
  )));

  // ---------------------------------------------------------------------------
  // Per phase
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < 6; k++) begin : g_phase
    localparam int RAIL = (RAILS == 2 && k >= 4) ? 1 : 0;


    a_oc_cut :
    assert property (@(posedge clk) disable iff (!rst_n) bvr_prot_oc_cut_o[k] == $past(
        bvr_fe_iph_raw_vld_i[k] && $signed(
            bvr_fe_iph_raw_i[k*10+:10]
        ) > $signed(
            bvr_regs_oc_limit_i
        )
    ));

    a_shoot_qualified :
    assert property (@(posedge clk) disable iff (!rst_n) bvr_prot_shoot_o[k] |-> $past(
        bvr_sync_shoot_i[k], 1
    ) && $past(
        bvr_sync_shoot_i[k], 2
    ));

    a_shoot_one_per_edge :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_prot_shoot_o[k] |=> !bvr_prot_shoot_o[k]);

    a_shoot_cnt :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        bvr_regs_cnt_clr_i
    ) && $past(
        bvr_prot_shoot_cnt_o[k*16+:16]
    ) != 16'hFFFF |-> bvr_prot_shoot_cnt_o[k*16+:16] == $past(
        bvr_prot_shoot_cnt_o[k*16+:16]
    ) + 16'($past(
        bvr_prot_shoot_o[k]
    )));

    a_trim_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'($signed(
        bvr_prot_trim_o[k*10+:10]
    )) <= TRIM_MAX && int'($signed(
        bvr_prot_trim_o[k*10+:10]
    )) >= -TRIM_MAX);

    a_trim_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        bvr_seq_phase_on_i[k]
    ) || $past(
        bvr_seq_state_i[RAIL*2+:2]
    ) == 2'd0 || $past(
        bvr_seq_state_i[RAIL*2+:2]
    ) == 2'd3 |-> bvr_prot_trim_o[k*10+:10] == 10'd0);

    a_trim_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_prot_trim_o[k*10+:10] != $past(bvr_prot_trim_o[k*10+:10]) |->
        bvr_prot_trim_o[k*10+:10] == 10'd0 || (period_hist[TRIM_DELAY-1] && snapshot_on[k]));
  end

  // ---------------------------------------------------------------------------
  // Per rail
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    localparam logic [5:0] MASK = (RAILS == 1) ? 6'h3F : ((r == 0) ? 6'h0F : 6'h30);

    a_stage_qualified :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_prot_fault_o[r*4+FAULT_STAGE] |->
        |($past(
        bvr_sync_stage_fault_i, 1
    ) & $past(
        bvr_sync_stage_fault_i, 2
    ) & MASK));
  end

endmodule

bind bvr_protect bvr_protect_chk #(.RAILS(RAILS)) u_protect_chk (.*);
