// =============================================================================
// fv_offset_bound.sv : first start on a new offset within 971 cycles
// =============================================================================

module fv_offset_bound #(
    parameter integer RAILS = 1,
    parameter integer PHASE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [RAILS*14-1:0] duty,
    input wire [        59:0] trim,
    input wire [        47:0] dt_lh,
    input wire [        47:0] dt_hl,
    input wire [        47:0] floor_lh,
    input wire [        47:0] floor_hl,
    input wire [         5:0] phase_on,
    input wire [   RAILS-1:0] all_off,
    input wire [   RAILS-1:0] crowbar,
    input wire [         5:0] oc_cut,
    input wire [         7:0] min_pulse,
    input wire [         7:0] err_adv,
    input wire [         7:0] iph_lead
);

  localparam integer PHASES = 6;
  localparam integer FULL_A = (RAILS == 2) ? 4 : 6;
  localparam integer PERIOD = 10240;
  localparam integer SHIFT_B = 1280;
  localparam [9:0] START_BOUND = 10'd971;
  localparam [7:0] DT_MAX = 8'd205;
  localparam [7:0] HARD_FLOOR = 8'd10;
  localparam [2:0] OFF = 3'd0;
  localparam [2:0] LS_ON = 3'd1;
  localparam [2:0] DEAD_LH = 3'd2;
  localparam [2:0] HS_ON = 3'd3;
  localparam [2:0] DEAD_HL = 3'd4;

  localparam integer RAIL = ((RAILS == 2) && (PHASE >= FULL_A)) ? 1 : 0;
  localparam integer RANK = RAIL ? PHASE - FULL_A : PHASE;
  localparam integer SHIFT = RAIL ? SHIFT_B : 0;
  localparam integer FULL = (RAILS == 1) ? 6 : (RAIL ? 2 : 4);
  localparam [5:0] RAIL_MASK = (RAILS == 1) ? 6'b111111 : (RAIL ? 6'b110000 : 6'b001111);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [ 8:0] cnt;
  wire [ 5:0] gate_hs;
  wire [ 5:0] gate_ls;
  wire [29:0] fine_ls;
  wire [ 5:0] start;
  wire [ 5:0] latch;

  bvr_dpwm #(
      .RAILS(RAILS)
  ) u_dpwm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bvr_comp_duty_i     (duty),
      .bvr_prot_trim_i     (trim),
      .bvr_opt_dt_lh_i     (dt_lh),
      .bvr_opt_dt_hl_i     (dt_hl),
      .bvr_opt_floor_lh_i  (floor_lh),
      .bvr_opt_floor_hl_i  (floor_hl),
      .bvr_seq_phase_on_i  (phase_on),
      .bvr_seq_all_off_i   (all_off),
      .bvr_seq_crowbar_i   (crowbar),
      .bvr_prot_oc_cut_i   (oc_cut),
      .bvr_regs_min_pulse_i(min_pulse),
      .bvr_regs_err_adv_i  (err_adv),
      .bvr_regs_iph_lead_i (iph_lead),
      .bvr_dpwm_period_o   (),
      .bvr_dpwm_cnt_o      (cnt),
      .bvr_dpwm_gate_hs_o  (gate_hs),
      .bvr_dpwm_gate_ls_o  (gate_ls),
      .bvr_dpwm_fine_hs_o  (),
      .bvr_dpwm_fine_ls_o  (fine_ls),
      .bvr_dpwm_err_req_o  (),
      .bvr_dpwm_iph_req_o  (),
      .bvr_dpwm_iph_pre_o  (),
      .bvr_dpwm_vi_req_o   (),
      .bvr_dpwm_start_o    (start),
      .bvr_dpwm_latch_o    (latch),
      .bvr_dpwm_state_o    ()
  );

  // ---------------------------------------------------------------------------
  // Start in reset, active phases lowest-numbered in each rail
  // ---------------------------------------------------------------------------
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  integer p;

  always @* begin
    if (first_q) assume (!rst_n);
    for (p = 1; p < PHASES; p = p + 1) begin
      if (p != FULL_A) assume (!phase_on[p] || phase_on[p-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // New offset of the phase
  // ---------------------------------------------------------------------------
  wire [5:0] rail_on = phase_on & RAIL_MASK;
  wire [2:0] count = rail_on[0] + rail_on[1] + rail_on[2] + rail_on[3] + rail_on[4] + rail_on[5];
  reg  [13:0] offset;
  integer n;

  always @* begin
    offset = 14'd0;
    for (n = 1; n <= PHASES; n = n + 1) begin
      if (count == n) offset = (2 * RANK * PERIOD + n) / (2 * n) + SHIFT;
    end
  end

  // Offsets this rank can hold, with the reset target
  function automatic in_table(input [13:0] tick);
    integer m;
    begin
      in_table = (tick == 14'd0);
      for (m = 1; m <= FULL; m = m + 1) begin
        if (m > RANK && tick == (2 * RANK * PERIOD + m) / (2 * m) + SHIFT) in_table = 1'b1;
      end
    end
  endfunction

  function automatic [8:0] cnt_add(input [8:0] base, input [8:0] step);
    reg [9:0] sum;
    begin
      sum = {1'b0, base} + {1'b0, step};
      cnt_add = (sum >= 10'd320) ? sum[8:0] - 9'd320 : sum[8:0];
    end
  endfunction

  wire [8:0] coarse = offset[13:5];
  wire [4:0] fine = offset[4:0];
  wire [8:0] cnt_next = (cnt == 9'd319) ? 9'd0 : cnt + 9'd1;
  wire [8:0] latch_cnt = (coarse >= 9'd5) ? coarse - 9'd5 : coarse + 9'd315;

  // Cycles to the next slot, the next cycle whose count is the new coarse offset
  wire [9:0] gap = (coarse > cnt) ? {1'b0, coarse - cnt} : {1'b0, coarse} + 10'd320 - {1'b0, cnt};

  // ---------------------------------------------------------------------------
  // Watch, as in the offset checker
  // ---------------------------------------------------------------------------
  // A change of the rail's phase set opens the watch. A fault response
  // (all-off or crowbar of the rail), an overcurrent cut of the phase, the
  // phase being shed, a further change or the first start on the new offset
  // closes it, so these are the proof's only exceptions. The checker also
  // closes the watch outside SOFT_START and REGULATE. The rail state is not an
  // input of the DPWM, so the proof covers every rail state, and a change may
  // come in any cycle, not only at a period boundary.
  reg  [5:0] phase_on_q;
  reg        ls_q;
  reg        watch_q;
  reg  [9:0] wait_q;

  wire       set_change = ((phase_on ^ phase_on_q) & RAIL_MASK) != 6'd0;
  wire       upset = all_off[RAIL] || crowbar[RAIL] || oc_cut[PHASE] || !phase_on[PHASE];
  wire       on_offset = start[PHASE] && ls_q && !gate_ls[PHASE] &&
                         ({cnt, fine_ls[PHASE*5+:5]} == offset);
  wire       live = rst_n && !first_q && watch_q && !set_change && !upset;

  always @(posedge clk) begin
    phase_on_q <= phase_on;
    ls_q       <= gate_ls[PHASE];
    if (!rst_n) begin
      watch_q <= 1'b0;
      wait_q  <= 10'd0;
    end else if (set_change) begin
      watch_q <= !upset;
      wait_q  <= 10'd1;
    end else begin
      watch_q <= watch_q && !upset && !on_offset;
      if (wait_q < START_BOUND) wait_q <= wait_q + 10'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  always @* begin
    if (live && !on_offset) assert (wait_q < START_BOUND);
  end

  // ---------------------------------------------------------------------------
  // Scheduler state
  // ---------------------------------------------------------------------------
  wire [ 2:0] state = u_dpwm.g_phase[PHASE].u_phase.state_q;
  wire [ 2:0] state_d = u_dpwm.g_phase[PHASE].u_phase.state_d;
  wire [ 2:0] countdown = u_dpwm.g_phase[PHASE].u_phase.countdown_q;
  wire        pending = u_dpwm.g_phase[PHASE].u_phase.pending_q;
  wire        late = u_dpwm.g_phase[PHASE].u_phase.late_q;
  wire        skip = u_dpwm.g_phase[PHASE].u_phase.skip_q;
  wire        hold = u_dpwm.g_phase[PHASE].u_phase.hl_hold_q;
  wire        load = u_dpwm.g_phase[PHASE].u_phase.load_d;
  wire        cut = u_dpwm.g_phase[PHASE].u_phase.cut;
  wire [ 8:0] age = u_dpwm.g_phase[PHASE].u_phase.age_q;
  wire [ 3:0] ls_age = u_dpwm.g_phase[PHASE].u_phase.ls_age_q;
  wire [ 8:0] ls_min = u_dpwm.g_phase[PHASE].u_phase.ls_min_q;
  wire [ 3:0] hs_idle = u_dpwm.g_phase[PHASE].u_phase.hs_idle_q;
  wire [ 4:0] hs_off_fine = u_dpwm.g_phase[PHASE].u_phase.hs_off_fine_q;
  wire [ 4:0] fine_s1 = u_dpwm.g_phase[PHASE].u_phase.fine_s1;
  wire        on_s1 = u_dpwm.g_phase[PHASE].u_phase.on_s1;
  wire [ 7:0] dt_lh_s1 = u_dpwm.g_phase[PHASE].u_phase.dt_lh_s1;
  wire [ 7:0] dt_hl_s1 = u_dpwm.g_phase[PHASE].u_phase.dt_hl_s1;
  wire [ 8:0] min_on_s1 = u_dpwm.g_phase[PHASE].u_phase.min_on_s1;
  wire [ 8:0] t_hs_on_s2 = u_dpwm.g_phase[PHASE].u_phase.t_hs_on_s2;
  wire [ 9:0] t_dead_s2 = u_dpwm.g_phase[PHASE].u_phase.t_dead_s2;
  wire [13:0] duty_max_s2 = u_dpwm.g_phase[PHASE].u_phase.duty_max_s2;
  wire [14:0] duty_low_s2 = u_dpwm.g_phase[PHASE].u_phase.duty_low_s2;
  wire [13:0] duty_s3 = u_dpwm.g_phase[PHASE].u_phase.duty_s3;
  wire [13:0] t_hs_off_s4 = u_dpwm.g_phase[PHASE].u_phase.t_hs_off_s4;
  wire [13:0] t_ls_on_s4 = u_dpwm.g_phase[PHASE].u_phase.t_ls_on_s4;
  wire [ 8:0] cur_hs_on = u_dpwm.g_phase[PHASE].u_phase.cur_hs_on_q;
  wire [13:0] cur_hs_off = u_dpwm.g_phase[PHASE].u_phase.cur_hs_off_q;
  wire [13:0] cur_ls_on = u_dpwm.g_phase[PHASE].u_phase.cur_ls_on_q;
  wire [ 7:0] cur_dt_hl = u_dpwm.g_phase[PHASE].u_phase.cur_dt_hl_q;
  wire [ 8:0] cur_min_on = u_dpwm.g_phase[PHASE].u_phase.cur_min_on_q;
  wire [13:0] target = u_dpwm.g_phase[PHASE].target_q;
  wire [ 8:0] latch_cyc = u_dpwm.g_phase[PHASE].latch_cyc_q;
  wire [ 4:0] latch_fine = u_dpwm.g_phase[PHASE].latch_fine_q;
  wire        latch_due = u_dpwm.g_phase[PHASE].latch_due_q;
  wire [ 4:0] due_fine = u_dpwm.g_phase[PHASE].due_fine_q;
  wire [ 7:0] hl_due = {3'd0, hs_off_fine} + cur_dt_hl;
  wire [ 4:0] hl_due_cycle = {2'd0, hl_due[7:5]};
  wire        running = (state == DEAD_LH) || (state == HS_ON) || (state == DEAD_HL);

  // ---------------------------------------------------------------------------
  // Cycle history
  // ---------------------------------------------------------------------------
  // A cycle keeps the fine code and count of its start. LS is planned when it
  // came on at its scheduled edge, not through a cut or a DT_HL hold.
  reg        boot_q;
  reg        primed_q;
  reg  [4:0] cycle_fine_q;
  reg  [8:0] cycle_cnt_q;
  reg        cycle_late_q;
  reg        cycle_in_watch_q;
  reg  [9:0] cycle_wait_q;
  reg        ls_planned_q;
  reg  [3:0] rail_stable_q;

  wire       aged = (running && !hold) || (state == LS_ON && ls_planned_q);
  wire [8:0] age_cnt = cnt_add(cycle_cnt_q, age);

  always @(posedge clk) boot_q <= rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      primed_q         <= 1'b0;
      cycle_fine_q     <= 5'd0;
      cycle_cnt_q      <= 9'd0;
      cycle_late_q     <= 1'b0;
      cycle_in_watch_q <= 1'b0;
      cycle_wait_q     <= 10'd0;
      ls_planned_q     <= 1'b0;
    end else begin
      primed_q <= primed_q || latch[PHASE];
      if (state != LS_ON && state_d == LS_ON)
        ls_planned_q <= (state == DEAD_HL) || (state == HS_ON && !cut);
      if (set_change) cycle_in_watch_q <= 1'b0;
      if (load) begin
        cycle_fine_q     <= fine_s1;
        cycle_cnt_q      <= cnt_next;
        cycle_late_q     <= (countdown == 3'd0);
        cycle_in_watch_q <= 1'b1;
        cycle_wait_q     <= set_change ? 10'd1 : (wait_q < START_BOUND) ? wait_q + 10'd1 : wait_q;
      end
    end
  end

  // Reset is released one cycle later in the offset pipeline than a change
  always @(posedge clk) begin
    if (!rst_n || !boot_q || set_change) rail_stable_q <= 4'd0;
    else if (rail_stable_q != 4'd15) rail_stable_q <= rail_stable_q + 4'd1;
  end

  // ---------------------------------------------------------------------------
  // Slots still needed
  // ---------------------------------------------------------------------------
  // At each slot the phase starts on its offset, starts from OFF, keeps LS
  // on, delays its start, or misses the latch behind an earlier start.
  // slots_left bounds the slots still needed from the present state, and the
  // deadline adds one period for each slot after the next. A start is counted
  // only at a slot, so the deadline must never pass the bound.

  // True when a start decision made cycles - 1 cycles from now would pass for
  // fine code f
  function automatic start_ready(input [10:0] cycles, input [4:0] f);
    reg [11:0] ls_span;
    reg [ 3:0] ls_at;
    reg [16:0] tick_at;
    begin
      ls_span = {8'd0, ls_age} + {1'b0, cycles};
      ls_at   = (ls_span > 12'd15) ? 4'd15 : ls_span[3:0];
      tick_at = {1'b0, {3'd0, age} + {1'b0, cycles}, 5'd0} + {12'd0, f};
      case (state)
        OFF:     start_ready = 1'b1;
        LS_ON:   start_ready = ({ls_at, f} >= ls_min);
        default: start_ready = hold ? (cycles >= 11'd17) :
                               (tick_at >= {3'd0, cur_ls_on} + {8'd0, cur_min_on});
      endcase
    end
  endfunction

  wire [10:0] slot = {1'b0, gap};
  wire        slot_free = (!pending && gap >= 10'd5) ||
                          (pending && {7'd0, countdown} == gap && fine_s1 == fine && on_s1);
  reg  [ 2:0] slots_left;

  always @* begin
    if (slot_free) begin
      if (state == OFF || skip) slots_left = 3'd2;
      else if (start_ready(slot, fine)) slots_left = 3'd1;
      else if (late) slots_left = 3'd2;
      else slots_left = 3'd3;
    end else if (pending && countdown == 3'd0) begin
      if (gap >= 10'd6 && start_ready(slot - 11'd5, fine_s1))
        slots_left = (skip && on_s1) ? 3'd1 : 3'd2;
      else if (start_ready(slot + 11'd315, fine_s1)) slots_left = (skip && on_s1) ? 3'd2 : 3'd3;
      else slots_left = 3'd4;
    end else if (pending) begin
      if ({7'd0, countdown} + 10'd5 <= gap) slots_left = 3'd3;
      else slots_left = 3'd4;
    end else begin
      if (state == OFF || skip) slots_left = 3'd3;
      else if (start_ready(slot + 11'd320, fine)) slots_left = 3'd2;
      else if (late) slots_left = 3'd3;
      else slots_left = 3'd4;
    end
  end

  wire [11:0] deadline = {2'd0, wait_q} + {2'd0, gap} + 12'd320 * ({9'd0, slots_left} - 12'd1);

  always @* begin
    if (live && !on_offset && wait_q >= 10'd3) assert (deadline <= {2'd0, START_BOUND});
  end

  // ---------------------------------------------------------------------------
  // Invariants of the pipeline, offsets and watch
  // ---------------------------------------------------------------------------
  // Proved with the property, they close the induction step.
  always @* begin
    if (rst_n && !first_q) begin
      assert (state <= DEAD_HL);
      assert (gate_hs[PHASE] == (state == HS_ON) && gate_ls[PHASE] == (state == LS_ON));
      assert (countdown <= 3'd4);
      assert (cnt < 9'd320);
      if (pending || state != OFF) assert (primed_q);
      if (primed_q) begin
        assert (dt_lh_s1 >= HARD_FLOOR && dt_lh_s1 <= DT_MAX);
        assert (dt_hl_s1 >= HARD_FLOOR && dt_hl_s1 <= DT_MAX);
        assert (min_on_s1 >= 9'd32 && min_on_s1 <= 9'd287);
      end
      if (primed_q && countdown <= 3'd3) begin
        assert (t_hs_on_s2 == {4'd0, fine_s1} + {1'b0, dt_lh_s1});
        assert (t_dead_s2 == {5'd0, fine_s1} + {2'd0, dt_lh_s1} + {2'd0, dt_hl_s1});
        assert (duty_max_s2 == 14'd10240 - {6'd0, dt_lh_s1} - {6'd0, dt_hl_s1} -
                {5'd0, min_on_s1});
        assert (duty_low_s2 >= {6'd0, min_on_s1});
      end
      if (primed_q && countdown <= 3'd2) begin
        assert (duty_s3 >= {5'd0, min_on_s1} && duty_s3 <= duty_max_s2);
      end
      if (primed_q && countdown <= 3'd1) begin
        assert (t_hs_off_s4 == {5'd0, t_hs_on_s2} + duty_s3);
        assert (t_ls_on_s4 == {4'd0, t_dead_s2} + duty_s3);
      end

      // Offsets in flight
      assert (in_table(target));
      assert (latch_cyc < 9'd320);
      if (boot_q) assert (in_table({cnt_add(latch_cyc, 9'd5), latch_fine}));
      if (!boot_q) assert (latch_cyc == 9'd0 && !latch_due && cnt == 9'd0);
      if (latch_due) assert (in_table({cnt_add(cnt, 9'd5), due_fine}));
      if (pending && countdown != 3'd0)
        assert (in_table({cnt_add(cnt, {6'd0, countdown}), fine_s1}));

      // Pending, delayed and skipped starts
      if (pending && countdown == 3'd0) assert (state != OFF && !late);
      if (skip) assert (state == LS_ON);
      if (pending && countdown != 3'd0 && running && !hold)
        assert ({1'b0, age} + {7'd0, countdown} >= 10'd5);
      if (hold) assert (state == DEAD_LH && {1'b0, hs_idle} < hl_due_cycle);

      // Cycles and starts during the watch
      if (live && pending && countdown != 3'd0 && wait_q + {7'd0, countdown} >= 10'd8)
        assert ({7'd0, countdown} == gap && fine_s1 == fine && on_s1);
      if (live && cycle_in_watch_q && cycle_wait_q >= 10'd3 && cycle_late_q && !late && state != OFF)
        assert ({1'b0, age} + gap >= 10'd321);
      if (live && cycle_in_watch_q) assert (cycle_wait_q <= wait_q && cycle_wait_q != 10'd0);
      if (live && aged && !cycle_in_watch_q) assert (age == 9'd511 || {1'b0, age} >= wait_q);
      if (live && aged && cycle_in_watch_q) begin
        assert ({1'b0, age} == ((wait_q - cycle_wait_q > 10'd511) ? 10'd511 : wait_q - cycle_wait_q));
        if (cycle_wait_q >= 10'd8 && !cycle_late_q)
          assert (cycle_cnt_q == coarse && cycle_fine_q == fine);
      end
      if (live && state == LS_ON && !ls_planned_q) begin
        assert (!cycle_in_watch_q);
        assert ({6'd0, ls_age} >= ((wait_q > 10'd23) ? 10'd15 :
                                   (wait_q < 10'd8) ? 10'd0 : wait_q - 10'd8));
      end
      if (live && hold) assert (wait_q <= {6'd0, hs_idle} && !cycle_in_watch_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the running cycle
  // ---------------------------------------------------------------------------
  always @* begin
    if (rst_n && !first_q) begin
      if (primed_q && (running || state == LS_ON)) begin
        assert (cur_dt_hl >= HARD_FLOOR && cur_dt_hl <= DT_MAX);
        assert (cur_min_on >= 9'd32 && cur_min_on <= 9'd287);
      end
      if (state == LS_ON) assert (ls_min <= 9'd318);
      if (late) assert (cycle_late_q);
      if (aged) assert (cur_ls_on[13:5] > {4'd0, cur_hs_on[8:5]});
      if (state == LS_ON && ls_planned_q) begin
        assert (ls_min == cur_min_on + {4'd0, cur_ls_on[4:0]});
        assert (age >= {5'd0, cur_ls_on[13:5]});
        assert (ls_age == ((age - {5'd0, cur_ls_on[13:5]} > 9'd15) ? 4'd15 :
                           age[3:0] - cur_ls_on[8:5]));
        assert ({1'b0, cur_ls_on} + {6'd0, cur_min_on} <= {10'd0, cycle_fine_q} + 15'd10240);
      end
      if (running) begin
        assert (cur_hs_on >= {4'd0, cycle_fine_q} + {1'b0, HARD_FLOOR});
        assert (cur_hs_on <= {4'd0, cycle_fine_q} + {1'b0, DT_MAX});
        assert (cur_hs_off >= {5'd0, cur_hs_on} + 14'd32);
        assert (cur_hs_off <= 14'd10271);
        assert ({1'b0, cur_ls_on} + {6'd0, cur_min_on} <= {10'd0, cycle_fine_q} + 15'd10240);
        if (state != DEAD_HL)
          assert ({1'b0, cur_ls_on} == {1'b0, cur_hs_off} + {7'd0, cur_dt_hl});
        if (state == DEAD_LH && !hold) assert (age < {5'd0, cur_hs_on[8:5]});
        if (state == HS_ON) assert (age < cur_hs_off[13:5]);
        if (state == DEAD_HL) assert (age < cur_ls_on[13:5]);
        if (state != DEAD_LH) assert (age >= {5'd0, cur_hs_on[8:5]});
        if (!hold) begin
          assert (cycle_cnt_q < 9'd320);
          assert (cnt == age_cnt);
          if (!cycle_late_q) assert (in_table({cycle_cnt_q, cycle_fine_q}));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the latch schedule
  // ---------------------------------------------------------------------------
  // The latch decision follows a new phase set 3 cycles after it.
  always @* begin
    if (rst_n && !first_q && rail_stable_q >= 4'd2 && !set_change && phase_on[PHASE]) begin
      assert (latch_due == (cnt == latch_cnt));
      assert (due_fine == fine);
    end
    if (live) begin
      assert (wait_q != 10'd0);
      assert (rail_stable_q == ((wait_q > 10'd15) ? 4'd15 : wait_q[3:0] - 4'd1));
    end
  end

endmodule
