// =============================================================================
// bvr_seq_chk.sv : rail sequencer invariants
// =============================================================================

module bvr_seq_chk #(
    parameter int RAILS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                bvr_dpwm_period_i,
    input logic [ RAILS*2-1:0] bvr_seq_state_o,
    input logic [RAILS*10-1:0] bvr_seq_vset_o,
    input logic [         5:0] bvr_seq_phase_on_o,
    input logic [ RAILS*3-1:0] bvr_seq_nactive_o,
    input logic [   RAILS-1:0] bvr_seq_run_o,
    input logic [   RAILS-1:0] bvr_seq_all_off_o,
    input logic [   RAILS-1:0] bvr_seq_crowbar_o,
    input logic [ RAILS*8-1:0] bvr_seq_fault_o,
    input logic [   RAILS-1:0] bvr_seq_fault_evt_o
);

  localparam logic [1:0] OFF = 2'd0;
  localparam logic [1:0] SOFT_START = 2'd1;
  localparam logic [1:0] REGULATE = 2'd2;
  localparam logic [1:0] FAULT = 2'd3;
  localparam logic [7:0] OV_ONLY = 8'h02;
  localparam int RSVD = 7;

  // ---------------------------------------------------------------------------
  // Phase enables
  // ---------------------------------------------------------------------------
  a_phase_on_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      bvr_dpwm_period_i
  ) |-> $stable(
      {bvr_seq_phase_on_o, bvr_seq_nactive_o}
  ));

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // Kept in flops rather than with $past, which Verilator mis-samples inside
  // generate loops of a bound checker.
  logic [ RAILS*2-1:0] state_q;
  logic [RAILS*10-1:0] vset_q;
  logic [ RAILS*8-1:0] fault_q;
  logic [   RAILS-1:0] run_q;
  logic                period_q;

  always_ff @(posedge clk) begin
    state_q  <= bvr_seq_state_o;
    vset_q   <= bvr_seq_vset_o;
    fault_q  <= bvr_seq_fault_o;
    run_q    <= bvr_seq_run_o;
    period_q <= bvr_dpwm_period_i;
  end

  // ---------------------------------------------------------------------------
  // Per rail
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    localparam int NFULL = (RAILS == 1) ? 6 : ((r == 0) ? 4 : 2);
    localparam logic [2:0] NACT_FULL = 3'(NFULL);
    localparam int BASE = (r == 0) ? 0 : 4;

    wire [1:0] state = bvr_seq_state_o[r*2+:2];
    wire [9:0] vset = bvr_seq_vset_o[r*10+:10];
    wire [2:0] nactive = bvr_seq_nactive_o[r*3+:3];
    wire [7:0] fault = bvr_seq_fault_o[r*8+:8];
    wire [1:0] state_was = state_q[r*2+:2];
    wire [9:0] vset_was = vset_q[r*10+:10];
    wire [7:0] fault_was = fault_q[r*8+:8];
    wire [NFULL-1:0] phases = bvr_seq_phase_on_o[BASE+:NFULL];
    wire [NFULL-1:0] lowest = NFULL'((1 << nactive) - 1);

    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(state));

    a_run_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_run_o[r] == (state == SOFT_START || state == REGULATE));

    a_nactive_range :
    assert property (@(posedge clk) disable iff (!rst_n) nactive <= NACT_FULL);

    a_lowest_phases :
    assert property (@(posedge clk) disable iff (!rst_n) phases == lowest);

    a_fault_state :
    assert property (@(posedge clk) disable iff (!rst_n) (state == FAULT) == (fault != 8'd0));

    a_rsvd_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !fault[RSVD]);

    a_crowbar_ov_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_crowbar_o[r] == (fault == OV_ONLY));

    a_all_off_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_all_off_o[r] == (fault != 8'd0 && fault != OV_ONLY));

    a_vset_zero_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state == OFF || state == FAULT) |-> vset == 10'd0);

    a_vset_slew :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_q[r] && bvr_seq_run_o[r] && vset != vset_was |->
        period_q && (vset == vset_was + 10'd1 || vset == vset_was - 10'd1));

    a_soft_start_all_phases :
    assert property (@(posedge clk) disable iff (!rst_n)
        state == SOFT_START && state_was == SOFT_START && period_q |->
        nactive == NACT_FULL);

    a_idle_no_phases :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state == OFF || state == FAULT) && state_was == state && period_q
        |-> nactive == 3'd0);

    a_fault_evt :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_fault_evt_o[r] == ((fault & ~fault_was) != 8'd0));
  end

endmodule

bind bvr_seq bvr_seq_chk #(.RAILS(RAILS)) u_seq_chk (.*);
