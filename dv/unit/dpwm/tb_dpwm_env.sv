// =============================================================================
// tb_dpwm_env.sv : DPWM stimulus, edge model and checks
// =============================================================================

module tb_dpwm_env #(
    parameter int RAILS = 1
) (
    input logic clk,
    input logic enable
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int PH = 6;
  localparam int L_LATCH = 5;
  localparam int PERIOD = 320;
  localparam int TICKS = 10240;
  localparam int RAIL_B = 1280;
  localparam int HARD = 10;
  localparam int DT_MAX = 205;
  localparam int VI_GAP = 160;
  localparam int WATCHDOG = 400000;
  localparam int ERR_SPACE = 40;
  localparam int ERR_ADV_RESET = 48;

  localparam int ST_OFF = 0;
  localparam int ST_LS = 1;
  localparam int ST_DLH = 2;
  localparam int ST_HS = 3;
  localparam int ST_DHL = 4;

  // ---------------------------------------------------------------------------
  // Inputs of one cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    bit       rst_n;
    int       duty[2];
    int       trim[PH];
    int       dt_lh[PH];
    int       dt_hl[PH];
    int       floor_lh[PH];
    int       floor_hl[PH];
    bit [5:0] phase_on;
    bit [1:0] all_off;
    bit [1:0] crowbar;
    bit [5:0] oc_cut;
    int       min_pulse;
    int       err_adv;
    int       iph_lead;
  } inputs_t;

  inputs_t in_cur, in_prev;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                rst_n;
  logic [RAILS*14-1:0] duty;
  logic [        59:0] trim;
  logic [        47:0] dt_lh;
  logic [        47:0] dt_hl;
  logic [        47:0] floor_lh;
  logic [        47:0] floor_hl;
  logic [         5:0] phase_on;
  logic [   RAILS-1:0] all_off;
  logic [   RAILS-1:0] crowbar;
  logic [         5:0] oc_cut;
  logic [         7:0] min_pulse;
  logic [         7:0] err_adv;
  logic [         7:0] iph_lead;

  logic                period;
  logic [         8:0] cnt;
  logic [         5:0] gate_hs;
  logic [         5:0] gate_ls;
  logic [        29:0] fine_hs;
  logic [        29:0] fine_ls;
  logic [   RAILS-1:0] err_req;
  logic [         5:0] iph_req;
  logic [         5:0] iph_pre;
  logic                vi_req;
  logic [         5:0] start;
  logic [         5:0] latch;
  logic [        17:0] state;

  bvr_dpwm #(
      .RAILS(RAILS)
  ) u_dut (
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
      .bvr_dpwm_period_o   (period),
      .bvr_dpwm_cnt_o      (cnt),
      .bvr_dpwm_gate_hs_o  (gate_hs),
      .bvr_dpwm_gate_ls_o  (gate_ls),
      .bvr_dpwm_fine_hs_o  (fine_hs),
      .bvr_dpwm_fine_ls_o  (fine_ls),
      .bvr_dpwm_err_req_o  (err_req),
      .bvr_dpwm_iph_req_o  (iph_req),
      .bvr_dpwm_iph_pre_o  (iph_pre),
      .bvr_dpwm_vi_req_o   (vi_req),
      .bvr_dpwm_start_o    (start),
      .bvr_dpwm_latch_o    (latch),
      .bvr_dpwm_state_o    (state)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  string test_name;
  int    seed;
  int cyc;

  function automatic int rail_of(int phase);
    return (RAILS == 2 && phase >= 4) ? 1 : 0;
  endfunction

  function automatic int n_full(int rail);
    if (RAILS == 1) return 6;
    return (rail == 0) ? 4 : 2;
  endfunction

  function automatic int first_phase(int rail);
    return (rail == 0) ? 0 : 4;
  endfunction

  function automatic int rail_shift(int rail);
    return (rail == 1) ? RAIL_B : 0;
  endfunction

  function automatic int offset_of(int rank, int n, int rail);
    real exact;
    exact = real'(rank) * real'(TICKS) / real'(n);
    return int'($floor(exact + 0.5)) + rail_shift(rail);
  endfunction

  function automatic int mod_period(int value);
    int r;
    r = value % PERIOD;
    return (r < 0) ? r + PERIOD : r;
  endfunction

  // Error slot s of a rail starts at the coarse part of its full-count offset
  function automatic int slot_cycle(int slot, int rail);
    return offset_of(slot, n_full(rail), rail) / 32;
  endfunction

  // Reset leaves served the slots whose requests fell before the boundary at
  // the reset ERR_ADV
  function automatic int first_slot(int rail);
    for (int s = 0; s < n_full(rail); s++) if (slot_cycle(s, rail) > ERR_ADV_RESET) return s;
    return 0;
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int imin(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int dt_eff(int command, int floor_value);
    return imin(imax(imax(command, floor_value), HARD), DT_MAX);
  endfunction

  function automatic int walk_cycles(int step);
    if (RAILS == 1) return (step * TICKS) / (6 * 1024);
    return (step * RAIL_B) / 1024;
  endfunction

  bit failed;

  task automatic fail(string msg);
    if (failed) return;
    failed = 1;
    $display("TEST %s FAILED: %s (cycle %0d)", test_name, msg, cyc);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  int m_cnt;
  int m_pidx;
  bit m_err         [ 2];
  int m_err_slot    [ 2];
  int m_err_lead    [ 2];
  int m_err_since   [ 2];
  int m_err_served  [ 2];
  bit m_vi;

  int m_tgt         [PH];
  int m_tgt_d1      [PH];
  int m_tgt_d2      [PH];
  bit m_due_ok;

  int m_st          [PH];
  bit m_hs          [PH];
  bit m_ls          [PH];
  int m_fhs         [PH];
  int m_fls         [PH];
  bit m_start       [PH];
  bit m_latch       [PH];
  bit m_req         [PH];
  bit m_pre         [PH];
  bit m_pre_done    [PH];
  int m_pre_ahead   [PH];

  bit m_pend        [PH];
  bit m_late        [PH];
  int m_latch_cyc   [PH];
  int s_fine        [PH];
  bit s_on          [PH];
  int s_dtlh        [PH];
  int s_dthl        [PH];
  int s_d           [PH];
  int s_mp          [PH];

  int c_hs_on       [PH];
  int c_hs_off      [PH];
  int c_ls_on       [PH];
  int c_mid_cyc     [PH];
  int c_dtlh        [PH];
  int c_dthl        [PH];
  int c_d           [PH];
  int c_mp          [PH];
  bit m_skip        [PH];
  bit m_alive       [PH];
  int m_ls_on_tick  [PH];
  int m_ls_mp       [PH];
  int m_hs_off_tick [PH];
  bit m_return      [PH];

  // Coverage of interruptions, indexed by gate state
  int cov_cut       [ 5];
  int cov_crowbar   [ 5];
  int cov_all_off   [ 5];
  int cov_delayed;
  int cov_skip;
  int cov_late_skip;
  int cov_shed;
  int cov_add;
  int cov_d_min;
  int cov_d_max;
  int cov_dt_hard;
  int cov_dt_max;
  int cov_floor;
  int cov_reset;
  bit cov_n_seen    [ 2] [7];
  int cov_err_late  [ 2];
  int cov_err_spaced[ 2];
  int cov_err_again [ 2];
  int cov_pre_again;
  int cov_pre_late;
  int cov_pre_zero;
  int cov_pre_max;
  int cov_pre_merge;

  // Edge history seen on the DUT outputs
  bit m_hs_cut      [PH];
  int e_hs_off      [PH];
  int e_ls_off      [PH];
  int e_hs_on       [PH];
  int e_dthl        [PH];
  bit p_hs          [PH];
  bit p_ls          [PH];
  int p_fhs         [PH];
  int p_fls         [PH];
  int per_err       [ 2];
  int err_owed      [ 2];
  int err_sent      [ 2];
  int err_last      [ 2];
  int err_gap_min   [ 2];
  bit err_armed;
  int per_vi;
  int vi_seen       [ $];
  int walk_ok;
  int walk_first    [ $];
  int walk_wrap;

  // Stimulus state
  int first_release;
  bit count_checks;
  int n_want        [ 2];
  int pulse_left;
  int periods;
  int debug_phase;

  // Directed ERR_ADV steps
  typedef struct {
    int period;
    int count;
    int value;
  } adv_step_t;

  adv_step_t adv_steps[$];
  int        adv_step;
  int        adv_show;

  // Directed IPH_LEAD and phase-count steps, -1 leaves a field unchanged
  typedef struct {
    int period;
    int count;
    int lead;
    int n_a;
    int n_b;
    int narrow;
  } lead_step_t;

  lead_step_t       lead_steps  [ $];
  int               lead_step;

  // Pre-start requests counted against starts
  int               pre_seen    [PH];
  int               pre_state   [PH];
  int               pre_quiet   [ 2];
  int               pre_starts;
  int               pre_skipped;
  int               mid_moves;
  bit         [5:0] on_before;

  // Offset return after a late start
  localparam int RETURN_LIMIT = 971;
  localparam int RETURN_HOLD = 6 * PERIOD;
  localparam int RETURN_SETTLE = 5 * PERIOD;

  typedef struct {
    bit [5:0] from_on;
    bit [5:0] to_on;
    int       duty;
  } move_t;

  move_t moves        [ $];
  int    move_index;
  int    move_timer;
  bit    move_running;
  bit    moves_done;
  int    move_change;
  int    move_skips;
  int    move_delays;
  int    first_on     [PH];
  bit    r_hs         [PH];

  task automatic model_reset();
    m_cnt    = 0;
    m_pidx   = 0;
    m_due_ok = 0;
    m_vi     = 0;
    m_err    = '{0, 0};
    for (int r = 0; r < 2; r++) begin
      m_err_slot[r]   = first_slot(r);
      m_err_lead[r]   = slot_cycle(m_err_slot[r], r);
      m_err_since[r]  = ERR_SPACE;
      m_err_served[r] = -1;
    end
    for (int k = 0; k < PH; k++) begin
      m_tgt[k]         = 0;
      m_tgt_d1[k]      = 0;
      m_tgt_d2[k]      = 0;
      m_pre_done[k]    = 0;
      m_pre_ahead[k]   = -1;
      m_st[k]          = ST_OFF;
      m_hs[k]          = 0;
      m_ls[k]          = 0;
      m_fhs[k]         = 0;
      m_fls[k]         = 0;
      m_start[k]       = 0;
      m_latch[k]       = 0;
      m_req[k]         = 0;
      m_pre[k]         = 0;
      m_pend[k]        = 0;
      m_late[k]        = 0;
      m_skip[k]        = 0;
      m_alive[k]       = 0;
      m_ls_on_tick[k]  = -100000;
      m_ls_mp[k]       = 0;
      m_hs_off_tick[k] = -100000;
      m_return[k]      = 0;
      c_mp[k]          = 0;
      c_dthl[k]        = 0;
    end
  endtask

  // Offsets of every phase from one phase_on vector
  task automatic targets_of(input bit [5:0] on, inout int tgt[PH]);
    int n   [ 2];
    int rank[PH];
    n = '{0, 0};
    for (int k = 0; k < PH; k++) begin
      rank[k] = n[rail_of(k)];
      if (on[k]) n[rail_of(k)]++;
    end
    for (int k = 0; k < PH; k++) if (on[k]) tgt[k] = offset_of(rank[k], n[rail_of(k)], rail_of(k));
  endtask

  // Return from DEAD_LH once this cycle's HL dead time since the last HS off
  // has passed
  task automatic ls_return(int k, int base);
    int tick;
    tick = imax(base, m_hs_off_tick[k] + c_dthl[k]);
    if (tick < base + 32) begin
      ls_turns_on(k, tick);
      m_return[k] = 0;
    end
  endtask

  // LS on edge at an absolute tick
  task automatic ls_turns_on(int k, int tick);
    m_ls[k]         = 1;
    m_fls[k]        = int'(tick % 32);
    m_ls_on_tick[k] = tick;
    m_ls_mp[k]      = c_mp[k];
    m_st[k]         = ST_LS;
  endtask

  // HS off edge at an absolute tick
  task automatic hs_turns_off(int k, int tick);
    m_hs[k]          = 0;
    m_fhs[k]         = int'(tick % 32);
    m_hs_off_tick[k] = tick;
  endtask

  // Crowbar drops a pending start
  task automatic drop_start(int k);
    m_pend[k] = 0;
    m_late[k] = 0;
  endtask

  // A start due while late that cannot go is dropped with LS left on, and it
  // also absorbs a skip asked for by a cut because that cycle is skipped anyway.
  task automatic late_skip_start(int k);
    m_pend[k] = 0;
    m_late[k] = 0;
    m_skip[k] = 0;
    cov_late_skip++;
  endtask

  // Pre-start request of cycle m, from C and IPH_LEAD as they stood in cycle
  // m-1. C follows the phase enables one cycle later, two cycles ahead of the
  // latch decision. A start takes place in the cycle in which the counter
  // reaches C, and a C that moves before then keeps the start it had. The
  // first cycle of a start inside the lead is used up even when the request is
  // blocked.
  task automatic pre_start_request(int k, int old_st, bit aoff, bit cbar);
    int ahead;
    if (m_pre_ahead[k] == 0) m_pre_done[k] = 0;
    ahead          = mod_period(m_tgt_d1[k] / 32 - m_cnt);
    m_pre_ahead[k] = ahead;
    m_pre[k]       = 0;
    if (m_pre_done[k] && ahead == in_prev.iph_lead) cov_pre_again++;
    if (!m_pre_done[k] && ahead <= in_prev.iph_lead) begin
      m_pre_done[k] = 1;
      m_pre[k] = m_due_ok && in_prev.phase_on[k] && (old_st != ST_OFF) && !aoff && !cbar;
      if (m_pre[k] && ahead < in_prev.iph_lead) cov_pre_late++;
      if (m_pre[k] && ahead == 0) cov_pre_zero++;
      if (m_pre[k] && in_prev.iph_lead == 255) cov_pre_max++;
    end
  endtask

  // Advance the model from cycle m-1 to cycle m
  task automatic model_step();
    int base;
    int old_st;
    bit aoff, cbar, cut;
    bit arrive, ls_ok_now, late_skip;
    bit mid;

    base  = 32 * cyc;

    m_cnt = (m_cnt == PERIOD - 1) ? 0 : m_cnt + 1;
    if (m_cnt == 0) m_pidx++;

    m_tgt_d2 = m_tgt_d1;
    m_tgt_d1 = m_tgt;
    targets_of(in_prev.phase_on, m_tgt);

    // Error requests: the next slot of the rail is requested once its start is
    // at most ERR_ADV cycles ahead and ERR_SPACE cycles have passed since the
    // rail's last request
    for (int r = 0; r < RAILS; r++) begin
      int next;
      m_err_lead[r]--;
      m_err_served[r]--;
      if (m_err_since[r] < ERR_SPACE) m_err_since[r]++;
      if (m_err_served[r] >= 0 && m_err_served[r] == in_prev.err_adv) cov_err_again[r]++;
      m_err[r] = (m_err_lead[r] <= in_prev.err_adv) && (m_err_since[r] >= ERR_SPACE);
      if (m_err_lead[r] <= in_prev.err_adv && !m_err[r]) cov_err_spaced[r]++;
      if (m_err[r]) begin
        if (m_err_lead[r] < in_prev.err_adv) cov_err_late[r]++;
        next            = (m_err_slot[r] + 1) % n_full(r);
        m_err_served[r] = m_err_lead[r];
        m_err_lead[r] += mod_period(slot_cycle(next, r) - slot_cycle(m_err_slot[r], r));
        m_err_slot[r]  = next;
        m_err_since[r] = 0;
      end
    end
    m_vi = (m_cnt == walk_cycles(m_pidx % 32)) || (m_cnt == walk_cycles(m_pidx % 32) + VI_GAP);

    for (int k = 0; k < PH; k++) begin
      aoff = in_prev.all_off[rail_of(k)];
      cbar = in_prev.crowbar[rail_of(k)];
      cut = in_prev.oc_cut[k];
      old_st = m_st[k];

      pre_start_request(k, old_st, aoff, cbar);
      mid = 0;
      m_start[k] = 0;

      m_hs_cut[k] = aoff || ((cut || cbar) && old_st == ST_HS);

      // Second early start after a delayed one
      arrive = m_pend[k] && (cyc == m_latch_cyc[k] + L_LATCH) && !cbar;
      ls_ok_now = (old_st == ST_OFF) ||
          (old_st == ST_LS && base + s_fine[k] - m_ls_on_tick[k] >= 32 + m_ls_mp[k]);
      late_skip = arrive && m_late[k] && !ls_ok_now;

      if (cut) cov_cut[old_st]++;
      if (cbar) cov_crowbar[old_st]++;
      if (aoff) cov_all_off[old_st]++;

      if (aoff) begin
        if (m_hs[k]) hs_turns_off(k, base);
        if (m_ls[k]) begin
          m_ls[k]  = 0;
          m_fls[k] = 0;
        end
        m_st[k]    = ST_OFF;
        m_return[k] = 0;
        m_pend[k]  = 0;
        m_late[k]  = 0;
        m_skip[k]  = 0;
        m_alive[k] = 0;
      end else begin
        case (old_st)
          ST_OFF, ST_LS: begin
            bit due;
            bit ls_ok;
            due   = m_pend[k] && (cyc >= m_latch_cyc[k] + L_LATCH) && !cbar;
            ls_ok = (old_st == ST_OFF) || (base + s_fine[k] - m_ls_on_tick[k] >= 32 + m_ls_mp[k]);
            if (due && ls_ok) begin
              bit skipped;
              skipped   = m_skip[k] || cut;
              m_pend[k] = 0;
              m_skip[k] = 0;
              m_late[k] = cyc > m_latch_cyc[k] + L_LATCH;
              if (m_late[k]) cov_delayed++;
              if (!s_on[k]) begin
                if (old_st == ST_LS) begin
                  m_ls[k]    = 0;
                  m_fls[k]   = s_fine[k];
                  m_start[k] = 1;
                  cov_shed++;
                end
                m_st[k] = ST_OFF;
              end else if (old_st == ST_LS && skipped) begin
                cov_skip++;
              end else begin
                if (old_st == ST_OFF) cov_add++;
                m_start[k]   = 1;
                m_alive[k]   = 1;
                c_dtlh[k]    = s_dtlh[k];
                c_dthl[k]    = s_dthl[k];
                c_d[k]       = s_d[k];
                c_mp[k]      = s_mp[k];
                c_hs_on[k]   = base + s_fine[k] + s_dtlh[k];
                c_hs_off[k]  = c_hs_on[k] + s_d[k];
                c_ls_on[k]   = c_hs_off[k] + s_dthl[k];
                c_mid_cyc[k] = (c_hs_on[k] + s_d[k] / 2) / 32;
                if (old_st == ST_LS) begin
                  m_ls[k]  = 0;
                  m_fls[k] = s_fine[k];
                end
                if (c_hs_on[k] < base + 32) begin
                  m_hs[k]  = 1;
                  m_fhs[k] = int'(c_hs_on[k] % 32);
                  m_st[k]  = ST_HS;
                end else begin
                  m_st[k] = ST_DLH;
                end
                if (c_mid_cyc[k] == cyc) mid = 1;
              end
            end else if (late_skip) begin
              late_skip_start(k);
            end else if (old_st == ST_LS && cut) begin
              m_skip[k] = 1;
            end
            if (cbar) drop_start(k);
          end

          ST_DLH: begin
            if (late_skip) late_skip_start(k);
            if (cut || cbar) begin
              m_alive[k]  = 0;
              m_return[k] = 1;
            end
            if (m_return[k]) begin
              ls_return(k, base);
            end else begin
              if (m_alive[k] && c_mid_cyc[k] == cyc) mid = 1;
              if (c_hs_on[k] < base + 32) begin
                m_hs[k]  = 1;
                m_fhs[k] = int'(c_hs_on[k] % 32);
                m_st[k]  = ST_HS;
              end
            end
            if (cbar) drop_start(k);
          end

          ST_HS: begin
            if (late_skip) late_skip_start(k);
            if (cut || cbar) begin
              m_alive[k] = 0;
              hs_turns_off(k, base);
              c_hs_off[k] = base;
              c_ls_on[k]  = base + c_dthl[k];
              if (c_ls_on[k] < base + 32) ls_turns_on(k, c_ls_on[k]);
              else m_st[k] = ST_DHL;
            end else begin
              if (m_alive[k] && c_mid_cyc[k] == cyc) mid = 1;
              if (c_hs_off[k] < base + 32) begin
                hs_turns_off(k, c_hs_off[k]);
                m_alive[k] = 0;
                if (c_ls_on[k] < base + 32) ls_turns_on(k, c_ls_on[k]);
                else m_st[k] = ST_DHL;
              end
            end
            if (cbar) drop_start(k);
          end

          ST_DHL: begin
            if (late_skip) late_skip_start(k);
            if (c_ls_on[k] < base + 32) ls_turns_on(k, c_ls_on[k]);
            if (cbar) drop_start(k);
          end

          default: fail("model state out of range");
        endcase
      end

      m_req[k] = m_pre[k] || mid;
      if (m_pre[k] && mid) cov_pre_merge++;

      // Latch decided in cycle m-1 takes its snapshot
      if (m_latch[k]) begin
        m_pend[k]      = 1;
        m_latch_cyc[k] = cyc - 1;
      end
    end
    m_due_ok = 1;
  endtask

  // Latch decision for cycle m, from the inputs of cycle m
  task automatic model_latch();
    int r;
    int d_raw, d_min, d_max;
    for (int k = 0; k < PH; k++) begin
      r = rail_of(k);
      m_latch[k] = m_due_ok && (m_cnt == mod_period(m_tgt_d2[k] / 32 - L_LATCH)) && !m_pend[k] &&
          !in_cur.all_off[r] && !in_cur.crowbar[r] && (m_st[k] != ST_OFF || in_cur.phase_on[k]);
      if (m_latch[k]) begin
        s_fine[k] = m_tgt_d2[k] % 32;
        s_on[k]   = in_cur.phase_on[k];
        s_dtlh[k] = dt_eff(in_cur.dt_lh[k], in_cur.floor_lh[k]);
        s_dthl[k] = dt_eff(in_cur.dt_hl[k], in_cur.floor_hl[k]);
        s_mp[k]   = in_cur.min_pulse;
        d_raw     = in_cur.duty[r] + in_cur.trim[k];
        d_min     = 32 + s_mp[k];
        d_max     = TICKS - s_dtlh[k] - s_dthl[k] - d_min;
        s_d[k]    = imin(imax(d_raw, d_min), d_max);
        if (s_d[k] == d_min && d_raw <= d_min) cov_d_min++;
        if (s_d[k] == d_max && d_raw >= d_max) cov_d_max++;
        if (s_dtlh[k] == HARD || s_dthl[k] == HARD) cov_dt_hard++;
        if (s_dtlh[k] == DT_MAX || s_dthl[k] == DT_MAX) cov_dt_max++;
        if (in_cur.floor_lh[k] > in_cur.dt_lh[k] && in_cur.floor_lh[k] > HARD) cov_floor++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Independent edge checks on the DUT outputs
  // ---------------------------------------------------------------------------
  task automatic edge_checks();
    int base;
    int fh, fl;
    base = 32 * cyc;
    for (int k = 0; k < PH; k++) begin
      fh = int'(fine_hs[5*k+:5]);
      fl = int'(fine_ls[5*k+:5]);
      if (gate_hs[k] && gate_ls[k]) fail($sformatf("phase %0d gates overlap", k));
      if (in_cur.rst_n && gate_hs[k] == p_hs[k] && fh != p_fhs[k])
        fail($sformatf("phase %0d HS code moved alone", k));
      if (in_cur.rst_n && gate_ls[k] == p_ls[k] && fl != p_fls[k])
        fail($sformatf("phase %0d LS code moved alone", k));

      if (!gate_ls[k] && p_ls[k]) e_ls_off[k] = base + fl;
      if (!gate_hs[k] && p_hs[k]) begin
        e_hs_off[k] = base + fh;
        e_dthl[k]   = in_cur.rst_n ? c_dthl[k] : HARD;
        if (in_cur.rst_n && !m_hs_cut[k] && (e_hs_off[k] - e_hs_on[k] != c_d[k]))
          fail($sformatf("phase %0d HS width %0d, expected %0d", k, e_hs_off[k] - e_hs_on[k], c_d[k]
               ));
      end
      if (gate_hs[k] && !p_hs[k]) begin
        e_hs_on[k] = base + fh;
        if (e_hs_on[k] - e_ls_off[k] < c_dtlh[k] || c_dtlh[k] < HARD)
          fail($sformatf(
               "phase %0d LH dead time %0d below %0d", k, e_hs_on[k] - e_ls_off[k], c_dtlh[k]));
      end
      if (gate_ls[k] && !p_ls[k]) begin
        if (e_hs_off[k] > -100000 && (base + fl - e_hs_off[k] < e_dthl[k] || e_dthl[k] < HARD))
          fail($sformatf(
               "phase %0d HL dead time %0d below %0d", k, base + fl - e_hs_off[k], e_dthl[k]));
      end
      p_hs[k]  = gate_hs[k];
      p_ls[k]  = gate_ls[k];
      p_fhs[k] = fh;
      p_fls[k] = fl;
    end

    // Request counts per period
    if (period && count_checks && cyc > 2 * PERIOD + first_release) begin
      for (int r = 0; r < RAILS; r++)
      if (per_err[r] != n_full(r))
        fail($sformatf("rail %0d had %0d error requests in a period", r, per_err[r]));
      if (per_vi != 2) fail($sformatf("%0d V/I requests in a period", per_vi));
      if (vi_seen.size() == 2 && vi_seen[1] - vi_seen[0] != VI_GAP)
        fail("V/I requests not 160 cycles apart");
    end
    if (period) begin
      per_err = '{0, 0};
      per_vi  = 0;
      vi_seen.delete();
    end
    for (int r = 0; r < RAILS; r++) if (err_req[r]) per_err[r]++;
    if (vi_req) begin
      per_vi++;
      vi_seen.push_back(int'(cnt));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error requests, counted against slot starts
  // ---------------------------------------------------------------------------
  // Requests serve the slots in order from the first slot after reset. The
  // request count may run ahead of the slot starts seen by no more than the
  // slots starting within ERR_ADV cycles, and must have caught up with them at
  // every slot start.
  task automatic err_checks();
    int window;
    bit slot_now;
    if (adv_show > 0) adv_show--;
    if (!in_cur.rst_n) begin
      err_owed  = '{0, 0};
      err_sent  = '{0, 0};
      err_last  = '{-1, -1};
      err_armed = 0;
      return;
    end
    // Slots of the first period ahead of the first slot count as served
    if (!err_armed) begin
      err_armed = 1;
      for (int r = 0; r < RAILS; r++)
      for (int s = 0; s < first_slot(r); s++) if (slot_cycle(s, r) > 0) err_sent[r]++;
      return;
    end
    for (int r = 0; r < RAILS; r++) begin
      window   = 0;
      slot_now = 0;
      for (int s = 0; s < n_full(r); s++) begin
        if (mod_period(slot_cycle(s, r) - int'(cnt)) <= in_prev.err_adv) window++;
        if (int'(cnt) == slot_cycle(s, r)) slot_now = 1;
      end
      if (err_req[r]) begin
        err_sent[r]++;
        if (err_sent[r] > err_owed[r] + window)
          fail($sformatf(
               "rail %0d: error request at count %0d is more than ERR_ADV %0d ahead of its slot",
               r,
               cnt,
               in_prev.err_adv
               ));
        if (err_last[r] >= 0 && cyc - err_last[r] < ERR_SPACE)
          fail($sformatf("rail %0d: error requests %0d cycles apart", r, cyc - err_last[r]));
        if (err_last[r] >= 0) err_gap_min[r] = imin(err_gap_min[r], cyc - err_last[r]);
        if (adv_show > 0)
          $display(
              "[%0d] rail %0d error request at count %0d, %0d cycles after the last",
              cyc,
              r,
              cnt,
              cyc - err_last[r]
          );
        err_last[r] = cyc;
      end
      if (slot_now) begin
        err_owed[r]++;
        if (err_sent[r] < err_owed[r])
          fail($sformatf("rail %0d: slot at count %0d started without its error request", r, cnt));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pre-start requests, counted against starts
  // ---------------------------------------------------------------------------
  // Reads the DUT outputs only. A start from LS_ON into a pulse, with the phase
  // enabled in the cycle before, must follow exactly one pre-start request
  // since the phase's previous start, and any other start at most one. Starts
  // within two periods of a phase-set change in mid-period are not counted,
  // because the request follows the counter while such a change can drop or
  // add a start in that period.
  task automatic pre_count_checks();
    bit moved;
    bit switching;
    for (int r = 0; r < RAILS; r++) begin
      moved = 0;
      for (int k = 0; k < PH; k++)
      if (rail_of(k) == r && in_cur.phase_on[k] != on_before[k]) moved = 1;
      if (moved && m_cnt != PERIOD - 1) begin
        pre_quiet[r] = cyc + 2 * PERIOD;
        mid_moves++;
      end
    end
    on_before = in_cur.phase_on;

    for (int k = 0; k < PH; k++) begin
      if (iph_pre[k]) pre_seen[k]++;
      if (start[k]) begin
        switching = (pre_state[k] == ST_LS) && (int'(state[3*k+:3]) != ST_OFF) &&
            in_prev.phase_on[k];
        if (cyc < pre_quiet[rail_of(k)]) pre_skipped++;
        else if (switching && pre_seen[k] != 1)
          fail($sformatf(
               "phase %0d started at count %0d after %0d pre-start requests", k, cnt, pre_seen[k]));
        else if (pre_seen[k] > 1)
          fail($sformatf(
               "phase %0d had %0d pre-start requests before a start at count %0d without a pulse",
               k,
               pre_seen[k],
               cnt
               ));
        else if (switching) pre_starts++;
        pre_seen[k] = 0;
      end
      pre_state[k] = int'(state[3*k+:3]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Comparison against the model
  // ---------------------------------------------------------------------------
  task automatic compare();
    if (cnt != 9'(m_cnt)) fail($sformatf("counter %0d, expected %0d", cnt, m_cnt));
    if (period != (m_cnt == 0)) fail("period strobe");
    if (vi_req != m_vi)
      fail($sformatf("V/I request %0d, expected %0d at count %0d", vi_req, m_vi, m_cnt));
    for (int r = 0; r < RAILS; r++)
      if (err_req[r] != m_err[r])
        fail($sformatf("rail %0d error request %0d, expected %0d", r, err_req[r], m_err[r]));
    for (int k = 0; k < PH; k++) begin
      if (gate_hs[k] != m_hs[k] || gate_ls[k] != m_ls[k])
        fail($sformatf(
             "phase %0d gates HS %0d LS %0d, expected %0d %0d (state %0d)",
             k,
             gate_hs[k],
             gate_ls[k],
             m_hs[k],
             m_ls[k],
             m_st[k]
             ));
      if (int'(fine_hs[5*k+:5]) != m_fhs[k])
        fail($sformatf("phase %0d HS code %0d, expected %0d", k, fine_hs[5*k+:5], m_fhs[k]));
      if (int'(fine_ls[5*k+:5]) != m_fls[k])
        fail($sformatf("phase %0d LS code %0d, expected %0d", k, fine_ls[5*k+:5], m_fls[k]));
      if (int'(state[3*k+:3]) != m_st[k])
        fail($sformatf("phase %0d state %0d, expected %0d", k, state[3*k+:3], m_st[k]));
      if (start[k] != m_start[k])
        fail($sformatf("phase %0d start %0d, expected %0d", k, start[k], m_start[k]));
      if (latch[k] != m_latch[k])
        fail($sformatf("phase %0d latch %0d, expected %0d", k, latch[k], m_latch[k]));
      if (iph_req[k] != m_req[k] || iph_pre[k] != m_pre[k])
        fail($sformatf(
             "phase %0d current request %0d pre %0d, expected %0d %0d",
             k,
             iph_req[k],
             iph_pre[k],
             m_req[k],
             m_pre[k]
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int per_thousand);
    return $urandom_range(999) < per_thousand;
  endfunction

  function automatic bit [5:0] lowest_on();
    bit [5:0] v;
    v = '0;
    for (int r = 0; r < RAILS; r++) for (int i = 0; i < n_want[r]; i++) v[first_phase(r)+i] = 1'b1;
    return v;
  endfunction

  task automatic defaults();
    in_cur.rst_n = 1;
    in_cur.duty  = '{3000, 4000};
    for (int k = 0; k < PH; k++) begin
      in_cur.trim[k]     = 0;
      in_cur.dt_lh[k]    = 205;
      in_cur.dt_hl[k]    = 205;
      in_cur.floor_lh[k] = 0;
      in_cur.floor_hl[k] = 0;
    end
    n_want           = '{n_full(0), n_full(1)};
    in_cur.phase_on  = lowest_on();
    in_cur.all_off   = '0;
    in_cur.crowbar   = '0;
    in_cur.oc_cut    = '0;
    in_cur.min_pulse = 32;
    in_cur.err_adv   = 48;
    in_cur.iph_lead  = 24;
  endtask

  function automatic int edge_duty();
    case ($urandom_range(
        5
    ))
      0: return rnd(0, 80);
      1: return rnd(9500, 10240);
      2: return rnd(10240, 16383);
      3: return rnd(200, 400);
      default: return rnd(0, 16383);
    endcase
  endfunction

  function automatic int edge_dt();
    case ($urandom_range(
        4
    ))
      0: return 0;
      1: return 205;
      2: return rnd(206, 255);
      default: return rnd(0, 255);
    endcase
  endfunction

  task automatic random_commands(int rate);
    for (int r = 0; r < RAILS; r++) if (chance(rate)) in_cur.duty[r] = edge_duty();
    for (int k = 0; k < PH; k++) begin
      if (chance(rate)) in_cur.trim[k] = chance(300) ? (chance(500) ? 511 : -512) : rnd(-512, 511);
      if (chance(rate)) in_cur.dt_lh[k] = edge_dt();
      if (chance(rate)) in_cur.dt_hl[k] = edge_dt();
      if (chance(rate / 2)) in_cur.floor_lh[k] = edge_dt();
      if (chance(rate / 2)) in_cur.floor_hl[k] = edge_dt();
    end
    if (chance(rate / 4)) in_cur.min_pulse = chance(300) ? 0 : (chance(300) ? 255 : rnd(0, 255));
  endtask

  task automatic random_counts(int rate, bit boundary_only);
    if (boundary_only && m_cnt != PERIOD - 1) return;
    for (int r = 0; r < RAILS; r++) if (chance(rate)) n_want[r] = rnd(0, n_full(r));
    in_cur.phase_on = lowest_on();
  endtask

  // Held pulse of random length on all_off or crowbar
  task automatic rail_pulse(bit is_crowbar, int rate);
    if (pulse_left > 0) begin
      pulse_left--;
      if (pulse_left == 0) begin
        in_cur.all_off = '0;
        in_cur.crowbar = '0;
      end
    end else if (chance(rate)) begin
      int r;
      r          = rnd(0, RAILS - 1);
      pulse_left = chance(500) ? rnd(1, 3) : rnd(4, 400);
      if (is_crowbar) in_cur.crowbar[r] = 1'b1;
      else in_cur.all_off[r] = 1'b1;
    end
  endtask

  task automatic stimulus();
    int t;
    t = cyc - first_release;
    in_cur.oc_cut = '0;
    case (test_name)
      "dpwm_basic": begin
        if (m_cnt == 150 && t > 4 * PERIOD) in_cur.duty[0] = rnd(1000, 8000);
        if (m_cnt == 150 && t > 4 * PERIOD) in_cur.duty[1] = rnd(1000, 8000);
      end
      "dpwm_clamp": begin
        random_commands(8);
      end
      "dpwm_random": begin
        random_commands(20);
        random_counts(2, 0);
        for (int k = 0; k < PH; k++) in_cur.oc_cut[k] = chance(2);
        if (chance(2)) in_cur.err_adv = rnd(0, 255);
        if (chance(2)) in_cur.iph_lead = rnd(0, 255);
        rail_pulse(chance(500), 1);
      end
      "dpwm_shed": begin
        random_commands(3);
        if (chance(10)) in_cur.duty[rnd(0, RAILS-1)] = rnd(9000, 16383);
        if (m_cnt == PERIOD - 1 && chance(300)) begin
          for (int r = 0; r < RAILS; r++) n_want[r] = rnd(0, n_full(r));
          in_cur.phase_on = lowest_on();
        end
        random_counts(1, 0);
      end
      "dpwm_oc_cut": begin
        random_commands(3);
        random_counts(30, 1);
        for (int k = 0; k < PH; k++) begin
          int st_now;
          st_now           = int'(state[3*k+:3]);
          in_cur.oc_cut[k] = chance((st_now == ST_DLH || st_now == ST_DHL) ? 60 : 8);
        end
      end
      "dpwm_crowbar": begin
        random_commands(3);
        random_counts(20, 1);
        rail_pulse(1, 3);
      end
      "dpwm_all_off": begin
        random_commands(3);
        random_counts(20, 1);
        rail_pulse(0, 3);
      end
      "dpwm_reset": begin
        random_commands(5);
        random_counts(20, 1);
        for (int k = 0; k < PH; k++) in_cur.oc_cut[k] = chance(1);
        if (!in_cur.rst_n) begin
          if (chance(400)) in_cur.rst_n = 1;
        end else if (t > 2 * PERIOD && chance(1)) begin
          in_cur.rst_n = 0;
          cov_reset++;
        end
      end
      "dpwm_vi_walk": begin
        if (m_cnt == 10) in_cur.duty[0] = rnd(500, 9000);
      end
      "dpwm_offset_late": offset_late_stimulus();
      "dpwm_err_adv": begin
        if (adv_step < adv_steps.size() && m_pidx == adv_steps[adv_step].period &&
            m_cnt == adv_steps[adv_step].count) begin
          $display("[%0d] ERR_ADV %0d to %0d at count %0d", cyc, in_cur.err_adv,
                   adv_steps[adv_step].value, m_cnt);
          in_cur.err_adv = adv_steps[adv_step].value;
          adv_step++;
          adv_show = 2 * PERIOD;
        end
      end
      "dpwm_err_adv_random": begin
        if (chance(4) && (m_cnt == 1 || chance(500))) begin
          case ($urandom_range(
              4
          ))
            0: in_cur.err_adv = chance(500) ? 0 : 255;
            1, 2: in_cur.err_adv = imin(imax(in_cur.err_adv + rnd(-60, 60), 0), 255);
            default: in_cur.err_adv = rnd(0, 255);
          endcase
        end
      end
      "dpwm_iph_lead": begin
        if (lead_step < lead_steps.size() && m_pidx == lead_steps[lead_step].period &&
            m_cnt == lead_steps[lead_step].count) begin
          apply_lead_step(lead_steps[lead_step]);
          lead_step++;
        end
      end
      "dpwm_iph_random": begin
        for (int r = 0; r < RAILS; r++) if (chance(20)) in_cur.duty[r] = rnd(0, 4000);
        for (int k = 0; k < PH; k++) begin
          if (chance(20)) in_cur.dt_lh[k] = edge_dt();
          if (chance(20)) in_cur.dt_hl[k] = edge_dt();
          if (chance(10)) in_cur.floor_lh[k] = edge_dt();
          if (chance(10)) in_cur.floor_hl[k] = edge_dt();
        end
        if (chance(5)) in_cur.min_pulse = rnd(0, 255);
        if ((m_cnt == 1 && chance(200)) || chance(2))
          in_cur.iph_lead = random_lead(in_cur.iph_lead);
        if (m_cnt == PERIOD - 1 && chance(150)) begin
          for (int r = 0; r < RAILS; r++) if (chance(500)) n_want[r] = rnd(0, n_full(r));
        end else if (chance(1) && chance(300)) begin
          int r;
          r         = rnd(0, RAILS - 1);
          n_want[r] = rnd(0, n_full(r));
        end
        in_cur.phase_on = lowest_on();
      end
      default:            fail("unknown test");
    endcase
    for (int r = 0; r < RAILS; r++) begin
      int n;
      n = 0;
      for (int i = 0; i < n_full(r); i++) n += in_cur.phase_on[first_phase(r)+i];
      cov_n_seen[r][n] = 1;
    end
  endtask

  function automatic int random_lead(int lead);
    case ($urandom_range(
        3
    ))
      0: return chance(500) ? 0 : 255;
      1: return imin(imax(lead + rnd(-40, 40), 0), 255);
      default: return rnd(0, 255);
    endcase
  endfunction

  // Steps that move IPH_LEAD or C across the request point of a start. Phase 1
  // sits at C = 53 (six phases) or 64 (five) in the six-phase build, and at
  // C = 80 (four) or 106 (three) on rail A of the 4+2 build, where phase 5
  // sits at C = 200. Counts change in the last cycle of a period, and a lead
  // at count 1 acts as a PWM_CFG write gone live at the boundary.
  task automatic iph_setup();
    in_cur.iph_lead = (RAILS == 1) ? 60 : 90;
    in_cur.duty     = '{2000, 2500};
    if (RAILS == 1) begin
      lead_steps = '{
          '{5, 1, 50, -1, -1, -1},
          '{8, 1, 60, -1, -1, -1},
          '{10, 319, -1, 5, -1, -1},
          '{13, 319, -1, 6, -1, -1},
          '{16, 50, 50, -1, -1, -1},
          '{19, 50, 60, -1, -1, -1},
          '{22, 1, 0, -1, -1, 1},
          '{25, 1, 255, -1, -1, 0},
          '{28, 1, 0, -1, -1, -1},
          '{31, 1, 255, -1, -1, -1},
          '{33, 319, -1, 3, -1, -1},
          '{36, 319, -1, 6, -1, -1},
          '{38, 1, 100, -1, -1, -1},
          '{40, 319, -1, 3, -1, -1},
          '{43, 319, -1, 6, -1, -1}
      };
    end else begin
      lead_steps = '{
          '{5, 1, 70, -1, -1, -1},
          '{8, 1, 90, -1, -1, -1},
          '{10, 319, -1, 3, -1, -1},
          '{13, 319, -1, 4, -1, -1},
          '{16, 120, 60, -1, -1, -1},
          '{19, 120, 90, -1, -1, -1},
          '{22, 1, 0, -1, -1, 1},
          '{25, 1, 255, -1, -1, 0},
          '{28, 1, 0, -1, -1, -1},
          '{31, 1, 255, -1, -1, -1},
          '{33, 319, -1, 2, 1, -1},
          '{36, 319, -1, 4, 2, -1},
          '{38, 1, 100, -1, -1, -1},
          '{40, 319, -1, 3, -1, -1},
          '{43, 319, -1, 4, -1, -1}
      };
    end
    lead_step = 0;
  endtask

  // A narrow pulse with the lead at 0 puts the mid-pulse request of a phase
  // with a small fine code into its start cycle, next to the pre-start one.
  task automatic apply_lead_step(lead_step_t step);
    $display("[%0d] period %0d count %0d: IPH_LEAD %0d, phases %0d %0d", cyc, m_pidx, m_cnt,
             (step.lead >= 0) ? step.lead : in_cur.iph_lead,
             (step.n_a >= 0) ? step.n_a : n_want[0], (step.n_b >= 0) ? step.n_b : n_want[1]);
    if (step.lead >= 0) in_cur.iph_lead = step.lead;
    if (step.n_a >= 0) n_want[0] = step.n_a;
    if (step.n_b >= 0) n_want[1] = step.n_b;
    in_cur.phase_on = lowest_on();
    if (step.narrow >= 0) begin
      in_cur.duty      = (step.narrow == 1) ? '{0, 0} : '{2000, 2500};
      in_cur.min_pulse = (step.narrow == 1) ? 0 : 32;
      for (int k = 0; k < PH; k++) in_cur.dt_lh[k] = (step.narrow == 1) ? 0 : 205;
    end
  endtask

  // Directed phase-set moves at high duty, each from a settled state
  task automatic offset_late_setup();
    for (int k = 0; k < PH; k++) begin
      in_cur.dt_lh[k] = 20;
      in_cur.dt_hl[k] = 20;
    end
    in_cur.min_pulse = 32;
    in_cur.duty      = '{16383, 4000};
    if (RAILS == 1) begin
      moves = '{
          '{6'b000011, 6'b000111, 16383},
          '{6'b000011, 6'b111111, 16383},
          '{6'b000011, 6'b111111, 8500},
          '{6'b000111, 6'b111111, 16383},
          '{6'b000111, 6'b111111, 8500}
      };
    end else begin
      moves = '{
          '{6'b110011, 6'b111111, 16383},
          '{6'b110011, 6'b111111, 9500},
          '{6'b110111, 6'b111111, 16383}
      };
    end
    in_cur.phase_on = moves[0].from_on;
    move_index      = 0;
    move_timer      = 0;
    move_running    = 0;
    moves_done      = 0;
  endtask

  task automatic offset_late_stimulus();
    if (moves_done) return;
    move_timer++;
    if (!move_running) begin
      in_cur.phase_on = moves[move_index].from_on;
      in_cur.duty[0]  = moves[move_index].duty;
      if (move_timer >= RETURN_SETTLE && m_cnt == PERIOD - 1) begin
        in_cur.phase_on = moves[move_index].to_on;
        move_running    = 1;
        move_timer      = 0;
        move_change     = cyc + 1;
        move_skips      = cov_late_skip;
        move_delays     = cov_delayed;
        for (int k = 0; k < PH; k++) first_on[k] = -1;
      end
    end else if (move_timer > RETURN_LIMIT + RETURN_HOLD) begin
      for (int k = 0; k < PH; k++)
      if (moves[move_index].to_on[k] && first_on[k] < 0)
        fail($sformatf(
             "move %0d: phase %0d not on its offset within %0d cycles", move_index, k, RETURN_LIMIT
             ));
      $display(
          "move %0d: phases %06b to %06b at duty %0d, %0d late skips, on offset after %0d cycles",
          move_index, moves[move_index].from_on, moves[move_index].to_on, moves[move_index].duty,
          cov_late_skip - move_skips, return_cycles());
      if (cov_delayed == move_delays || cov_late_skip == move_skips)
        fail($sformatf("move %0d: no delayed start followed by a skipped one", move_index));
      move_running = 0;
      move_timer   = 0;
      move_index++;
      if (move_index == moves.size()) moves_done = 1;
    end
  endtask

  function automatic int return_cycles();
    int worst;
    worst = 0;
    for (int k = 0; k < PH; k++) worst = imax(worst, first_on[k] - move_change);
    return worst;
  endfunction

  // Every start after a move, seen at the HS rise with DT_LH at 20 ticks
  task automatic offset_late_check();
    int tick, offset, target[PH];
    for (int k = 0; k < PH; k++) begin
      if (move_running && gate_hs[k] && !r_hs[k] && cyc > move_change) begin
        targets_of(moves[move_index].to_on, target);
        tick   = 32 * cyc + int'(fine_hs[5*k+:5]) - 20;
        offset = (tick - 32 * move_change) % TICKS;
        if (offset == target[k] && first_on[k] < 0) begin
          first_on[k] = tick / 32;
          if (tick / 32 - move_change > RETURN_LIMIT)
            fail($sformatf(
                 "move %0d: phase %0d reached its offset %0d after %0d cycles",
                 move_index,
                 k,
                 target[k],
                 tick / 32 - move_change
                 ));
        end else if (offset != target[k] && first_on[k] >= 0) begin
          fail($sformatf(
               "move %0d: phase %0d started at %0d, left its offset %0d",
               move_index,
               k,
               offset,
               target[k]
               ));
        end
      end
      r_hs[k] = gate_hs[k];
    end
  endtask

  task automatic apply();
    rst_n = in_cur.rst_n;
    for (int r = 0; r < RAILS; r++) duty[14*r+:14] = 14'(in_cur.duty[r]);
    for (int k = 0; k < PH; k++) begin
      trim[10*k+:10]   = 10'(in_cur.trim[k]);
      dt_lh[8*k+:8]    = 8'(in_cur.dt_lh[k]);
      dt_hl[8*k+:8]    = 8'(in_cur.dt_hl[k]);
      floor_lh[8*k+:8] = 8'(in_cur.floor_lh[k]);
      floor_hl[8*k+:8] = 8'(in_cur.floor_hl[k]);
    end
    phase_on  = in_cur.phase_on;
    all_off   = in_cur.all_off[RAILS-1:0];
    crowbar   = in_cur.crowbar[RAILS-1:0];
    oc_cut    = in_cur.oc_cut;
    min_pulse = 8'(in_cur.min_pulse);
    err_adv   = 8'(in_cur.err_adv);
    iph_lead  = 8'(in_cur.iph_lead);
  endtask

  // ---------------------------------------------------------------------------
  // End-of-test requirements
  // ---------------------------------------------------------------------------
  task automatic need(bit ok, string what);
    if (!ok) fail($sformatf("coverage not reached: %s", what));
  endtask

  task automatic final_checks();
    case (test_name)
      "dpwm_clamp": begin
        need(cov_d_min > 0, "duty at Dmin");
        need(cov_d_max > 0, "duty at Dmax");
        need(cov_dt_hard > 0, "dead time at the hard floor");
        need(cov_dt_max > 0, "dead time at 205");
        need(cov_floor > 0, "floor above command");
      end
      "dpwm_shed": begin
        need(cov_delayed > 0, "delayed start");
        need(cov_late_skip > 0, "start skipped after a delayed one");
        need(cov_shed > 0, "phase shed");
        need(cov_add > 0, "phase added");
        for (int r = 0; r < RAILS; r++)
        for (int n = 0; n <= n_full(r); n++)
        need(cov_n_seen[r][n], $sformatf("rail %0d N=%0d", r, n));
      end
      "dpwm_oc_cut": begin
        for (int s = ST_OFF; s <= ST_DHL; s++)
        need(cov_cut[s] > 0, $sformatf("cut in state %0d", s));
        need(cov_skip > 0, "skipped cycle");
      end
      "dpwm_crowbar":
      for (int s = ST_OFF; s <= ST_DHL; s++)
        need(cov_crowbar[s] > 0, $sformatf("crowbar in state %0d", s));
      "dpwm_all_off":
      for (int s = ST_OFF; s <= ST_DHL; s++)
        need(cov_all_off[s] > 0, $sformatf("all-off in state %0d", s));
      "dpwm_reset": need(cov_reset > 2, "reset in mid-cycle");
      "dpwm_vi_walk": need(walk_ok >= 2, "two full walks");
      "dpwm_offset_late": need(moves_done, "every phase-set move");
      "dpwm_err_adv": begin
        need(adv_step == adv_steps.size(), "every ERR_ADV step");
        need(cov_err_again[RAILS-1] > 0, "lowered ERR_ADV reaching a served slot");
        need(cov_err_late[RAILS-1] > 0, "raised ERR_ADV passing a slot's request point");
      end
      "dpwm_iph_lead": begin
        need(lead_step == lead_steps.size(), "every IPH_LEAD step");
        need(cov_pre_again > 0, "requested start inside a lowered lead or a later C");
        need(cov_pre_late > 0, "request after a raised lead or an earlier C passed its point");
        need(cov_pre_zero > 0, "request in the start cycle");
        need(cov_pre_max > 0, "request at IPH_LEAD 255");
        need(cov_pre_merge > 0, "pre-start and mid-pulse requests merged");
        need(cov_shed > 0 && cov_add > 0, "phase shed and added");
        need(pre_starts > 100, "starts counted");
      end
      "dpwm_iph_random": begin
        need(cov_pre_again > 0, "requested start inside a lowered lead or a later C");
        need(cov_pre_late > 0, "request after a raised lead or an earlier C passed its point");
        need(cov_pre_zero > 0, "request in the start cycle");
        need(cov_pre_max > 0, "request at IPH_LEAD 255");
        need(cov_shed > 0 && cov_add > 0, "phase shed and added");
        need(mid_moves > 0, "phase-set change in mid-period");
        need(pre_starts > 500, "starts counted");
      end
      "dpwm_err_adv_random":
      for (int r = 0; r < RAILS; r++) begin
        need(cov_err_again[r] > 0, $sformatf("rail %0d lowered ERR_ADV reaching a served slot", r));
        need(cov_err_late[r] > 0, $sformatf("rail %0d late request", r));
        need(cov_err_spaced[r] > 0, $sformatf("rail %0d request held for spacing", r));
      end
      default: ;
    endcase
  endtask

  task automatic walk_check();
    int v;
    int last;
    if (!vi_req || int'(cnt) >= VI_GAP) return;
    v = int'(cnt);
    if (walk_first.size() > 0) begin
      last = walk_first[$];
      if (v < last) begin
        if (v != 0) fail("V/I walk does not restart at the slot start");
        if (last < (RAILS == 1 ? 50 : 37)) fail("V/I walk does not cross the slot");
        if (walk_wrap >= 0 && walk_first.size() - walk_wrap != 32)
          fail("V/I walk does not repeat every 32 periods");
        walk_wrap = walk_first.size();
        walk_ok++;
      end else if (v - last < 1 || v - last > 2) begin
        fail($sformatf("V/I walk step %0d", v - last));
      end
    end
    walk_first.push_back(v);
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  // Reset falls after time zero so the asynchronous reset sees an edge
  initial begin
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    #0.5;
    if (enable) begin
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "dpwm_basic";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("PERIODS=%d", periods)) periods = 300;
      if (!$value$plusargs("DEBUG=%d", debug_phase)) debug_phase = -1;
      void'($urandom(seed));
      defaults();
      if (test_name == "dpwm_offset_late") offset_late_setup();
      if (test_name == "dpwm_iph_lead" || test_name == "dpwm_iph_random") iph_setup();
      if (test_name == "dpwm_iph_lead" && !$test$plusargs("PERIODS")) periods = 47;
      // Changes live from the cycle after a boundary, as from PWM_CFG. The
      // six-phase run first moves to 61 just after a request, where the
      // change passes no request point.
      if (test_name == "dpwm_err_adv") begin
        if (RAILS == 1) adv_steps = '{'{1, 6, 61}, '{5, 1, 49}, '{9, 1, 61}};
        else adv_steps = '{'{5, 1, 36}, '{9, 1, 48}};
        if (!$test$plusargs("PERIODS")) periods = 14;
      end
      adv_step     = 0;
      adv_show     = 0;
      in_cur.rst_n = 0;
      in_prev      = in_cur;
      apply();
      model_reset();
      cyc           = 0;
      first_release = 4;
      pulse_left    = 0;
      walk_ok       = 0;
      walk_wrap     = -1;
      count_checks  = (test_name != "dpwm_random") && (test_name != "dpwm_reset");
      if (test_name == "dpwm_err_adv" || test_name == "dpwm_err_adv_random") count_checks = 0;

      err_armed   = 0;
      err_owed    = '{0, 0};
      err_sent    = '{0, 0};
      err_last    = '{-1, -1};
      err_gap_min = '{PERIOD, PERIOD};
      pre_quiet   = '{0, 0};
      pre_starts  = 0;
      pre_skipped = 0;
      mid_moves   = 0;
      on_before   = in_cur.phase_on;
      for (int k = 0; k < PH; k++) begin
        pre_seen[k]  = 0;
        pre_state[k] = ST_OFF;
      end
      for (int k = 0; k < PH; k++) begin
        e_hs_off[k] = -100000;
        e_ls_off[k] = -100000;
        e_hs_on[k]  = -100000;
      end

      forever begin
        @(posedge clk);
        #0.2;
        cyc++;
        in_prev = in_cur;
        if (in_prev.rst_n) model_step();

        if (cyc == first_release) in_cur.rst_n = 1;
        if (cyc > first_release) stimulus();
        apply();
        if (!in_cur.rst_n) model_reset();
        model_latch();

        @(negedge clk);
        if (debug_phase >= 0)
          $display(
              "%0d cnt=%0d st=%0d/%0d hs=%0d ls=%0d fl=%0d cut=%0d pend=%0d skip=%0d latch=%0d start=%0d",
              cyc,
              cnt,
              state[3*debug_phase+:3],
              m_st[debug_phase],
              gate_hs[debug_phase],
              gate_ls[debug_phase],
              fine_ls[5*debug_phase+:5],
              in_prev.oc_cut[debug_phase],
              m_pend[debug_phase],
              m_skip[debug_phase],
              latch[debug_phase],
              start[debug_phase]
          );
        compare();
        edge_checks();
        err_checks();
        if (test_name == "dpwm_vi_walk") walk_check();
        if (test_name == "dpwm_offset_late") offset_late_check();
        if (test_name == "dpwm_iph_lead" || test_name == "dpwm_iph_random") pre_count_checks();
        if (cyc > first_release + periods * PERIOD || moves_done) begin
          final_checks();
          for (int r = 0; r < RAILS; r++)
          $display(
              "RESULT rail %0d: closest error requests %0d cycles apart, %0d late requests, %0d cycles held for spacing",
              r,
              err_gap_min[r],
              cov_err_late[r],
              cov_err_spaced[r]
          );
          if (test_name == "dpwm_iph_lead" || test_name == "dpwm_iph_random")
            $display(
                "RESULT pre-start: %0d starts with one request each, %0d not counted after %0d moves in mid-period, %0d late, %0d inside a moved lead, %0d merged",
                pre_starts,
                pre_skipped,
                mid_moves,
                cov_pre_late,
                cov_pre_again,
                cov_pre_merge
            );
          if (!failed) $display("TEST %s PASSED", test_name);
          $finish;
        end
        if (cyc > WATCHDOG) fail("watchdog");
      end
    end
  end

endmodule
