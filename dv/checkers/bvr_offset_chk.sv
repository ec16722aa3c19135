// =============================================================================
// bvr_offset_chk.sv : phase start offsets follow 360/N
// =============================================================================

`timescale 1ps / 1ps

// Model state is updated in step order within each clock, so blocking
// assignments in clocked processes are intended.
/* verilator lint_off BLKSEQ */

module bvr_offset_chk #(
    parameter int RAILS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          5:0] bvr_gate_ls_o,
    input logic [         29:0] bvr_fine_ls_o,
    input logic [          5:0] bvr_seq_phase_on,
    input logic [  RAILS*2-1:0] bvr_seq_state,
    input logic [  RAILS*3-1:0] bvr_seq_nactive,
    input logic [          8:0] bvr_dpwm_cnt,
    input logic [          5:0] bvr_dpwm_start,
    input logic [    RAILS-1:0] bvr_seq_all_off,
    input logic [    RAILS-1:0] bvr_seq_crowbar,
    input logic [          5:0] bvr_prot_oc_cut
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int Phases = 6;
  localparam int TicksPerCycle = 32;
  localparam longint PeriodTicks = 10240;
  localparam int RailBShift = 1280;
  localparam logic [1:0] StateSoftStart = 2'd1;
  localparam logic [1:0] StateRegulate = 2'd2;

  // Cycles from a change of the phase set to the first start on the new
  // offset: 3 to the latch decision, at most 319 to the first latch on the
  // new offset and 4 more when a start latched before the change blocks it,
  // 5 from latch to start, one period when the LS minimum on-time delays that
  // start and one more when the start after it is skipped.
  localparam int StartBound = 971;

  // ---------------------------------------------------------------------------
  // Rail layout
  // ---------------------------------------------------------------------------
  function automatic int rail_of(input int phase);
    return (RAILS == 2 && phase >= 4) ? 1 : 0;
  endfunction

  function automatic int first_of(input int rail);
    return (rail == 1) ? 4 : 0;
  endfunction

  function automatic int full_of(input int rail);
    if (RAILS == 1) return 6;
    return (rail == 1) ? 2 : 4;
  endfunction

  // round(rank * 10240 / N) plus the rail B shift
  function automatic int offset_of(input int rank, input int nact, input int rail);
    int base;
    base = int'((2 * longint'(rank) * PeriodTicks + longint'(nact)) / (2 * longint'(nact)));
    return (rail == 1) ? base + RailBShift : base;
  endfunction

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------
  bit armed;
  initial begin
    armed = 1'b0;
    wait (rst_n === 1'b0);
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  longint cycle_q;
  always_ff @(posedge clk) cycle_q <= rst_n ? cycle_q + 1 : 64'sd0;

  // ---------------------------------------------------------------------------
  // Start tracking
  // ---------------------------------------------------------------------------
  // A phase is unsettled from any change of its rail's state, active count or
  // phase set until its first start after the change, because that start may
  // be held back by the LS minimum on-time.
  logic   [        5:0] ls_q;
  logic   [  RAILS*2-1:0] state_q;
  logic   [  RAILS*3-1:0] nact_q;
  logic   [        5:0] phase_on_q;
  longint               ref_tick;
  bit                   ref_vld;
  int                   settle_left [Phases];
  int                   checked_cnt;

  always @(posedge clk) begin
    bit rail_change[2];

    if (!armed || !rst_n) begin
      ref_vld     = 1'b0;
      checked_cnt = 0;
      for (int p = 0; p < Phases; p++) settle_left[p] = 1;
    end else begin
      for (int r = 0; r < 2; r++) rail_change[r] = 1'b0;
      for (int r = 0; r < RAILS; r++)
        rail_change[r] = (bvr_seq_state[r*2+:2] != state_q[r*2+:2]) ||
                         (bvr_seq_nactive[r*3+:3] != nact_q[r*3+:3]);
      for (int p = 0; p < Phases; p++)
        if (bvr_seq_phase_on[p] != phase_on_q[p]) rail_change[rail_of(p)] = 1'b1;
      for (int p = 0; p < Phases; p++)
        if (rail_change[rail_of(p)]) settle_left[p] = 1;

      for (int p = 0; p < Phases; p++) begin
        int     rail;
        int     nact;
        int     rank;
        int     expect_off;
        longint start_tick;
        longint seen_off;
        logic [1:0] state;

        if (!(ls_q[p] && !bvr_gate_ls_o[p])) continue;

        rail       = rail_of(p);
        nact       = int'(bvr_seq_nactive[rail*3+:3]);
        rank       = p - first_of(rail);
        state      = bvr_seq_state[rail*2+:2];
        start_tick = TicksPerCycle * cycle_q + longint'(bvr_fine_ls_o[p*5+:5]);

        if (p == 0) begin
          if (settle_left[0] == 0) begin
            ref_tick = start_tick;
            ref_vld  = 1'b1;
          end else begin
            ref_vld = 1'b0;
          end
        end

        if (settle_left[p] > 0) begin
          settle_left[p]--;
          continue;
        end
        if (state != StateSoftStart && state != StateRegulate) continue;
        if (!bvr_seq_phase_on[p] || nact == 0) continue;
        if (p == 0 || !ref_vld) continue;

        if (rank >= nact || nact > full_of(rail)) begin
          $error("bvr_offset_chk: phase %0d switching with rank %0d of N=%0d", p, rank, nact);
          continue;
        end

        expect_off = offset_of(rank, nact, rail) % int'(PeriodTicks);
        seen_off   = (start_tick - ref_tick) % PeriodTicks;
        if (seen_off != longint'(expect_off))
          $error("bvr_offset_chk: phase %0d rank %0d N=%0d starts %0d ticks after phase 0, expected %0d",
                 p, rank, nact, seen_off, expect_off);
        checked_cnt++;
      end
    end

    ls_q       <= bvr_gate_ls_o;
    state_q    <= bvr_seq_state;
    nact_q     <= bvr_seq_nactive;
    phase_on_q <= bvr_seq_phase_on;
  end

  // ---------------------------------------------------------------------------
  // First start on a new offset
  // ---------------------------------------------------------------------------
  // Every phase that is active after a change of its rail's phase set must
  // start on its new offset within StartBound cycles, unless a fault
  // response, a cut or a further change reaches it first. Only a start that
  // takes LS off counts, so a phase added from OFF is counted at its second
  // start. The cycle of the change counts as 0. offset_bound.sby proves the
  // same property per phase with these events and this count.
  logic [Phases-1:0] watch_q;
  logic [Phases-1:0] late_q;
  int                wait_q       [Phases];

  always_ff @(posedge clk) begin
    for (int p = 0; p < Phases; p++) begin
      int   rail;
      int   nact;
      int   rank;
      int   tick;
      logic set_change;
      logic upset;
      logic on_offset;

      rail = rail_of(p);
      nact = 0;
      set_change = 1'b0;
      for (int q = 0; q < Phases; q++) begin
        if (rail_of(q) != rail) continue;
        if (bvr_seq_phase_on[q]) nact++;
        if (bvr_seq_phase_on[q] != phase_on_q[q]) set_change = 1'b1;
      end
      rank = p - first_of(rail);
      tick = TicksPerCycle * int'(bvr_dpwm_cnt) + int'(bvr_fine_ls_o[p*5+:5]);
      upset = bvr_seq_all_off[rail] || bvr_seq_crowbar[rail] || bvr_prot_oc_cut[p] ||
          !bvr_seq_phase_on[p] ||
          (bvr_seq_state[rail*2+:2] != StateSoftStart && bvr_seq_state[rail*2+:2] != StateRegulate);
      on_offset = bvr_dpwm_start[p] && ls_q[p] && !bvr_gate_ls_o[p] && nact > rank &&
          tick == offset_of(rank, nact, rail) % int'(PeriodTicks);

      if (!armed || !rst_n) begin
        watch_q[p] <= 1'b0;
        late_q[p]  <= 1'b0;
        wait_q[p]  <= 0;
      end else if (set_change) begin
        watch_q[p] <= !upset;
        late_q[p]  <= 1'b0;
        wait_q[p]  <= 1;
      end else begin
        watch_q[p] <= watch_q[p] && !upset && !on_offset;
        late_q[p]  <= watch_q[p] && !upset && !on_offset && wait_q[p] >= StartBound;
        if (wait_q[p] <= StartBound) wait_q[p] <= wait_q[p] + 1;
      end
    end
  end

  for (genvar p = 0; p < Phases; p++) begin : g_first
    first_start_on_offset :
    assert property (@(posedge clk) disable iff (!rst_n) !late_q[p])
    else $error("bvr_offset_chk: phase %0d not on its new offset %0d cycles after a change", p,
                StartBound);
  end

endmodule
