// =============================================================================
// bvr_seq_chk.sv : rail sequencer invariants
// =============================================================================

module bvr_seq_chk #(
    parameter int RAILS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                bvr_dpwm_period_i,
    input logic [RAILS*10-1:0] bvr_regs_vset_i,
    input logic [   RAILS-1:0] bvr_fe_err_vld_i,
    input logic [ RAILS*8-1:0] bvr_fe_verr_i,
    input logic                bvr_fe_vi_vld_i,
    input logic [        11:0] bvr_fe_vin_i,
    input logic [        47:0] bvr_opt_dt_lh_i,
    input logic [ RAILS*2-1:0] bvr_seq_state_o,
    input logic [RAILS*10-1:0] bvr_seq_vset_o,
    input logic [         5:0] bvr_seq_phase_on_o,
    input logic [ RAILS*3-1:0] bvr_seq_nactive_o,
    input logic [   RAILS-1:0] bvr_seq_run_o,
    input logic [   RAILS-1:0] bvr_seq_all_off_o,
    input logic [   RAILS-1:0] bvr_seq_crowbar_o,
    input logic [ RAILS*8-1:0] bvr_seq_fault_o,
    input logic [   RAILS-1:0] bvr_seq_fault_evt_o,
    input logic [   RAILS-1:0] bvr_seq_preset_o,
    input logic [RAILS*14-1:0] bvr_seq_preset_duty_o
);

  localparam logic [1:0] OFF = 2'd0;
  localparam logic [1:0] SOFT_START = 2'd1;
  localparam logic [1:0] REGULATE = 2'd2;
  localparam logic [1:0] FAULT = 2'd3;
  localparam logic [7:0] OV_ONLY = 8'h02;
  localparam int RSVD = 7;
  localparam int DUTY_MAX = 16383;
  localparam int SETTLE_TIMEOUT = 255;
  localparam int FALL_CODES = 2;
  localparam int OV_BIT = 1;
  localparam real PRESET_TOL_REL = 0.004;
  localparam real PRESET_TOL_ABS = 2.0;

  // ---------------------------------------------------------------------------
  // Phase enables
  // ---------------------------------------------------------------------------
  a_phase_on_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      bvr_dpwm_period_i
  ) |-> $stable(
      {bvr_seq_phase_on_o, bvr_seq_nactive_o}
  ));

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // Kept in flops rather than with $past, which Verilator mis-samples inside
  // generate loops of a bound checker.
  logic [ RAILS*2-1:0] state_q;
  logic [RAILS*10-1:0] vset_q;
  logic [ RAILS*8-1:0] fault_q;
  logic [   RAILS-1:0] run_q;
  logic                period_q;
  logic [   RAILS-1:0] all_off_q;
  logic [   RAILS-1:0] err_vld_q;
  logic [ RAILS*8-1:0] verr_q;
  logic [        11:0] vin_last;
  logic [        11:0] vin_before;
  logic [         1:0] vin_count;

  always_ff @(posedge clk) begin
    state_q   <= bvr_seq_state_o;
    vset_q    <= bvr_seq_vset_o;
    fault_q   <= bvr_seq_fault_o;
    run_q     <= bvr_seq_run_o;
    period_q  <= bvr_dpwm_period_i;
    all_off_q <= bvr_seq_all_off_o;
    err_vld_q <= bvr_fe_err_vld_i;
    verr_q    <= bvr_fe_verr_i;
  end

  // Input-voltage samples, the last two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_last   <= '0;
      vin_before <= '0;
      vin_count  <= '0;
    end else if (bvr_fe_vi_vld_i) begin
      vin_last   <= bvr_fe_vin_i;
      vin_before <= vin_last;
      if (vin_count != 2'd2) vin_count <= vin_count + 2'd1;
    end
  end

  // Duty for a set point in mV on an input sample in 2 mV codes. A zero
  // sample saturates a nonzero code only, and a code of 0 gives 0 at any input.
  function automatic real preset_ideal(input logic [9:0] vset, input logic [11:0] vin);
    real duty;
    if (vset == 10'd0) return 0.0;
    if (vin == 12'd0) return real'(DUTY_MAX);
    duty = real'(vset) * 10240.0 / (2.0 * real'(vin));
    return (duty > real'(DUTY_MAX)) ? real'(DUTY_MAX) : duty;
  endfunction

  // Within tolerance of the ideal less DT_LH, floored at zero. A code of 0
  // and a zero input sample give exact values, so neither has a tolerance.
  function automatic bit preset_close(input logic [13:0] seen, input logic [9:0] vset,
                                      input logic [11:0] vin, input logic [7:0] dead);
    real ideal;
    real want;
    real diff;
    real tolerance;
    ideal = preset_ideal(vset, vin);
    want  = ideal - real'(dead);
    diff  = real'(seen) - ((want < 0.0) ? 0.0 : want);
    if (diff < 0.0) diff = -diff;
    tolerance = (vset == 10'd0 || vin == 12'd0) ? 0.0 : PRESET_TOL_ABS + PRESET_TOL_REL * ideal;
    return diff <= tolerance;
  endfunction

  // ---------------------------------------------------------------------------
  // Per rail
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    localparam int NFULL = (RAILS == 1) ? 6 : ((r == 0) ? 4 : 2);
    localparam logic [2:0] NACT_FULL = 3'(NFULL);
    localparam int BASE = (r == 0) ? 0 : 4;

    // DT_LH is taken in the cycle that decides the start, the last cycle of
    // OFF, one cycle before the preset strobe. A value loaded at that
    // boundary is live only in the strobe cycle.
    logic [7:0] dead_lh;

    always_ff @(posedge clk) dead_lh <= bvr_opt_dt_lh_i[BASE*8+:8];

    wire [1:0] state = bvr_seq_state_o[r*2+:2];
    wire [9:0] vset = bvr_seq_vset_o[r*10+:10];
    wire [2:0] nactive = bvr_seq_nactive_o[r*3+:3];
    wire [7:0] fault = bvr_seq_fault_o[r*8+:8];
    wire [1:0] state_was = state_q[r*2+:2];
    wire [9:0] vset_was = vset_q[r*10+:10];
    wire [7:0] fault_was = fault_q[r*8+:8];
    wire [NFULL-1:0] phases = bvr_seq_phase_on_o[BASE+:NFULL];
    wire [NFULL-1:0] lowest = NFULL'((1 << nactive) - 1);

    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(state));

    a_run_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_run_o[r] == (state == SOFT_START || state == REGULATE));

    a_nactive_range :
    assert property (@(posedge clk) disable iff (!rst_n) nactive <= NACT_FULL);

    a_lowest_phases :
    assert property (@(posedge clk) disable iff (!rst_n) phases == lowest);

    a_fault_state :
    assert property (@(posedge clk) disable iff (!rst_n) (state == FAULT) == (fault != 8'd0));

    a_rsvd_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !fault[RSVD]);

    a_crowbar_ov_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_crowbar_o[r] == (fault == OV_ONLY));

    a_all_off_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_all_off_o[r] == (fault != 8'd0 && fault != OV_ONLY));

    // Set point while stopped
    wire signed [11:0] track_sum = 12'(vset_was) + 12'(2 * $signed(verr_q[r*8+:8]));
    wire [9:0] track_code = (track_sum < 0) ? 10'd0 : (track_sum > 1023) ? 10'd1023 :
                                                                          track_sum[9:0];
    wire tracking = (state_was == OFF && state == OFF) ||
                    (state_was == FAULT && all_off_q[r]);

    a_vset_track :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracking && err_vld_q[r] |-> vset == track_code);

    a_vset_hold_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
        !run_q[r] && !(tracking && err_vld_q[r]) |-> vset == vset_was);

    // Load seen while stopped: the sample after one that left the code on
    // the output reads the output's fall over one slot.
    logic lock_seen;
    logic falling_seen;
    wire signed [7:0] verr_was = $signed(verr_q[r*8+:8]);
    wire full_was = (verr_was == 8'sd127) || (verr_was == -8'sd128);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_seen    <= 1'b0;
        falling_seen <= 1'b0;
      end else if (tracking && err_vld_q[r]) begin
        lock_seen    <= !full_was;
        falling_seen <= lock_seen && !full_was && (verr_was <= -8'(FALL_CODES));
      end
    end

    wire [7:0] dead_taken = falling_seen ? 8'd0 : dead_lh;

    // Compensator preset
    a_preset_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_preset_o[r] == (state == SOFT_START && state_was == OFF));

    always @(posedge clk) begin
      if (rst_n && bvr_seq_preset_o[r]) begin
        a_preset_duty :
        assert (preset_close(bvr_seq_preset_duty_o[r*14+:14], vset, vin_last, dead_taken) ||
                (vin_count == 2'd2 &&
                 preset_close(bvr_seq_preset_duty_o[r*14+:14], vset, vin_before, dead_taken)))
        else
          $error("rail %0d: preset duty %0d for %0d mV, input code %0d, %0d ticks off (ideal %0.1f)",
                 r, bvr_seq_preset_duty_o[r*14+:14], vset, vin_last, dead_taken,
                 preset_ideal(vset, vin_last));
      end
    end

    // Soft-start exit: a sample within one code, taken after a boundary that
    // closed a whole period of switching at the target, or 255 periods on
    wire [9:0] target = bvr_regs_vset_i[r*10+:10];
    wire at_target = (state == SOFT_START) && (vset == target);
    wire signed [7:0] verr_now = $signed(bvr_fe_verr_i[r*8+:8]);
    logic switched_at_target;
    logic near_seen;
    int   periods_at_target;
    logic exit_allowed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        switched_at_target <= 1'b0;
        near_seen          <= 1'b0;
        periods_at_target  <= 0;
        exit_allowed       <= 1'b0;
      end else begin
        exit_allowed <= near_seen || (periods_at_target == SETTLE_TIMEOUT);
        if (!at_target) begin
          switched_at_target <= 1'b0;
          near_seen          <= 1'b0;
          periods_at_target  <= 0;
        end else begin
          if (bvr_dpwm_period_i && nactive == NACT_FULL) switched_at_target <= 1'b1;
          if (bvr_fe_err_vld_i[r])
            near_seen <= switched_at_target && (verr_now >= -8'sd1) && (verr_now <= 8'sd1);
          if (bvr_dpwm_period_i && switched_at_target && periods_at_target != SETTLE_TIMEOUT)
            periods_at_target <= periods_at_target + 1;
        end
      end
    end

    a_regulate_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_was == SOFT_START && state == REGULATE |-> exit_allowed);

    // OV on a rising ramp needs the output above the target, or a full-scale
    // error, on the sample that raised it
    logic ov_above_seen;
    wire signed [11:0] err_mv_now = 12'(2 * int'(verr_now));
    wire signed [11:0] headroom_now = $signed({2'b00, target}) - $signed({2'b00, vset});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ov_above_seen <= 1'b1;
      else if (bvr_fe_err_vld_i[r])
        ov_above_seen <= !(state == SOFT_START && vset < target) || (err_mv_now > headroom_now) ||
                         (verr_now == 8'sd127);
    end

    a_ov_soft_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_was == SOFT_START && !fault_was[OV_BIT] && fault[OV_BIT] |-> ov_above_seen);

    a_vset_slew :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_q[r] && bvr_seq_run_o[r] && vset != vset_was |->
        period_q && (vset == vset_was + 10'd1 || vset == vset_was - 10'd1));

    a_soft_start_all_phases :
    assert property (@(posedge clk) disable iff (!rst_n)
        state == SOFT_START && state_was == SOFT_START && period_q |->
        nactive == NACT_FULL);

    a_idle_no_phases :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state == OFF || state == FAULT) && state_was == state && period_q
        |-> nactive == 3'd0);

    a_fault_evt :
    assert property (@(posedge clk) disable iff (!rst_n)
        bvr_seq_fault_evt_o[r] == ((fault & ~fault_was) != 8'd0));
  end

endmodule

bind bvr_seq bvr_seq_chk #(.RAILS(RAILS)) u_seq_chk (.*);
