// =============================================================================
// seqopt_harness.sv : sequencer and dead-time store with reference model
// =============================================================================

// Integer indices use only their low bits
/* verilator lint_off UNUSEDSIGNAL */

module seqopt_harness #(
    parameter int RAILS  = 1,
    parameter int PERIOD = 20
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output logic failed
);

  localparam int PHASES = 6;
  localparam int DT_MAX = 205;
  localparam int HARD_FLOOR = 10;
  localparam int OFF = 0;
  localparam int SOFT_START = 1;
  localparam int REGULATE = 2;
  localparam int FAULT = 3;
  localparam int FLT_OC = 0;
  localparam int FLT_OV = 1;
  localparam int FLT_UV = 2;
  localparam int FLT_STAGE = 3;
  localparam int FLT_ERR_STALE = 4;
  localparam int FLT_ERR_FROZEN = 5;
  localparam int FLT_SHOOT = 6;
  localparam int LATCH_LEAD = 5;
  localparam int START_DELAY = 3;

  // Cycle starts within the period. Phase 0 latches before the boundary and
  // phase 1 latches in the boundary cycle.
  localparam int START_CYCLE[PHASES] = '{0, 4, 7, 10, 14, 17};

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  logic                    period;
  logic        [RAILS-1:0] sync_rail_en;
  logic        [RAILS-1:0] regs_rail_en;
  logic        [      9:0] target       [ RAILS];
  logic        [      7:0] slew         [ RAILS];
  logic        [      2:0] force_n      [ RAILS];
  logic        [RAILS-1:0] auto_shed;
  logic        [      7:0] dwell        [ RAILS];
  logic        [      9:0] add_thr      [ RAILS];
  logic        [      9:0] shed_thr     [ RAILS];
  logic        [      7:0] err_band     [ RAILS];
  logic        [      7:0] fault_clr    [ RAILS];
  logic signed [     12:0] irail        [ RAILS];
  logic                    irail_vld;
  logic        [RAILS-1:0] err_vld;
  logic        [      7:0] verr         [ RAILS];
  logic        [      3:0] prot_fault   [ RAILS];
  logic        [RAILS-1:0] err_stale;
  logic        [     13:0] duty         [ RAILS];
  logic        [     15:0] frozen_lim;
  logic                    vi_vld;
  logic        [     11:0] vin;

  logic        [      5:0] dt_wr;
  logic        [      7:0] dt_lh        [PHASES];
  logic        [      7:0] dt_hl        [PHASES];
  logic        [      5:0] floor_wr;
  logic        [      7:0] floor_lh     [PHASES];
  logic        [      7:0] floor_hl     [PHASES];
  logic        [     15:0] table_val    [ RAILS] [  4];
  logic        [     12:0] thr          [ RAILS] [1:3];
  logic        [     12:0] hyst         [ RAILS];
  logic        [      7:0] backoff;
  logic        [      5:0] shoot;
  logic        [      5:0] dpwm_latch;
  logic        [      5:0] dpwm_start;

  // ---------------------------------------------------------------------------
  // Packing
  // ---------------------------------------------------------------------------
  logic [RAILS*10-1:0] p_target, p_add_thr, p_shed_thr;
  logic [RAILS*8-1:0] p_slew, p_dwell, p_err_band, p_fault_clr, p_verr;
  logic [RAILS*14-1:0] p_duty;
  logic [RAILS*3-1:0] p_force_n;
  logic [RAILS*13-1:0] p_irail, p_hyst;
  logic [ RAILS*4-1:0] p_prot_fault;
  logic [RAILS*64-1:0] p_table;
  logic [RAILS*39-1:0] p_thr;
  logic [47:0] p_dt_lh, p_dt_hl, p_floor_lh, p_floor_hl;

  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      p_target[r*10+:10]   = target[r];
      p_add_thr[r*10+:10]  = add_thr[r];
      p_shed_thr[r*10+:10] = shed_thr[r];
      p_slew[r*8+:8]       = slew[r];
      p_dwell[r*8+:8]      = dwell[r];
      p_err_band[r*8+:8]   = err_band[r];
      p_fault_clr[r*8+:8]  = fault_clr[r];
      p_verr[r*8+:8]       = verr[r];
      p_duty[r*14+:14]     = duty[r];
      p_force_n[r*3+:3]    = force_n[r];
      p_irail[r*13+:13]    = irail[r];
      p_hyst[r*13+:13]     = hyst[r];
      p_prot_fault[r*4+:4] = prot_fault[r];
      for (int b = 0; b < 4; b++) p_table[(r*4+b)*16+:16] = table_val[r][b];
      for (int k = 1; k <= 3; k++) p_thr[r*39+(k-1)*13+:13] = thr[r][k];
    end
    for (int p = 0; p < PHASES; p++) begin
      p_dt_lh[p*8+:8]    = dt_lh[p];
      p_dt_hl[p*8+:8]    = dt_hl[p];
      p_floor_lh[p*8+:8] = floor_lh[p];
      p_floor_hl[p*8+:8] = floor_hl[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  wire [ RAILS*2-1:0] seq_state;
  wire [RAILS*10-1:0] seq_vset;
  wire [         5:0] seq_phase_on;
  wire [ RAILS*3-1:0] seq_nactive;
  wire [   RAILS-1:0] seq_run;
  wire [   RAILS-1:0] seq_all_off;
  wire [   RAILS-1:0] seq_crowbar;
  wire [ RAILS*8-1:0] seq_fault;
  wire [   RAILS-1:0] seq_fault_evt;
  wire [   RAILS-1:0] seq_preset;
  wire [RAILS*14-1:0] seq_preset_duty;
  wire [47:0] opt_dt_lh, opt_dt_hl, opt_floor_lh, opt_floor_hl;
  wire [RAILS*2-1:0] opt_band;
  wire [  RAILS-1:0] opt_shoot_fault;

  bvr_seq #(
      .RAILS(RAILS)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bvr_sync_rail_en_i   (sync_rail_en),
      .bvr_regs_rail_en_i   (regs_rail_en),
      .bvr_regs_vset_i      (p_target),
      .bvr_regs_slew_i      (p_slew),
      .bvr_regs_force_n_i   (p_force_n),
      .bvr_regs_auto_shed_i (auto_shed),
      .bvr_regs_dwell_i     (p_dwell),
      .bvr_regs_add_thr_i   (p_add_thr),
      .bvr_regs_shed_thr_i  (p_shed_thr),
      .bvr_regs_err_band_i  (p_err_band),
      .bvr_regs_fault_clr_i (p_fault_clr),
      .bvr_prot_irail_i     (p_irail),
      .bvr_prot_irail_vld_i (irail_vld),
      .bvr_fe_err_vld_i     (err_vld),
      .bvr_fe_verr_i        (p_verr),
      .bvr_prot_fault_i     (p_prot_fault),
      .bvr_fe_err_stale_i   (err_stale),
      .bvr_comp_duty_i      (p_duty),
      .bvr_regs_err_frozen_i(frozen_lim),
      .bvr_opt_shoot_fault_i(opt_shoot_fault),
      .bvr_dpwm_period_i    (period),
      .bvr_fe_vi_vld_i      (vi_vld),
      .bvr_fe_vin_i         (vin),
      .bvr_opt_dt_lh_i      (opt_dt_lh),
      .bvr_seq_state_o      (seq_state),
      .bvr_seq_vset_o       (seq_vset),
      .bvr_seq_phase_on_o   (seq_phase_on),
      .bvr_seq_nactive_o    (seq_nactive),
      .bvr_seq_run_o        (seq_run),
      .bvr_seq_all_off_o    (seq_all_off),
      .bvr_seq_crowbar_o    (seq_crowbar),
      .bvr_seq_fault_o      (seq_fault),
      .bvr_seq_fault_evt_o  (seq_fault_evt),
      .bvr_seq_preset_o     (seq_preset),
      .bvr_seq_preset_duty_o(seq_preset_duty)
  );

  // Optimizer held disabled, so the store is seen alone
  logic             opt_group_start;
  logic             opt_group_abort;
  logic [RAILS-1:0] opt_converged;
  logic [RAILS-1:0] opt_trim_settled;
  logic [     15:0] opt_decisions;
  logic [     17:0] opt_learn;
  logic [      4:0] opt_group;
  logic [      7:0] opt_step;
  logic             opt_group_order;
  logic             opt_group_first;
  logic             opt_group_rail;
  logic             opt_group_type;
  logic [     11:0] opt_group_delta;
  logic [RAILS-1:0] opt_stalled;
  logic [     15:0] opt_drops;

  bvr_dtopt #(
      .RAILS(RAILS)
  ) u_dtopt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bvr_dpwm_period_i    (period),
      .bvr_regs_dt_wr_i     (dt_wr),
      .bvr_regs_dt_lh_i     (p_dt_lh),
      .bvr_regs_dt_hl_i     (p_dt_hl),
      .bvr_regs_floor_wr_i  (floor_wr),
      .bvr_regs_floor_lh_i  (p_floor_lh),
      .bvr_regs_floor_hl_i  (p_floor_hl),
      .bvr_regs_table_i     (p_table),
      .bvr_regs_band_thr_i  (p_thr),
      .bvr_regs_band_hyst_i (p_hyst),
      .bvr_regs_backoff_i   (backoff),
      .bvr_prot_irail_i     (p_irail),
      .bvr_prot_irail_vld_i (irail_vld),
      .bvr_prot_shoot_i     (shoot),
      .bvr_dpwm_latch_i     (dpwm_latch),
      .bvr_dpwm_start_i     (dpwm_start),
      .bvr_seq_state_i      (seq_state),
      .bvr_seq_phase_on_i   (6'h3F),
      .bvr_regs_opt_en_i    (1'b0),
      .bvr_regs_opt_settle_i(16'd16),
      .bvr_regs_opt_step_i  (8'd16),
      .bvr_regs_opt_step_max_i(8'd64),
      .bvr_regs_opt_conv_i  (8'd4),
      .bvr_regs_opt_trim_step_max_i(8'd16),
      .bvr_regs_opt_pairs_i (4'd2),
      .bvr_regs_opt_pairs_max_i(4'd8),
      .bvr_regs_opt_reruns_i(4'd4),
      .bvr_regs_learn_sel_i (5'd0),
      .bvr_pe_busy_i        (1'b0),
      .bvr_pe_apply_b_i     (1'b0),
      .bvr_pe_apply_a_i     (1'b0),
      .bvr_pe_flag_i        (1'b0),
      .bvr_pe_win_done_i    (1'b0),
      .bvr_pe_win_flag_i    (1'b0),
      .bvr_pe_verdict_vld_i (1'b0),
      .bvr_pe_verdict_i     (2'd0),
      .bvr_pe_group_flag_i  (1'b0),
      .bvr_pe_pair_done_i   (1'b0),
      .bvr_pe_pair_flag_i   (1'b0),
      .bvr_opt_dt_lh_o      (opt_dt_lh),
      .bvr_opt_dt_hl_o      (opt_dt_hl),
      .bvr_opt_floor_lh_o   (opt_floor_lh),
      .bvr_opt_floor_hl_o   (opt_floor_hl),
      .bvr_opt_band_o       (opt_band),
      .bvr_opt_shoot_fault_o(opt_shoot_fault),
      .bvr_opt_group_start_o(opt_group_start),
      .bvr_opt_group_abort_o(opt_group_abort),
      .bvr_opt_group_order_o(opt_group_order),
      .bvr_opt_group_first_o(opt_group_first),
      .bvr_opt_group_rail_o (opt_group_rail),
      .bvr_opt_group_type_o (opt_group_type),
      .bvr_opt_group_delta_o(opt_group_delta),
      .bvr_opt_stalled_o    (opt_stalled),
      .bvr_opt_drops_o      (opt_drops),
      .bvr_opt_converged_o  (opt_converged),
      .bvr_opt_trim_settled_o (opt_trim_settled),
      .bvr_opt_decisions_o  (opt_decisions),
      .bvr_opt_learn_o      (opt_learn),
      .bvr_opt_group_o      (opt_group),
      .bvr_opt_step_o       (opt_step)
  );

  // ---------------------------------------------------------------------------
  // Period strobe
  // ---------------------------------------------------------------------------
  int cycle;
  int period_count;
  bit check_store;
  int errors;
  int store_errors;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle        <= 0;
      period_count <= 0;
    end else begin
      cycle <= cycle + 1;
      if (period) period_count <= period_count + 1;
    end
  end

  assign period = rst_n && (cycle % PERIOD == PERIOD - 1);

  for (genvar p = 0; p < PHASES; p++) begin : g_strobe
    assign dpwm_start[p] = rst_n && (cycle % PERIOD == START_CYCLE[p]);
    assign dpwm_latch[p] = rst_n && (cycle % PERIOD == (START_CYCLE[p] + PERIOD - LATCH_LEAD) % PERIOD);
  end

  // ---------------------------------------------------------------------------
  // Dead-time store reference model
  // ---------------------------------------------------------------------------
  int m_live[PHASES][2];
  int m_floor[PHASES][2];
  int m_band[RAILS];
  int m_pend[RAILS];
  bit m_pend_edge[PHASES][2];
  int m_pend_dt[PHASES][2];
  int m_latch_dt[PHASES][2];
  int m_run_dt[PHASES][2];
  bit [PHASES-1:0] m_start_hist[START_DELAY];
  bit m_hold[PHASES];
  bit m_latched[PHASES];
  bit m_shoot_fault[RAILS];

  function automatic int rail_of(int p);
    return (RAILS > 1 && p >= 4) ? 1 : 0;
  endfunction

  function automatic int clamp_dt(int value, int floor);
    int low;
    low = (floor > HARD_FLOOR) ? floor : HARD_FLOOR;
    if (value > DT_MAX) value = DT_MAX;
    return (value < low) ? low : value;
  endfunction

  function automatic int min_max(int value);
    return (value > DT_MAX) ? DT_MAX : value;
  endfunction

  // Blocking assignments on purpose, the model is a sequential program
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (m_live[p, e]) begin
        m_live[p][e]      = DT_MAX;
        m_floor[p][e]     = 0;
        m_pend_edge[p][e] = 0;
        m_pend_dt[p][e]   = 0;
        m_latch_dt[p][e]  = DT_MAX;
        m_run_dt[p][e]    = DT_MAX;
      end
      foreach (m_start_hist[k]) m_start_hist[k] = '0;
      foreach (m_band[r]) begin
        m_band[r] = 0;
        m_pend[r] = 0;
        m_shoot_fault[r] = 0;
      end
      foreach (m_hold[p]) begin
        m_hold[p]       = 0;
        m_latched[p]    = 0;
      end
    end else begin
      int new_pend[RAILS];
      bit band_change[RAILS];
      bit shoot_now[PHASES];
      int next_latch_dt[PHASES][2];
      int next_run_dt[PHASES][2];

      foreach (m_shoot_fault[r]) m_shoot_fault[r] = 0;

      // Cycle records. With the optimizer off no B is live, so an event backs
      // off both edges and raises their floors from the values its cycle ran
      // with, the cycle that started at least 4 cycles before the event.
      foreach (m_live[p, e]) begin
        next_latch_dt[p][e] = dpwm_latch[p] ? m_live[p][e] : m_latch_dt[p][e];
        next_run_dt[p][e]   = m_start_hist[START_DELAY-1][p] ? m_latch_dt[p][e] : m_run_dt[p][e];
        if (shoot[p] && !m_hold[p]) begin
          if (!m_pend_edge[p][e] || m_run_dt[p][e] > m_pend_dt[p][e]) m_pend_dt[p][e] = m_run_dt[p][e];
          m_pend_edge[p][e] = 1;
        end
      end

      // A held phase ignores its events until it starts a cycle latched after
      // the boundary that applied the last one
      foreach (shoot_now[p]) begin
        shoot_now[p] = m_pend_edge[p][0] | m_pend_edge[p][1];
        if (m_hold[p] && m_latched[p] && dpwm_start[p]) begin
          m_hold[p]    = 0;
          m_latched[p] = 0;
        end else if (m_hold[p] && dpwm_latch[p]) begin
          m_latched[p] = 1;
        end
      end

      // Band decision from this cycle's sample
      for (int r = 0; r < RAILS; r++) begin
        int b, cur;
        b   = m_pend[r];
        cur = int'(irail[r]);
        if (irail_vld) begin
          while (b < 3 && cur > int'(thr[r][b+1]) + int'(hyst[r])) b++;
          if (b == m_pend[r]) while (b > 0 && cur < int'(thr[r][b]) - int'(hyst[r])) b--;
        end
        new_pend[r] = b;
      end

      if (period) begin
        for (int r = 0; r < RAILS; r++) begin
          band_change[r] = (m_pend[r] != m_band[r]);
          m_band[r] = m_pend[r];
        end
        for (int p = 0; p < PHASES; p++) begin
          int r;
          bit full;
          r    = rail_of(p);
          full = 1;
          for (int e = 0; e < 2; e++) begin
            int l0, f, l, sw_dt, sw_fl, tv;
            l0 = m_live[p][e];
            f = m_floor[p][e];
            l = l0;
            sw_dt = (e == 0) ? int'(dt_lh[p]) : int'(dt_hl[p]);
            sw_fl = (e == 0) ? int'(floor_lh[p]) : int'(floor_hl[p]);
            tv    = (e == 0) ? int'(table_val[r][m_band[r]][7:0]) : int'(table_val[r][m_band[r]][15:8]);
            if (band_change[r]) l = tv;
            if (dt_wr[p]) l = sw_dt;
            if (floor_wr[p]) f = min_max(sw_fl);
            l = clamp_dt(l, f);
            if (f != DT_MAX) full = 0;
            if (shoot_now[p]) begin
              int raise;
              raise = min_max(m_pend_dt[p][e] + int'(backoff));
              if (raise > f) f = raise;
              l = clamp_dt(min_max(l + int'(backoff)), f);
            end
            m_live[p][e]  = l;
            m_floor[p][e] = f;
          end
          if (shoot_now[p] && full) m_shoot_fault[r] = 1;
          if (shoot_now[p]) begin
            m_hold[p]    = 1;
            m_latched[p] = 0;
          end
          m_pend_edge[p] = '{0, 0};
        end
      end

      m_latch_dt = next_latch_dt;
      m_run_dt   = next_run_dt;
      for (int k = START_DELAY - 1; k > 0; k--) m_start_hist[k] = m_start_hist[k-1];
      m_start_hist[0] = dpwm_start;

      foreach (m_pend[r]) m_pend[r] = new_pend[r];
    end
  end

  // Compared half a cycle after every edge

  always @(negedge clk) begin
    if (rst_n && check_store) begin
      for (int p = 0; p < PHASES; p++) begin
        if (int'(opt_dt_lh[p*8+:8]) != m_live[p][0] || int'(opt_dt_hl[p*8+:8]) != m_live[p][1] ||
            int'(opt_floor_lh[p*8+:8]) != m_floor[p][0] ||
            int'(opt_floor_hl[p*8+:8]) != m_floor[p][1]) begin
          if (store_errors < 5)
            $display(
                "R%0d cycle %0d phase %0d: dut lh %0d/%0d hl %0d/%0d, model lh %0d/%0d hl %0d/%0d",
                RAILS,
                cycle,
                p,
                opt_dt_lh[p*8+:8],
                opt_floor_lh[p*8+:8],
                opt_dt_hl[p*8+:8],
                opt_floor_hl[p*8+:8],
                m_live[p][0],
                m_floor[p][0],
                m_live[p][1],
                m_floor[p][1]
            );
          store_errors++;
        end
      end
      for (int r = 0; r < RAILS; r++) begin
        if (int'(opt_band[r*2+:2]) != m_band[r] || opt_shoot_fault[r] != m_shoot_fault[r]) begin
          if (store_errors < 5)
            $display(
                "R%0d cycle %0d rail %0d: dut band %0d fault %0d, model band %0d fault %0d",
                RAILS,
                cycle,
                r,
                opt_band[r*2+:2],
                opt_shoot_fault[r],
                m_band[r],
                m_shoot_fault[r]
            );
          store_errors++;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  string test_name;

  function automatic int n_full(int r);
    return (RAILS == 1) ? 6 : ((r == 0) ? 4 : 2);
  endfunction

  function automatic int state_of(int r);
    return int'(seq_state[r*2+:2]);
  endfunction

  function automatic int vset_of(int r);
    return int'(seq_vset[r*10+:10]);
  endfunction

  function automatic int nact_of(int r);
    return int'(seq_nactive[r*3+:3]);
  endfunction

  function automatic logic [7:0] fault_of(int r);
    return seq_fault[r*8+:8];
  endfunction

  task automatic fail(string msg);
    if (errors < 10) $display("R%0d cycle %0d: %s", RAILS, cycle, msg);
    errors++;
  endtask

  task automatic expect_eq(string what, int got, int want);
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
  endtask

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic to_boundary();
    do @(negedge clk); while (!period);
  endtask

  // Waits until the cycle after the next boundary
  task automatic past_boundary();
    to_boundary();
    step();
  endtask

  task automatic pulse_cause(int r, int cause);
    case (cause)
      FLT_OC:         prot_fault[r][0] = 1'b1;
      FLT_OV:         prot_fault[r][1] = 1'b1;
      FLT_UV:         prot_fault[r][2] = 1'b1;
      FLT_STAGE:      prot_fault[r][3] = 1'b1;
      FLT_ERR_STALE:  err_stale[r] = 1'b1;
      default:        ;
    endcase
    step();
    prot_fault[r] = '0;
    err_stale[r]  = 1'b0;
  endtask

  task automatic clear_faults(int r, logic [7:0] bits);
    fault_clr[r] = bits;
    step();
    fault_clr[r] = '0;
  endtask

  // Irail sample once per period, in the middle
  bit irail_auto;
  int irail_slot;

  assign irail_vld = irail_auto && rst_n && (cycle % PERIOD == irail_slot);

  // Preset strobes, counted with the duty and code they carried, and DT_LH
  // of the rail's first phase in the cycle that decided the start
  int preset_count[RAILS];
  int preset_duty[RAILS];
  int preset_vset[RAILS];
  int preset_dead[RAILS];
  logic [47:0] dt_lh_before;

  always @(posedge clk) dt_lh_before <= opt_dt_lh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (preset_count[r]) preset_count[r] <= 0;
    end else begin
      for (int r = 0; r < RAILS; r++) begin
        if (seq_preset[r]) begin
          preset_count[r] <= preset_count[r] + 1;
          preset_duty[r]  <= int'(seq_preset_duty[r*14+:14]);
          preset_vset[r]  <= int'(seq_vset[r*10+:10]);
          preset_dead[r]  <= int'(dt_lh_before[((r == 0) ? 0 : 4)*8+:8]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Defaults
  // ---------------------------------------------------------------------------
  task automatic defaults();
    sync_rail_en = '0;
    regs_rail_en = '0;
    auto_shed    = '0;
    err_vld      = '0;
    err_stale    = '0;
    frozen_lim   = 16'd256;
    vi_vld       = 1'b1;
    vin          = 12'd2500;
    foreach (duty[r]) duty[r] = 14'd1000;
    dt_wr        = '0;
    floor_wr     = '0;
    shoot        = '0;
    backoff      = 8'd8;
    irail_auto   = 1'b1;
    irail_slot   = PERIOD / 2;
    for (int r = 0; r < RAILS; r++) begin
      target[r]     = 10'd800;
      slew[r]       = 8'd1;
      force_n[r]    = '0;
      dwell[r]      = 8'd64;
      add_thr[r]    = 10'd150;
      shed_thr[r]   = 10'd100;
      err_band[r]   = 8'd10;
      fault_clr[r]  = '0;
      irail[r]      = '0;
      verr[r]       = '0;
      prot_fault[r] = '0;
      hyst[r]       = 13'd20;
      thr[r][1]     = 13'd150;
      thr[r][2]     = 13'd350;
      thr[r][3]     = 13'd600;
      for (int b = 0; b < 4; b++) table_val[r][b] = 16'hCDCD;
    end
    for (int p = 0; p < PHASES; p++) begin
      dt_lh[p]    = '0;
      dt_hl[p]    = '0;
      floor_lh[p] = '0;
      floor_hl[p] = '0;
    end
  endtask

  initial defaults();

  `include "seqopt_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    done         = 1'b0;
    failed       = 1'b0;
    check_store  = 1'b0;
    errors       = 0;
    store_errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    wait (start);
    step(2);
    case (test_name)
      "seq_soft_start": test_seq_soft_start();
      "seq_shed":       test_seq_shed();
      "seq_fault":      test_seq_fault();
      "seq_frozen":     test_seq_frozen();
      "seq_track":      test_seq_track();
      "seq_exit":       test_seq_exit();
      "seq_ov_ramp":    test_seq_ov_ramp();
      "dtopt_random":   test_dtopt_random();
      "dtopt_ceiling":  test_dtopt_ceiling();
      default:          fail($sformatf("unknown test '%s'", test_name));
    endcase
    failed = (errors + store_errors) != 0;
    done   = 1'b1;
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
