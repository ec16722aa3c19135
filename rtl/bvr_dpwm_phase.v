// =============================================================================
// bvr_dpwm_phase.v : per-phase edge pipeline and gate scheduler
// =============================================================================

module bvr_dpwm_phase #(
    parameter integer L_LATCH = 5
) (
    input wire clk,
    input wire rst_n,

    // Schedule from the period counter
    input wire       latch_due_i,
    input wire [4:0] latch_fine_i,
    input wire       pre_soon_i,

    // Phase control
    input wire phase_on_i,
    input wire all_off_i,
    input wire crowbar_i,
    input wire oc_cut_i,

    // Cycle inputs
    input wire [13:0] duty_i,
    input wire [ 9:0] trim_i,
    input wire [ 7:0] dt_lh_i,
    input wire [ 7:0] dt_hl_i,
    input wire [ 7:0] floor_lh_i,
    input wire [ 7:0] floor_hl_i,
    input wire [ 7:0] min_pulse_i,

    // Gates and events
    output wire       gate_hs_o,
    output wire       gate_ls_o,
    output wire [4:0] fine_hs_o,
    output wire [4:0] fine_ls_o,
    output wire [2:0] state_o,
    output wire       start_o,
    output wire       latch_o,
    output wire       iph_req_o,
    output wire       iph_pre_o
);

  `include "bvr_defs.vh"

  // ---------------------------------------------------------------------------
  // Local widths
  // ---------------------------------------------------------------------------
  localparam integer AGE_W = 9;
  localparam integer LS_AGE_W = 4;
  localparam integer HS_IDLE_W = 4;
  localparam integer SHORT_W = 9;
  localparam integer COUNT_W = 3;
  localparam integer DUTY_RAW_W = 16;
  localparam integer DUTY_LOW_W = 15;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [LS_AGE_W-1:0] LS_AGE_MAX = {LS_AGE_W{1'b1}};
  localparam [HS_IDLE_W-1:0] HS_IDLE_MAX = {HS_IDLE_W{1'b1}};
  // Reset holds HS low for at least one cycle, so the count leaves reset at one
  localparam [HS_IDLE_W-1:0] HS_IDLE_RESET = 4'd1;
  localparam [COUNT_W-1:0] COUNT_LOAD = L_LATCH[COUNT_W-1:0] - 1'b1;
  localparam [SHORT_W-1:0] MIN_ON_BASE = 9'd32;

  // ---------------------------------------------------------------------------
  // Latch acceptance
  // ---------------------------------------------------------------------------
  reg [2:0] state_q;
  reg pending_q;
  reg [COUNT_W-1:0] countdown_q;

  wire       accept = latch_due_i && !pending_q && !all_off_i && !crowbar_i &&
                      ((state_q != BVR_PH_OFF) || phase_on_i);

  // ---------------------------------------------------------------------------
  // Stage 1: snapshot of effective dead times and raw duty
  // ---------------------------------------------------------------------------
  // Later stages read the earlier registers directly, because a snapshot is
  // held from its latch until after its start.
  function automatic [BVR_DT_W-1:0] dt_effective;
    input [BVR_DT_W-1:0] command;
    input [BVR_DT_W-1:0] floor;
    reg [BVR_DT_W-1:0] larger;
    begin
      larger = (command > floor) ? command : floor;
      if (larger < BVR_DT_HARD_FLOOR[BVR_DT_W-1:0]) larger = BVR_DT_HARD_FLOOR[BVR_DT_W-1:0];
      if (larger > BVR_DT_MAX[BVR_DT_W-1:0]) larger = BVR_DT_MAX[BVR_DT_W-1:0];
      dt_effective = larger;
    end
  endfunction

  wire signed [DUTY_RAW_W-1:0] duty_raw = $signed(
      {2'b00, duty_i}
  ) + $signed(
      {{(DUTY_RAW_W - BVR_TRIM_W) {trim_i[BVR_TRIM_W-1]}}, trim_i}
  );

  reg [BVR_DT_W-1:0] dt_lh_s1;
  reg [BVR_DT_W-1:0] dt_hl_s1;
  reg signed [DUTY_RAW_W-1:0] duty_raw_s1;
  reg [SHORT_W-1:0] min_on_s1;
  reg [BVR_FINE_W-1:0] fine_s1;
  reg on_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_lh_s1    <= {BVR_DT_W{1'b0}};
      dt_hl_s1    <= {BVR_DT_W{1'b0}};
      duty_raw_s1 <= {DUTY_RAW_W{1'b0}};
      min_on_s1   <= {SHORT_W{1'b0}};
      fine_s1     <= {BVR_FINE_W{1'b0}};
      on_s1       <= 1'b0;
    end else if (accept) begin
      dt_lh_s1    <= dt_effective(dt_lh_i, floor_lh_i);
      dt_hl_s1    <= dt_effective(dt_hl_i, floor_hl_i);
      duty_raw_s1 <= duty_raw;
      min_on_s1   <= {1'b0, min_pulse_i} + MIN_ON_BASE;
      fine_s1     <= latch_fine_i;
      on_s1       <= phase_on_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: duty limits, lower clamp, HS-on time
  // ---------------------------------------------------------------------------
  wire [BVR_TICK_W-1:0] duty_max = BVR_PERIOD_TICKS[BVR_TICK_W-1:0] -
      ({6'd0, dt_lh_s1} + {6'd0, dt_hl_s1} + {5'd0, min_on_s1});
  wire below_min = duty_raw_s1 < $signed({7'd0, min_on_s1});

  reg [BVR_TICK_W-1:0] duty_max_s2;
  reg [DUTY_LOW_W-1:0] duty_low_s2;
  reg [SHORT_W-1:0] t_hs_on_s2;
  reg [SHORT_W:0] t_dead_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_max_s2 <= {BVR_TICK_W{1'b0}};
      duty_low_s2 <= {DUTY_LOW_W{1'b0}};
      t_hs_on_s2  <= {SHORT_W{1'b0}};
      t_dead_s2   <= {(SHORT_W + 1) {1'b0}};
    end else begin
      duty_max_s2 <= duty_max;
      duty_low_s2 <= below_min ? {6'd0, min_on_s1} : duty_raw_s1[DUTY_LOW_W-1:0];
      t_hs_on_s2  <= {4'd0, fine_s1} + {1'b0, dt_lh_s1};
      t_dead_s2   <= {5'd0, fine_s1} + {2'b00, dt_lh_s1} + {2'b00, dt_hl_s1};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: upper clamp
  // ---------------------------------------------------------------------------
  reg [BVR_TICK_W-1:0] duty_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) duty_s3 <= {BVR_TICK_W{1'b0}};
    else duty_s3 <= (duty_low_s2 > {1'b0, duty_max_s2}) ? duty_max_s2 : duty_low_s2[BVR_TICK_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 4: edge times from the cycle start
  // ---------------------------------------------------------------------------
  // Requests are whole cycles, so the fine part of the mid-pulse time is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BVR_TICK_W-1:0] t_mid = {5'd0, t_hs_on_s2} + {1'b0, duty_s3[BVR_TICK_W-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [BVR_TICK_W-1:0] t_hs_off_s4;
  reg [BVR_TICK_W-1:0] t_ls_on_s4;
  reg [AGE_W-1:0] t_mid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_hs_off_s4 <= {BVR_TICK_W{1'b0}};
      t_ls_on_s4  <= {BVR_TICK_W{1'b0}};
      t_mid_s4    <= {AGE_W{1'b0}};
    end else begin
      t_hs_off_s4 <= {5'd0, t_hs_on_s2} + duty_s3;
      t_ls_on_s4  <= {4'd0, t_dead_s2} + duty_s3;
      t_mid_s4    <= t_mid[BVR_TICK_W-1:BVR_FINE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler state
  // ---------------------------------------------------------------------------
  reg hs_q;
  reg ls_q;
  reg [BVR_FINE_W-1:0] fine_hs_q;
  reg [BVR_FINE_W-1:0] fine_ls_q;
  reg [BVR_FINE_W-1:0] fine_hs_n_q;
  reg [BVR_FINE_W-1:0] fine_ls_n_q;
  reg start_q;
  reg iph_req_q;
  reg iph_pre_q;
  reg [AGE_W-1:0] age_q;
  reg [LS_AGE_W-1:0] ls_age_q;
  reg [SHORT_W-1:0] ls_min_q;
  reg [HS_IDLE_W-1:0] hs_idle_q;
  reg [BVR_FINE_W-1:0] hs_off_fine_q;
  reg hl_hold_q;
  reg skip_q;
  reg late_q;
  reg alive_q;
  reg [SHORT_W-1:0] cur_hs_on_q;
  reg [BVR_TICK_W-1:0] cur_hs_off_q;
  reg [BVR_TICK_W-1:0] cur_ls_on_q;
  reg [AGE_W-1:0] cur_mid_q;
  reg [BVR_DT_W-1:0] cur_dt_hl_q;
  reg [SHORT_W-1:0] cur_min_on_q;

  reg [2:0] state_d;
  reg hs_d;
  reg ls_d;
  reg [BVR_FINE_W-1:0] fine_hs_d;
  reg [BVR_FINE_W-1:0] fine_ls_d;
  reg start_d;
  reg [AGE_W-1:0] age_d;
  reg [LS_AGE_W-1:0] ls_age_d;
  reg [SHORT_W-1:0] ls_min_d;
  reg hl_hold_d;
  reg skip_d;
  reg late_d;
  reg alive_d;
  reg pending_d;
  reg load_d;
  reg mid_d;
  reg [BVR_TICK_W-1:0] cur_ls_on_d;

  // The gate and fine-code flops drive their pins alone, which keeps the pins
  // of a phase within one tick of each other. The scheduler reads the gates
  // from the state, which holds HS high exactly in HS_ON and LS in LS_ON, and
  // the fine codes from a copy of its own. The copy is stored inverted,
  // because synthesis merges flops with the same input.
  wire                  hs_on        = (state_q == BVR_PH_HS_ON);
  wire                  ls_on        = (state_q == BVR_PH_LS_ON);
  wire [BVR_FINE_W-1:0] fine_hs_held = ~fine_hs_n_q;
  wire [BVR_FINE_W-1:0] fine_ls_held = ~fine_ls_n_q;

  wire [AGE_W-1:0] age_inc = (age_q == AGE_MAX) ? age_q : age_q + 1'b1;
  wire [LS_AGE_W-1:0] ls_age_inc = (ls_age_q == LS_AGE_MAX) ? ls_age_q : ls_age_q + 1'b1;
  wire [HS_IDLE_W-1:0] hs_idle_inc = (hs_idle_q == HS_IDLE_MAX) ? hs_idle_q : hs_idle_q + 1'b1;

  // A start keeps the fine code of its offset. When the low side has not yet
  // been on for 32 + MIN_PULSE ticks, the start slips by whole cycles.
  wire ls_min_met = {ls_age_inc, fine_s1} >= ls_min_q;
  wire start_due = pending_q && (countdown_q <= 1);
  wire start_ok   = start_due && !all_off_i && !crowbar_i &&
                    ((state_q == BVR_PH_OFF) || ((state_q == BVR_PH_LS_ON) && ls_min_met));

  // The start after a delayed one is skipped when it cannot go on time, with
  // LS left on. Delaying it as well would keep a phase at full duty off its
  // offset for as long as the duty stays high.
  wire start_skip = start_due && late_q && !start_ok && !all_off_i && !crowbar_i;

  wire cut = oc_cut_i || crowbar_i;
  wire mid_now = alive_q && (age_inc == cur_mid_q);

  // HS off at the next edge, LS on one DT_HL later
  wire [AGE_W-1:0] cut_ls_cycle = age_inc + {{(AGE_W - 3) {1'b0}}, cur_dt_hl_q[7:5]};
  wire cut_ls_now = (cur_dt_hl_q[7:5] == 3'd0);

  // Earliest LS on after the last HS off, counted from that edge
  wire [BVR_DT_W-1:0] hl_due = {3'd0, hs_off_fine_q} + cur_dt_hl_q;
  wire [HS_IDLE_W-1:0] hl_due_cycle = {1'b0, hl_due[BVR_DT_W-1:BVR_FINE_W]};
  wire hl_wait = hs_idle_inc < hl_due_cycle;
  wire hl_due_now = hs_idle_inc == hl_due_cycle;
  wire [BVR_FINE_W-1:0] hl_fine = hl_due_now ? hl_due[BVR_FINE_W-1:0] : {BVR_FINE_W{1'b0}};

  always @* begin
    state_d     = state_q;
    hs_d        = hs_on;
    ls_d        = ls_on;
    fine_hs_d   = fine_hs_held;
    fine_ls_d   = fine_ls_held;
    start_d     = 1'b0;
    age_d       = age_inc;
    ls_age_d    = ls_age_inc;
    ls_min_d    = ls_min_q;
    hl_hold_d   = 1'b0;
    skip_d      = skip_q;
    late_d      = late_q;
    alive_d     = alive_q;
    pending_d   = pending_q;
    load_d      = 1'b0;
    mid_d       = 1'b0;
    cur_ls_on_d = cur_ls_on_q;

    if (accept) pending_d = 1'b1;
    if (crowbar_i) pending_d = 1'b0;

    // A skipped start also serves an overcurrent skip, waiting or new
    if (start_skip) begin
      pending_d = 1'b0;
      skip_d    = 1'b0;
      late_d    = 1'b0;
    end

    if (all_off_i) begin
      state_d = BVR_PH_OFF;
      pending_d = 1'b0;
      skip_d = 1'b0;
      late_d = 1'b0;
      alive_d = 1'b0;
      if (hs_on) begin
        hs_d      = 1'b0;
        fine_hs_d = {BVR_FINE_W{1'b0}};
      end
      if (ls_on) begin
        ls_d      = 1'b0;
        fine_ls_d = {BVR_FINE_W{1'b0}};
      end
    end else begin
      case (state_q)

        // Idle or waiting for the next start
        BVR_PH_OFF, BVR_PH_LS_ON: begin
          if (start_ok) begin
            pending_d = 1'b0;
            skip_d = 1'b0;
            late_d = 1'b0;
            if (!on_s1) begin
              state_d   = BVR_PH_OFF;
              start_d   = (state_q == BVR_PH_LS_ON);
              ls_d      = 1'b0;
              fine_ls_d = (state_q == BVR_PH_LS_ON) ? fine_s1 : fine_ls_held;
            end else if ((state_q == BVR_PH_LS_ON) && (skip_q || oc_cut_i)) begin
              state_d = BVR_PH_LS_ON;
            end else begin
              load_d  = 1'b1;
              start_d = 1'b1;
              late_d  = (countdown_q == {COUNT_W{1'b0}});
              age_d   = {AGE_W{1'b0}};
              alive_d = 1'b1;
              mid_d   = (t_mid_s4 == {AGE_W{1'b0}});
              if (state_q == BVR_PH_LS_ON) begin
                ls_d      = 1'b0;
                fine_ls_d = fine_s1;
              end
              if (t_hs_on_s2[SHORT_W-1:BVR_FINE_W] == 4'd0) begin
                state_d   = BVR_PH_HS_ON;
                hs_d      = 1'b1;
                fine_hs_d = t_hs_on_s2[BVR_FINE_W-1:0];
              end else begin
                state_d = BVR_PH_DEAD_LH;
              end
            end
          end else if ((state_q == BVR_PH_LS_ON) && oc_cut_i && !start_skip) begin
            skip_d = 1'b1;
          end
        end

        // Low side off, high side pending
        BVR_PH_DEAD_LH: begin
          if (cut || hl_hold_q) begin
            alive_d = 1'b0;

            // A one-cycle all-off can restart the phase before DT_HL has
            // passed since HS went off. The phase then holds in DEAD_LH with
            // its age frozen, so the planned HS-on is never reached.
            if (hl_wait) begin
              hl_hold_d = 1'b1;
              age_d     = age_q;
            end else begin
              state_d   = BVR_PH_LS_ON;
              ls_d      = 1'b1;
              fine_ls_d = hl_fine;
              ls_age_d  = {LS_AGE_W{1'b0}};
              ls_min_d  = cur_min_on_q + {4'd0, hl_fine};
            end
          end else begin
            mid_d = mid_now;
            if (age_inc == {5'd0, cur_hs_on_q[SHORT_W-1:BVR_FINE_W]}) begin
              state_d   = BVR_PH_HS_ON;
              hs_d      = 1'b1;
              fine_hs_d = cur_hs_on_q[BVR_FINE_W-1:0];
            end
          end
        end

        // High-side pulse
        BVR_PH_HS_ON: begin
          if (cut) begin
            hs_d      = 1'b0;
            fine_hs_d = {BVR_FINE_W{1'b0}};
            alive_d   = 1'b0;
            if (cut_ls_now) begin
              state_d   = BVR_PH_LS_ON;
              ls_d      = 1'b1;
              fine_ls_d = cur_dt_hl_q[BVR_FINE_W-1:0];
              ls_age_d  = {LS_AGE_W{1'b0}};
              ls_min_d  = cur_min_on_q + {4'd0, cur_dt_hl_q[BVR_FINE_W-1:0]};
            end else begin
              state_d     = BVR_PH_DEAD_HL;
              cur_ls_on_d = {cut_ls_cycle, cur_dt_hl_q[BVR_FINE_W-1:0]};
            end
          end else begin
            mid_d = mid_now;
            if (age_inc == cur_hs_off_q[BVR_TICK_W-1:BVR_FINE_W]) begin
              hs_d      = 1'b0;
              fine_hs_d = cur_hs_off_q[BVR_FINE_W-1:0];
              alive_d   = 1'b0;
              if (age_inc == cur_ls_on_q[BVR_TICK_W-1:BVR_FINE_W]) begin
                state_d   = BVR_PH_LS_ON;
                ls_d      = 1'b1;
                fine_ls_d = cur_ls_on_q[BVR_FINE_W-1:0];
                ls_age_d  = {LS_AGE_W{1'b0}};
                ls_min_d  = cur_min_on_q + {4'd0, cur_ls_on_q[BVR_FINE_W-1:0]};
              end else begin
                state_d = BVR_PH_DEAD_HL;
              end
            end
          end
        end

        // High side off, low side pending
        BVR_PH_DEAD_HL: begin
          if (age_inc == cur_ls_on_q[BVR_TICK_W-1:BVR_FINE_W]) begin
            state_d   = BVR_PH_LS_ON;
            ls_d      = 1'b1;
            fine_ls_d = cur_ls_on_q[BVR_FINE_W-1:0];
            ls_age_d  = {LS_AGE_W{1'b0}};
            ls_min_d  = cur_min_on_q + {4'd0, cur_ls_on_q[BVR_FINE_W-1:0]};
          end
        end

        default: begin
          state_d = BVR_PH_OFF;
          hs_d    = 1'b0;
          ls_d    = 1'b0;
          pending_d  = 1'b0;
          alive_d = 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Gate and scheduler registers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= BVR_PH_OFF;
      hs_q          <= 1'b0;
      ls_q          <= 1'b0;
      fine_hs_q     <= {BVR_FINE_W{1'b0}};
      fine_ls_q     <= {BVR_FINE_W{1'b0}};
      fine_hs_n_q   <= {BVR_FINE_W{1'b1}};
      fine_ls_n_q   <= {BVR_FINE_W{1'b1}};
      start_q       <= 1'b0;
      iph_req_q     <= 1'b0;
      iph_pre_q     <= 1'b0;
      pending_q     <= 1'b0;
      countdown_q   <= {COUNT_W{1'b0}};
      age_q         <= AGE_MAX;
      ls_age_q      <= LS_AGE_MAX;
      ls_min_q      <= {SHORT_W{1'b0}};
      hs_idle_q     <= HS_IDLE_RESET;
      hs_off_fine_q <= {BVR_FINE_W{1'b0}};
      hl_hold_q     <= 1'b0;
      skip_q        <= 1'b0;
      late_q        <= 1'b0;
      alive_q       <= 1'b0;
      cur_hs_on_q   <= {SHORT_W{1'b0}};
      cur_hs_off_q  <= {BVR_TICK_W{1'b0}};
      cur_ls_on_q   <= {BVR_TICK_W{1'b0}};
      cur_mid_q     <= {AGE_W{1'b0}};
      cur_dt_hl_q   <= {BVR_DT_W{1'b0}};
      cur_min_on_q  <= {SHORT_W{1'b0}};
    end else begin
      state_q   <= state_d;
      hs_q      <= hs_d;
      ls_q      <= ls_d;
      fine_hs_q   <= fine_hs_d;
      fine_ls_q   <= fine_ls_d;
      fine_hs_n_q <= ~fine_hs_d;
      fine_ls_n_q <= ~fine_ls_d;
      start_q   <= start_d;
      pending_q <= pending_d;
      age_q     <= age_d;
      ls_age_q  <= ls_age_d;
      ls_min_q  <= ls_min_d;
      hl_hold_q <= hl_hold_d;
      skip_q    <= skip_d;
      late_q    <= late_d;
      alive_q   <= alive_d;

      // Time since HS last went off
      if (hs_on && !hs_d) begin
        hs_idle_q     <= {HS_IDLE_W{1'b0}};
        hs_off_fine_q <= fine_hs_d;
      end else begin
        hs_idle_q <= hs_idle_inc;
      end

      if (accept) countdown_q <= COUNT_LOAD;
      else if (countdown_q != {COUNT_W{1'b0}}) countdown_q <= countdown_q - 1'b1;

      // Pre-start wins when both requests meet in one cycle
      iph_pre_q <= pre_soon_i && phase_on_i && (state_q != BVR_PH_OFF) && !all_off_i && !crowbar_i;
      iph_req_q <= (pre_soon_i && phase_on_i && (state_q != BVR_PH_OFF) &&
                    !all_off_i && !crowbar_i) || mid_d;

      if (load_d) begin
        cur_hs_on_q  <= t_hs_on_s2;
        cur_hs_off_q <= t_hs_off_s4;
        cur_ls_on_q  <= t_ls_on_s4;
        cur_mid_q    <= t_mid_s4;
        cur_dt_hl_q  <= dt_hl_s1;
        cur_min_on_q <= min_on_s1;
      end else begin
        cur_ls_on_q <= cur_ls_on_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign gate_hs_o = hs_q;
  assign gate_ls_o = ls_q;
  assign fine_hs_o = fine_hs_q;
  assign fine_ls_o = fine_ls_q;
  assign state_o   = state_q;
  assign start_o   = start_q;
  assign latch_o   = accept;
  assign iph_req_o = iph_req_q;
  assign iph_pre_o = iph_pre_q;

endmodule
