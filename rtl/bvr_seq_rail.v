// =============================================================================
// bvr_seq_rail.v : state machine, set point and phase count of one rail
// =============================================================================

module bvr_seq_rail #(
    parameter integer N_FULL = 6
) (
    input wire clk,
    input wire rst_n,
    input wire period_i,

    // Enable and configuration
    input wire       enable_i,
    input wire [9:0] target_i,
    input wire [7:0] slew_i,
    input wire [2:0] force_n_i,
    input wire       auto_i,
    input wire [7:0] dwell_i,
    input wire [9:0] add_thr_i,
    input wire [9:0] shed_thr_i,
    input wire [7:0] err_band_i,
    input wire [7:0] fault_clr_i,

    // Measurements and fault causes
    input wire [12:0] irail_i,
    input wire        irail_vld_i,
    input wire        err_vld_i,
    input wire [ 7:0] verr_i,
    input wire [13:0] duty_i,
    input wire [15:0] frozen_i,
    input wire [ 7:0] cause_i,

    // Preset inputs from bvr_seq
    input wire [15:0] recip_i,
    input wire [ 4:0] recip_shift_i,
    input wire        recip_vld_i,
    input wire [ 7:0] dead_lh_i,

    output wire [ 1:0] state_o,
    output wire [ 9:0] vset_o,
    output wire [ 2:0] nactive_o,
    output wire        run_o,
    output wire        all_off_o,
    output wire        crowbar_o,
    output wire [ 7:0] fault_o,
    output wire        fault_evt_o,
    output wire        preset_o,
    output wire [13:0] preset_duty_o
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bvr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [BVR_NACT_W-1:0] NACT_FULL = N_FULL[BVR_NACT_W-1:0];
  localparam [BVR_NACT_W-1:0] NACT_ONE = 1;
  localparam [BVR_FAULTS-1:0] OV_ONLY = 1 << BVR_FLT_OV;
  localparam [BVR_FAULTS-1:0] STAGE_BIT = 1 << BVR_FLT_STAGE;
  localparam integer FILT_SHIFT = 4;
  localparam integer ACC_W = BVR_IRAIL_W + FILT_SHIFT + 1;
  localparam integer LIM_W = BVR_IRAIL_W + 1;
  localparam [3:0] FRZ_HOLD = 4'd11;
  localparam [7:0] SETTLE_TIMEOUT = 8'd255;
  localparam [1:0] PRESET_DEPTH = 2'd3;

  reg [1:0] state_q;
  reg [1:0] state_d;
  reg [BVR_FAULTS-1:0] fault_q;
  reg fault_evt_q;
  reg all_off_q;
  reg crowbar_q;
  reg [BVR_VSET_W-1:0] vset_q;
  reg [7:0] slew_cnt_q;
  reg [BVR_NACT_W-1:0] nact_q;
  reg [BVR_NACT_W-1:0] nact_d;
  reg [7:0] dwell_cnt_q;
  reg [7:0] dwell_cnt_d;
  reg [1:0] preset_age_q;
  reg track_lock_q;
  reg falling_q;
  reg fresh_q;

  wire preset_ready;

  wire running = (state_q == BVR_RAIL_SOFT_START) || (state_q == BVR_RAIL_REGULATE);

  // ---------------------------------------------------------------------------
  // Frozen error channel
  // ---------------------------------------------------------------------------
  // A converter that keeps answering with one nonzero code while the loop moves
  // the duty far is taken as frozen. The reference restarts whenever the code
  // changes or the set point moves, because a ramp leaves a steady tracking
  // error while the duty follows it. The duty is averaged over about 16
  // samples and the distance must hold for 12 samples, because the loop
  // swings the duty by hundreds of ticks within one code, and a code beyond
  // the UV threshold must reach the UV check (8 samples) first.
  reg  [BVR_DUTY_W-1:0] frz_ref_q;
  reg  [ BVR_ERR_W-1:0] frz_code_q;
  reg                   frz_armed_q;
  reg                   frz_hit_q;
  reg  [           3:0] frz_count_q;
  reg  [BVR_NACT_W-1:0] frz_nact_q;
  reg  [BVR_DUTY_W+3:0] duty_avg_q;

  wire [BVR_DUTY_W-1:0] duty_avg = duty_avg_q[BVR_DUTY_W+3:4];

  wire                  regulating = (state_q == BVR_RAIL_REGULATE);
  wire                  frz_restart = !regulating || (vset_q != target_i) ||
                                      (verr_i == {BVR_ERR_W{1'b0}}) || !frz_armed_q ||
                                      (verr_i != frz_code_q) || (nact_q != frz_nact_q);
  wire [BVR_DUTY_W:0]   frz_delta = (duty_avg >= frz_ref_q) ?
      {1'b0, duty_avg} - {1'b0, frz_ref_q} : {1'b0, frz_ref_q} - {1'b0, duty_avg};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_ref_q   <= {BVR_DUTY_W{1'b0}};
      frz_code_q  <= {BVR_ERR_W{1'b0}};
      frz_armed_q <= 1'b0;
      frz_hit_q   <= 1'b0;
      frz_count_q <= 4'd0;
      frz_nact_q  <= {BVR_NACT_W{1'b0}};
      duty_avg_q  <= {(BVR_DUTY_W + 4) {1'b0}};
    end else begin
      frz_hit_q <= 1'b0;
      if (err_vld_i) begin
        duty_avg_q <= duty_avg_q + {4'd0, duty_i} - {4'd0, duty_avg};
        if (frz_restart) begin
          frz_ref_q   <= duty_avg;
          frz_code_q  <= verr_i;
          frz_armed_q <= regulating;
          frz_count_q <= 4'd0;
          frz_nact_q  <= nact_q;
        end else if (frozen_i != 16'd0 && {1'b0, frz_delta} > frozen_i) begin
          if (frz_count_q == FRZ_HOLD) frz_hit_q <= 1'b1;
          else frz_count_q <= frz_count_q + 4'd1;
        end else begin
          frz_count_q <= 4'd0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OV in soft start
  // ---------------------------------------------------------------------------
  // A rail restarted from below 0 V overshoots a ramp code of a few mV by
  // about the depth it started from, because near 0 V the phases shed the
  // current that lifted the output only slowly. On a rising ramp an OV
  // therefore also needs the output above the target, or a full-scale error,
  // beyond which the window cannot see. The verdict on each sample is held,
  // because the OV cause arrives a cycle after the sample that raised it.
  localparam integer HEAD_W = BVR_VSET_W + 2;

  reg                      ov_taken_q;
  wire signed [HEAD_W-1:0] err_mv = {
    {(HEAD_W - BVR_ERR_W - 1) {verr_i[BVR_ERR_W-1]}}, verr_i, 1'b0
  };
  wire signed [HEAD_W-1:0] headroom = $signed({2'b00, target_i}) - $signed({2'b00, vset_q});
  wire                     ramp_up = (state_q == BVR_RAIL_SOFT_START) && (vset_q < target_i);
  wire                     ov_above = !ramp_up || (err_mv > headroom) || (verr_i == 8'h7F);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ov_taken_q <= 1'b1;
    end else if (err_vld_i) begin
      ov_taken_q <= ov_above;
    end
  end

  // ---------------------------------------------------------------------------
  // Fault latch
  // ---------------------------------------------------------------------------
  // Only a stage fault is taken outside soft start and regulation, so an
  // undervoltage behind an OV crowbar does not turn the crowbar into all-off.
  wire [BVR_FAULTS-1:0] ov_mask = ~({{(BVR_FAULTS - 1) {1'b0}}, !ov_taken_q} << BVR_FLT_OV);
  wire [BVR_FAULTS-1:0] cause_all = (cause_i & ov_mask) |
      ({{(BVR_FAULTS - 1) {1'b0}}, frz_hit_q} << BVR_FLT_ERR_FROZEN);
  wire [BVR_FAULTS-1:0] fault_set = cause_all & (running ? {BVR_FAULTS{1'b1}} : STAGE_BIT);
  wire [BVR_FAULTS-1:0] fault_d = (fault_q & ~fault_clr_i) | fault_set;
  wire fault_new = |(fault_set & ~fault_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q     <= {BVR_FAULTS{1'b0}};
      fault_evt_q <= 1'b0;
      all_off_q   <= 1'b0;
      crowbar_q   <= 1'b0;
    end else begin
      fault_q     <= fault_d;
      fault_evt_q <= fault_new;
      all_off_q   <= (|fault_d) && (fault_d != OV_ONLY);
      crowbar_q   <= (fault_d == OV_ONLY);
    end
  end

  // ---------------------------------------------------------------------------
  // Soft-start exit
  // ---------------------------------------------------------------------------
  // Soft start runs at reduced error gain, and the step to full gain kicks the
  // derivative term by the error at that moment. The rail therefore waits at
  // the target until an error sample is within one code, or for 255 periods.
  // Only samples after a boundary that closed a whole period of switching at
  // the target count, because a loaded output falls while the rail is off and
  // a sample taken before switching began can still read zero.
  reg        ramp_done_q;
  reg        err_near_q;
  reg  [7:0] settle_cnt_q;
  wire       sample_near = (verr_i == 8'd0) || (verr_i == 8'd1) || (verr_i == 8'hFF);
  wire       soft_at_target = (state_q == BVR_RAIL_SOFT_START) && (vset_q == target_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_done_q  <= 1'b0;
      err_near_q   <= 1'b0;
      settle_cnt_q <= 8'd0;
    end else if (!soft_at_target) begin
      ramp_done_q  <= 1'b0;
      err_near_q   <= 1'b0;
      settle_cnt_q <= 8'd0;
    end else begin
      if (period_i && nact_q == NACT_FULL) ramp_done_q <= 1'b1;
      if (err_vld_i) err_near_q <= ramp_done_q && sample_near;
      if (period_i && ramp_done_q && settle_cnt_q != SETTLE_TIMEOUT)
        settle_cnt_q <= settle_cnt_q + 8'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Restart hold
  // ---------------------------------------------------------------------------
  // After a fault the rail stays off for 16 periods before it may restart. An
  // OV crowbar leaves the output filter ringing with large inductor currents,
  // and with every gate off the body diodes end that within a few periods.
  localparam [4:0] HOLD_PERIODS = 5'd16;

  reg       hold_q;
  reg [4:0] hold_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= 1'b0;
      hold_cnt_q <= 5'd0;
    end else if (state_q == BVR_RAIL_FAULT) begin
      hold_q     <= 1'b1;
      hold_cnt_q <= 5'd0;
    end else if (hold_q && period_i) begin
      if (hold_cnt_q == HOLD_PERIODS - 5'd1) hold_q <= 1'b0;
      hold_cnt_q <= hold_cnt_q + 5'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rail state
  // ---------------------------------------------------------------------------
  always @(*) begin
    state_d = state_q;
    if (|fault_d) begin
      state_d = BVR_RAIL_FAULT;
    end else begin
      case (state_q)
        BVR_RAIL_OFF: begin
          if (enable_i && fresh_q && !hold_q && preset_ready) state_d = BVR_RAIL_SOFT_START;
        end
        BVR_RAIL_SOFT_START: begin
          if (!enable_i) state_d = BVR_RAIL_OFF;
          else if (vset_q == target_i && (err_near_q || settle_cnt_q == SETTLE_TIMEOUT))
            state_d = BVR_RAIL_REGULATE;
        end
        BVR_RAIL_REGULATE: begin
          if (!enable_i) state_d = BVR_RAIL_OFF;
        end
        default: state_d = BVR_RAIL_OFF;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BVR_RAIL_OFF;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Set point
  // ---------------------------------------------------------------------------
  // While the rail is off, and in a fault once its gates are off, each error
  // sample moves the code by the whole error, so the code follows a charged
  // output and soft start begins there. A crowbarred rail holds its code.
  wire tracking = (state_q == BVR_RAIL_OFF && state_d == BVR_RAIL_OFF) ||
                  (state_q == BVR_RAIL_FAULT && all_off_q);
  wire signed [BVR_VSET_W+1:0] track_sum = $signed({2'b00, vset_q}) +
      $signed({{3{verr_i[BVR_ERR_W-1]}}, verr_i, 1'b0});
  wire [BVR_VSET_W-1:0] track_code = track_sum[BVR_VSET_W+1] ? {BVR_VSET_W{1'b0}} :
                                     track_sum[BVR_VSET_W]   ? {BVR_VSET_W{1'b1}} :
                                                               track_sum[BVR_VSET_W-1:0];
  wire [8:0] slew_next = {1'b0, slew_cnt_q} + 9'd1;
  wire start_now = (state_q == BVR_RAIL_OFF) && (state_d == BVR_RAIL_SOFT_START);

  // A full-scale code only says the output is outside the window, so the
  // rail may not start while the latest sample taken while stopped is one.
  wire err_full = (verr_i == 8'h7F) || (verr_i == 8'h80);

  // Once the code sits on the output, the next sample is the output's fall
  // over one slot, which is the load current over the output capacitance. A
  // fall of two codes or more marks a loaded output. The rail waits for one
  // sample taken while enabled, so that both the code and the fall are fresh
  // when it starts.
  wire err_falling = $signed(verr_i) <= -8'sd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_lock_q <= 1'b0;
      falling_q    <= 1'b0;
      fresh_q      <= 1'b0;
    end else begin
      if (tracking && err_vld_i) begin
        track_lock_q <= !err_full;
        falling_q    <= track_lock_q && !err_full && err_falling;
      end
      if (!enable_i) fresh_q <= 1'b0;
      else if (tracking && err_vld_i) fresh_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vset_q     <= {BVR_VSET_W{1'b0}};
      slew_cnt_q <= 8'd0;
    end else if (!running) begin
      slew_cnt_q <= 8'd0;
      if (tracking && err_vld_i) vset_q <= track_code;
    end else if (period_i) begin
      if (vset_q == target_i) begin
        slew_cnt_q <= 8'd0;
      end else if (slew_next >= {1'b0, slew_i}) begin
        slew_cnt_q <= 8'd0;
        vset_q     <= (vset_q < target_i) ? vset_q + 1'b1 : vset_q - 1'b1;
      end else begin
        slew_cnt_q <= slew_next[7:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compensator preset
  // ---------------------------------------------------------------------------
  // Duty = vset * 5120 / vin_code, taken as (5 vset * recip) >> shift. The
  // rail may only start once the code and the other operands have held for
  // the depth of this pipeline, so the preset matches the code that soft
  // start begins from.
  //
  // DT_LH of the rail's first phase is taken off the preset unless the output
  // was falling. At light load the inductor current is negative when the low
  // side turns off, so the high-side body diode holds the switch node high
  // through DEAD_LH. A load heavy enough to pull the output down keeps the
  // valley current positive, and the node then follows the gate.
  localparam integer RECIP_W = 16;
  localparam integer RSHIFT_W = 5;
  localparam integer SCALED_W = BVR_VSET_W + 3;
  localparam integer PROD_W = SCALED_W + RECIP_W;
  localparam integer OPERANDS_W = RECIP_W + RSHIFT_W + BVR_DT_W + 1;

  reg  [  SCALED_W-1:0] vset_scaled_q;
  reg  [    PROD_W-1:0] prod_q;
  reg  [BVR_DUTY_W-1:0] preset_duty_q;
  reg                   preset_q;
  reg  [BVR_VSET_W-1:0] vset_seen_q;
  reg  [OPERANDS_W-1:0] operands_seen_q;

  wire [OPERANDS_W-1:0] operands_now = {falling_q, dead_lh_i, recip_shift_i, recip_i};
  wire [    PROD_W-1:0] prod_shifted = prod_q >> recip_shift_i;
  wire [BVR_DUTY_W-1:0] preset_full = (|prod_shifted[PROD_W-1:BVR_DUTY_W]) ?
      {BVR_DUTY_W{1'b1}} : prod_shifted[BVR_DUTY_W-1:0];
  wire [BVR_DUTY_W-1:0] dead_ext = falling_q ? {BVR_DUTY_W{1'b0}} :
                                              {{(BVR_DUTY_W - BVR_DT_W) {1'b0}}, dead_lh_i};

  // A change seen in this cycle blocks the start at once, because the age
  // only restarts in the next one.
  assign preset_ready = (preset_age_q == PRESET_DEPTH) && track_lock_q &&
                        (vset_q == vset_seen_q) && (operands_now == operands_seen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vset_scaled_q <= {SCALED_W{1'b0}};
      prod_q        <= {PROD_W{1'b0}};
      preset_duty_q <= {BVR_DUTY_W{1'b0}};
      preset_q      <= 1'b0;
      preset_age_q  <= 2'd0;
      vset_seen_q     <= {BVR_VSET_W{1'b0}};
      operands_seen_q <= {OPERANDS_W{1'b0}};
    end else begin
      vset_scaled_q <= {3'b000, vset_q} + {1'b0, vset_q, 2'b00};
      prod_q        <= vset_scaled_q * recip_i;
      preset_duty_q <= (preset_full > dead_ext) ? preset_full - dead_ext : {BVR_DUTY_W{1'b0}};
      preset_q      <= start_now;
      vset_seen_q     <= vset_q;
      operands_seen_q <= operands_now;
      if (vset_q != vset_seen_q || operands_now != operands_seen_q || !recip_vld_i)
        preset_age_q <= 2'd0;
      else if (preset_age_q != PRESET_DEPTH) preset_age_q <= preset_age_q + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rail current filter
  // ---------------------------------------------------------------------------
  reg signed  [ACC_W-1:0] filt_acc_q;
  wire signed [ACC_W-1:0] irail_ext = {{(FILT_SHIFT + 1) {irail_i[BVR_IRAIL_W-1]}}, irail_i};
  wire signed [LIM_W-1:0] filtered = filt_acc_q[FILT_SHIFT+:LIM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_acc_q <= {ACC_W{1'b0}};
    end else if (irail_vld_i) begin
      filt_acc_q <= filt_acc_q + irail_ext - (filt_acc_q >>> FILT_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Shed and add limits
  // ---------------------------------------------------------------------------
  // N times a threshold as three shifted adds, registered a cycle ahead. The
  // count and the thresholds only move at a boundary.
  function automatic [LIM_W-1:0] times_n;
    input [BVR_NACT_W-1:0] count;
    input [9:0] threshold;
    reg [LIM_W-1:0] base;
    begin
      base = {{(LIM_W - 10) {1'b0}}, threshold};
      times_n = (count[0] ? base : {LIM_W{1'b0}}) +
                (count[1] ? (base << 1) : {LIM_W{1'b0}}) +
                (count[2] ? (base << 2) : {LIM_W{1'b0}});
    end
  endfunction

  wire [BVR_NACT_W-1:0] nact_cur = (nact_q == {BVR_NACT_W{1'b0}}) ? NACT_FULL : nact_q;

  reg  [     LIM_W-1:0] add_lim_q;
  reg  [     LIM_W-1:0] shed_lim_q;
  reg                   add_req_q;
  reg                   shed_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_lim_q  <= {LIM_W{1'b0}};
      shed_lim_q <= {LIM_W{1'b0}};
      add_req_q  <= 1'b0;
      shed_req_q <= 1'b0;
    end else begin
      add_lim_q  <= times_n(nact_cur, add_thr_i);
      shed_lim_q <= times_n(nact_cur - NACT_ONE, shed_thr_i);
      add_req_q  <= filtered > $signed(add_lim_q);
      shed_req_q <= filtered < $signed(shed_lim_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Error band watch, one flag per period
  // ---------------------------------------------------------------------------
  wire [8:0] verr_abs = verr_i[7] ? 9'd0 - {verr_i[7], verr_i} : {1'b0, verr_i};
  wire       err_hit = err_vld_i && (verr_abs > {1'b0, err_band_i});
  reg        err_out_q;
  wire       err_out = err_out_q | err_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_out_q <= 1'b0;
    end else begin
      err_out_q <= period_i ? 1'b0 : err_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Active phase count
  // ---------------------------------------------------------------------------
  wire [8:0] dwell_next = {1'b0, dwell_cnt_q} + 9'd1;

  always @(*) begin
    nact_d      = nact_cur;
    dwell_cnt_d = 8'd0;
    case (state_q)
      BVR_RAIL_SOFT_START: nact_d = NACT_FULL;
      BVR_RAIL_REGULATE: begin
        if (force_n_i != {BVR_NACT_W{1'b0}}) begin
          nact_d = (force_n_i > NACT_FULL) ? NACT_FULL : force_n_i;
        end else if (!auto_i || err_out) begin
          nact_d = NACT_FULL;
        end else if (add_req_q && nact_cur < NACT_FULL) begin
          nact_d = nact_cur + NACT_ONE;
        end else if (shed_req_q && nact_cur > NACT_ONE) begin
          if (dwell_next >= {1'b0, dwell_i}) nact_d = nact_cur - NACT_ONE;
          else dwell_cnt_d = dwell_next[7:0];
        end
      end
      default: nact_d = {BVR_NACT_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nact_q      <= {BVR_NACT_W{1'b0}};
      dwell_cnt_q <= 8'd0;
    end else if (period_i) begin
      nact_q      <= nact_d;
      dwell_cnt_q <= dwell_cnt_d;
    end
  end

  assign state_o       = state_q;
  assign vset_o        = vset_q;
  assign nactive_o     = nact_q;
  assign run_o         = running;
  assign all_off_o     = all_off_q;
  assign crowbar_o     = crowbar_q;
  assign fault_o       = fault_q;
  assign fault_evt_o   = fault_evt_q;
  assign preset_o      = preset_q;
  assign preset_duty_o = preset_duty_q;

endmodule
