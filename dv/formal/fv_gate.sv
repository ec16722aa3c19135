// =============================================================================
// fv_gate.sv : gate overlap proof on one phase scheduler
// =============================================================================

module fv_gate (
    input wire clk,
    input wire rst_n,

    input wire        latch_due,
    input wire [ 4:0] latch_fine,
    input wire        pre_soon,
    input wire        phase_on,
    input wire        all_off,
    input wire        crowbar,
    input wire        oc_cut,
    input wire [13:0] duty,
    input wire [ 9:0] trim,
    input wire [ 7:0] dt_lh,
    input wire [ 7:0] dt_hl,
    input wire [ 7:0] floor_lh,
    input wire [ 7:0] floor_hl,
    input wire [ 7:0] min_pulse
);

  localparam [7:0] DT_MAX = 8'd205;
  localparam [7:0] HARD_FLOOR = 8'd10;

  // ---------------------------------------------------------------------------
  // Unit under proof, every input free
  // ---------------------------------------------------------------------------
  wire       gate_hs;
  wire       gate_ls;
  wire [4:0] fine_hs;
  wire [4:0] fine_ls;
  wire       latch;

  bvr_dpwm_phase u_phase (
      .clk         (clk),
      .rst_n       (rst_n),
      .latch_due_i (latch_due),
      .latch_fine_i(latch_fine),
      .pre_soon_i  (pre_soon),
      .phase_on_i  (phase_on),
      .all_off_i   (all_off),
      .crowbar_i   (crowbar),
      .oc_cut_i    (oc_cut),
      .duty_i      (duty),
      .trim_i      (trim),
      .dt_lh_i     (dt_lh),
      .dt_hl_i     (dt_hl),
      .floor_lh_i  (floor_lh),
      .floor_hl_i  (floor_hl),
      .min_pulse_i (min_pulse),
      .gate_hs_o   (gate_hs),
      .gate_ls_o   (gate_ls),
      .fine_hs_o   (fine_hs),
      .fine_ls_o   (fine_ls),
      .state_o     (),
      .start_o     (),
      .latch_o     (latch),
      .iph_req_o   (),
      .iph_pre_o   ()
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* if (first_q) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Edge history in ticks
  // ---------------------------------------------------------------------------
  // Ages count whole cycles since each gate's last turn-off and saturate.
  // Reset drops both gates at once, so it counts as a turn-off with code 0.
  reg        primed_q;
  reg        hs_q;
  reg        ls_q;
  reg  [8:0] hs_age_q;
  reg  [8:0] ls_age_q;
  reg  [4:0] hs_off_fine_q;
  reg  [4:0] ls_off_fine_q;

  wire       hs_fall = hs_q && !gate_hs;
  wire       ls_fall = ls_q && !gate_ls;
  wire       hs_rise = !hs_q && gate_hs;
  wire       ls_rise = !ls_q && gate_ls;
  wire [8:0] hs_age = hs_fall ? 9'd0 : (hs_age_q == 9'd511) ? 9'd511 : hs_age_q + 9'd1;
  wire [8:0] ls_age = ls_fall ? 9'd0 : (ls_age_q == 9'd511) ? 9'd511 : ls_age_q + 9'd1;
  wire [4:0] hs_off_fine = hs_fall ? fine_hs : hs_off_fine_q;
  wire [4:0] ls_off_fine = ls_fall ? fine_ls : ls_off_fine_q;

  wire signed [15:0] gap_lh = $signed({2'b00, ls_age, 5'd0}) + $signed({11'd0, fine_hs}) -
      $signed({11'd0, ls_off_fine});
  wire signed [15:0] gap_hl = $signed({2'b00, hs_age, 5'd0}) + $signed({11'd0, fine_ls}) -
      $signed({11'd0, hs_off_fine});

  always @(posedge clk) begin
    if (!rst_n) begin
      primed_q      <= 1'b0;
      hs_q          <= 1'b0;
      ls_q          <= 1'b0;
      hs_age_q      <= 9'd0;
      ls_age_q      <= 9'd0;
      hs_off_fine_q <= 5'd0;
      ls_off_fine_q <= 5'd0;
    end else begin
      primed_q      <= primed_q || latch;
      hs_q          <= gate_hs;
      ls_q          <= gate_ls;
      hs_age_q      <= hs_age;
      ls_age_q      <= ls_age;
      hs_off_fine_q <= hs_off_fine;
      ls_off_fine_q <= ls_off_fine;
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the scheduler
  // ---------------------------------------------------------------------------
  // Proved with the properties, they close the induction step. The edge
  // pipeline is consistent once no latch has come for as many cycles as its
  // stage is deep, which the start countdown shows.
  localparam [2:0] OFF = 3'd0;
  localparam [2:0] LS_ON = 3'd1;
  localparam [2:0] DEAD_LH = 3'd2;
  localparam [2:0] HS_ON = 3'd3;
  localparam [2:0] DEAD_HL = 3'd4;

  wire [ 2:0] state = u_phase.state_q;
  wire [ 2:0] countdown = u_phase.countdown_q;
  wire [ 8:0] age = u_phase.age_q;
  wire [ 4:0] fine_s1 = u_phase.fine_s1;
  wire [ 7:0] dt_lh_s1 = u_phase.dt_lh_s1;
  wire [ 7:0] dt_hl_s1 = u_phase.dt_hl_s1;
  wire [ 8:0] min_on_s1 = u_phase.min_on_s1;
  wire [ 8:0] t_hs_on_s2 = u_phase.t_hs_on_s2;
  wire [ 9:0] t_dead_s2 = u_phase.t_dead_s2;
  wire [13:0] duty_max_s2 = u_phase.duty_max_s2;
  wire [14:0] duty_low_s2 = u_phase.duty_low_s2;
  wire [13:0] duty_s3 = u_phase.duty_s3;
  wire [13:0] t_hs_off_s4 = u_phase.t_hs_off_s4;
  wire [13:0] t_ls_on_s4 = u_phase.t_ls_on_s4;
  wire [ 8:0] cur_hs_on = u_phase.cur_hs_on_q;
  wire [13:0] cur_hs_off = u_phase.cur_hs_off_q;
  wire [13:0] cur_ls_on = u_phase.cur_ls_on_q;
  wire [ 7:0] cur_dt_hl = u_phase.cur_dt_hl_q;
  wire [ 3:0] hs_idle = u_phase.hs_idle_q;
  wire [ 4:0] hs_idle_fine = u_phase.hs_off_fine_q;

  // Tick of the planned HS-on after the LS turn-off, and of the planned LS-on
  // after the HS turn-off
  wire signed [17:0] lh_planned = $signed({4'd0, ls_age, 5'd0}) - $signed({4'd0, age, 5'd0}) +
      $signed({9'd0, cur_hs_on}) - $signed({13'd0, ls_off_fine});
  wire signed [17:0] hl_planned = $signed({4'd0, cur_ls_on}) + $signed({4'd0, hs_age, 5'd0}) -
      $signed({4'd0, age, 5'd0}) - $signed({13'd0, hs_off_fine});

  always @* begin
    if (rst_n && !first_q) begin
      if (!hs_fall) assert (hs_age != 9'd0);
      if (!ls_fall) assert (ls_age != 9'd0);
      assert (state <= DEAD_HL);
      assert (gate_hs == (state == HS_ON) && gate_ls == (state == LS_ON));
      assert (countdown <= 3'd4);
      assert (hs_idle == ((hs_age > 9'd15) ? 4'd15 : hs_age[3:0]));
      assert (hs_idle_fine == hs_off_fine);
      if (u_phase.pending_q || state != OFF) assert (primed_q);
      if (primed_q) begin
        assert (dt_lh_s1 >= HARD_FLOOR && dt_lh_s1 <= DT_MAX);
        assert (dt_hl_s1 >= HARD_FLOOR && dt_hl_s1 <= DT_MAX);
        assert (min_on_s1 >= 9'd32 && min_on_s1 <= 9'd287);
      end
      if (primed_q && countdown <= 3'd3) begin
        assert (t_hs_on_s2 == {4'd0, fine_s1} + {1'b0, dt_lh_s1});
        assert (t_dead_s2 == {5'd0, fine_s1} + {2'd0, dt_lh_s1} + {2'd0, dt_hl_s1});
        assert (duty_max_s2 == 14'd10240 - {6'd0, dt_lh_s1} - {6'd0, dt_hl_s1} - {5'd0, min_on_s1});
        assert (duty_low_s2 >= {6'd0, min_on_s1});
      end
      if (primed_q && countdown <= 3'd2) begin
        assert (duty_s3 >= {5'd0, min_on_s1} && duty_s3 <= duty_max_s2);
      end
      if (primed_q && countdown <= 3'd1) begin
        assert (t_hs_off_s4 == {5'd0, t_hs_on_s2} + duty_s3);
        assert (t_ls_on_s4 == {4'd0, t_dead_s2} + duty_s3);
      end
      if (state == DEAD_LH || state == HS_ON) begin
        assert (cur_ls_on == cur_hs_off + {6'd0, cur_dt_hl});
        assert (cur_hs_off >= {5'd0, cur_hs_on} + 14'd32);
        assert (cur_hs_off <= 14'd10271 && cur_ls_on <= 14'd10271);
        assert (cur_dt_hl >= HARD_FLOOR && cur_dt_hl <= DT_MAX);
      end
      if (state == DEAD_LH) begin
        assert (age < {5'd0, cur_hs_on[8:5]});
        assert (ls_age >= age);
        assert (lh_planned >= 18'sd0);
      end
      if (state == HS_ON) assert (age < cur_hs_off[13:5]);
      if (state == DEAD_HL) begin
        assert (age < cur_ls_on[13:5]);
        assert (hs_age <= age);
        assert (hl_planned >= 18'sd0);
        assert (cur_ls_on <= 14'd10751);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Both gates low in reset, never both high, and every turn-on at or after
  // the other gate's last turn-off, in ticks
  always @* begin
    if (!rst_n) begin
      assert (!gate_hs && !gate_ls);
    end else if (!first_q) begin
      assert (!(gate_hs && gate_ls));
      if (hs_rise) assert (gap_lh >= 16'sd0);
      if (ls_rise) assert (gap_hl >= 16'sd0);
    end
  end

endmodule
