// =============================================================================
// bvr_frontend_chk.sv : sample front-end invariants
// =============================================================================

module bvr_frontend_chk #(
    parameter int RAILS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   RAILS-1:0] bvr_err_vld_i,
    input logic [         5:0] bvr_iph_vld_i,
    input logic [        59:0] bvr_iph_data_i,
    input logic [   RAILS-1:0] bvr_dpwm_err_req_i,
    input logic [         5:0] bvr_dpwm_iph_req_i,
    input logic                bvr_dpwm_vi_req_i,
    input logic [ RAILS*3-1:0] bvr_seq_nactive_i,
    input logic [   RAILS-1:0] bvr_seq_run_i,
    input logic [ RAILS*2-1:0] bvr_seq_state_i,
    input logic [         2:0] bvr_regs_err_soft_shift_i,
    input logic                bvr_pe_win_start_i,
    input logic                bvr_regs_cnt_clr_i,
    input logic [   RAILS-1:0] bvr_fe_err_vld_o,
    input logic [RAILS*16-1:0] bvr_fe_err_o,
    input logic [ RAILS*8-1:0] bvr_fe_verr_o,
    input logic [         5:0] bvr_fe_iph_raw_vld_o,
    input logic [        59:0] bvr_fe_iph_raw_o,
    input logic [         5:0] bvr_fe_iph_vld_o,
    input logic                bvr_fe_vi_vld_o,
    input logic [        15:0] bvr_fe_win_rej_o,
    input logic [       159:0] bvr_fe_rej_cnt_o,
    input logic [   RAILS-1:0] bvr_fe_err_stale_o,
    input logic                bvr_fe_rej_evt_o
);

  // One conversion outstanding plus two pipeline stages behind it
  localparam int MAX_IN_FLIGHT = 3;

  function automatic int scale_of(int nfull, logic [2:0] nactive);
    if (nactive == 3'd0 || nactive >= 3'(nfull)) return 16;
    // One phase switching updates its duty once a period, so its gain is held
    // to a third of the full-count scale
    if (nactive == 3'd1) return (32 * nfull + 3) / 6;
    return (16 * nfull + int'(nactive) / 2) / int'(nactive);
  endfunction

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        bvr_fe_err_vld_o,
        bvr_fe_iph_raw_vld_o,
        bvr_fe_iph_vld_o,
        bvr_fe_vi_vld_o,
        bvr_fe_rej_cnt_o,
        bvr_fe_win_rej_o,
        bvr_fe_err_stale_o,
        bvr_fe_rej_evt_o
      }
  ));

  // ---------------------------------------------------------------------------
  // Error channels
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < RAILS; r++) begin : g_err
    localparam int NFULL = (RAILS == 1) ? 6 : ((r == 0) ? 4 : 2);

    int in_flight;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_flight <= 0;
      else in_flight <= in_flight + int'(bvr_dpwm_err_req_i[r]) - int'(bvr_fe_err_vld_o[r]);
    end

    a_one_out_per_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_flight >= 0 && in_flight <= MAX_IN_FLIGHT);

    // Registered history, because $past in a generate loop is not reliable here
    logic [2:0] nactive_prev;
    logic       soft_prev;
    logic [2:0] shift_prev;

    always_ff @(posedge clk) begin
      nactive_prev <= bvr_seq_nactive_i[r*3+:3];
      soft_prev    <= bvr_seq_state_i[r*2+:2] != 2'd2;
      shift_prev   <= bvr_regs_err_soft_shift_i;
    end

    function automatic int expected_scaled(int value, int scale, bit reduced, int shift);
      int product = value * scale;
      return reduced ? (product >>> shift) : product;
    endfunction

    a_scaled :
    assert property (@(posedge clk) disable iff (!rst_n) bvr_fe_err_vld_o[r] |-> int'($signed(
        bvr_fe_err_o[r*16+:16]
    )) == expected_scaled(
        int'($signed(bvr_fe_verr_o[r*8+:8])), scale_of(NFULL, nactive_prev), soft_prev,
        int'(shift_prev)
    ));

    a_stale_with_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_fe_err_stale_o[r] |-> bvr_fe_err_vld_o[r] && bvr_seq_run_i[r]);

  end

  // ---------------------------------------------------------------------------
  // Phase-current channels
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < 6; k++) begin : g_iph
    int in_flight;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_flight <= 0;
      else in_flight <= in_flight + int'(bvr_dpwm_iph_req_i[k]) - int'(bvr_fe_iph_vld_o[k]);
    end

    a_one_out_per_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_flight >= 0 && in_flight <= MAX_IN_FLIGHT);

    a_raw_from_port :
    assert property (@(posedge clk) disable iff (!rst_n) bvr_fe_iph_raw_vld_o[k] |-> $past(
        bvr_iph_vld_i[k]
    ) && bvr_fe_iph_raw_o[k*10+:10] == $past(
        bvr_iph_data_i[k*10+:10]
    ));

    a_raw_then_checked :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_fe_iph_raw_vld_o[k] |=> bvr_fe_iph_vld_o[k]);
  end

  // ---------------------------------------------------------------------------
  // Input V and I pairs
  // ---------------------------------------------------------------------------
  int vi_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vi_in_flight <= 0;
    else vi_in_flight <= vi_in_flight + int'(bvr_dpwm_vi_req_i) - int'(bvr_fe_vi_vld_o);
  end

  a_vi_one_pair_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      vi_in_flight >= 0 && vi_in_flight <= MAX_IN_FLIGHT);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < 10; c++) begin : g_cnt
    a_step :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        bvr_regs_cnt_clr_i
    ) |-> bvr_fe_rej_cnt_o[c*16+:16] == $past(
        bvr_fe_rej_cnt_o[c*16+:16]
    ) || (bvr_fe_rej_cnt_o[c*16+:16] == $past(
        bvr_fe_rej_cnt_o[c*16+:16]
    ) + 16'd1 && $past(
        bvr_fe_rej_evt_o
    )));

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        bvr_regs_cnt_clr_i
    ) |-> bvr_fe_rej_cnt_o[c*16+:16] <= 16'd1);
  end

  if (RAILS == 1) begin : g_no_err1
    a_err1_zero :
    assert property (@(posedge clk) disable iff (!rst_n) bvr_fe_rej_cnt_o[16+:16] == 16'd0);
  end

  a_window_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      bvr_pe_win_start_i
  ) |-> bvr_fe_win_rej_o <= 16'd2);

endmodule

bind bvr_frontend bvr_frontend_chk #(.RAILS(RAILS)) u_frontend_chk (.*);
