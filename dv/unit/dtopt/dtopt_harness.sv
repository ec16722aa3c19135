// =============================================================================
// dtopt_harness.sv : optimizer, estimator stand-in, model and checks
// =============================================================================

module dtopt_harness
  import dtopt_pkg::*;
#(
    parameter int RAILS  = 1,
    parameter int PERIOD = 24
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output logic failed
);

  localparam int SETTLE_PERIODS = 1;
  localparam int WINDOW_PERIODS = 2;
  localparam int VERDICT_DELAY = 6;
  localparam int DONE_DELAY = 3;
  localparam int LATCH_LEAD = 5;

  // Cycle starts within the period, one per phase. Phase 0 starts in the
  // boundary cycle and so latches before it, and phase 1 latches in it.
  localparam int START_CYCLE[PHASES] = '{0, 5, 8, 12, 16, 20};

  // ---------------------------------------------------------------------------
  // DUT signals
  // ---------------------------------------------------------------------------
  logic               period;
  logic [        5:0] dt_wr;
  logic [       47:0] p_dt_lh;
  logic [       47:0] p_dt_hl;
  logic [        5:0] floor_wr;
  logic [       47:0] p_floor_lh;
  logic [       47:0] p_floor_hl;
  logic [RAILS*64-1:0] p_table;
  logic [RAILS*39-1:0] p_thr;
  logic [RAILS*13-1:0] p_hyst;
  logic [        7:0] backoff;
  logic [RAILS*13-1:0] p_irail;
  logic               irail_vld;
  logic [        5:0] shoot;
  logic [        5:0] dpwm_latch;
  logic [        5:0] dpwm_start;
  logic [RAILS*2-1:0] p_state;
  logic [        5:0] phase_on;
  logic               opt_en;
  logic [       15:0] settle;
  logic [        7:0] step_start;
  logic [        7:0] step_max;
  logic [        7:0] trim_max;
  logic [        3:0] pairs;
  logic [        3:0] pairs_max;
  logic [        3:0] reruns;
  logic [        7:0] conv_r;
  logic [        4:0] learn_sel;
  logic               pe_busy;
  logic               pe_apply_b;
  logic               pe_apply_a;
  logic               pe_flag;
  logic               pe_win_done;
  logic               pe_win_flag;
  logic               pe_verdict_vld;
  logic               pe_group_flag;
  logic               pe_pair_done;
  logic               pe_pair_flag;
  logic [        1:0] pe_verdict;

  logic [       47:0] opt_dt_lh;
  logic [       47:0] opt_dt_hl;
  logic [       47:0] opt_floor_lh;
  logic [       47:0] opt_floor_hl;
  logic [RAILS*2-1:0] opt_band;
  logic [  RAILS-1:0] opt_shoot_fault;
  logic               group_start;
  logic               group_order;
  logic               group_first;
  logic               group_abort;
  logic               group_rail;
  logic               group_type;
  logic [       11:0] group_delta;
  logic [  RAILS-1:0] converged;
  logic [  RAILS-1:0] trim_settled;
  logic [  RAILS-1:0] stalled;
  logic [       15:0] decisions;
  logic [       15:0] drops;
  logic [       17:0] learn_data;
  logic [        4:0] group_code;
  logic [        7:0] group_step;

  bvr_dtopt #(
      .RAILS(RAILS)
  ) u_dtopt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bvr_dpwm_period_i      (period),
      .bvr_regs_dt_wr_i       (dt_wr),
      .bvr_regs_dt_lh_i       (p_dt_lh),
      .bvr_regs_dt_hl_i       (p_dt_hl),
      .bvr_regs_floor_wr_i    (floor_wr),
      .bvr_regs_floor_lh_i    (p_floor_lh),
      .bvr_regs_floor_hl_i    (p_floor_hl),
      .bvr_regs_table_i       (p_table),
      .bvr_regs_band_thr_i    (p_thr),
      .bvr_regs_band_hyst_i   (p_hyst),
      .bvr_regs_backoff_i     (backoff),
      .bvr_prot_irail_i       (p_irail),
      .bvr_prot_irail_vld_i   (irail_vld),
      .bvr_prot_shoot_i       (shoot),
      .bvr_dpwm_latch_i       (dpwm_latch),
      .bvr_dpwm_start_i       (dpwm_start),
      .bvr_seq_state_i        (p_state),
      .bvr_seq_phase_on_i     (phase_on),
      .bvr_regs_opt_en_i      (opt_en),
      .bvr_regs_opt_settle_i  (settle),
      .bvr_regs_opt_step_i    (step_start),
      .bvr_regs_opt_step_max_i(step_max),
      .bvr_regs_opt_trim_step_max_i(trim_max),
      .bvr_regs_opt_pairs_i   (pairs),
      .bvr_regs_opt_pairs_max_i(pairs_max),
      .bvr_regs_opt_reruns_i  (reruns),
      .bvr_regs_opt_conv_i    (conv_r),
      .bvr_regs_learn_sel_i   (learn_sel),
      .bvr_pe_busy_i          (pe_busy),
      .bvr_pe_apply_b_i       (pe_apply_b),
      .bvr_pe_apply_a_i       (pe_apply_a),
      .bvr_pe_flag_i          (pe_flag),
      .bvr_pe_win_done_i      (pe_win_done),
      .bvr_pe_win_flag_i      (pe_win_flag),
      .bvr_pe_verdict_vld_i   (pe_verdict_vld),
      .bvr_pe_group_flag_i    (pe_group_flag),
      .bvr_pe_pair_done_i     (pe_pair_done),
      .bvr_pe_pair_flag_i     (pe_pair_flag),
      .bvr_pe_verdict_i       (pe_verdict),
      .bvr_opt_dt_lh_o        (opt_dt_lh),
      .bvr_opt_dt_hl_o        (opt_dt_hl),
      .bvr_opt_floor_lh_o     (opt_floor_lh),
      .bvr_opt_floor_hl_o     (opt_floor_hl),
      .bvr_opt_band_o         (opt_band),
      .bvr_opt_shoot_fault_o  (opt_shoot_fault),
      .bvr_opt_group_start_o  (group_start),
      .bvr_opt_group_order_o  (group_order),
      .bvr_opt_group_first_o  (group_first),
      .bvr_opt_group_abort_o  (group_abort),
      .bvr_opt_group_rail_o   (group_rail),
      .bvr_opt_group_type_o   (group_type),
      .bvr_opt_group_delta_o  (group_delta),
      .bvr_opt_converged_o    (converged),
      .bvr_opt_trim_settled_o (trim_settled),
      .bvr_opt_stalled_o      (stalled),
      .bvr_opt_decisions_o    (decisions),
      .bvr_opt_drops_o        (drops),
      .bvr_opt_learn_o        (learn_data),
      .bvr_opt_group_o        (group_code),
      .bvr_opt_step_o         (group_step)
  );

  // ---------------------------------------------------------------------------
  // Stimulus state, set by the tests
  // ---------------------------------------------------------------------------
  inputs_t   cfg;
  int        opt_point[EDGES];
  int        loss_margin;
  int        noise_pct;
  int        flat_low;
  int        flat_high;
  int        script[$];
  bit [5:0]  req_dt_wr;
  bit [5:0]  req_floor_wr;
  bit [5:0]  req_shoot;
  bit        req_flag;
  dtopt_model model;

  int        lead_max;
  bit        flag_groups[$];
  bit        flag_pairs[$];
  int        flag_code;
  bit        flag_all;

  // Logs. The start lists hold the first group of each decision, and the
  // group lists every group.
  int        start_codes[$];
  int        start_steps[$];
  int        group_codes[$];
  bit        group_orders[$];
  bit        group_firsts[$];
  bit        group_flags[$];
  bit        pair_flags[$];
  bit        group_rails[$];
  bit        group_types[$];
  int        group_deltas[$];
  int        pool_at_verdict[$];
  int        errors;
  int        aborts_seen;
  int        faults_seen;
  int        verdicts_seen;

  function automatic int live_of(int e);
    return (e % 2 != 0) ? int'(opt_dt_hl[(e/2)*8+:8]) : int'(opt_dt_lh[(e/2)*8+:8]);
  endfunction

  function automatic int floor_of(int e);
    return (e % 2 != 0) ? int'(opt_floor_hl[(e/2)*8+:8]) : int'(opt_floor_lh[(e/2)*8+:8]);
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("[%0t] RAILS=%0d ERROR: %s", $time, RAILS, what);
  endfunction

  // Quadratic about each edge's optimum, or flat between flat_low and
  // flat_high and linear outside when flat_high is set
  function automatic int loss();
    int sum = 0;
    for (int e = 0; e < EDGES; e++) begin
      int value = live_of(e);
      if (flat_high == 0) sum += (value - opt_point[e]) * (value - opt_point[e]);
      else if (value < flat_low) sum += flat_low - value;
      else if (value > flat_high) sum += value - flat_high;
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Estimator stand-in state
  // ---------------------------------------------------------------------------
  bit busy;
  bit pend;
  int segment;
  int seg_count;
  int monitor_count;
  bit window_flag;
  bit group_flagged;
  int done_timer;
  bit done_flag;
  int verdict_timer;
  int lead;
  bit order_g;
  bit code_flag;
  int window_loss[4];
  int pool_sum;
  int pool_count;
  int pair_first_dp;

  // Check state
  int cycle_in_period;
  bit prev_period;
  bit want_start;
  int want_code;
  int want_step;
  bit seen_start;

  // ---------------------------------------------------------------------------
  // One cycle: check, estimator, stimulus, model
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (!rst_n) begin
      cycle_in_period = PERIOD - 3;
      prev_period     = 0;
      want_start      = 0;
      seen_start      = 0;
      busy            = 0;
      pend            = 0;
      segment         = -1;
      seg_count       = 0;
      monitor_count   = 0;
      window_flag     = 0;
      group_flagged   = 0;
      done_timer      = 0;
      verdict_timer   = 0;
      period          = 0;
      dt_wr           = '0;
      floor_wr        = '0;
      shoot           = '0;
      dpwm_latch      = '0;
      dpwm_start      = '0;
      irail_vld       = 0;
      pe_apply_b      = 0;
      pe_apply_a      = 0;
      pe_flag         = 0;
      pe_win_done     = 0;
      pe_win_flag     = 0;
      pe_verdict_vld   = 0;
      pe_verdict      = 0;
      pe_group_flag   = 0;
      pe_pair_done    = 0;
      pe_pair_flag    = 0;
      pe_busy         = 0;
      lead            = 0;
      pool_sum        = 0;
      pool_count      = 0;
      if (model != null) model.reset();
    end else if (model != null) begin
      check_outputs();
      run_estimator();
      drive_inputs();
      model.cycle(cfg);
    end
  end

  // ---------------------------------------------------------------------------
  // Compare the DUT with the model
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    if (prev_period) begin
      for (int e = 0; e < EDGES; e++) begin
        if (live_of(e) != model.live[e])
          fail($sformatf("edge %0d live %0d, model %0d", e, live_of(e), model.live[e]));
        if (floor_of(e) != model.floor_v[e])
          fail($sformatf("edge %0d floor %0d, model %0d", e, floor_of(e), model.floor_v[e]));
      end
      if (opt_shoot_fault !== model.exp_fault[RAILS-1:0])
        fail($sformatf("shoot fault %b, model %b", opt_shoot_fault, model.exp_fault));
      want_start = model.exp_start;
      want_code  = model.exp_code;
      want_step  = model.exp_step;
      seen_start = 0;
    end
    if (group_abort !== model.exp_abort)
      fail($sformatf("abort %0b, model %0b", group_abort, model.exp_abort));
    if (group_abort) aborts_seen++;
    if (|opt_shoot_fault) faults_seen++;

    if (group_start) begin
      if (!want_start || seen_start) fail("group start the model did not expect");
      else if (int'(group_code) != want_code || int'(group_step) != want_step ||
               group_order !== model.exp_order || group_first !== model.exp_first)
        fail($sformatf("group %0d step %0d order %0b first %0b, model %0d step %0d order %0b first %0b",
                       group_code, group_step, group_order, group_first, want_code, want_step,
                       model.exp_order, model.exp_first));
      else if (int'(group_rail) != model.exp_rail || int'(group_type) != model.exp_type ||
               int'($signed(group_delta)) != model.exp_delta)
        fail($sformatf("group %0d rail %0d type %0d delta %0d, model %0d %0d %0d", group_code,
                       group_rail, group_type, $signed(group_delta), model.exp_rail, model.exp_type,
                       model.exp_delta));
      seen_start = 1;
      if (group_first) begin
        start_codes.push_back(int'(group_code));
        start_steps.push_back(int'(group_step));
      end
      group_codes.push_back(int'(group_code));
      group_orders.push_back(group_order);
      group_firsts.push_back(group_first);
      group_rails.push_back(group_rail);
      group_types.push_back(group_type);
      group_deltas.push_back(int'($signed(group_delta)));
    end

    // Status just ahead of the boundary
    if (cycle_in_period == PERIOD - 1) begin
      if (want_start && !seen_start) fail($sformatf("expected group %0d did not start", want_code));
      want_start = 0;
      if (int'(decisions) != model.decisions)
        fail($sformatf("decisions %0d, model %0d", decisions, model.decisions));
      if (int'(drops) != model.drops) fail($sformatf("drops %0d, model %0d", drops, model.drops));
      for (int r = 0; r < RAILS; r++)
        if (stalled[r] !== model.stalled[r])
          fail($sformatf("rail %0d stalled %0b, model %0b", r, stalled[r], model.stalled[r]));
      for (int r = 0; r < RAILS; r++)
        if (converged[r] !== model.converged(r))
          fail($sformatf("rail %0d converged %0b, model %0b", r, converged[r], model.converged(r)));
      for (int r = 0; r < RAILS; r++)
        if (trim_settled[r] !== model.trim_settled(r))
          fail($sformatf("rail %0d trim settled %0b, model %0b", r, trim_settled[r],
                         model.trim_settled(r)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Estimator stand-in
  // ---------------------------------------------------------------------------
  // Settle and window segments alternate after a lead-in. B is live in
  // windows 2 and 3 of an A-B-B-A group and in windows 1 and 4 of B-A-A-B.
  function automatic bit b_window(int window, bit order);
    return order ? (window == 0 || window == 3) : (window == 1 || window == 2);
  endfunction

  task automatic start_segment();
    int window = segment / 2;
    bit now_b = (segment < 8) && b_window(window, order_g);
    bit was_b = (segment > 0) && b_window(window - 1, order_g);
    if (now_b && !was_b) pe_apply_b = 1;
    if (!now_b && was_b) pe_apply_a = 1;
  endtask

  task automatic run_estimator();
    bit close = 0;
    cycle_in_period = (cycle_in_period + 1) % PERIOD;
    period          = (cycle_in_period == 0);
    pe_apply_b      = 0;
    pe_apply_a      = 0;
    pe_win_done     = 0;
    pe_verdict_vld   = 0;

    if (group_start && !busy) begin
      busy      = 1;
      pend      = 1;
      order_g   = group_order;
      code_flag = flag_all || int'(group_code) == flag_code;
      if (group_first) begin
        pool_sum   = 0;
        pool_count = 0;
      end
    end
    if (group_abort && busy) begin
      busy          = 0;
      pend          = 0;
      segment       = -1;
      lead          = 0;
      verdict_timer = 0;
    end
    pe_flag = window_flag;

    if (period) begin
      if (pend) begin
        pend          = 0;
        lead          = (lead_max > 0) ? $urandom_range(0, lead_max) : 0;
        group_flagged = (flag_groups.size() > 0) ? flag_groups.pop_front() : 0;
        group_flagged |= code_flag;
        close         = 1;
        if (lead == 0) begin
          segment   = 0;
          seg_count = 0;
          start_segment();
        end
      end else if (lead > 0) begin
        if (--lead == 0) begin
          segment   = 0;
          seg_count = 0;
          start_segment();
        end
      end else if (segment >= 0) begin
        seg_count++;
        if (seg_count >= ((segment % 2 == 0) ? SETTLE_PERIODS : WINDOW_PERIODS)) begin
          seg_count = 0;
          if (segment % 2 == 1) begin
            close = 1;
            group_flagged |= window_flag;
            window_loss[segment/2] = loss();
          end
          segment++;
          start_segment();
          if (segment == 8) begin
            segment       = -1;
            verdict_timer = VERDICT_DELAY;
          end
        end
      end else begin
        monitor_count++;
        if (monitor_count >= WINDOW_PERIODS) begin
          monitor_count = 0;
          close         = 1;
        end
      end
      if (close) begin
        done_timer  = DONE_DELAY;
        done_flag   = window_flag;
        window_flag = 0;
      end
    end else begin
      if (done_timer > 0 && --done_timer == 0) begin
        pe_win_done = 1;
        pe_win_flag = done_flag;
      end
      if (verdict_timer > 0 && --verdict_timer == 0 && busy) group_report();
    end

    if (req_flag) begin
      window_flag = 1;
      req_flag    = 0;
    end
    pe_busy = busy;
  endtask

  // End of a group: flag, pool of clean pairs, and the pooled verdict when a
  // clean B-A-A-B group completes a pair that the pair test passes
  task automatic group_report();
    int dp = 0;
    bit pair_flagged;
    pe_verdict_vld = 1;
    pe_group_flag  = group_flagged;
    pe_pair_done   = 0;
    pe_pair_flag   = 0;
    pe_verdict     = 0;
    busy           = 0;
    group_flags.push_back(group_flagged);
    if (!group_flagged) begin
      for (int w = 0; w < 4; w++) dp += b_window(w, order_g) ? window_loss[w] : -window_loss[w];
      if (!order_g) begin
        pair_first_dp = dp;
      end else begin
        pair_flagged = (flag_pairs.size() > 0) ? flag_pairs.pop_front() : 0;
        pair_flags.push_back(pair_flagged);
        if (pair_flagged) begin
          pe_pair_flag = 1;
        end else begin
          pool_sum += pair_first_dp + dp;
          pool_count += 2;
          pe_pair_done = 1;
          pe_verdict   = 2'(next_verdict());
          pool_at_verdict.push_back(pool_count);
          verdicts_seen++;
        end
      end
    end
  endtask

  function automatic int next_verdict();
    if (script.size() > 0) return script.pop_front();
    if (noise_pct > 0 && $urandom_range(0, 99) < noise_pct) return $urandom_range(0, 2);
    if (pool_sum < -loss_margin * pool_count) return VERDICT_B;
    if (pool_sum > loss_margin * pool_count) return VERDICT_A;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive the DUT and build the model inputs
  // ---------------------------------------------------------------------------
  task automatic drive_inputs();
    dt_wr     = '0;
    floor_wr  = '0;
    shoot     = req_shoot;
    req_shoot = '0;
    if (period) begin
      dt_wr        = req_dt_wr;
      floor_wr     = req_floor_wr;
      req_dt_wr    = '0;
      req_floor_wr = '0;
    end
    irail_vld = (cycle_in_period == PERIOD / 2);

    // Latch and start strobes of the switching phases
    for (int p = 0; p < PHASES; p++) begin
      dpwm_start[p] = cfg.phase_on[p] && cycle_in_period == START_CYCLE[p];
      dpwm_latch[p] = cfg.phase_on[p] &&
          cycle_in_period == (START_CYCLE[p] + PERIOD - LATCH_LEAD) % PERIOD;
    end

    for (int p = 0; p < PHASES; p++) begin
      p_dt_lh[p*8+:8]    = 8'(cfg.dt_lh[p]);
      p_dt_hl[p*8+:8]    = 8'(cfg.dt_hl[p]);
      p_floor_lh[p*8+:8] = 8'(cfg.floor_lh[p]);
      p_floor_hl[p*8+:8] = 8'(cfg.floor_hl[p]);
    end
    for (int r = 0; r < RAILS; r++) begin
      for (int k = 0; k < 4; k++) begin
        p_table[r*64+k*16+:8]   = 8'(cfg.table_lh[r][k]);
        p_table[r*64+k*16+8+:8] = 8'(cfg.table_hl[r][k]);
      end
      for (int k = 1; k <= 3; k++) p_thr[r*39+(k-1)*13+:13] = 13'(cfg.thr[r][k]);
      p_hyst[r*13+:13]  = 13'(cfg.hyst[r]);
      p_irail[r*13+:13] = 13'(cfg.irail[r]);
      p_state[r*2+:2]   = 2'(cfg.rail_state[r]);
    end
    backoff    = 8'(cfg.backoff);
    phase_on   = cfg.phase_on;
    opt_en     = cfg.en;
    settle     = 16'(cfg.settle);
    step_start = 8'(cfg.step_start);
    step_max   = 8'(cfg.step_max);
    trim_max   = 8'(cfg.trim_max);
    pairs      = 4'(cfg.pairs);
    pairs_max  = 4'(cfg.pairs_max);
    reruns     = 4'(cfg.reruns);
    conv_r     = 8'(cfg.conv_r);

    cfg.period      = period;
    cfg.dt_wr       = dt_wr;
    cfg.floor_wr    = floor_wr;
    cfg.shoot       = shoot;
    cfg.latch       = dpwm_latch;
    cfg.start       = dpwm_start;
    cfg.irail_vld   = irail_vld;
    cfg.busy        = pe_busy;
    cfg.apply_b     = pe_apply_b;
    cfg.apply_a     = pe_apply_a;
    cfg.flag        = pe_flag;
    cfg.win_done    = pe_win_done;
    cfg.win_flag    = pe_win_flag;
    cfg.result      = pe_verdict_vld;
    cfg.pair_done   = pe_pair_done;
    cfg.verdict     = int'(pe_verdict);
    cfg.group_flag  = pe_group_flag;
    cfg.pair_flag   = pe_pair_flag;
    prev_period     = period;
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic wait_periods(int count);
    repeat (count * PERIOD) @(posedge clk);
  endtask

  task automatic wait_starts(int count, int limit = 4000);
    int target = start_codes.size() + count;
    for (int i = 0; i < limit && start_codes.size() < target; i++) wait_periods(1);
    if (start_codes.size() < target) fail($sformatf("only %0d of %0d group starts", start_codes.size(), target));
  endtask

  task automatic wait_verdicts(int count, int limit = 4000);
    int target = verdicts_seen + count;
    for (int i = 0; i < limit && verdicts_seen < target; i++) wait_periods(1);
    if (verdicts_seen < target) fail("verdicts did not arrive");
    wait_periods(2);
  endtask

  task automatic wait_results(int count, int limit = 40000);
    int target = group_flags.size() + count;
    for (int i = 0; i < limit && group_flags.size() < target; i++) @(posedge clk);
    if (group_flags.size() < target) fail("group results did not arrive");
  endtask

  task automatic wait_groups(int count, int limit = 4000);
    int target = group_codes.size() + count;
    for (int i = 0; i < limit && group_codes.size() < target; i++) wait_periods(1);
    if (group_codes.size() < target) fail($sformatf("only %0d of %0d groups", group_codes.size(), target));
  endtask

  // Wait until B of the running group is applied
  task automatic wait_apply_b();
    do @(posedge clk); while (!(pe_apply_b && period));
    wait_periods(1);
  endtask

  task automatic write_dt(int p, int lh, int hl);
    @(posedge clk);
    cfg.dt_lh[p] = lh;
    cfg.dt_hl[p] = hl;
    req_dt_wr[p] = 1;
  endtask

  task automatic write_floor(int p, int lh, int hl);
    @(posedge clk);
    cfg.floor_lh[p] = lh;
    cfg.floor_hl[p] = hl;
    req_floor_wr[p] = 1;
  endtask

  task automatic shoot_at(int p);
    @(posedge clk);
    req_shoot[p] = 1;
    wait_periods(2);
  endtask

  // Event from the next cycle the phase starts. It is placed 4 cycles after the
  // start, the first cycle in which the store charges an event to that cycle.
  task automatic shoot_next_cycle(int p);
    do @(posedge clk); while (!dpwm_start[p]);
    repeat (3) @(posedge clk);
    req_shoot[p] = 1;
    wait_periods(2);
  endtask

  // One-cycle event in the given cycle of the period, counted from the boundary
  task automatic shoot_in_cycle(int p, int cycle);
    do @(posedge clk); while (cycle_in_period != (cycle + PERIOD - 1) % PERIOD);
    req_shoot[p] = 1;
    @(posedge clk);
  endtask

  task automatic set_band(int r, int b);
    @(posedge clk);
    cfg.irail[r] = (b == 0) ? 50 : cfg.thr[r][b] + 60;
  endtask

  function automatic bit is_trim(int code);
    return code >= 16;
  endfunction

  // ---------------------------------------------------------------------------
  // Default configuration
  // ---------------------------------------------------------------------------
  task automatic setup();
    cfg = '{default: 0};
    cfg.en         = 0;
    cfg.settle     = 2;
    cfg.step_start = 16;
    cfg.step_max   = 64;
    cfg.trim_max   = 64;
    cfg.pairs      = 1;
    cfg.pairs_max  = 0;
    cfg.reruns     = 4;
    cfg.conv_r     = 3;
    cfg.backoff    = 8;
    for (int r = 0; r < 2; r++) begin
      cfg.rail_state[r] = (r < RAILS) ? REGULATE : 0;
      cfg.thr[r][1]     = 150;
      cfg.thr[r][2]     = 350;
      cfg.thr[r][3]     = 600;
      cfg.hyst[r]       = 20;
      cfg.irail[r]      = 50;
      for (int k = 0; k < 4; k++) begin
        cfg.table_lh[r][k] = DT_MAX;
        cfg.table_hl[r][k] = DT_MAX;
      end
    end
    cfg.phase_on = 6'h3F;
    for (int e = 0; e < EDGES; e++) opt_point[e] = 60 + 5 * e;
    loss_margin = 0;
    noise_pct   = 0;
    lead_max    = 3;
    flag_code     = -1;
    flag_all      = 0;
    flat_low    = 0;
    flat_high   = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "dtopt_tests.svh"

  string test_name;

  initial begin
    done   = 0;
    failed = 0;
    errors = 0;
    setup();
    model = new(RAILS);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    wait (start);
    @(posedge clk);
    case (test_name)
      "dtopt_double":        test_double();
      "dtopt_reverse":       test_reverse();
      "dtopt_skip":          test_skip();
      "dtopt_converge":      test_converge();
      "dtopt_freeze":        test_freeze();
      "dtopt_pairs":         test_pairs();
      "dtopt_converge_pairs": test_converge_pairs();
      "dtopt_rerun":         test_rerun();
      "dtopt_drop":          test_drop();
      "dtopt_trim_step":     test_trim_step();
      "dtopt_pinned":        test_pinned();
      "dtopt_shoot_other":   test_shoot_other();
      "dtopt_abort":         test_abort();
      "dtopt_shoot_group":   test_shoot_group();
      "dtopt_shoot_idle":    test_shoot_idle();
      "dtopt_shoot_ceiling": test_shoot_ceiling();
      "dtopt_shoot_hold":    test_shoot_hold();
      "dtopt_shoot_late":    test_shoot_late();
      "dtopt_flat":          test_flat();
      "dtopt_flat_max":      test_flat_max();
      "dtopt_accept_inconclusive": test_accept_inconclusive();
      "dtopt_learn":         test_learn();
      "dtopt_rails":         test_rails();
      "dtopt_random":        test_random();
      "dtopt_rerun_limit":   test_rerun_limit();
      "dtopt_pair_flag":     test_pair_flag();
      "dtopt_stall":         test_stall();
      "dtopt_long_pool":     test_long_pool();
      "dtopt_trim_pool":     test_trim_pool();
      "dtopt_side_band":     test_side_band();
      default:               fail($sformatf("unknown test %s", test_name));
    endcase
    wait_periods(4);
    $display("RAILS=%0d starts %0d decisions %0d drops %0d skips %0d aborts %0d faults %0d errors %0d",
             RAILS, start_codes.size(), model.decisions, model.drops, model.skips, aborts_seen,
             faults_seen, errors);
    failed = (errors != 0);
    done   = 1;
  end

endmodule
