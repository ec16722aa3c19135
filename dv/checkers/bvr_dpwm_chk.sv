// =============================================================================
// bvr_dpwm_chk.sv : DPWM gate and state invariants
// =============================================================================

module bvr_dpwm_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        period,
    input logic [ 8:0] cnt,
    input logic [ 5:0] gate_hs,
    input logic [ 5:0] gate_ls,
    input logic [29:0] fine_hs,
    input logic [29:0] fine_ls,
    input logic [ 5:0] start,
    input logic [17:0] state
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

endmodule
