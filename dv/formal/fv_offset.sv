// =============================================================================
// fv_offset.sv : phase starts at 360/N after every count change
// =============================================================================

module fv_offset #(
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
  localparam [7:0] DT_MAX = 8'd205;
  localparam [7:0] HARD_FLOOR = 8'd10;
  localparam [2:0] OFF = 3'd0;
  localparam [2:0] LS_ON = 3'd1;
  localparam [2:0] DEAD_LH = 3'd2;
  localparam [2:0] HS_ON = 3'd3;
  localparam [2:0] DEAD_HL = 3'd4;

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
  // Changes
  // ---------------------------------------------------------------------------
  // The count is stable once phase_on has held for 8 cycles, which covers the
  // 3 cycles to the latch decision and the 5 from latch to start.
  reg  [5:0] phase_on_q;
  reg  [3:0] stable_q;

  wire       count_change = (phase_on != phase_on_q);

  always @(posedge clk) begin
    phase_on_q <= phase_on;
    if (!rst_n || count_change) stable_q <= 4'd0;
    else if (stable_q != 4'd15) stable_q <= stable_q + 4'd1;
  end

  // Counts of the previous cycle, which the schedule in flight follows
  wire [2:0] count_a = phase_on_q[0] + phase_on_q[1] + phase_on_q[2] + phase_on_q[3] +
      ((RAILS == 2) ? 3'd0 : phase_on_q[4] + phase_on_q[5]);
  wire [2:0] count_b = (RAILS == 2) ? phase_on_q[4] + phase_on_q[5] : 3'd0;

  always @* if (rst_n && !first_q) assert (cnt < 9'd320);

  // ---------------------------------------------------------------------------
  // Per phase
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = PHASE; g <= PHASE; g = g + 1) begin : g_phase
      localparam integer RAIL = ((RAILS == 2) && (g >= FULL_A)) ? 1 : 0;
      localparam integer RANK = RAIL ? g - FULL_A : g;
      localparam integer SHIFT = RAIL ? SHIFT_B : 0;

      // Expected start, round(rank x 10240 / N) plus the rail shift
      wire [2:0] count = RAIL ? count_b : count_a;
      reg [13:0] offset;
      integer n;

      always @* begin
        offset = 14'd0;
        for (n = 1; n <= PHASES; n = n + 1) begin
          if (count == n) offset = (2 * RANK * PERIOD + n) / (2 * n) + SHIFT;
        end
      end

      wire [8:0] coarse = offset[13:5];
      wire [4:0] fine = offset[4:0];
      wire [8:0] latch_cnt = (coarse >= 9'd5) ? coarse - 9'd5 : coarse + 9'd315;
      wire [8:0] since_start = (cnt >= coarse) ? cnt - coarse : cnt + 9'd320 - coarse;

      // Scheduler state
      wire [ 2:0] state = u_dpwm.g_phase[g].u_phase.state_q;
      wire [ 2:0] countdown = u_dpwm.g_phase[g].u_phase.countdown_q;
      wire        pending = u_dpwm.g_phase[g].u_phase.pending_q;
      wire [ 8:0] age = u_dpwm.g_phase[g].u_phase.age_q;
      wire [ 3:0] ls_age = u_dpwm.g_phase[g].u_phase.ls_age_q;
      wire [ 8:0] ls_min = u_dpwm.g_phase[g].u_phase.ls_min_q;
      wire [ 4:0] fine_s1 = u_dpwm.g_phase[g].u_phase.fine_s1;
      wire [ 7:0] dt_lh_s1 = u_dpwm.g_phase[g].u_phase.dt_lh_s1;
      wire [ 7:0] dt_hl_s1 = u_dpwm.g_phase[g].u_phase.dt_hl_s1;
      wire [ 8:0] min_on_s1 = u_dpwm.g_phase[g].u_phase.min_on_s1;
      wire [ 8:0] t_hs_on_s2 = u_dpwm.g_phase[g].u_phase.t_hs_on_s2;
      wire [ 9:0] t_dead_s2 = u_dpwm.g_phase[g].u_phase.t_dead_s2;
      wire [13:0] duty_max_s2 = u_dpwm.g_phase[g].u_phase.duty_max_s2;
      wire [14:0] duty_low_s2 = u_dpwm.g_phase[g].u_phase.duty_low_s2;
      wire [13:0] duty_s3 = u_dpwm.g_phase[g].u_phase.duty_s3;
      wire [13:0] t_hs_off_s4 = u_dpwm.g_phase[g].u_phase.t_hs_off_s4;
      wire [13:0] t_ls_on_s4 = u_dpwm.g_phase[g].u_phase.t_ls_on_s4;
      wire [ 8:0] cur_hs_on = u_dpwm.g_phase[g].u_phase.cur_hs_on_q;
      wire [13:0] cur_hs_off = u_dpwm.g_phase[g].u_phase.cur_hs_off_q;
      wire [13:0] cur_ls_on = u_dpwm.g_phase[g].u_phase.cur_ls_on_q;
      wire [ 7:0] cur_dt_hl = u_dpwm.g_phase[g].u_phase.cur_dt_hl_q;
      wire [ 8:0] cur_min_on = u_dpwm.g_phase[g].u_phase.cur_min_on_q;
      wire [ 8:0] hs_on_cycle = {5'd0, cur_hs_on[8:5]};
      wire [ 8:0] hs_off_cycle = cur_hs_off[13:5];
      wire [ 8:0] ls_on_cycle = cur_ls_on[13:5];
      wire [ 8:0] ls_since = since_start - ls_on_cycle;

      // Settled from an on-offset start latched on the new count until the
      // next change, fault response or cut
      wire      disturb = count_change || all_off[RAIL] || crowbar[RAIL] || oc_cut[g];
      reg       settled_q;
      reg       primed_q;
      reg [3:0] calm_q;

      wire      on_offset = phase_on_q[g] && start[g] && (cnt == coarse) &&
                            (fine_ls[g*5+:5] == fine) && (state != OFF) &&
                            (fine_s1 == fine);
      wire      calm = (stable_q >= 4'd8) && (calm_q >= 4'd8);

      always @(posedge clk) begin
        if (!rst_n) begin
          settled_q <= 1'b0;
          primed_q  <= 1'b0;
        end else begin
          settled_q <= !disturb && (settled_q || (on_offset && calm));
          primed_q  <= primed_q || latch[g];
        end
        if (!rst_n || disturb) calm_q <= 4'd0;
        else if (calm_q != 4'd15) calm_q <= calm_q + 4'd1;
      end

      // -----------------------------------------------------------------------
      // Properties
      // -----------------------------------------------------------------------
      // The latch decision follows a new count 3 cycles after it, and a
      // settled phase starts on its offset in every period. The time to the
      // first on-offset start is proved in fv_offset_bound.sv.
      always @* begin
        if (rst_n && !first_q) begin
          if (stable_q >= 4'd3 && phase_on_q[g]) begin
            assert (u_dpwm.g_phase[g].latch_due_q == (cnt == latch_cnt));
            assert (u_dpwm.g_phase[g].due_fine_q == fine);
          end
          if (settled_q && !disturb) begin
            assert (start[g] == (cnt == coarse));
            if (start[g]) assert (fine_ls[g*5+:5] == fine);
          end
        end
      end

      // -----------------------------------------------------------------------
      // Invariants of the scheduler
      // -----------------------------------------------------------------------
      // Proved with the properties, they close the induction step. A settled
      // phase is in the gate state its age in the period gives.
      reg  [ 2:0] planned;

      always @* begin
        if (since_start < hs_on_cycle) planned = DEAD_LH;
        else if (since_start < hs_off_cycle) planned = HS_ON;
        else if (since_start < ls_on_cycle) planned = DEAD_HL;
        else planned = LS_ON;
      end

      always @* begin
        if (rst_n && !first_q) begin
          assert (state <= DEAD_HL);
          assert (gate_hs[g] == (state == HS_ON) && gate_ls[g] == (state == LS_ON));
          assert (countdown <= 3'd4);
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

          if (settled_q) begin
            assert (phase_on_q[g] && stable_q >= 4'd8);
            assert (u_dpwm.g_phase[g].target_q == offset);
            assert (u_dpwm.g_phase[g].latch_fine_q == fine);
            assert (u_dpwm.g_phase[g].due_fine_q == fine);
            assert (pending == (since_start >= 9'd316));
            assert (countdown == (pending ? 9'd320 - since_start : 9'd0));
            assert (fine_s1 == fine && u_dpwm.g_phase[g].u_phase.on_s1);
            assert (!u_dpwm.g_phase[g].u_phase.skip_q);
            assert (age == since_start);
            assert (state == planned);
            assert (cur_hs_on >= {4'd0, fine} + {1'b0, HARD_FLOOR});
            assert (cur_hs_on <= {4'd0, fine} + {1'b0, DT_MAX});
            assert (cur_hs_off >= {5'd0, cur_hs_on} + 14'd32);
            assert (cur_hs_off <= 14'd10271 && cur_ls_on == cur_hs_off + {6'd0, cur_dt_hl});
            assert (cur_dt_hl >= HARD_FLOOR && cur_dt_hl <= DT_MAX);
            assert (cur_min_on >= 9'd32 && cur_min_on <= 9'd287);
            assert ({1'b0, cur_ls_on} + {6'd0, cur_min_on} <= {10'd0, fine} + 15'd10240);
            if (state == LS_ON) begin
              assert (ls_age == ((ls_since > 9'd15) ? 4'd15 : ls_since[3:0]));
              assert (ls_min == cur_min_on + {4'd0, cur_ls_on[4:0]});
            end
          end
        end
      end
    end
  endgenerate

endmodule
