// =============================================================================
// bvr_dpwm_chk.sv : DPWM gate and state invariants
// =============================================================================

module bvr_dpwm_chk #(
    parameter int RAILS = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             period,
    input logic [      8:0] cnt,
    input logic [      5:0] gate_hs,
    input logic [      5:0] gate_ls,
    input logic [     29:0] fine_hs,
    input logic [     29:0] fine_ls,
    input logic [      5:0] start,
    input logic [     17:0] state,
    input logic [      5:0] latch,
    input logic [      5:0] phase_on,
    input logic [RAILS-1:0] all_off,
    input logic [RAILS-1:0] crowbar,
    input logic [      5:0] oc_cut,
    input logic [RAILS-1:0] err_req,
    input logic [      7:0] err_adv
);

  localparam logic [2:0] OFF = 3'd0;
  localparam logic [2:0] LS_ON = 3'd1;
  localparam logic [2:0] DEAD_LH = 3'd2;
  localparam logic [2:0] HS_ON = 3'd3;
  localparam logic [2:0] DEAD_HL = 3'd4;

  // ---------------------------------------------------------------------------
  // Period counter
  // ---------------------------------------------------------------------------
  a_cnt_range :
  assert property (@(posedge clk) disable iff (!rst_n) cnt < 9'd320);
  logic [8:0] cnt_q;
  logic       cnt_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q       <= '0;
      cnt_valid_q <= 1'b0;
    end else begin
      cnt_q       <= cnt;
      cnt_valid_q <= 1'b1;
    end
  end

  a_cnt_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cnt_valid_q || cnt == ((cnt_q == 9'd319) ? 9'd0 : cnt_q + 9'd1));
  a_period :
  assert property (@(posedge clk) disable iff (!rst_n) period == (cnt == 9'd0));

  // ---------------------------------------------------------------------------
  // Per-phase invariants
  // ---------------------------------------------------------------------------
  // Registered history, so every property is one expression
  logic        past_valid_q;
  logic [ 5:0] hs_q;
  logic [ 5:0] ls_q;
  logic [29:0] code_hs_q;
  logic [29:0] code_ls_q;
  logic [17:0] state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      hs_q         <= '0;
      ls_q         <= '0;
      code_hs_q    <= '0;
      code_ls_q    <= '0;
      state_q      <= '0;
    end else begin
      past_valid_q <= 1'b1;
      hs_q         <= gate_hs;
      ls_q         <= gate_ls;
      code_hs_q    <= fine_hs;
      code_ls_q    <= fine_ls;
      state_q      <= state;
    end
  end

  for (genvar p = 0; p < 6; p++) begin : g_phase
    logic [2:0] st;
    logic [2:0] st_past;
    logic       hs;
    logic       ls;
    logic       hs_held;
    logic       ls_held;
    logic       code_hs_held;
    logic       code_ls_held;

    assign st           = state[3*p+:3];
    assign st_past      = state_q[3*p+:3];
    assign hs           = gate_hs[p];
    assign ls           = gate_ls[p];
    assign hs_held      = past_valid_q && (hs == hs_q[p]);
    assign ls_held      = past_valid_q && (ls == ls_q[p]);
    assign code_hs_held = fine_hs[5*p+:5] == code_hs_q[5*p+:5];
    assign code_ls_held = fine_ls[5*p+:5] == code_ls_q[5*p+:5];

    a_legal :
    assert property (@(posedge clk) disable iff (!rst_n) st <= DEAD_HL);

    a_no_overlap :
    assert property (@(posedge clk) disable iff (!rst_n) !(hs && ls));

    a_gates_follow_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        (hs == (st == HS_ON)) && (ls == (st == LS_ON)));

    a_code_hs_with_gate :
    assert property (@(posedge clk) disable iff (!rst_n) !hs_held || code_hs_held);

    a_code_ls_with_gate :
    assert property (@(posedge clk) disable iff (!rst_n) !ls_held || code_ls_held);

    // Gate order LS_ON, DEAD_LH, HS_ON, DEAD_HL, with the listed early exits
    a_from_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_valid_q || st_past != OFF || st inside {OFF, DEAD_LH, HS_ON});
    a_from_ls :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_valid_q || st_past != LS_ON || st inside {LS_ON, DEAD_LH, HS_ON, OFF});
    a_from_dead_lh :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_valid_q || st_past != DEAD_LH || st inside {DEAD_LH, HS_ON, LS_ON, OFF});
    a_from_hs :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_valid_q || st_past != HS_ON || st inside {HS_ON, DEAD_HL, LS_ON, OFF});
    a_from_dead_hl :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_valid_q || st_past != DEAD_HL || st inside {DEAD_HL, LS_ON, OFF});

    // A start always leaves the low side off
    a_start_ls_off :
    assert property (@(posedge clk) disable iff (!rst_n) !start[p] || !ls);
  end

  // ---------------------------------------------------------------------------
  // Offsets at 360/N
  // ---------------------------------------------------------------------------
  // The same rules as the offset proof harness. A phase is settled from its
  // first start on its offset, latched on a count held for 8 cycles, until
  // the next count change, fault response or cut.
  localparam int FullA = (RAILS == 2) ? 4 : 6;

  function automatic int offset_of(input int rank, input int count, input int rail);
    int base;
    base = (2 * rank * 10240 + count) / (2 * count);
    return (rail == 1) ? base + 1280 : base;
  endfunction

  logic [5:0] phase_on_q;
  logic [3:0] stable_q;

  wire        count_change = (phase_on != phase_on_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_on_q     <= '0;
      stable_q       <= '0;
    end else begin
      phase_on_q <= phase_on;
      if (count_change) stable_q <= '0;
      else if (stable_q != 4'd15) stable_q <= stable_q + 4'd1;
    end
  end

  for (genvar p = 0; p < 6; p++) begin : g_offset
    localparam int Rail = (RAILS == 2 && p >= FullA) ? 1 : 0;
    localparam int First = (Rail != 0) ? FullA : 0;
    localparam int Last = (Rail != 0) ? 5 : FullA - 1;

    int         count;
    int         rank;
    int         offset;
    logic [8:0] coarse;
    logic [4:0] fine;
    logic [8:0] latch_cnt;

    // Rank among the active phases of the rail, from the previous cycle
    always_comb begin
      count = 0;
      rank  = 0;
      for (int k = First; k <= Last; k++) begin
        if (phase_on_q[k]) begin
          if (k < p) rank++;
          count++;
        end
      end
      offset    = (count == 0) ? 0 : offset_of(rank, count, Rail);
      coarse    = 9'(offset / 32);
      fine      = 5'(offset % 32);
      latch_cnt = (coarse >= 9'd5) ? coarse - 9'd5 : coarse + 9'd315;
    end

    wire        disturb = count_change || all_off[Rail] || crowbar[Rail] || oc_cut[p];
    logic       settled_q;
    logic [3:0] calm_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settled_q <= 1'b0;
        calm_q    <= '0;
      end else begin
        settled_q <= !disturb && (settled_q || (phase_on_q[p] && start[p] && cnt == coarse &&
            fine_ls[p*5+:5] == fine && state[3*p+:3] != OFF && stable_q >= 4'd8 &&
            calm_q >= 4'd8));
        if (disturb) calm_q <= '0;
        else if (calm_q != 4'd15) calm_q <= calm_q + 4'd1;
      end
    end

    latch_on_offset :
    assert property (@(posedge clk) disable iff (!rst_n)
        latch[p] && phase_on_q[p] && stable_q >= 4'd3 |-> cnt == latch_cnt)
    else $error("bvr_dpwm_chk: phase %0d latched at count %0d, expected %0d", p, cnt, latch_cnt);

    start_on_offset :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && !disturb |-> start[p] == (cnt == coarse) &&
        (!start[p] || fine_ls[p*5+:5] == fine))
    else $error("bvr_dpwm_chk: phase %0d start at count %0d fine %0d, offset %0d", p, cnt,
                fine_ls[p*5+:5], offset);
  end

  // ---------------------------------------------------------------------------
  // Error requests, one per slot
  // ---------------------------------------------------------------------------
  // Requests serve the slots of a rail in order, starting after reset with the
  // first slot that starts later than the reset ERR_ADV (48 cycles) after the
  // boundary. The request for a slot comes in the first cycle in which its start
  // is at most ERR_ADV cycles ahead and 40 cycles have passed since the rail's
  // last request. Order alone cannot show a missed slot once ERR_ADV exceeds
  // the slot spacing, so the request is held to that cycle exactly.
  localparam int ErrSpace = 40;
  localparam int ErrAdvReset = 48;

  function automatic int slot_cycle(input int slot, input int count, input int rail);
    return offset_of(slot, count, rail) / 32;
  endfunction

  function automatic int slot_gap(input int slot, input int count, input int rail);
    int next;
    next = (slot + 1) % count;
    return (slot_cycle(next, count, rail) - slot_cycle(slot, count, rail) + 320) % 320;
  endfunction

  function automatic int first_slot(input int count, input int rail);
    for (int s = 0; s < count; s++) if (slot_cycle(s, count, rail) > ErrAdvReset) return s;
    return 0;
  endfunction

  for (genvar r = 0; r < RAILS; r++) begin : g_err
    localparam int Full = (RAILS == 2) ? ((r == 1) ? 2 : 4) : 6;
    localparam int First = first_slot(Full, r);

    int         slot_q;
    int         lead_q;
    int         since_q;
    logic [7:0] adv_q;

    // Cycles to the start of the slot served next, and since the last request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q  <= First;
        lead_q  <= slot_cycle(First, Full, r);
        since_q <= ErrSpace;
        adv_q   <= '0;
      end else begin
        adv_q <= err_adv;
        if (err_req[r]) begin
          slot_q  <= (slot_q + 1) % Full;
          lead_q  <= lead_q - 1 + slot_gap(slot_q, Full, r);
          since_q <= 1;
        end else begin
          lead_q <= lead_q - 1;
          if (since_q < ErrSpace) since_q <= since_q + 1;
        end
      end
    end

    a_err_not_early :
    assert property (@(posedge clk) disable iff (!rst_n) err_req[r] |-> lead_q <= int'(adv_q))
    else $error("bvr_dpwm_chk: rail %0d error request %0d cycles ahead of slot %0d, ERR_ADV %0d",
                r, lead_q, slot_q, adv_q);

    a_err_not_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        lead_q <= int'(adv_q) && since_q >= ErrSpace |-> err_req[r])
    else $error("bvr_dpwm_chk: rail %0d slot %0d not requested %0d cycles ahead, ERR_ADV %0d",
                r, slot_q, lead_q, adv_q);

    a_err_not_missed :
    assert property (@(posedge clk) disable iff (!rst_n) lead_q > 0 || (lead_q == 0 && err_req[r]))
    else $error("bvr_dpwm_chk: rail %0d slot %0d started without its error request", r, slot_q);

    a_err_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) err_req[r] |-> since_q >= ErrSpace)
    else $error("bvr_dpwm_chk: rail %0d error requests %0d cycles apart", r, since_q);
  end

endmodule
