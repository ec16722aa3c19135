// =============================================================================
// bvr_edge_model.sv : per-cycle gate edge reference model
// =============================================================================

`timescale 1ps / 1ps

// Model state is updated in step order within each clock, so blocking
// assignments in clocked processes are intended.
/* verilator lint_off BLKSEQ */

`ifndef BVR_L_LATCH
`define BVR_L_LATCH 5
`endif

module bvr_edge_model #(
    parameter int RAILS = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           5:0] bvr_gate_hs_o,
    input logic [           5:0] bvr_gate_ls_o,
    input logic [          29:0] bvr_fine_hs_o,
    input logic [          29:0] bvr_fine_ls_o,
    input logic [           5:0] bvr_dpwm_latch,
    input logic [           5:0] bvr_dpwm_start,
    input logic [  RAILS*14-1:0] bvr_comp_duty,
    input logic [          59:0] bvr_prot_trim,
    input logic [          47:0] bvr_opt_dt_lh,
    input logic [          47:0] bvr_opt_dt_hl,
    input logic [          47:0] bvr_opt_floor_lh,
    input logic [          47:0] bvr_opt_floor_hl,
    input logic [           7:0] bvr_regs_min_pulse,
    input logic [   RAILS*2-1:0] bvr_seq_state,
    input logic [   RAILS*3-1:0] bvr_seq_nactive,
    input logic [           5:0] bvr_seq_phase_on,
    input logic [           5:0] bvr_prot_oc_cut,
    input logic [     RAILS-1:0] bvr_seq_all_off,
    input logic [     RAILS-1:0] bvr_seq_crowbar
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int Phases = 6;
  localparam longint LatchLead = `BVR_L_LATCH;
  localparam int HardFloor = 10;
  localparam longint TicksPerCycle = 32;
  localparam int PeriodTicks = 10240;
  localparam int RailBShift = 1280;
  localparam longint SettleCycles = 640;

  // ---------------------------------------------------------------------------
  // Cycle snapshot and prediction
  // ---------------------------------------------------------------------------
  typedef struct {
    longint latch_cycle;
    longint dt_lh;
    longint dt_hl;
    longint duty;
    longint offset;
    bit     settled;
  } snap_t;

  snap_t  snap_q         [Phases][$];
  snap_t  cur            [Phases];
  bit     cur_active     [Phases];
  bit     cur_dirty      [Phases];
  bit     dirty_pend     [Phases];
  longint cur_t0         [Phases];
  longint seen_hs_on     [Phases];
  longint seen_hs_off    [Phases];
  int     edge_seen      [Phases];

  // Visible to tests: cycles compared and mismatches
  int     checked_cnt;
  int     mismatch_cnt;
  bit     enabled;
  bit     trace;

  initial begin
    enabled = $test$plusargs("EDGE_MODEL");
    trace   = $test$plusargs("EDGE_TRACE");
  end

  function automatic int rail_of(input int phase);
    return (RAILS == 2 && phase >= 4) ? 1 : 0;
  endfunction

  function automatic int max3(input int a, input int b, input int c);
    int m;
    m = (a > b) ? a : b;
    return (m > c) ? m : c;
  endfunction

  function automatic int offset_of(input int phase, input int nact);
    int rail;
    int rank;
    int base;
    rail = rail_of(phase);
    rank = phase - ((rail == 1) ? 4 : 0);
    if (nact <= 0) return 0;
    base = (2 * rank * PeriodTicks + nact) / (2 * nact);
    return (rail == 1) ? base + RailBShift : base;
  endfunction

  function automatic snap_t take_snapshot(input int p, input longint cycle, input bit settled);
    snap_t s;
    int    rail;
    int    min_pulse;
    int    dt_lh;
    int    dt_hl;
    int    duty;
    int    dmin;
    int    dmax;

    rail      = rail_of(p);
    min_pulse = int'(bvr_regs_min_pulse);
    dt_lh     = max3(int'(bvr_opt_dt_lh[p*8+:8]), int'(bvr_opt_floor_lh[p*8+:8]), HardFloor);
    dt_hl     = max3(int'(bvr_opt_dt_hl[p*8+:8]), int'(bvr_opt_floor_hl[p*8+:8]), HardFloor);

    duty = int'(bvr_comp_duty[rail*14+:14]) + int'($signed(bvr_prot_trim[p*10+:10]));
    dmin = 32 + min_pulse;
    dmax = PeriodTicks - dt_lh - dt_hl - (32 + min_pulse);
    if (duty > dmax) duty = dmax;
    if (duty < dmin) duty = dmin;

    s.dt_lh       = longint'(dt_lh);
    s.dt_hl       = longint'(dt_hl);
    s.duty        = longint'(duty);
    s.offset      = longint'(offset_of(p, int'(bvr_seq_nactive[rail*3+:3])));
    s.latch_cycle = cycle;
    s.settled     = settled;
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Arming and change tracking
  // ---------------------------------------------------------------------------
  bit armed;
  initial begin
    armed = 1'b0;
    wait (rst_n === 1'b0);
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  longint               cycle_q;
  logic   [        5:0] hs_q;
  logic   [        5:0] ls_q;
  logic   [RAILS*2-1:0] state_q;
  logic   [RAILS*3-1:0] nact_q;
  logic   [        5:0] phase_on_q;
  longint               last_change [2];

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  task automatic report(input int p, input string what, input longint seen, input longint wanted);
    mismatch_cnt++;
    $error("bvr_edge_model: phase %0d %s at %0d ticks from start, expected %0d (DT_LH %0d DT_HL %0d D %0d latched in cycle %0d)",
           p, what, seen, wanted, cur[p].dt_lh, cur[p].dt_hl, cur[p].duty, cur[p].latch_cycle);
  endtask

  always @(posedge clk) begin
    if (!enabled || !armed || !rst_n) begin
      cycle_q      = 0;
      checked_cnt  = 0;
      mismatch_cnt = 0;
      for (int r = 0; r < 2; r++) last_change[r] = 0;
      for (int p = 0; p < Phases; p++) begin
        snap_q[p].delete();
        cur_active[p] = 1'b0;
        cur_dirty[p]  = 1'b0;
        dirty_pend[p] = 1'b1;
      end
    end else begin
      cycle_q++;

      // Rail changes reset the settle timer
      for (int r = 0; r < RAILS; r++)
        if (bvr_seq_state[r*2+:2] != state_q[r*2+:2] ||
            bvr_seq_nactive[r*3+:3] != nact_q[r*3+:3])
          last_change[r] = cycle_q;
      for (int p = 0; p < Phases; p++)
        if (bvr_seq_phase_on[p] != phase_on_q[p]) last_change[rail_of(p)] = cycle_q;

      for (int p = 0; p < Phases; p++) begin
        int     rail;
        bit     interrupt;
        longint now_hs;
        longint now_ls;

        rail   = rail_of(p);
        now_hs = TicksPerCycle * cycle_q + longint'(bvr_fine_hs_o[p*5+:5]);
        now_ls = TicksPerCycle * cycle_q + longint'(bvr_fine_ls_o[p*5+:5]);

        // Interruptions leave the cycle to the interruption tests
        interrupt = bvr_prot_oc_cut[p] || bvr_seq_all_off[rail] || bvr_seq_crowbar[rail] ||
                    !bvr_seq_phase_on[p];
        if (interrupt) begin
          dirty_pend[p] = 1'b1;
          if (cur_active[p]) cur_dirty[p] = 1'b1;
        end

        // Latch
        if (bvr_dpwm_latch[p] && trace)
          $display("[%0d] bvr_edge_model: phase %0d latch duty %0d trim %0d dt %0d/%0d floor %0d/%0d",
                   cycle_q, p, bvr_comp_duty[rail*14+:14], $signed(bvr_prot_trim[p*10+:10]),
                   bvr_opt_dt_lh[p*8+:8], bvr_opt_dt_hl[p*8+:8], bvr_opt_floor_lh[p*8+:8],
                   bvr_opt_floor_hl[p*8+:8]);
        if (bvr_dpwm_latch[p]) begin
          snap_q[p].push_back(take_snapshot(p, cycle_q, (cycle_q - last_change[rail]) > SettleCycles));
          if (snap_q[p].size() > 4) void'(snap_q[p].pop_front());
        end

        // Start
        if (bvr_dpwm_start[p]) begin
          if (cur_active[p] && !cur_dirty[p])
            $error("bvr_edge_model: phase %0d started before its previous cycle ended", p);
          cur_active[p] = 1'b0;

          while (snap_q[p].size() > 1 &&
                 snap_q[p][1].latch_cycle + LatchLead <= cycle_q)
            void'(snap_q[p].pop_front());

          if (snap_q[p].size() > 0 && snap_q[p][0].latch_cycle + LatchLead <= cycle_q) begin
            cur[p]        = snap_q[p].pop_front();
            cur_active[p] = 1'b1;
            cur_dirty[p]  = dirty_pend[p];
            edge_seen[p]  = 0;

            if (ls_q[p] && !bvr_gate_ls_o[p]) begin
              cur_t0[p] = now_ls;
            end else begin
              cur_t0[p] = TicksPerCycle * (cur[p].latch_cycle + LatchLead) +
                          longint'(cur[p].offset % TicksPerCycle);
              if (ls_q[p] && !cur_dirty[p])
                $error("bvr_edge_model: phase %0d start without LS off", p);
            end

            // Latch lead and fine offset once the phase has settled
            if (cur[p].settled && !cur_dirty[p]) begin
              if (cur[p].latch_cycle + LatchLead != cycle_q) begin
                mismatch_cnt++;
                $error("bvr_edge_model: phase %0d start %0d cycles after its latch, expected L_LATCH=%0d",
                       p, cycle_q - cur[p].latch_cycle, LatchLead);
              end
              if (cur_t0[p] % TicksPerCycle != longint'(cur[p].offset % TicksPerCycle)) begin
                mismatch_cnt++;
                $error("bvr_edge_model: phase %0d LS-off fine code %0d, expected %0d",
                       p, cur_t0[p] % TicksPerCycle, cur[p].offset % TicksPerCycle);
              end
            end
          end else if (!dirty_pend[p]) begin
            $error("bvr_edge_model: phase %0d start with no latch %0d cycles before", p, LatchLead);
          end
        end else if (ls_q[p] && !bvr_gate_ls_o[p] && !interrupt && !dirty_pend[p]) begin
          $error("bvr_edge_model: phase %0d LS off outside a start", p);
        end

        // Edges of the running cycle
        if (cur_active[p]) begin
          if (!hs_q[p] && bvr_gate_hs_o[p]) begin
            seen_hs_on[p] = now_hs - cur_t0[p];
            edge_seen[p]++;
          end
          if (hs_q[p] && !bvr_gate_hs_o[p]) begin
            seen_hs_off[p] = now_hs - cur_t0[p];
            edge_seen[p]++;
          end
          if (!ls_q[p] && bvr_gate_ls_o[p]) begin
            if (!cur_dirty[p]) begin
              longint exp_hs_on;
              longint exp_hs_off;
              longint exp_ls_on;
              exp_hs_on  = cur[p].dt_lh;
              exp_hs_off = exp_hs_on + cur[p].duty;
              exp_ls_on  = exp_hs_off + cur[p].dt_hl;
              if (edge_seen[p] != 2) begin
                mismatch_cnt++;
                $error("bvr_edge_model: phase %0d LS on after %0d HS edges", p, edge_seen[p]);
              end else begin
                if (seen_hs_on[p] != exp_hs_on) report(p, "HS on", seen_hs_on[p], exp_hs_on);
                if (seen_hs_off[p] != exp_hs_off) report(p, "HS off", seen_hs_off[p], exp_hs_off);
                if (now_ls - cur_t0[p] != exp_ls_on) report(p, "LS on", now_ls - cur_t0[p], exp_ls_on);
                checked_cnt++;
              end
            end
            cur_active[p] = 1'b0;
            dirty_pend[p] = 1'b0;
          end
        end
      end
    end

    hs_q       <= bvr_gate_hs_o;
    ls_q       <= bvr_gate_ls_o;
    state_q    <= bvr_seq_state;
    nact_q     <= bvr_seq_nactive;
    phase_on_q <= bvr_seq_phase_on;
  end

endmodule
