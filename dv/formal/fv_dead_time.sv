// =============================================================================
// fv_dead_time.sv : dead time against floors, store to gates
// =============================================================================

module fv_dead_time (
    input wire clk,
    input wire rst_n,

    // Dead-time store of one phase, two edges
    input wire       update,
    input wire [1:0] opt_wr,
    input wire [7:0] opt_val_lh,
    input wire [7:0] opt_val_hl,
    input wire       band_load,
    input wire [1:0] band_next,
    input wire [7:0] table_lh,
    input wire [7:0] table_hl,
    input wire       sw_dt_wr,
    input wire [7:0] sw_dt_lh,
    input wire [7:0] sw_dt_hl,
    input wire       sw_floor_wr,
    input wire [7:0] sw_floor_lh,
    input wire [7:0] sw_floor_hl,
    input wire [1:0] shoot,
    input wire [7:0] shoot_dt_lh,
    input wire [7:0] shoot_dt_hl,
    input wire [7:0] backoff,
    input wire [1:0] learn_wr,
    input wire [1:0] band,

    // Phase scheduler
    input wire        latch_due,
    input wire [ 4:0] latch_fine,
    input wire        pre_soon,
    input wire        phase_on,
    input wire        all_off,
    input wire        crowbar,
    input wire        oc_cut,
    input wire [13:0] duty,
    input wire [ 9:0] trim,
    input wire [ 7:0] min_pulse
);

  localparam [7:0] DT_MAX = 8'd205;
  localparam [7:0] HARD_FLOOR = 8'd10;

  // ---------------------------------------------------------------------------
  // Store edges
  // ---------------------------------------------------------------------------
  wire [7:0] live_lh;
  wire [7:0] live_hl;
  wire [7:0] floor_lh;
  wire [7:0] floor_hl;

  bvr_dtopt_edge u_edge_lh (
      .clk          (clk),
      .rst_n        (rst_n),
      .update_i     (update),
      .opt_wr_i     (opt_wr[0]),
      .opt_val_i    (opt_val_lh),
      .band_load_i  (band_load),
      .band_next_i  (band_next),
      .table_i      (table_lh),
      .sw_dt_wr_i   (sw_dt_wr),
      .sw_dt_i      (sw_dt_lh),
      .sw_floor_wr_i(sw_floor_wr),
      .sw_floor_i   (sw_floor_lh),
      .shoot_i      (shoot[0]),
      .shoot_dt_i   (shoot_dt_lh),
      .backoff_i    (backoff),
      .learn_wr_i   (learn_wr[0]),
      .band_i       (band),
      .live_o       (live_lh),
      .floor_o      (floor_lh),
      .floor_full_o (),
      .learned_o    (),
      .learned_vld_o()
  );

  bvr_dtopt_edge u_edge_hl (
      .clk          (clk),
      .rst_n        (rst_n),
      .update_i     (update),
      .opt_wr_i     (opt_wr[1]),
      .opt_val_i    (opt_val_hl),
      .band_load_i  (band_load),
      .band_next_i  (band_next),
      .table_i      (table_hl),
      .sw_dt_wr_i   (sw_dt_wr),
      .sw_dt_i      (sw_dt_hl),
      .sw_floor_wr_i(sw_floor_wr),
      .sw_floor_i   (sw_floor_hl),
      .shoot_i      (shoot[1]),
      .shoot_dt_i   (shoot_dt_hl),
      .backoff_i    (backoff),
      .learn_wr_i   (learn_wr[1]),
      .band_i       (band),
      .live_o       (live_hl),
      .floor_o      (floor_hl),
      .floor_full_o (),
      .learned_o    (),
      .learned_vld_o()
  );

  // ---------------------------------------------------------------------------
  // Phase scheduler
  // ---------------------------------------------------------------------------
  wire       gate_hs;
  wire       gate_ls;
  wire [4:0] fine_hs;
  wire [4:0] fine_ls;
  wire       start;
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
      .dt_lh_i     (live_lh),
      .dt_hl_i     (live_hl),
      .floor_lh_i  (floor_lh),
      .floor_hl_i  (floor_hl),
      .min_pulse_i (min_pulse),
      .gate_hs_o   (gate_hs),
      .gate_ls_o   (gate_ls),
      .fine_hs_o   (fine_hs),
      .fine_ls_o   (fine_ls),
      .state_o     (),
      .start_o     (start),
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
  // Fault response
  // ---------------------------------------------------------------------------
  // held_fault takes all-off to last at least two cycles. FV_SHORT_ALL_OFF
  // drops that, so a one-cycle all-off can be followed by a restart and a cut
  // in DEAD_LH while HS went off less than DT_HL ago.
  reg all_off_q = 1'b0;
  reg all_off_before_q = 1'b0;

  always @(posedge clk) begin
    all_off_q        <= all_off;
    all_off_before_q <= all_off_q;
  end

`ifndef FV_SHORT_ALL_OFF
  always @* if (all_off_q && !all_off_before_q) assume (all_off);
`endif

  // ---------------------------------------------------------------------------
  // Floors of the running cycle
  // ---------------------------------------------------------------------------
  // A cycle keeps the floors it was latched with, taken over at its start.
  function automatic [7:0] low_limit(input [7:0] floor);
    low_limit = (floor > HARD_FLOOR) ? floor : HARD_FLOOR;
  endfunction

  reg  [7:0] pend_lh_q;
  reg  [7:0] pend_hl_q;
  reg  [7:0] cur_lh_q;
  reg  [7:0] cur_hl_q;
  reg        primed_q;

  wire [7:0] pend_lh = latch ? low_limit(floor_lh) : pend_lh_q;
  wire [7:0] pend_hl = latch ? low_limit(floor_hl) : pend_hl_q;
  wire [7:0] cur_lh = start ? pend_lh_q : cur_lh_q;
  wire [7:0] cur_hl = start ? pend_hl_q : cur_hl_q;

  // ---------------------------------------------------------------------------
  // Edge history in ticks
  // ---------------------------------------------------------------------------
  // Ages count whole cycles since each gate's last turn-off and saturate
  // above the largest dead time. A turn-on of LS counts as an HL dead time
  // only when HS was on since LS last went off, because a cut in DEAD_LH puts
  // LS back on with HS never having switched.
  reg        hs_q;
  reg        ls_q;
  reg  [8:0] hs_age_q;
  reg  [8:0] ls_age_q;
  reg  [4:0] hs_off_fine_q;
  reg  [4:0] ls_off_fine_q;
  reg        hs_seen_q;

  wire       hs_fall = hs_q && !gate_hs;
  wire       ls_fall = ls_q && !gate_ls;
  wire       hs_rise = !hs_q && gate_hs;
  wire       ls_rise = !ls_q && gate_ls;
  wire [8:0] hs_age = hs_fall ? 9'd0 : (hs_age_q == 9'd511) ? 9'd511 : hs_age_q + 9'd1;
  wire [8:0] ls_age = ls_fall ? 9'd0 : (ls_age_q == 9'd511) ? 9'd511 : ls_age_q + 9'd1;
  wire [4:0] hs_off_fine = hs_fall ? fine_hs : hs_off_fine_q;
  wire [4:0] ls_off_fine = ls_fall ? fine_ls : ls_off_fine_q;
  wire       hs_seen = ls_fall ? gate_hs : (hs_seen_q || gate_hs);

  wire signed [15:0] gap_lh = $signed({2'b00, ls_age, 5'd0}) + $signed({11'd0, fine_hs}) -
      $signed({11'd0, ls_off_fine});
  wire signed [15:0] gap_hl = $signed({2'b00, hs_age, 5'd0}) + $signed({11'd0, fine_ls}) -
      $signed({11'd0, hs_off_fine});

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_lh_q     <= 8'd0;
      pend_hl_q     <= 8'd0;
      cur_lh_q      <= 8'd0;
      cur_hl_q      <= 8'd0;
      primed_q      <= 1'b0;
      hs_q          <= 1'b0;
      ls_q          <= 1'b0;
      hs_age_q      <= 9'd0;
      ls_age_q      <= 9'd0;
      hs_off_fine_q <= 5'd0;
      ls_off_fine_q <= 5'd0;
      hs_seen_q     <= 1'b0;
    end else begin
      primed_q      <= primed_q || latch;
      pend_lh_q     <= pend_lh;
      pend_hl_q     <= pend_hl;
      cur_lh_q      <= cur_lh;
      cur_hl_q      <= cur_hl;
      hs_q          <= gate_hs;
      ls_q          <= gate_ls;
      hs_age_q      <= hs_age;
      ls_age_q      <= ls_age;
      hs_off_fine_q <= hs_off_fine;
      ls_off_fine_q <= ls_off_fine;
      hs_seen_q     <= hs_seen;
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
      assert (state <= DEAD_HL);
      assert (gate_hs == (state == HS_ON) && gate_ls == (state == LS_ON));
      assert (countdown <= 3'd4);
      assert (hs_idle == ((hs_age > 9'd15) ? 4'd15 : hs_age[3:0]));
      assert (hs_idle_fine == hs_off_fine);
      if (u_phase.pending_q || state != OFF) assert (primed_q);
      assert (pend_lh_q <= dt_lh_s1 && pend_hl_q <= dt_hl_s1);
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
        assert (cur_dt_hl >= cur_hl && cur_dt_hl <= DT_MAX);
      end
      if (state == DEAD_LH) begin
        assert (age < {5'd0, cur_hs_on[8:5]});
        assert (ls_age >= age);
        assert (lh_planned >= $signed({10'd0, cur_lh}));
      end
      if (state == HS_ON) assert (age < cur_hs_off[13:5]);
      if (state == DEAD_HL) begin
        assert (age < cur_ls_on[13:5]);
        assert (hs_age <= age);
        assert (hl_planned >= $signed({10'd0, cur_hl}));
        assert (cur_ls_on <= 14'd10751);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @* begin
    if (rst_n && !first_q) begin
      assert (floor_lh <= DT_MAX && floor_hl <= DT_MAX);
      assert (live_lh <= DT_MAX && live_lh >= low_limit(floor_lh));
      assert (live_hl <= DT_MAX && live_hl >= low_limit(floor_hl));
      assert (!(gate_hs && gate_ls));
      if (hs_rise) assert (gap_lh >= $signed({8'd0, cur_lh}));
      if (ls_rise && hs_seen_q) assert (gap_hl >= $signed({8'd0, cur_hl}));
    end
  end

endmodule
