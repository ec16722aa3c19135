// =============================================================================
// feprot_env.sv : front end and protection against the model
// =============================================================================

module feprot_env #(
    parameter int RAILS = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import feprot_pkg::*;

  localparam int PERIOD = 100;
  localparam int CHANGE_AT = 50;
  localparam int CHANNELS = 10;
  localparam logic [1:0] OFF = 2'd0;
  localparam logic [1:0] SOFT_START = 2'd1;
  localparam logic [1:0] REGULATE = 2'd2;
  localparam logic [1:0] FAULT = 2'd3;

  // ---------------------------------------------------------------------------
  // Stimulus nets
  // ---------------------------------------------------------------------------
  logic                rst_n;
  logic [   RAILS-1:0] err_req;
  logic [   RAILS-1:0] err_vld;
  logic [ RAILS*8-1:0] err_data;
  logic [         5:0] iph_req;
  logic [         5:0] iph_pre;
  logic [         5:0] iph_vld;
  logic [        59:0] iph_data;
  logic                vi_req;
  logic                vin_vld;
  logic [        11:0] vin_data;
  logic                iin_vld;
  logic [        11:0] iin_data;
  logic [ RAILS*3-1:0] nactive;
  logic [   RAILS-1:0] run;
  logic [ RAILS*2-1:0] state;
  logic [         5:0] phase_on;
  logic                win_start;
  logic                cnt_clr;
  logic                period;
  logic [         5:0] stage_sync;
  logic [         5:0] shoot_sync;

  // Configuration, fixed per run, one field per channel
  logic [         2:0] err_soft_shift;
  logic [       119:0] fe_min;
  logic [       119:0] fe_max;
  logic [         9:0] fe_med;
  logic [        79:0] fe_stuck;
  logic [        79:0] fe_stale;
  logic [         9:0] oc_limit;
  logic [         3:0] oc_persist;
  logic [         7:0] ov_thr;
  logic [         7:0] uv_thr;
  logic [         7:0] uv_count;
  logic [         3:0] share_shift;
  logic [         3:0] share_pshift;
  logic [         9:0] trim_limit;

  // ---------------------------------------------------------------------------
  // Design outputs
  // ---------------------------------------------------------------------------
  logic [   RAILS-1:0] fe_err_vld;
  logic [RAILS*16-1:0] fe_err;
  logic [ RAILS*8-1:0] fe_verr;
  logic [         5:0] fe_iph_raw_vld;
  logic [        59:0] fe_iph_raw;
  logic [         5:0] fe_iph_raw_pre;
  logic [         5:0] fe_iph_vld;
  logic [        59:0] fe_iph;
  logic [         5:0] fe_iph_pre;
  logic                fe_vi_vld;
  logic [        11:0] fe_vin;
  logic [        11:0] fe_iin;
  logic [        15:0] fe_win_rej;
  logic [       159:0] fe_rej_cnt;
  logic [   RAILS-1:0] fe_err_stale;
  logic                fe_rej_evt;
  logic [         5:0] prot_oc_cut;
  logic [        59:0] prot_trim;
  logic [ RAILS*4-1:0] prot_fault;
  logic [         5:0] prot_shoot;
  logic [RAILS*13-1:0] prot_irail;
  logic                prot_irail_vld;
  logic [        15:0] prot_oc_cnt;
  logic [        95:0] prot_shoot_cnt;
  logic                prot_oc_evt;

  bvr_frontend #(
      .RAILS(RAILS)
  ) u_frontend (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bvr_err_vld_i        (err_vld),
      .bvr_err_data_i       (err_data),
      .bvr_iph_vld_i        (iph_vld),
      .bvr_iph_data_i       (iph_data),
      .bvr_vin_vld_i        (vin_vld),
      .bvr_vin_data_i       (vin_data),
      .bvr_iin_vld_i        (iin_vld),
      .bvr_iin_data_i       (iin_data),
      .bvr_dpwm_err_req_i   (err_req),
      .bvr_dpwm_iph_req_i   (iph_req),
      .bvr_dpwm_iph_pre_i   (iph_pre),
      .bvr_dpwm_vi_req_i    (vi_req),
      .bvr_seq_nactive_i    (nactive),
      .bvr_seq_run_i        (run),
      .bvr_seq_state_i      (state),
      .bvr_pe_win_start_i   (win_start),
      .bvr_regs_err_soft_shift_i(err_soft_shift),
      .bvr_regs_fe_min_i    (fe_min),
      .bvr_regs_fe_max_i    (fe_max),
      .bvr_regs_fe_med_i    (fe_med),
      .bvr_regs_fe_stuck_i  (fe_stuck),
      .bvr_regs_fe_stale_i  (fe_stale),
      .bvr_regs_cnt_clr_i   (cnt_clr),
      .bvr_fe_err_vld_o     (fe_err_vld),
      .bvr_fe_err_o         (fe_err),
      .bvr_fe_verr_o        (fe_verr),
      .bvr_fe_iph_raw_vld_o (fe_iph_raw_vld),
      .bvr_fe_iph_raw_o     (fe_iph_raw),
      .bvr_fe_iph_raw_pre_o (fe_iph_raw_pre),
      .bvr_fe_iph_vld_o     (fe_iph_vld),
      .bvr_fe_iph_o         (fe_iph),
      .bvr_fe_iph_pre_o     (fe_iph_pre),
      .bvr_fe_vi_vld_o      (fe_vi_vld),
      .bvr_fe_vin_o         (fe_vin),
      .bvr_fe_iin_o         (fe_iin),
      .bvr_fe_win_rej_o     (fe_win_rej),
      .bvr_fe_rej_cnt_o     (fe_rej_cnt),
      .bvr_fe_err_stale_o   (fe_err_stale),
      .bvr_fe_rej_evt_o     (fe_rej_evt)
  );

  bvr_protect #(
      .RAILS(RAILS)
  ) u_protect (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bvr_fe_iph_raw_vld_i  (fe_iph_raw_vld),
      .bvr_fe_iph_raw_i      (fe_iph_raw),
      .bvr_fe_iph_raw_pre_i  (fe_iph_raw_pre),
      .bvr_fe_iph_vld_i      (fe_iph_vld),
      .bvr_fe_iph_i          (fe_iph),
      .bvr_fe_iph_pre_i      (fe_iph_pre),
      .bvr_fe_err_vld_i      (fe_err_vld),
      .bvr_fe_verr_i         (fe_verr),
      .bvr_sync_stage_fault_i(stage_sync),
      .bvr_sync_shoot_i      (shoot_sync),
      .bvr_seq_phase_on_i    (phase_on),
      .bvr_seq_nactive_i     (nactive),
      .bvr_seq_state_i       (state),
      .bvr_dpwm_period_i     (period),
      .bvr_regs_oc_limit_i   (oc_limit),
      .bvr_regs_oc_persist_i (oc_persist),
      .bvr_regs_ov_thr_i     (ov_thr),
      .bvr_regs_uv_thr_i     (uv_thr),
      .bvr_regs_uv_count_i   (uv_count),
      .bvr_regs_share_shift_i(share_shift),
      .bvr_regs_share_pshift_i(share_pshift),
      .bvr_regs_trim_limit_i (trim_limit),
      .bvr_regs_cnt_clr_i    (cnt_clr),
      .bvr_prot_oc_cut_o     (prot_oc_cut),
      .bvr_prot_trim_o       (prot_trim),
      .bvr_prot_fault_o      (prot_fault),
      .bvr_prot_shoot_o      (prot_shoot),
      .bvr_prot_irail_o      (prot_irail),
      .bvr_prot_irail_vld_o  (prot_irail_vld),
      .bvr_prot_oc_cnt_o     (prot_oc_cnt),
      .bvr_prot_shoot_cnt_o  (prot_shoot_cnt),
      .bvr_prot_oc_evt_o     (prot_oc_evt)
  );

  // ===========================================================================
  // Models
  // ===========================================================================
  chan_model       err_model       [   RAILS];
  chan_model       iph_model       [       6];
  chan_model       vin_model;
  chan_model       iin_model;

  int              cycle;
  int              nactive_last    [   RAILS];
  logic [1:0]      state_last      [   RAILS];
  int              rej_count       [CHANNELS];
  int              win_count;
  sample_t         vin_pair_q      [       $];
  sample_t         iin_pair_q      [       $];

  // Protection model
  bit        [5:0] cut_expect;
  int              oc_count;
  bit        [5:0] stage_last;
  bit        [5:0] shoot_last;
  bit        [5:0] shoot_qual_last;
  bit        [5:0] shoot_expect;
  bit        [3:0] fault_expect    [   RAILS];
  bit              ov_last         [   RAILS];
  int              uv_run          [   RAILS];
  bit        [5:0] over_period;
  int              persist         [       6];
  int              mid             [       6];
  int              integ           [       6];
  int              trim_expect     [       6];
  int              trim_pending    [       6];
  int              trim_due;
  int              irail_expect    [   RAILS];
  int              irail_due;
  bit        [5:0] snapshot_on;
  bit        [5:0] snapshot_run;
  bit        [5:0] cleared_since;
  int              snapshot_sum    [   RAILS];

  // Boundary moves
  bit              boundary_test;
  int              move_at         [   RAILS];
  logic      [1:0] move_to         [   RAILS];
  int              restart_at      [   RAILS];
  int              count_next      [   RAILS];
  int              left_at         [       6];
  bit        [5:0] shed_high;

  // Coverage of the stimulus
  int              cov_err;
  int              cov_stale;
  int              cov_rej;
  int              cov_pairs;
  int              cov_cut;
  int              cov_shoot;
  int              cov_fault       [       4];
  int              cov_trim;
  int              cov_trim_limit;
  int              cov_added;
  int              cov_rejoined;
  int              cov_stopped;
  int              cov_left_cut;

  // ADC pending answers, one slot per channel and cycle offset
  int              err_base        [   RAILS];
  int              iph_base        [       6];
  int              vin_base;
  int              iin_base;
  int              answer_at       [CHANNELS];
  int              spurious_at     [CHANNELS];
  int              next_req        [CHANNELS];
  int              stuck_left      [CHANNELS];
  int              stuck_code      [CHANNELS];
  int              flag_left       [      12];

  function automatic int rail_of(int k);
    return (RAILS == 2 && k >= 4) ? 1 : 0;
  endfunction

  function automatic int nfull_of(int r);
    return (RAILS == 1) ? 6 : ((r == 0) ? 4 : 2);
  endfunction

  function automatic int first_of(int r);
    return (r == 0) ? 0 : 4;
  endfunction

  function automatic int scale_of(int r, int n);
    int table6[7] = '{16, 32, 48, 32, 24, 19, 16};
    int table4[5] = '{16, 21, 32, 21, 16};
    int table2[3] = '{16, 11, 16};
    int nfull = nfull_of(r);
    if (n < 1 || n > nfull) return 16;
    if (nfull == 6) return table6[n];
    if (nfull == 4) return table4[n];
    return table2[n];
  endfunction

  function automatic int sext(logic [31:0] value, int width);
    if (value[width-1]) return int'(value) - (1 << width);
    return int'(value);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR RAILS=%0d cycle %0d: %s", RAILS, cycle, what);
  endtask

  // ADC data with noise, outliers and stuck runs
  function automatic int next_code(int channel, int base, int width, bit is_signed);
    int code;
    if (stuck_left[channel] > 0) begin
      stuck_left[channel]--;
      return stuck_code[channel];
    end
    if ($urandom_range(99) < 4) begin
      code = is_signed ? (($urandom_range(1) != 0) ? (1 << (width - 1)) - 1 : -(1 << (width - 1))) :
          (1 << width) - 1;
    end else begin
      code = base + int'($urandom_range(6)) - 3;
    end
    if ($urandom_range(99) < 3) begin
      stuck_left[channel] = 6 + $urandom_range(6);
      stuck_code[channel] = code;
    end
    return code;
  endfunction

  function automatic int walk(int value, int step, int low, int high);
    value += int'($urandom_range(2 * step)) - step;
    if (value < low) value = low;
    if (value > high) value = high;
    return value;
  endfunction

  // Schedule the converter answer of one request
  function automatic void plan_answer(int channel);
    int pick = $urandom_range(99);
    if (pick < 75) answer_at[channel] = cycle + 1 + int'($urandom_range(7));
    else if (pick < 88) answer_at[channel] = cycle + 9 + int'($urandom_range(10));
    else answer_at[channel] = -1;
    if ($urandom_range(99) < 4) spurious_at[channel] = cycle + 1 + int'($urandom_range(40));
  endfunction

  function automatic int req_gap();
    if ($urandom_range(99) < 5) return 1 + int'($urandom_range(3));
    return 15 + int'($urandom_range(50));
  endfunction

  // ===========================================================================
  // Checks of one cycle
  // ===========================================================================
  task automatic check_sample(chan_model model, string name, logic vld, int value, logic tag,
                              bit check_tag, output sample_t seen, output bit present);
    present = 0;
    if (model.out_q.size() != 0 && model.out_q[0].due < cycle) begin
      fail($sformatf("%s sample due at %0d missing", name, model.out_q[0].due));
      void'(model.out_q.pop_front());
    end
    if (model.out_q.size() != 0 && model.out_q[0].due == cycle) begin
      seen = model.out_q.pop_front();
      present = 1;
      if (!vld) fail($sformatf("%s valid missing", name));
      else if (value != seen.value)
        fail($sformatf("%s value %0d, expected %0d", name, value, seen.value));
      else if (check_tag && tag != seen.tag) fail($sformatf("%s tag %0d", name, tag));
    end else if (vld) begin
      fail($sformatf("%s unexpected valid", name));
    end
  endtask

  task automatic check_frontend();
    sample_t seen;
    bit present;
    bit rej_now[CHANNELS];
    raw_t raw;

    foreach (rej_now[c]) rej_now[c] = 0;

    for (int r = 0; r < RAILS; r++) begin
      check_sample(err_model[r], $sformatf("err%0d", r), fe_err_vld[r], sext(32'(fe_verr[r*8+:8]), 8
                   ), 1'b0, 0, seen, present);
      if (present) begin
        cov_err++;
        rej_now[r] = seen.rej;
        begin
          int scaled = seen.value * scale_of(r, nactive_last[r]);
          if (state_last[r] != REGULATE) scaled = scaled >>> int'(err_soft_shift);
          if (sext(32'(fe_err[r*16+:16]), 16) != scaled)
            fail($sformatf("err%0d scaled %0d, expected %0d", r, sext(32'(fe_err[r*16+:16]), 16),
                           scaled));
        end
        if (fe_err_stale[r] != (seen.stale && run[r])) fail($sformatf("err%0d stale flag", r));
        cov_stale += int'(fe_err_stale[r]);
      end else if (fe_err_stale[r]) begin
        fail($sformatf("err%0d flag without sample", r));
      end
    end

    for (int k = 0; k < 6; k++) begin
      if (iph_model[k].raw_q.size() != 0 && iph_model[k].raw_q[0].due == cycle) begin
        raw = iph_model[k].raw_q.pop_front();
        if (!fe_iph_raw_vld[k] || sext(
                32'(fe_iph_raw[k*10+:10]), 10
            ) != raw.code || fe_iph_raw_pre[k] != raw.tag)
          fail($sformatf("iph%0d raw sample", k));
      end else if (fe_iph_raw_vld[k]) begin
        fail($sformatf("iph%0d unexpected raw", k));
      end
      check_sample(iph_model[k], $sformatf("iph%0d", k), fe_iph_vld[k], sext(
                   32'(fe_iph[k*10+:10]), 10), fe_iph_pre[k], 1, seen, present);
      if (present) rej_now[2+k] = seen.rej;
    end

    check_sample(vin_model, "vin", vin_model.out_q.size() != 0 && vin_model.out_q[0].due == cycle,
                 int'(fe_vin), 1'b0, 0, seen, present);
    if (present) begin
      rej_now[8] = seen.rej;
      vin_pair_q.push_back(seen);
    end
    check_sample(iin_model, "iin", iin_model.out_q.size() != 0 && iin_model.out_q[0].due == cycle,
                 int'(fe_iin), 1'b0, 0, seen, present);
    if (present) begin
      rej_now[9] = seen.rej;
      iin_pair_q.push_back(seen);
    end

    // A pair is out once both halves are
    if (vin_pair_q.size() != 0 && iin_pair_q.size() != 0) begin
      void'(vin_pair_q.pop_front());
      void'(iin_pair_q.pop_front());
      cov_pairs++;
      if (!fe_vi_vld) fail("vi pair missing");
    end else if (fe_vi_vld) begin
      fail("vi pair unexpected");
    end

    // Counters show the rejects of earlier cycles
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(fe_rej_cnt[c*16+:16]) != rej_count[c])
        fail($sformatf(
             "reject counter %0d is %0d, expected %0d", c, fe_rej_cnt[c*16+:16], rej_count[c]));
    end
    if (int'(fe_win_rej) != win_count)
      fail($sformatf("window rejects %0d, expected %0d", fe_win_rej, win_count));

    if (fe_rej_evt != (rej_now.or() != 0)) fail("reject event");
    for (int c = 0; c < CHANNELS; c++) begin
      if (cnt_clr) rej_count[c] = int'(rej_now[c]);
      else if (rej_now[c] && rej_count[c] < 65535) rej_count[c]++;
      cov_rej += int'(rej_now[c]);
    end
    if (win_start) win_count = int'(rej_now[8]) + int'(rej_now[9]);
    else win_count = win_count + int'(rej_now[8]) + int'(rej_now[9]);
  endtask

  task automatic check_protect();
    int limit;
    int shift;
    int bound;

    // Outputs of this cycle
    if (prot_oc_cut != cut_expect)
      fail($sformatf("oc_cut %b, expected %b", prot_oc_cut, cut_expect));
    if (int'(prot_oc_cnt) != oc_count) fail("oc counter");
    if (prot_shoot != shoot_expect)
      fail($sformatf("shoot %b, expected %b", prot_shoot, shoot_expect));
    for (int r = 0; r < RAILS; r++) begin
      if (prot_fault[r*4+:4] != fault_expect[r])
        fail($sformatf("rail %0d fault %b, expected %b", r, prot_fault[r*4+:4], fault_expect[r]));
      for (int b = 0; b < 4; b++) cov_fault[b] += int'(prot_fault[r*4+b]);
      if (cycle == irail_due && sext(32'(prot_irail[r*13+:13]), 13) != irail_expect[r])
        fail($sformatf(
             "rail %0d current %0d, expected %0d",
             r,
             sext(
                 32'(prot_irail[r*13+:13]), 13
             ),
             irail_expect[r]
             ));
    end
    if (cycle == trim_due) begin
      trim_expect = trim_pending;
      for (int k = 0; k < 6; k++) begin
        bit on_now = phase_on[k] && run[rail_of(k)];
        if (on_now && !snapshot_on[k] && snapshot_sum[rail_of(k)] != 0) cov_added++;
        if (on_now && snapshot_run[k] && cleared_since[k]) cov_rejoined++;
        if (!on_now && snapshot_run[k]) cov_stopped++;
      end
    end
    for (int k = 0; k < 6; k++) begin
      if (sext(32'(prot_trim[k*10+:10]), 10) != trim_expect[k])
        fail($sformatf(
             "trim %0d is %0d, expected %0d", k, sext(32'(prot_trim[k*10+:10]), 10), trim_expect[k]
             ));
      cov_trim += int'(trim_expect[k] != 0);
    end
    cov_cut += $countones(prot_oc_cut);
    cov_shoot += $countones(prot_shoot);

    // Expectations for the next cycle
    oc_count = cnt_clr ? $countones(prot_oc_cut) : oc_count + $countones(prot_oc_cut);
    if (oc_count > 65535) oc_count = 65535;
    for (int k = 0; k < 6; k++) begin
      cut_expect[k] = fe_iph_raw_vld[k] &&
          sext(32'(fe_iph_raw[k*10+:10]), 10) > sext(32'(oc_limit), 10);
      if (cut_expect[k] && !phase_on[k] && left_at[k] >= 0 && cycle - left_at[k] < PERIOD)
        cov_left_cut++;
    end
    shoot_expect    = (shoot_sync & shoot_last) & ~shoot_qual_last;
    shoot_qual_last = shoot_sync & shoot_last;
    shoot_last      = shoot_sync;

    for (int r = 0; r < RAILS; r++) begin
      int verr = sext(32'(fe_verr[r*8+:8]), 8);
      bit over = verr > sext(32'(ov_thr), 8);
      bit under = verr < sext(32'(uv_thr), 8) && state[r*2+:2] == REGULATE;
      bit [5:0] mask = (RAILS == 1) ? 6'h3F : ((r == 0) ? 6'h0F : 6'h30);
      fault_expect[r] = '0;
      if (fe_err_vld[r]) begin
        fault_expect[r][1] = over && ov_last[r];
        ov_last[r] = over;
        uv_run[r] = under ? uv_run[r] + 1 : 0;
        fault_expect[r][2] = under && uv_run[r] >= int'(uv_count);
      end
      fault_expect[r][3] = |(stage_sync & stage_last & mask);
    end
    stage_last = stage_sync;

    // Persistent overcurrent, counted per period
    for (int k = 0; k < 6; k++) begin
      bit over_now = fe_iph_vld[k] && sext(32'(fe_iph[k*10+:10]), 10) > sext(32'(oc_limit), 10);
      if (period) begin
        persist[k] = over_period[k] ? ((persist[k] < 15) ? persist[k] + 1 : 15) : 0;
        if (over_period[k] && persist[k] >= int'(oc_persist)) fault_expect[rail_of(k)][0] = 1;
        over_period[k] = over_now;
      end else begin
        over_period[k] |= over_now;
      end
    end

    // Sharing, from the samples held before this cycle
    limit = (trim_limit > 10'd511) ? 511 : int'(trim_limit);
    shift = int'(share_shift);
    bound = limit << shift;
    if (period) begin
      for (int r = 0; r < RAILS; r++) begin
        int count = 0;
        int sum = 0;
        for (int k = 0; k < 6; k++) begin
          if (rail_of(k) == r && phase_on[k]) begin
            count++;
            sum += mid[k];
          end
        end
        irail_expect[r] = sum;
        snapshot_sum[r] = sum;
        for (int k = 0; k < 6; k++) begin
          if (rail_of(k) == r) begin
            snapshot_on[k]   = phase_on[k];
            snapshot_run[k]  = phase_on[k] && run[r];
            cleared_since[k] = 0;
          end
          if (rail_of(k) == r && phase_on[k] && run[r]) begin
            int shifted;
            int total;
            int diff;
            diff = count * mid[k] - sum;
            integ[k] += diff;
            if (integ[k] > bound) integ[k] = bound;
            if (integ[k] < -bound) integ[k] = -bound;
            shifted = integ[k] >>> shift;
            total = shifted + (diff >>> int'(share_pshift));
            if (total > limit) total = limit;
            if (total < -limit) total = -limit;
            trim_pending[k] = -total;
            if (trim_pending[k] == limit || trim_pending[k] == -limit) cov_trim_limit++;
          end else if (rail_of(k) == r) begin
            trim_pending[k] = 0;
          end
        end
      end
      irail_due = cycle + 3;
      trim_due  = cycle + 7;
    end

    // A clear also drops the trim of the run in flight
    for (int k = 0; k < 6; k++) begin
      if (!(phase_on[k] && run[rail_of(k)])) begin
        integ[k] = 0;
        trim_expect[k] = 0;
        trim_pending[k] = 0;
        cleared_since[k] = 1;
      end
      if (fe_iph_vld[k] && !fe_iph_pre[k]) mid[k] = sext(32'(fe_iph[k*10+:10]), 10);
    end
  endtask

  // ===========================================================================
  // Stimulus of one cycle
  // ===========================================================================
  function automatic logic [1:0] pick_state();
    int pick = $urandom_range(9);
    return (pick < 1) ? OFF : ((pick < 2) ? FAULT : ((pick < 4) ? SOFT_START : REGULATE));
  endfunction

  task automatic set_state(int r, logic [1:0] value);
    state[r*2+:2] = value;
    run[r] = value == SOFT_START || value == REGULATE;
  endtask

  // The sequencer's count loads on the period strobe, so the phase set follows
  // the state of the boundary cycle one cycle later. The rail state can move
  // in any cycle, and a rail disabled and enabled again within a few cycles
  // restarts with its phases still switching. Half of the phases that leave
  // the set get a conversion answered above OC_LIMIT just after, as the
  // mid-pulse sample of a last pulse that crosses the boundary would be.
  task automatic boundary_moves(int phase_in_period);
    for (int r = 0; r < RAILS; r++) begin
      if (phase_in_period == 0) begin
        int pick = $urandom_range(7);
        move_at[r]    = -1;
        restart_at[r] = -1;
        if (pick == 0) begin
          move_at[r] = cycle;
          move_to[r] = pick_state();
        end else if (pick == 1) begin
          move_at[r] = cycle + 1 + $urandom_range(7);
          move_to[r] = pick_state();
        end else if (pick == 2 && run[r]) begin
          move_at[r]    = cycle + $urandom_range(8);
          move_to[r]    = OFF;
          restart_at[r] = move_at[r] + 2 + $urandom_range(2);
        end
        if (cycle == move_at[r]) set_state(r, move_to[r]);

        case (state[r*2+:2])
          SOFT_START: count_next[r] = nfull_of(r);
          REGULATE: begin
            count_next[r] = int'(nactive[r*3+:3]);
            if (pick == 3 || count_next[r] == 0) count_next[r] = 1 + $urandom_range(nfull_of(r) - 1);
          end
          default: count_next[r] = 0;
        endcase
      end else begin
        if (cycle == move_at[r]) set_state(r, move_to[r]);
        if (cycle == restart_at[r]) set_state(r, SOFT_START);
      end

      if (phase_in_period == 1) begin
        nactive[r*3+:3] = 3'(count_next[r]);
        for (int i = 0; i < nfull_of(r); i++) begin
          int k = first_of(r) + i;
          bit on_next = i < count_next[r];
          shed_high[k] = 0;
          if (phase_on[k] && !on_next) begin
            left_at[k] = cycle;
            if ($urandom_range(1) != 0) begin
              shed_high[k] = 1;
              if (answer_at[2+k] <= cycle) next_req[2+k] = cycle;
            end
          end
          phase_on[k] = on_next;
        end
      end
    end
  endtask

  task automatic drive();
    int phase_in_period = cycle % PERIOD;

    period    = phase_in_period == 0;
    win_start = $urandom_range(59) == 0;
    cnt_clr   = $urandom_range(499) == 0;

    // Rail state and phase enables move mid-period only
    if (phase_in_period == CHANGE_AT && $urandom_range(3) == 0) begin
      for (int r = 0; r < RAILS; r++) begin
        int pick = $urandom_range(9);
        int n = 1 + $urandom_range(nfull_of(r) - 1);
        state[r*2+:2] = (pick < 1) ? OFF : ((pick < 2) ? FAULT : ((pick < 4) ? SOFT_START : REGULATE));
        if (state[r*2+:2] == SOFT_START) n = nfull_of(r);
        if (state[r*2+:2] == OFF || state[r*2+:2] == FAULT) n = 0;
        run[r] = state[r*2+:2] == SOFT_START || state[r*2+:2] == REGULATE;
        nactive[r*3+:3] = 3'(n);
        for (int i = 0; i < nfull_of(r); i++) begin
          phase_on[first_of(r)+i] = i < n;
          left_at[first_of(r)+i]  = -1;
        end
      end
    end
    if (boundary_test) boundary_moves(phase_in_period);

    // Slow drift of the measured quantities
    if (phase_in_period == 0) begin
      for (int r = 0; r < RAILS; r++) err_base[r] = walk(err_base[r], 12, -100, 100);
      for (int k = 0; k < 6; k++) iph_base[k] = walk(iph_base[k], 40, -450, 450);
      vin_base = walk(vin_base, 30, 50, 4000);
      iin_base = walk(iin_base, 30, 20, 4050);
    end

    // Requests
    err_req = '0;
    iph_req = '0;
    iph_pre = '0;
    vi_req  = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      bit is_err = c < 2;
      if ((is_err && c >= RAILS) || c == 9) continue;
      if (cycle >= next_req[c]) begin
        next_req[c] = cycle + req_gap();
        if (is_err) err_req[c] = 1;
        else if (c < 8) begin
          iph_req[c-2] = 1;
          iph_pre[c-2] = $urandom_range(2) == 0;
        end else vi_req = 1;
        plan_answer(c);
        if (c == 8) plan_answer(9);
      end
    end

    // Converter answers
    err_vld  = '0;
    iph_vld  = '0;
    vin_vld  = 0;
    iin_vld  = 0;
    err_data = '0;
    iph_data = '0;
    vin_data = '0;
    iin_data = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if ((c < 2 && c >= RAILS) || !(answer_at[c] == cycle || spurious_at[c] == cycle)) continue;
      if (c < 2) begin
        err_vld[c] = 1;
        err_data[c*8+:8] = 8'(next_code(c, err_base[c], 8, 1));
      end else if (c < 8) begin
        iph_vld[c-2] = 1;
        if (shed_high[c-2] && answer_at[c] == cycle) begin
          iph_data[(c-2)*10+:10] = 10'(int'(oc_limit) + 1 + int'($urandom_range(200)));
          shed_high[c-2] = 0;
        end else begin
          iph_data[(c-2)*10+:10] = 10'(next_code(c, iph_base[c-2], 10, 1));
        end
      end else if (c == 8) begin
        vin_vld  = 1;
        vin_data = 12'(next_code(c, vin_base, 12, 0));
      end else begin
        iin_vld  = 1;
        iin_data = 12'(next_code(c, iin_base, 12, 0));
      end
    end

    // Stage-fault and shoot-through flags, with one-cycle glitches
    for (int f = 0; f < 12; f++) begin
      if (flag_left[f] > 0) flag_left[f]--;
      else if ($urandom_range(299) == 0) flag_left[f] = 1 + $urandom_range(3);
    end
    for (int k = 0; k < 6; k++) begin
      stage_sync[k] = flag_left[k] > 0;
      shoot_sync[k] = flag_left[6+k] > 0;
    end
  endtask

  task automatic step_models();
    for (int r = 0; r < RAILS; r++) begin
      err_model[r].step(cycle, err_req[r], 1'b0, err_vld[r], err_model[r].decode(
                        32'(err_data[r*8+:8])));
    end
    for (int k = 0; k < 6; k++) begin
      iph_model[k].step(cycle, iph_req[k], iph_pre[k], iph_vld[k], iph_model[k].decode(
                        32'(iph_data[k*10+:10])));
    end
    vin_model.step(cycle, vi_req, 1'b0, vin_vld, vin_model.decode(32'(vin_data)));
    iin_model.step(cycle, vi_req, 1'b0, iin_vld, iin_model.decode(32'(iin_data)));
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Every channel gets its own range, median, stuck and stale setting, so a
  // field taken from the wrong channel shows as a sample mismatch.
  function automatic chan_model channel_model(int channel, int width, bit is_signed, int min_code,
                                               int max_code, bit median_on, int stuck, int stale);
    chan_model model = new(width, is_signed, 255);
    model.min_code  = min_code;
    model.max_code  = max_code;
    model.median_on = median_on;
    model.stuck     = stuck;
    model.stale     = stale;
    fe_min[channel*12+:12]  = 12'(min_code);
    fe_max[channel*12+:12]  = 12'(max_code);
    fe_med[channel]         = median_on;
    fe_stuck[channel*8+:8]  = 8'(stuck);
    fe_stale[channel*8+:8]  = 8'(stale);
    return model;
  endfunction

  task automatic configure();
    int stuck_choice[3] = '{0, 5, 6};

    fe_min   = '0;
    fe_max   = '0;
    fe_med   = '0;
    fe_stuck = '0;
    fe_stale = '0;
    err_soft_shift = 3'($urandom_range(7));
    oc_limit    = 10'd300;
    oc_persist  = 4'd3;
    ov_thr      = 8'd60;
    uv_thr      = 8'(-60);
    uv_count    = 8'd3;
    share_shift = 4'($urandom_range(4));
    share_pshift = 4'($urandom_range(15));
    trim_limit  = ($urandom_range(1) != 0) ? 10'd40 : 10'd600;

    for (int r = 0; r < RAILS; r++) begin
      err_model[r] = channel_model(r, 8, 1, -100 + 7 * r, 100 - 9 * r, 1'($urandom_range(1)),
                                   stuck_choice[$urandom_range(1)], 12 + r);
    end
    for (int k = 0; k < 6; k++) begin
      iph_model[k] = channel_model(2 + k, 10, 1, -400 + 10 * k, 400 - 15 * k,
                                   1'($urandom_range(1)), stuck_choice[$urandom_range(2)],
                                   10 + int'($urandom_range(4)));
    end
    vin_model = channel_model(8, 12, 0, 100, 3900, 1'($urandom_range(1)), 0, 12);
    iin_model = channel_model(9, 12, 0, 50, 4000, 1'b1, 5, 14);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  task automatic quiet();
    period     = 0;
    win_start  = 0;
    cnt_clr    = 0;
    err_req    = '0;
    err_vld    = '0;
    err_data   = '0;
    iph_req    = '0;
    iph_pre    = '0;
    iph_vld    = '0;
    iph_data   = '0;
    vi_req     = 0;
    vin_vld    = 0;
    vin_data   = '0;
    iin_vld    = 0;
    iin_data   = '0;
    stage_sync = '0;
    shoot_sync = '0;
  endtask

  task automatic clear_models();
    foreach (rej_count[c]) rej_count[c] = 0;
    win_count       = 0;
    cut_expect      = '0;
    oc_count        = 0;
    stage_last      = '0;
    shoot_last      = '0;
    shoot_qual_last = '0;
    shoot_expect    = '0;
    over_period     = '0;
    trim_due        = -1;
    irail_due       = -1;
    cov_err         = 0;
    cov_stale       = 0;
    cov_rej         = 0;
    cov_pairs       = 0;
    cov_cut         = 0;
    cov_shoot       = 0;
    cov_trim        = 0;
    cov_trim_limit  = 0;
    cov_added       = 0;
    cov_rejoined    = 0;
    cov_stopped     = 0;
    cov_left_cut    = 0;
    shed_high       = '0;
    snapshot_on     = '0;
    snapshot_run    = '0;
    cleared_since   = '0;
    foreach (cov_fault[b]) cov_fault[b] = 0;
    for (int r = 0; r < RAILS; r++) begin
      fault_expect[r] = '0;
      ov_last[r]      = 0;
      uv_run[r]       = 0;
      irail_expect[r] = 0;
      snapshot_sum[r] = 0;
      move_at[r]      = -1;
      restart_at[r]   = -1;
      count_next[r]   = nfull_of(r);
      err_base[r]     = 0;
      nactive_last[r] = nfull_of(r);
      state_last[r]   = 2'd0;
    end
    for (int k = 0; k < 6; k++) begin
      persist[k]      = 0;
      mid[k]          = 0;
      integ[k]        = 0;
      trim_expect[k]  = 0;
      trim_pending[k] = 0;
      left_at[k]      = -1;
      iph_base[k]     = -200 + 80 * k;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      answer_at[c]   = -1;
      spurious_at[c] = -1;
      next_req[c]    = 10 + int'($urandom_range(30));
      stuck_left[c]  = 0;
      stuck_code[c]  = 0;
    end
    foreach (flag_left[f]) flag_left[f] = 0;
    vin_base = 2400;
    iin_base = 1200;
  endtask

  initial begin
    int    seed;
    int    cycles;
    string test;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "feprot_smoke";
    boundary_test = test == "feprot_boundary";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
    void'($urandom(seed * 7 + RAILS));
    done     = 0;
    errors   = 0;
    rst_n    = 0;
    cycle    = 0;
    state    = '0;
    run      = '0;
    nactive  = '0;
    phase_on = '0;
    for (int r = 0; r < RAILS; r++) begin
      state[r*2+:2] = REGULATE;
      run[r] = 1;
      nactive[r*3+:3] = 3'(nfull_of(r));
      for (int i = 0; i < nfull_of(r); i++) phase_on[first_of(r)+i] = 1;
    end
    clear_models();
    configure();
    quiet();

    repeat (3) @(negedge clk);
    rst_n = 1;

    while (cycle < cycles) begin
      @(negedge clk);
      cycle++;
      for (int r = 0; r < RAILS; r++) begin
        nactive_last[r] = int'(nactive[r*3+:3]);
        state_last[r]   = state[r*2+:2];
      end
      drive();
      #1;
      check_frontend();
      check_protect();
      step_models();
    end

    if (cov_err == 0 || cov_stale == 0 || cov_rej == 0 || cov_pairs == 0 ||
        cov_cut == 0 || cov_shoot == 0 || cov_trim == 0 || cov_trim_limit == 0 ||
        cov_fault[0] == 0 || cov_fault[1] == 0 || cov_fault[2] == 0 || cov_fault[3] == 0) begin
      fail($sformatf(
           {
             "stimulus missed a case: err %0d stale %0d rej %0d pairs %0d ",
             "cut %0d shoot %0d trim %0d at limit %0d faults %0d %0d %0d %0d"
           },
           cov_err,
           cov_stale,
           cov_rej,
           cov_pairs,
           cov_cut,
           cov_shoot,
           cov_trim,
           cov_trim_limit,
           cov_fault[0],
           cov_fault[1],
           cov_fault[2],
           cov_fault[3]
           ));
    end
    if (boundary_test) begin
      if (cov_added == 0 || cov_rejoined == 0 || cov_stopped == 0 || cov_left_cut == 0)
        fail($sformatf(
             "boundary moves missed a case: added %0d rejoined %0d stopped %0d cut after leaving %0d",
             cov_added, cov_rejoined, cov_stopped, cov_left_cut));
      $display("RAILS=%0d: trims checked on %0d added, %0d rejoined and %0d stopped phases", RAILS,
               cov_added, cov_rejoined, cov_stopped);
      $display("RAILS=%0d: %0d cuts of phases that left the set at the last boundary", RAILS,
               cov_left_cut);
    end
    $display("RAILS=%0d: %0d error samples, %0d rejects, %0d cuts, %0d shoot, %0d errors", RAILS,
             cov_err, cov_rej, cov_cut, cov_shoot, errors);
    done = 1;
  end

endmodule
