// =============================================================================
// bvr_gate_chk.sv : gate overlap, dead-time floor and reset checks
// =============================================================================

`timescale 1ps / 1ps

// Model state is updated in step order within each clock, so blocking
// assignments in clocked processes are intended.
/* verilator lint_off BLKSEQ */

module bvr_gate_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] bvr_gate_hs_o,
    input logic [ 5:0] bvr_gate_ls_o,
    input logic [29:0] bvr_fine_hs_o,
    input logic [29:0] bvr_fine_ls_o,
    input logic [ 5:0] bvr_dpwm_latch,
    input logic [ 5:0] bvr_dpwm_start,
    input logic [47:0] bvr_opt_floor_lh,
    input logic [47:0] bvr_opt_floor_hl
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int Phases = 6;
  localparam int HardFloor = 10;
  localparam int TicksPerCycle = 32;
  localparam longint Never = -(64'sd1 <<< 40);

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------
  // The first two reset cycles are skipped because flops with a random initial
  // value are only cleared by the first clock edge seen in reset.
  bit armed;
  initial begin
    armed = 1'b0;
    wait (rst_n === 1'b0);
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  logic   rst_n_q;
  longint cycle_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    cycle_q <= rst_n ? cycle_q + 1 : 64'sd0;
  end

  wire running = armed && rst_n && rst_n_q;

  // ---------------------------------------------------------------------------
  // Concurrent checks
  // ---------------------------------------------------------------------------
  gate_low_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> bvr_gate_hs_o == '0 && bvr_gate_ls_o == '0)
  else $error("bvr_gate_chk: gates not low in reset (hs %b ls %b)", bvr_gate_hs_o, bvr_gate_ls_o);

  outputs_known :
  assert property (@(posedge clk) disable iff (!armed)
      !$isunknown({bvr_gate_hs_o, bvr_gate_ls_o, bvr_fine_hs_o, bvr_fine_ls_o}))
  else $error("bvr_gate_chk: unknown gate output or fine code");

  for (genvar p = 0; p < Phases; p++) begin : g_phase
    no_level_overlap :
    assert property (@(posedge clk) disable iff (!running)
        !(bvr_gate_hs_o[p] && bvr_gate_ls_o[p]))
    else $error("bvr_gate_chk: phase %0d HS and LS both on", p);

    fine_hs_with_gate :
    assert property (@(posedge clk) disable iff (!running)
        $changed(bvr_fine_hs_o[p*5+:5]) |-> $changed(bvr_gate_hs_o[p]))
    else $error("bvr_gate_chk: phase %0d HS fine code changed without its gate", p);

    fine_ls_with_gate :
    assert property (@(posedge clk) disable iff (!running)
        $changed(bvr_fine_ls_o[p*5+:5]) |-> $changed(bvr_gate_ls_o[p]))
    else $error("bvr_gate_chk: phase %0d LS fine code changed without its gate", p);
  end

  // ---------------------------------------------------------------------------
  // Edge timing in ticks
  // ---------------------------------------------------------------------------
  // An edge is stamped 32 x (first sample showing the new level) + its fine
  // code. The constant offset from the clock-edge index cancels in every
  // difference taken here.
  logic   [5:0] hs_q;
  logic   [5:0] ls_q;
  longint       ls_off_tick    [Phases];
  longint       hs_off_tick    [Phases];
  int           floor_lh_pend  [Phases];
  int           floor_hl_pend  [Phases];
  bit           floor_pend_vld [Phases];
  int           floor_lh_cur   [Phases];
  int           floor_hl_cur   [Phases];
  int           hs_rise_cnt    [Phases];
  int           hs_fall_cnt    [Phases];
  int           ls_rise_cnt    [Phases];

  function automatic int eff_floor(input logic [7:0] floor_reg);
    return (int'(floor_reg) > HardFloor) ? int'(floor_reg) : HardFloor;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Phases; p++) begin
      logic   hs;
      logic   ls;
      longint now_hs;
      longint now_ls;
      bit     ls_fall;
      bit     ls_rise;
      bit     hs_fall;
      bit     hs_rise;

      hs      = bvr_gate_hs_o[p];
      ls      = bvr_gate_ls_o[p];
      now_hs  = TicksPerCycle * cycle_q + longint'(bvr_fine_hs_o[p*5+:5]);
      now_ls  = TicksPerCycle * cycle_q + longint'(bvr_fine_ls_o[p*5+:5]);
      ls_fall = running && ls_q[p] && !ls;
      ls_rise = running && !ls_q[p] && ls;
      hs_fall = running && hs_q[p] && !hs;
      hs_rise = running && !hs_q[p] && hs;

      if (!running) begin
        ls_off_tick[p]    = Never;
        hs_off_tick[p]    = Never;
        floor_pend_vld[p] = 1'b0;
        floor_lh_cur[p]   = HardFloor;
        floor_hl_cur[p]   = HardFloor;
        hs_rise_cnt[p]    = 0;
        hs_fall_cnt[p]    = 0;
        ls_rise_cnt[p]    = 0;
      end else begin
        // Floors latched with the cycle
        if (bvr_dpwm_latch[p]) begin
          floor_lh_pend[p]  = eff_floor(bvr_opt_floor_lh[p*8+:8]);
          floor_hl_pend[p]  = eff_floor(bvr_opt_floor_hl[p*8+:8]);
          floor_pend_vld[p] = 1'b1;
        end
        if (bvr_dpwm_start[p] || ls_fall) begin
          if (floor_pend_vld[p]) begin
            floor_lh_cur[p] = floor_lh_pend[p];
            floor_hl_cur[p] = floor_hl_pend[p];
          end
          floor_pend_vld[p] = 1'b0;
          hs_rise_cnt[p]    = 0;
          hs_fall_cnt[p]    = 0;
          ls_rise_cnt[p]    = 0;
        end

        // Turn-offs first, so an off and an on in one sample compare by tick
        if (ls_fall) ls_off_tick[p] = now_ls;
        if (hs_fall) begin
          hs_off_tick[p] = now_hs;
          hs_fall_cnt[p]++;
        end

        // Dead time low to high
        if (hs_rise) begin
          hs_rise_cnt[p]++;
          if (ls)
            $error("bvr_gate_chk: phase %0d HS on while LS on", p);
          else if (now_hs - ls_off_tick[p] < longint'(floor_lh_cur[p]))
            $error("bvr_gate_chk: phase %0d DT_LH %0d ticks below floor %0d",
                   p, now_hs - ls_off_tick[p], floor_lh_cur[p]);
        end

        // Dead time high to low
        if (ls_rise) begin
          ls_rise_cnt[p]++;
          if (hs)
            $error("bvr_gate_chk: phase %0d LS on while HS on", p);
          else if (now_ls - hs_off_tick[p] < longint'(floor_hl_cur[p]))
            $error("bvr_gate_chk: phase %0d DT_HL %0d ticks below floor %0d",
                   p, now_ls - hs_off_tick[p], floor_hl_cur[p]);
        end

        // One edge of each kind per switching cycle
        if (hs_rise_cnt[p] > 1 || hs_fall_cnt[p] > 1 || ls_rise_cnt[p] > 1)
          $error("bvr_gate_chk: phase %0d gate switched twice in one cycle", p);
      end
    end

    hs_q <= bvr_gate_hs_o;
    ls_q <= bvr_gate_ls_o;
  end

  // ---------------------------------------------------------------------------
  // Dead times as concurrent assertions
  // ---------------------------------------------------------------------------
  // The same rules as the dead-time proof harness, on registered history. An
  // LS turn-on counts as an HL dead time only when HS was on since LS last
  // went off, because a cut in DEAD_LH puts LS back on with HS never on.
  for (genvar p = 0; p < Phases; p++) begin : g_dead
    logic              hs_last_q;
    logic              ls_last_q;
    logic        [8:0] hs_age_q;
    logic        [8:0] ls_age_q;
    logic        [4:0] hs_off_fine_q;
    logic        [4:0] ls_off_fine_q;
    logic              hs_seen_q;
    logic        [7:0] pend_lh_q;
    logic        [7:0] pend_hl_q;
    logic        [7:0] cur_lh_q;
    logic        [7:0] cur_hl_q;

    wire               hs = bvr_gate_hs_o[p];
    wire               ls = bvr_gate_ls_o[p];
    wire         [4:0] fine_hs = bvr_fine_hs_o[p*5+:5];
    wire         [4:0] fine_ls = bvr_fine_ls_o[p*5+:5];
    wire               hs_fall = hs_last_q && !hs;
    wire               ls_fall = ls_last_q && !ls;
    wire               hs_rise = !hs_last_q && hs;
    wire               ls_rise = !ls_last_q && ls;
    wire         [8:0] hs_age = hs_fall ? 9'd0 : (hs_age_q == 9'd511) ? 9'd511 : hs_age_q + 9'd1;
    wire         [8:0] ls_age = ls_fall ? 9'd0 : (ls_age_q == 9'd511) ? 9'd511 : ls_age_q + 9'd1;
    wire         [4:0] hs_off_fine = hs_fall ? fine_hs : hs_off_fine_q;
    wire         [4:0] ls_off_fine = ls_fall ? fine_ls : ls_off_fine_q;
    wire signed [15:0] gap_lh = $signed({2'b00, ls_age, 5'd0}) + $signed({11'd0, fine_hs}) -
        $signed({11'd0, ls_off_fine});
    wire signed [15:0] gap_hl = $signed({2'b00, hs_age, 5'd0}) + $signed({11'd0, fine_ls}) -
        $signed({11'd0, hs_off_fine});
    wire         [7:0] floor_lh = bvr_opt_floor_lh[p*8+:8];
    wire         [7:0] floor_hl = bvr_opt_floor_hl[p*8+:8];
    wire         [7:0] cur_lh = bvr_dpwm_start[p] ? pend_lh_q : cur_lh_q;
    wire         [7:0] cur_hl = bvr_dpwm_start[p] ? pend_hl_q : cur_hl_q;

    always_ff @(posedge clk) begin
      if (!running) begin
        hs_last_q          <= 1'b0;
        ls_last_q          <= 1'b0;
        hs_age_q      <= 9'd0;
        ls_age_q      <= 9'd0;
        hs_off_fine_q <= 5'd0;
        ls_off_fine_q <= 5'd0;
        hs_seen_q     <= 1'b0;
        pend_lh_q     <= 8'(HardFloor);
        pend_hl_q     <= 8'(HardFloor);
        cur_lh_q      <= 8'(HardFloor);
        cur_hl_q      <= 8'(HardFloor);
      end else begin
        hs_last_q          <= hs;
        ls_last_q          <= ls;
        hs_age_q      <= hs_age;
        ls_age_q      <= ls_age;
        hs_off_fine_q <= hs_off_fine;
        ls_off_fine_q <= ls_off_fine;
        hs_seen_q     <= ls_fall ? hs : (hs_seen_q || hs);
        if (bvr_dpwm_latch[p]) begin
          pend_lh_q <= 8'(eff_floor(floor_lh));
          pend_hl_q <= 8'(eff_floor(floor_hl));
        end
        cur_lh_q <= cur_lh;
        cur_hl_q <= cur_hl;
      end
    end

    turn_on_after_off_lh :
    assert property (@(posedge clk) disable iff (!running) hs_rise |-> !ls && gap_lh >= 0)
    else $error("bvr_gate_chk: phase %0d HS on %0d ticks after LS off", p, gap_lh);

    turn_on_after_off_hl :
    assert property (@(posedge clk) disable iff (!running) ls_rise |-> !hs && gap_hl >= 0)
    else $error("bvr_gate_chk: phase %0d LS on %0d ticks after HS off", p, gap_hl);

    dead_lh_floor :
    assert property (@(posedge clk) disable iff (!running)
        hs_rise |-> gap_lh >= $signed({8'd0, cur_lh}))
    else $error("bvr_gate_chk: phase %0d DT_LH %0d ticks below floor %0d", p, gap_lh, cur_lh);

    dead_hl_floor :
    assert property (@(posedge clk) disable iff (!running)
        ls_rise && hs_seen_q |-> gap_hl >= $signed({8'd0, cur_hl}))
    else $error("bvr_gate_chk: phase %0d DT_HL %0d ticks below floor %0d", p, gap_hl, cur_hl);
  end

endmodule
