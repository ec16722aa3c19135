// =============================================================================
// bvr_opt_ref.sv : transaction-level optimizer decision reference model
// =============================================================================

`timescale 1ps / 1ps

// Model state is updated in step order within each clock, so blocking
// assignments in clocked processes are intended.
/* verilator lint_off BLKSEQ */

// Register images keep whole words although only some fields are modelled.
/* verilator lint_off UNUSEDSIGNAL */

module bvr_opt_ref #(
    parameter int RAILS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          5:0] bvr_gate_hs_o,
    input logic [          5:0] bvr_gate_ls_o,
    input logic [         29:0] bvr_fine_hs_o,
    input logic [         29:0] bvr_fine_ls_o,
    input logic [    RAILS-1:0] bvr_err_vld_i,
    input logic [  RAILS*8-1:0] bvr_err_data_i,
    input logic                 bvr_vin_req_o,
    input logic                 bvr_vin_vld_i,
    input logic [         11:0] bvr_vin_data_i,
    input logic                 bvr_iin_req_o,
    input logic                 bvr_iin_vld_i,
    input logic [         11:0] bvr_iin_data_i,
    input logic [          5:0] bvr_shoot_i,
    input logic                 bvr_psel_i,
    input logic                 bvr_penable_i,
    input logic                 bvr_pwrite_i,
    input logic [         11:0] bvr_paddr_i,
    input logic [         31:0] bvr_pwdata_i,
    input logic [          3:0] bvr_pstrb_i,
    input logic [         31:0] bvr_prdata_o,
    input logic                 bvr_pready_o,
    input logic                 bvr_pslverr_o,
    input logic                 bvr_dpwm_period,
    input logic [          5:0] bvr_dpwm_latch,
    input logic [         47:0] bvr_opt_dt_lh,
    input logic [         47:0] bvr_opt_dt_hl,
    input logic [         47:0] bvr_opt_floor_lh,
    input logic [         47:0] bvr_opt_floor_hl,
    input logic [  RAILS*2-1:0] bvr_seq_state,
    input logic [  RAILS*3-1:0] bvr_seq_nactive,
    input logic [          5:0] bvr_seq_phase_on,
    input logic                 bvr_pe_verdict_vld,
    input logic [          1:0] bvr_pe_verdict
);

`include "bvr_defs.vh"
`include "bvr_regmap.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int     Phases       = 6;
  localparam int     Edges        = 12;
  localparam longint Ring         = 8192;
  localparam int     DtMax        = 205;
  localparam int     HardFloor    = 10;
  localparam longint VerdictDelay = 43;
  localparam longint CloseLag     = 100;
  localparam longint ReadbackWait = 4000;
  localparam int     ReportLimit  = 20;
  localparam logic [11:0] LhEdges = 12'b0101_0101_0101;
  localparam logic [11:0] HlEdges = 12'b1010_1010_1010;

  // The flag qualification of the shoot-through inputs (two synchronizer
  // flops and two consecutive samples) is taken as 3 cycles after the port
  // rises, which decides the boundary of a back-off near the period end.
  localparam longint ShootQualify = 3;

  localparam int VerdictNone = 0;
  localparam int VerdictB    = 1;
  localparam int VerdictA    = 2;

  // Group codes: 0 and 1 are the common LH and HL groups, 2 + e is edge e
  localparam int GroupLh = 0;
  localparam int GroupHl = 1;

  typedef struct {
    int step;
    bit shorter;
    bit settled;
    bit counting;
    int run;
    bit conv;
    bit accepted;
    bit accept_shorter;
  } group_t;

  // ---------------------------------------------------------------------------
  // Visible to tests
  // ---------------------------------------------------------------------------
  bit     enabled;
  bit     trace;
  int     mismatch_cnt;
  int     verdict_mismatch_cnt;
  int     decision_cnt;
  int     verdict_cnt;
  int     flagged_cnt;
  int     undetected_flag_cnt;
  int     no_readback_cnt;
  int     skip_cnt;
  int     abort_cnt;
  int     backoff_cnt;
  int     trim_adopt_cnt;
  int     edges_checked;
  bit     busy;
  bit     converged;
  bit     in_trim;

  // Group decided, for the bound checker
  bit        chk_decided;
  bit        chk_flagged;
  bit        chk_sw_write;
  bit        ref_decided;
  bit        ref_flagged;
  bit [11:0] ref_members;

  initial begin
    enabled = $test$plusargs("OPT_REF");
    trace   = $test$plusargs("OPT_REF_TRACE");
  end

  // ---------------------------------------------------------------------------
  // Register images
  // ---------------------------------------------------------------------------
  logic [31:0] opt_ctrl_shadow;
  logic [31:0] opt_ctrl_live;
  logic [31:0] pe_cfg_shadow;
  logic [31:0] pe_cfg_live;
  logic [31:0] var_init_shadow;
  logic [31:0] pe_limits_shadow;
  logic [31:0] pe_limits_live;
  logic [31:0] dt_cfg_shadow;
  logic [31:0] dt_cfg_live;
  logic [31:0] band_shadow;
  logic [31:0] band_live;
  logic [31:0] fe_range_shadow[2];
  logic [31:0] fe_range_live  [2];
  logic [31:0] fe_cfg_shadow  [2];
  logic [31:0] fe_cfg_live    [2];
  bit          var_reload;
  bit          sw_dt_write;
  bit          sw_write_seen;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] word;
    word = old;
    for (int b = 0; b < 4; b++) if (strb[b]) word[b*8+:8] = data[b*8+:8];
    return word;
  endfunction

  function automatic longint window_periods();
    return 32 * (longint'(pe_cfg_live[4:0]) + 1);
  endfunction

  function automatic longint settle_periods();
    return longint'(pe_cfg_live[15:8]);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-period records, indexed by period modulo Ring
  // ---------------------------------------------------------------------------
  longint period_idx;
  longint boundary_at[Ring];
  longint product_sum[Ring];
  int     reject_cnt [Ring];
  bit     flagged    [Ring];
  int     seen_dt    [Edges][Ring];
  bit [11:0] b_short [Ring];
  int     ran_dt     [Edges][Ring];

  function automatic int slot(input longint n);
    return int'(n % Ring);
  endfunction

  function automatic void flag_period(input longint n);
    if (n >= 0) flagged[slot(n)] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Input V and I front end
  // ---------------------------------------------------------------------------
  bit     fe_open    [2];
  longint fe_req_at  [2];
  int     fe_last_raw[2];
  int     fe_run     [2];
  int     fe_hist    [2][3];
  int     fe_accepted[2];
  int     fe_out     [2];
  int     fe_queue   [2][$];

  function automatic int median3(input int a, input int b, input int c);
    if ((a <= b && b <= c) || (c <= b && b <= a)) return b;
    if ((b <= a && a <= c) || (c <= a && a <= b)) return a;
    return c;
  endfunction

  function automatic void fe_reject(input int c);
    reject_cnt[slot(period_idx)]++;
    fe_queue[c].push_back(fe_out[c]);
  endfunction

  function automatic void fe_sample(input int c, input int code);
    int stuck_limit;
    int low;
    int high;
    bit stuck;

    stuck_limit = int'(fe_cfg_live[c][15:8]);
    low         = int'(fe_range_live[c][11:0]);
    high        = int'(fe_range_live[c][27:16]);

    if (code == fe_last_raw[c]) fe_run[c] = (fe_run[c] < 255) ? fe_run[c] + 1 : 255;
    else fe_run[c] = 1;
    fe_last_raw[c] = code;
    stuck = (stuck_limit != 0) && (fe_run[c] >= stuck_limit);

    if (stuck || code < low || code > high) begin
      fe_reject(c);
      return;
    end

    fe_hist[c][2] = fe_hist[c][1];
    fe_hist[c][1] = fe_hist[c][0];
    fe_hist[c][0] = code;
    if (fe_accepted[c] < 3) fe_accepted[c]++;
    if (fe_cfg_live[c][0] && fe_accepted[c] >= 3)
      fe_out[c] = median3(fe_hist[c][0], fe_hist[c][1], fe_hist[c][2]);
    else fe_out[c] = code;
    fe_queue[c].push_back(fe_out[c]);
  endfunction

  function automatic void fe_cycle(input int c, input bit req, input bit vld, input int code);
    longint stale;
    stale = longint'(fe_cfg_live[c][23:16]);
    if (stale == 0) stale = 1;
    if (vld && fe_open[c] && cycle_q > fe_req_at[c]) begin
      fe_open[c] = 1'b0;
      fe_sample(c, code);
    end else if (fe_open[c] && cycle_q == fe_req_at[c] + stale) begin
      fe_open[c] = 1'b0;
      fe_reject(c);
    end
    if (req) begin
      if (fe_open[c]) fe_reject(c);
      fe_open[c]   = 1'b1;
      fe_req_at[c] = cycle_q;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Gate edges
  // ---------------------------------------------------------------------------
  longint   cycle_q;
  logic [5:0] hs_q;
  logic [5:0] ls_q;
  longint   ls_off_at   [Phases];
  longint   hs_off_at   [Phases];
  longint   latch_period[Phases];
  longint   cycle_period[Phases];
  longint   latch_at    [Phases];
  longint   latch_set   [Phases];

  typedef struct {
    longint at;
    longint latch_at;
    longint setting;
    longint period;
  } start_t;

  localparam int StartDepth = 32;
  start_t   starts      [Phases][$];

  function automatic void gate_cycle();
    longint tick_hs;
    longint tick_ls;
    for (int p = 0; p < Phases; p++) begin
      tick_hs = 32 * cycle_q + longint'(bvr_fine_hs_o[p*5+:5]);
      tick_ls = 32 * cycle_q + longint'(bvr_fine_ls_o[p*5+:5]);
      if (ls_q[p] && !bvr_gate_ls_o[p]) begin
        ls_off_at[p]    = tick_ls;
        cycle_period[p] = latch_period[p];
        starts[p].push_back('{cycle_q, latch_at[p], latch_set[p], latch_period[p]});
        if (starts[p].size() > StartDepth) void'(starts[p].pop_front());
      end
      if (hs_q[p] && !bvr_gate_hs_o[p]) hs_off_at[p] = tick_hs;
      if (!hs_q[p] && bvr_gate_hs_o[p] && cycle_period[p] >= 0)
        seen_dt[2*p][slot(cycle_period[p])] = int'(tick_hs - ls_off_at[p]);
      if (!ls_q[p] && bvr_gate_ls_o[p] && cycle_period[p] >= 0 && hs_off_at[p] > ls_off_at[p])
        seen_dt[2*p+1][slot(cycle_period[p])] = int'(tick_ls - hs_off_at[p]);
    end
    hs_q = bvr_gate_hs_o;
    ls_q = bvr_gate_ls_o;
  endfunction

  // ---------------------------------------------------------------------------
  // Optimizer state
  // ---------------------------------------------------------------------------
  int       live    [Edges];
  int       floor_v [Edges];
  group_t   groups  [Edges + 2];
  bit       next_hl;
  int       trim_next;
  bit       retry_open;

  // Group in hand: code, members and settings
  int        cur_code;
  bit [11:0] cur_members;
  int        set_a[Edges];
  int        set_b[Edges];
  longint    after_period;
  int        after_value[Edges];
  longint    b_from;
  bit        aborted;

  // Estimator variance
  longint    variance;

  function automatic string edge_name(input int e);
    return $sformatf("%s%0d", (e % 2 != 0) ? "HL" : "LH", e / 2);
  endfunction

  function automatic string group_name(input int code);
    if (code == GroupLh) return "common LH";
    if (code == GroupHl) return "common HL";
    return $sformatf("trim %s", edge_name(code - 2));
  endfunction

  function automatic bit [11:0] switching_edges();
    bit [11:0] mask;
    mask = '0;
    for (int p = 0; p < Phases; p++)
      if (bvr_seq_phase_on[p] && (RAILS == 1 || p < 4)) mask[2*p+:2] = 2'b11;
    return mask;
  endfunction

  function automatic int low_of(input int e);
    return (floor_v[e] > HardFloor) ? floor_v[e] : HardFloor;
  endfunction

  function automatic int clamp_edge(input int e, input int value);
    int v;
    v = (value > DtMax) ? DtMax : value;
    return (v < low_of(e)) ? low_of(e) : v;
  endfunction

  function automatic void fresh_group(input int g);
    groups[g].step           = (opt_ctrl_live[23:16] == 0) ? 1 : int'(opt_ctrl_live[23:16]);
    groups[g].shorter        = 1'b1;
    groups[g].settled        = 1'b0;
    groups[g].counting       = 1'b0;
    groups[g].run            = 0;
    groups[g].conv           = 1'b0;
    groups[g].accepted       = 1'b0;
    groups[g].accept_shorter = 1'b0;
  endfunction

  function automatic void restart_groups();
    for (int g = 0; g < Edges + 2; g++) fresh_group(g);
    in_trim    = 1'b0;
    next_hl    = 1'b1;
    trim_next  = 0;
    converged  = 1'b0;
    retry_open = 1'b0;
  endfunction

  // Members and B setting of a group code from the live values
  function automatic bit build_group(input int code);
    bit [11:0] active;
    bit        moves;
    int        step;
    active      = switching_edges();
    cur_code    = code;
    cur_members = '0;
    if (code == GroupLh) cur_members = active & LhEdges;
    else if (code == GroupHl) cur_members = active & HlEdges;
    else cur_members[code-2] = 1'b1;
    step  = groups[code].step;
    moves = 1'b0;
    for (int e = 0; e < Edges; e++) begin
      set_a[e] = live[e];
      set_b[e] = live[e];
      if (cur_members[e]) begin
        set_b[e] = clamp_edge(e, groups[code].shorter ? live[e] - step : live[e] + step);
        if (set_b[e] != set_a[e]) moves = 1'b1;
      end
    end
    return moves;
  endfunction

  function automatic int next_trim_code();
    bit [11:0] active;
    active = switching_edges();
    for (int k = 0; k < Edges; k++)
      if (active[(trim_next+k)%Edges]) return 2 + (trim_next + k) % Edges;
    return 2;
  endfunction

  function automatic void advance_from(input int code);
    if (code < 2) next_hl = (code == GroupLh);
    else trim_next = (code - 2 + 1) % Edges;
  endfunction

  // Next group in turn, skipping groups whose clamp leaves B equal to A
  function automatic void choose_group();
    int code;
    for (int tries = 0; tries < 2 * Edges + 4; tries++) begin
      code = in_trim ? next_trim_code() : (next_hl ? GroupHl : GroupLh);
      if (build_group(code)) return;
      groups[code].shorter = !groups[code].shorter;
      skip_cnt++;
      if (trace) $display("[%0d] bvr_opt_ref: %s skipped", cycle_q, group_name(code));
      advance_from(code);
    end
  endfunction

  function automatic void update_converged();
    bit [11:0] active;
    active    = switching_edges();
    converged = in_trim && active != '0;
    for (int e = 0; e < Edges; e++) if (active[e] && !groups[2+e].conv) converged = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void mismatch(input string what);
    mismatch_cnt++;
    if (mismatch_cnt <= ReportLimit) $display("[%0d] bvr_opt_ref: MISMATCH %s", cycle_q, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Verdict rules
  // ---------------------------------------------------------------------------
  // A reversal clears the last accept, so an accept after reversals keeps its
  // step. The rules leave this case open, and this is the design's choice as
  // seen at the gates.
  function automatic void reversal(input int code);
    groups[code].accepted = 1'b0;
    groups[code].shorter  = !groups[code].shorter;
    groups[code].step    = (groups[code].step > 1) ? groups[code].step / 2 : 1;
    groups[code].settled = 1'b1;
    if (groups[code].counting) groups[code].run = groups[code].run + 1;
    else groups[code].run = 1;
    groups[code].counting = 1'b1;
  endfunction

  function automatic void decide(input int code, input int verdict);
    int limit;
    limit = (opt_ctrl_live[31:24] == 0) ? 1 : int'(opt_ctrl_live[31:24]);

    if (verdict == VerdictB) begin
      if (groups[code].accepted && groups[code].accept_shorter == groups[code].shorter)
        groups[code].step = (2 * groups[code].step < limit) ? 2 * groups[code].step : limit;
      groups[code].accepted       = 1'b1;
      groups[code].accept_shorter = groups[code].shorter;
      groups[code].settled        = 1'b1;
      groups[code].run            = 0;
      for (int e = 0; e < Edges; e++) if (cur_members[e]) live[e] = set_b[e];
    end else if (verdict == VerdictA) begin
      reversal(code);
    end else if (!groups[code].settled) begin
      groups[code].step = (2 * groups[code].step < limit) ? 2 * groups[code].step : limit;
    end else begin
      reversal(code);
    end
    groups[code].conv = groups[code].counting && groups[code].run >= int'(opt_ctrl_live[15:8]);

    advance_from(code);
    if (!in_trim && groups[GroupLh].conv && groups[GroupHl].conv) begin
      in_trim   = 1'b1;
      trim_next = 0;
      for (int e = 0; e < Edges; e++) fresh_group(2 + e);
    end
    update_converged();
  endfunction

  // ---------------------------------------------------------------------------
  // Group check at a verdict
  // ---------------------------------------------------------------------------
  function automatic longint window_sum(input longint first, input longint count);
    longint sum;
    sum = 0;
    for (longint n = first; n < first + count; n++) sum += product_sum[slot(n)];
    return sum;
  endfunction

  function automatic longint contrast(input longint value);
    longint shifted;
    shifted = value >>> 8;
    if (shifted > 64'sd8388607) return 64'sd8388607;
    if (shifted < -64'sd8388607) return -64'sd8388607;
    return shifted;
  endfunction

  // Edges that left their A setting during the B windows
  function automatic bit [11:0] moved_edges(input longint first, input longint count);
    bit [11:0] moved;
    int        seen;
    moved = '0;
    for (longint n = first; n < first + count; n++)
      for (int e = 0; e < Edges; e++) begin
        seen = seen_dt[e][slot(n)];
        if (seen >= 0 && seen != set_a[e]) moved[e] = 1'b1;
      end
    return moved;
  endfunction

  function automatic void check_span(input longint n0, input longint span, input longint w,
                                     input longint g, input bit flag);
    int     seen;
    int     wanted;
    bit     in_b;
    bit     reported[Edges];
    for (int e = 0; e < Edges; e++) reported[e] = 1'b0;
    for (longint n = n0; n < n0 + span; n++) begin
      in_b = (n >= n0 + (w + g)) && (n < n0 + 3 * (w + g));
      for (int e = 0; e < Edges; e++) begin
        seen = seen_dt[e][slot(n)];
        if (seen < 0) continue;
        edges_checked++;
        wanted = (in_b && cur_members[e]) ? set_b[e] : set_a[e];
        if (seen == wanted) continue;
        if (flag && in_b && cur_members[e] && seen == set_a[e]) continue;
        if (!reported[e])
          mismatch($sformatf("group %s edge %s in period %0d of %0d (%s), expected %0d ticks, seen %0d",
                             group_name(cur_code), edge_name(e), n - n0, span,
                             in_b ? "B" : "A", wanted, seen));
        reported[e] = 1'b1;
      end
    end

    // Resynchronize the A settings to the gates after a mismatch so that one
    // fault is not reported again at every later group.
    for (int e = 0; e < Edges; e++) begin
      seen = seen_dt[e][slot(n0 + span - 1)];
      if (reported[e] && seen >= 0) begin
        live[e]  = seen;
        set_a[e] = seen;
      end
    end
  endfunction

  function automatic void process_verdict(input longint n_end, input int design_verdict,
                                          input bit have_readback, input bit readback_flag);
    longint    w;
    longint    g;
    longint    span;
    longint    n0;
    longint    sum_a1;
    longint    sum_b1;
    longint    sum_b2;
    longint    sum_a2;
    longint    dp;
    longint    z;
    longint    lhs;
    longint    rhs;
    longint    k;
    int        verdict;
    bit        derived;
    bit        flag;
    bit [11:0] moved;
    int        rejects;

    w    = window_periods();
    g    = settle_periods();
    span = 4 * (w + g);
    n0   = n_end - span;
    verdict_cnt++;

    // Flags the model derives itself
    derived = 1'b0;
    for (longint n = n0; n < n_end; n++) if (flagged[slot(n)]) derived = 1'b1;
    for (longint win = 0; win < 4; win++) begin
      rejects = 0;
      for (longint n = n0 + win * (w + g) + g; n < n0 + (win + 1) * (w + g); n++)
        rejects += reject_cnt[slot(n)];
      if (rejects > int'(pe_limits_live[15:0])) derived = 1'b1;
    end
    if (aborted) mismatch($sformatf("verdict for %s after a shoot-through abort", group_name(cur_code)));

    // The load-delta test and band changes are not derived here, so the flag
    // read back from PE_STATUS is taken in addition.
    flag = derived || (have_readback && readback_flag);
    if (have_readback && derived && !readback_flag)
      mismatch($sformatf("group %s has a flagged window but PE_STATUS shows it clean",
                         group_name(cur_code)));
    if (have_readback && readback_flag && !derived) undetected_flag_cnt++;
    if (!have_readback) no_readback_cnt++;

    // Statistics
    sum_a1 = window_sum(n0 + g, w);
    sum_b1 = window_sum(n0 + (w + g) + g, w);
    sum_b2 = window_sum(n0 + 2 * (w + g) + g, w);
    sum_a2 = window_sum(n0 + 3 * (w + g) + g, w);
    dp     = contrast(sum_b1 + sum_b2 - sum_a1 - sum_a2);
    z      = contrast(sum_a1 - 3 * sum_b1 + 3 * sum_b2 - sum_a2);
    k      = longint'(pe_cfg_live[31:24]);
    lhs    = 5 * dp * dp * 256;
    rhs    = k * k * variance;
    verdict = VerdictNone;
    if (!flag && dp < 0 && lhs > rhs) verdict = VerdictB;
    if (!flag && dp > 0 && lhs > rhs) verdict = VerdictA;
    if (!flag) variance = variance + ((z * z - variance) >>> int'(pe_cfg_live[19:16]));
    if (verdict != design_verdict) verdict_mismatch_cnt++;
    if (verdict != design_verdict)
      mismatch($sformatf("group %s verdict %0d, expected %0d (dP %0d, Z %0d, V %0d, flag %0d)",
                         group_name(cur_code), design_verdict, verdict, dp, z, variance, flag));

    // Group identity, taken from the gates only where the order is open
    moved = moved_edges(n0 + (w + g), 2 * (w + g));
    if (in_trim && $onehot(moved) && (moved & cur_members) == '0) begin
      for (int e = 0; e < Edges; e++) if (moved[e]) void'(build_group(2 + e));
      trim_adopt_cnt++;
    end else if (retry_open && moved != '0 && (moved & cur_members) == '0 && !in_trim) begin
      void'(build_group((cur_code == GroupHl) ? GroupLh : GroupHl));
    end
    retry_open = 1'b0;

    check_span(n0, span, w, g, flag);
    if (b_from >= 0 && b_from != n0 + (w + g))
      mismatch($sformatf("group %s B applied in period %0d of the group, expected %0d",
                         group_name(cur_code), b_from - n0, w + g));

    if (trace)
      $display("[%0d] bvr_opt_ref: %s A %p B %p verdict %0d flag %0d dP %0d step %0d %s",
               cycle_q, group_name(cur_code), set_a, set_b, verdict, flag, dp,
               groups[cur_code].step, groups[cur_code].shorter ? "shorter" : "longer");

    ref_flagged = flag;
    ref_members = cur_members;
    ref_decided = 1'b1;

    if (flag) flagged_cnt++;
    else begin
      decision_cnt++;
      decide(cur_code, verdict);
    end
    choose_group();
    b_from  = -1;
    aborted = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Shoot-through events
  // ---------------------------------------------------------------------------
  logic [5:0] shoot_q;
  logic [5:0] shoot_high;
  longint     shoot_at    [Phases][$];
  longint     shoot_first [Phases][$];
  longint     first_high  [Phases];
  longint     backoff_from[Phases];
  longint     hold_from   [Phases];

  // Producing cycle of a flag first high in clock f, -1 before any start
  function automatic int producer(input int p, input longint f);
    for (int k = starts[p].size() - 1; k >= 0; k--) if (starts[p][k].at <= f) return k;
    return -1;
  endfunction

  // A hold lasts until a start whose latch followed the boundary cycle, and
  // an event in the clock of that start is still held.
  function automatic bit held(input int p, input longint t);
    if (hold_from[p] < 0) return 1'b0;
    foreach (starts[p][k])
      if (starts[p][k].latch_at > hold_from[p] && starts[p][k].at < t) return 1'b0;
    return 1'b1;
  endfunction

  // Back-off of every qualified event of one closed period n
  function automatic void close_shoot(input longint n);
    longint    start;
    longint    stop;
    bit        b_live;
    bit [11:0] backed;
    bit [11:0] charged;
    int        raise  [Edges];
    int        backoff;
    int        ran;
    int        value;
    int        k;
    start_t    cycle;
    bit [11:0] members;
    bit [11:0] touched;
    bit        any;

    start   = boundary_at[slot(n)];
    stop    = boundary_at[slot(n + 1)];
    backoff = int'(dt_cfg_live[7:0]);
    b_live  = (b_from >= 0) && (n >= b_from) && (n < b_from + 2 * (window_periods() + settle_periods()));
    members = cur_members;
    any     = 1'b0;

    // Settings of the period, for cycles latched in it
    b_short[slot(n)] = '0;
    for (int e = 0; e < Edges; e++) begin
      ran_dt[e][slot(n)] = set_a[e];
      if (b_live && members[e]) ran_dt[e][slot(n)] = set_b[e];
      if (b_live && members[e] && set_b[e] < set_a[e]) b_short[slot(n)][e] = 1'b1;
    end

    for (int p = 0; p < Phases; p++) begin
      backed = '0;
      for (int e = 0; e < Edges; e++) raise[e] = 0;

      // Charge each event to its cycle
      while (shoot_at[p].size() > 0 && shoot_at[p][0] < stop) begin
        if (shoot_at[p][0] >= start) begin
          flag_period(n);
          if (!held(p, shoot_at[p][0])) begin
            k = producer(p, shoot_first[p][0]);
            charged = '0;
            if (k >= 0) begin
              cycle   = starts[p][k];
              charged = (cycle.setting >= 0) ? b_short[slot(cycle.setting)] & (12'b11 << (2 * p)) : '0;
            end
            if (charged == '0) charged[2*p+:2] = 2'b11;
            for (int e = 2 * p; e < 2 * p + 2; e++) begin
              if (!charged[e]) continue;
              ran = DtMax;
              if (k >= 0 && cycle.period >= 0 && seen_dt[e][slot(cycle.period)] >= 0)
                ran = seen_dt[e][slot(cycle.period)];
              else if (k >= 0 && cycle.setting >= 0) ran = ran_dt[e][slot(cycle.setting)];
              value = (ran + backoff > DtMax) ? DtMax : ran + backoff;
              if (value > raise[e]) raise[e] = value;
            end
            backed |= charged;
            if (trace)
              $display("[%0d] bvr_opt_ref: phase %0d event at %0d charged to cycle %0d latched in %0d, edges %03h",
                       cycle_q, p, shoot_at[p][0], (k >= 0) ? cycle.at : -1,
                       (k >= 0) ? cycle.setting : -1, charged);
          end
        end
        void'(shoot_at[p].pop_front());
        void'(shoot_first[p].pop_front());
      end
      if (backed == '0) continue;

      // Merged events of the phase
      for (int e = 2 * p; e < 2 * p + 2; e++) begin
        if (!backed[e]) continue;
        if (raise[e] > floor_v[e]) floor_v[e] = raise[e];
        value   = (live[e] + backoff > DtMax) ? DtMax : live[e] + backoff;
        live[e] = clamp_edge(e, value);
      end
      backoff_from[p] = n + 1;
      hold_from[p]    = stop;
      backoff_cnt++;
      aborted    = (b_from >= 0) || aborted;
      b_from     = -1;
      retry_open = 1'b1;
      abort_cnt++;
      any = 1'b1;
      if (trace)
        $display("[%0d] bvr_opt_ref: shoot-through on phase %0d in period %0d, backed %03h, LH %0d/%0d HL %0d/%0d",
                 cycle_q, p, n, backed, live[2*p], floor_v[2*p], live[2*p+1], floor_v[2*p+1]);
    end
    if (!any) return;

    // The period after the back-off must already run A on every edge of the
    // discarded group and the backed-off values on the rest.
    touched = '0;
    for (int q = 0; q < Phases; q++)
      if (backoff_from[q] == n + 1) touched[2*q+:2] = 2'b11;
    if (b_live) touched |= members;
    after_period = n + 1;
    for (int e = 0; e < Edges; e++) after_value[e] = touched[e] ? live[e] : -1;
    void'(build_group(cur_code));
  endfunction

  function automatic void close_after(input longint n);
    int seen;
    if (n != after_period) return;
    after_period = -1;
    for (int e = 0; e < Edges; e++) begin
      seen = seen_dt[e][slot(n)];
      if (after_value[e] >= 0 && seen >= 0 && seen != after_value[e])
        mismatch($sformatf("edge %s in the period after a shoot-through back-off, expected %0d ticks, seen %0d",
                           edge_name(e), after_value[e], seen));
    end
  endfunction

  // B application seen at the gates in a closed period
  function automatic void close_b(input longint n);
    int seen;
    if (b_from >= 0) return;
    for (int e = 0; e < Edges; e++) begin
      seen = seen_dt[e][slot(n)];
      if (cur_members[e] && set_b[e] != set_a[e] && seen == set_b[e]) b_from = n;
    end
    if (b_from >= 0) aborted = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  logic [RAILS*2-1:0] state_q;
  logic [RAILS*3-1:0] nact_q;
  bit                 opt_en_q;
  bit                 verdict_open;
  longint             verdict_at;
  longint             verdict_end;
  int                 verdict_code;
  longint             close_at;
  longint             close_period;

  function automatic void reset_model();
    cycle_q              = 0;
    period_idx           = -1;
    mismatch_cnt         = 0;
    verdict_mismatch_cnt = 0;
    decision_cnt         = 0;
    verdict_cnt          = 0;
    flagged_cnt          = 0;
    undetected_flag_cnt  = 0;
    no_readback_cnt      = 0;
    skip_cnt             = 0;
    abort_cnt            = 0;
    backoff_cnt          = 0;
    trim_adopt_cnt       = 0;
    edges_checked        = 0;
    busy                 = 1'b0;
    ref_decided          = 1'b0;
    ref_flagged          = 1'b0;
    ref_members          = '0;
    opt_ctrl_shadow      = BVR_RESET_OPT_CTRL;
    pe_cfg_shadow        = BVR_RESET_PE_CFG;
    var_init_shadow      = BVR_RESET_PE_VAR_INIT;
    pe_limits_shadow     = BVR_RESET_PE_LIMITS;
    dt_cfg_shadow        = BVR_RESET_DT_CFG;
    band_shadow          = {24'd0, BVR_RST_ERR_BAND};
    fe_range_shadow[0]   = BVR_RESET_FE_VI_RANGE;
    fe_range_shadow[1]   = BVR_RESET_FE_VI_RANGE;
    fe_cfg_shadow[0]     = BVR_RESET_FE_VIN_CHAN;
    fe_cfg_shadow[1]     = BVR_RESET_FE_IIN_CHAN;
    opt_ctrl_live        = opt_ctrl_shadow;
    pe_cfg_live          = pe_cfg_shadow;
    pe_limits_live       = pe_limits_shadow;
    dt_cfg_live          = dt_cfg_shadow;
    band_live            = band_shadow;
    fe_range_live        = fe_range_shadow;
    fe_cfg_live          = fe_cfg_shadow;
    var_reload           = 1'b0;
    sw_dt_write          = 1'b0;
    sw_write_seen        = 1'b0;
    variance             = longint'(BVR_RESET_PE_VAR_INIT);
    verdict_open         = 1'b0;
    close_at             = -1;
    opt_en_q             = 1'b0;
    b_from               = -1;
    aborted              = 1'b0;
    after_period         = -1;
    hs_q                 = '0;
    ls_q                 = '0;
    shoot_q              = '0;
    shoot_high           = '0;
    state_q              = '0;
    nact_q               = '0;
    for (int n = 0; n < int'(Ring); n++) begin
      boundary_at[n] = -1;
      product_sum[n] = 0;
      reject_cnt[n]  = 0;
      flagged[n]     = 1'b0;
      b_short[n]     = '0;
      for (int e = 0; e < Edges; e++) begin
        seen_dt[e][n] = -1;
        ran_dt[e][n]  = DtMax;
      end
    end
    for (int c = 0; c < 2; c++) begin
      fe_open[c]     = 1'b0;
      fe_last_raw[c] = -1;
      fe_run[c]      = 0;
      fe_accepted[c] = 0;
      fe_out[c]      = 0;
      fe_queue[c].delete();
      for (int i = 0; i < 3; i++) fe_hist[c][i] = 0;
    end
    for (int p = 0; p < Phases; p++) begin
      ls_off_at[p]    = 0;
      hs_off_at[p]    = 0;
      latch_period[p] = -1;
      cycle_period[p] = -1;
      backoff_from[p] = -1;
      hold_from[p]    = -1;
      first_high[p]   = -1;
      latch_at[p]     = -1;
      latch_set[p]    = -1;
      starts[p].delete();
      shoot_at[p].delete();
      shoot_first[p].delete();
    end
    for (int e = 0; e < Edges; e++) begin
      live[e]    = DtMax;
      floor_v[e] = 0;
    end
    restart_groups();
    void'(build_group(GroupHl));
  endfunction

  function automatic void apb_snoop();
    logic [11:0] addr;
    if (!(bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i && !bvr_pslverr_o)) return;
    addr = bvr_paddr_i;
    if (addr == BVR_REG_OPT_CTRL) opt_ctrl_shadow = merge(opt_ctrl_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_PE_CFG) pe_cfg_shadow = merge(pe_cfg_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_PE_LIMITS) pe_limits_shadow = merge(pe_limits_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_DT_CFG) dt_cfg_shadow = merge(dt_cfg_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_RAIL_BASE + BVR_RREG_ERR_BAND)
      band_shadow = merge(band_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_FE_RANGE + 12'd32) fe_range_shadow[0] = merge(fe_range_shadow[0], bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_FE_RANGE + 12'd36) fe_range_shadow[1] = merge(fe_range_shadow[1], bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_FE_CHAN + 12'd32) fe_cfg_shadow[0] = merge(fe_cfg_shadow[0], bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_FE_CHAN + 12'd36) fe_cfg_shadow[1] = merge(fe_cfg_shadow[1], bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_PE_VAR_INIT) begin
      var_init_shadow = merge(var_init_shadow, bvr_pwdata_i, bvr_pstrb_i);
      var_reload      = 1'b1;
    end
    if (addr >= BVR_REG_DT_CMD && addr < BVR_REG_DT_TABLE) begin
      sw_dt_write = 1'b1;
      flag_period(period_idx);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (enabled) reset_model();
    end else if (enabled) begin
      cycle_q++;
      ref_decided = 1'b0;

      // Period boundary, live copies
      if (bvr_dpwm_period) begin
        period_idx++;
        boundary_at[slot(period_idx)] = cycle_q;
        product_sum[slot(period_idx)] = 0;
        reject_cnt[slot(period_idx)]  = 0;
        flagged[slot(period_idx)]     = 1'b0;
        for (int e = 0; e < Edges; e++) seen_dt[e][slot(period_idx)] = -1;
        opt_ctrl_live  = opt_ctrl_shadow;
        pe_cfg_live    = pe_cfg_shadow;
        pe_limits_live = pe_limits_shadow;
        dt_cfg_live    = dt_cfg_shadow;
        band_live      = band_shadow;
        fe_range_live  = fe_range_shadow;
        fe_cfg_live    = fe_cfg_shadow;
        if (var_reload) variance = longint'(var_init_shadow);
        var_reload = 1'b0;
        if (sw_dt_write) flag_period(period_idx);
        sw_write_seen = sw_dt_write;
        sw_dt_write   = 1'b0;
        close_at     = cycle_q + CloseLag;
        close_period = period_idx - 1;
        if (opt_en_q && !opt_ctrl_live[0]) begin
          for (int e = 0; e < Edges; e++) live[e] = set_a[e];
          restart_groups();
          void'(build_group(GroupHl));
          b_from = -1;
        end
        if (!opt_en_q && opt_ctrl_live[0]) begin
          restart_groups();
          void'(build_group(GroupHl));
        end
        opt_en_q = opt_ctrl_live[0];
      end
      apb_snoop();

      // Rail state, phase count and error band
      for (int r = 0; r < RAILS; r++) begin
        if (bvr_seq_state[r*2+:2] != state_q[r*2+:2] || bvr_seq_state[r*2+:2] == BVR_RAIL_SOFT_START ||
            bvr_seq_nactive[r*3+:3] != nact_q[r*3+:3])
          flag_period(period_idx);
        if (bvr_seq_state[r*2+:2] != BVR_RAIL_REGULATE && state_q[r*2+:2] == BVR_RAIL_REGULATE) begin
          for (int e = 0; e < Edges; e++) live[e] = set_a[e];
          restart_groups();
          void'(build_group(GroupHl));
          b_from = -1;
        end
        if (bvr_err_vld_i[r] && bvr_seq_state[r*2+:2] == BVR_RAIL_REGULATE) begin
          int code;
          code = int'($signed(bvr_err_data_i[r*8+:8]));
          if (code > int'(band_live[7:0]) || -code > int'(band_live[7:0])) flag_period(period_idx);
        end
      end
      state_q = bvr_seq_state;
      nact_q  = bvr_seq_nactive;

      // Gates and latches
      // A latch in the boundary cycle still takes the old period's values.
      for (int p = 0; p < Phases; p++)
        if (bvr_dpwm_latch[p]) begin
          latch_period[p] = period_idx;
          latch_at[p]     = cycle_q;
          latch_set[p]    = bvr_dpwm_period ? period_idx - 1 : period_idx;
        end
      if ({bvr_gate_hs_o, bvr_gate_ls_o} != {hs_q, ls_q}) gate_cycle();

      // Input V and I
      if (period_idx >= 0) begin
        fe_cycle(0, bvr_vin_req_o, bvr_vin_vld_i, int'(bvr_vin_data_i));
        fe_cycle(1, bvr_iin_req_o, bvr_iin_vld_i, int'(bvr_iin_data_i));
        while (fe_queue[0].size() > 0 && fe_queue[1].size() > 0)
          product_sum[slot(period_idx)] += longint'(fe_queue[0].pop_front()) *
                                           longint'(fe_queue[1].pop_front());
      end

      // Shoot-through flags held for two samples count once per rising edge
      for (int p = 0; p < Phases; p++) begin
        if (bvr_shoot_i[p] && !shoot_q[p]) first_high[p] = cycle_q;
        if (bvr_shoot_i[p] && shoot_q[p] && !shoot_high[p]) begin
          shoot_at[p].push_back(cycle_q + ShootQualify - 1);
          shoot_first[p].push_back(first_high[p]);
          shoot_high[p] = 1'b1;
          if (trace)
            $display("[%0d] bvr_opt_ref: shoot-through flag of phase %0d at count %0d of period %0d, cycle latched in %0d, LH %0d, HL %0d",
                     cycle_q, p, cycle_q - boundary_at[slot(period_idx)], period_idx, cycle_period[p],
                     seen_dt[2*p][slot(cycle_period[p])], seen_dt[2*p+1][slot(cycle_period[p])]);
        end
        if (!bvr_shoot_i[p]) shoot_high[p] = 1'b0;
      end
      shoot_q = bvr_shoot_i;

      // Closed period: B application and back-off
      if (cycle_q == close_at && close_period >= 0) begin
        close_b(close_period);
        close_after(close_period);
        close_shoot(close_period);
      end

      // Verdict, resolved once PE_STATUS has been read back
      if (bvr_pe_verdict_vld) begin
        if (verdict_open) mismatch("verdict while the previous one is unresolved");
        verdict_open = 1'b1;
        verdict_at   = cycle_q;
        verdict_end  = period_idx;
        verdict_code = int'(bvr_pe_verdict);
        if (cycle_q - boundary_at[slot(period_idx)] != VerdictDelay)
          mismatch($sformatf("verdict %0d cycles after the boundary", cycle_q - boundary_at[slot(period_idx)]));
      end
      if (verdict_open && cycle_q > verdict_at && bvr_psel_i && bvr_penable_i && bvr_pready_o &&
          !bvr_pwrite_i && bvr_paddr_i == BVR_REG_PE_STATUS) begin
        verdict_open = 1'b0;
        if (int'(bvr_prdata_o[1:0]) != verdict_code)
          mismatch($sformatf("PE_STATUS verdict %0d, verdict net %0d", bvr_prdata_o[1:0], verdict_code));
        process_verdict(verdict_end, verdict_code, 1'b1, bvr_prdata_o[BVR_PE_GROUP_FLAG]);
      end else if (verdict_open && cycle_q > verdict_at + ReadbackWait) begin
        verdict_open = 1'b0;
        process_verdict(verdict_end, verdict_code, 1'b0, 1'b0);
      end
      busy = verdict_open;
    end

    // Checker inputs change only on the clock edge
    if (!rst_n) begin
      chk_decided  <= 1'b0;
      chk_flagged  <= 1'b0;
      chk_sw_write <= 1'b0;
    end else begin
      chk_decided  <= enabled && ref_decided;
      chk_flagged  <= ref_flagged;
      chk_sw_write <= sw_dt_write || (bvr_dpwm_period && sw_write_seen);
    end
  end

  // ---------------------------------------------------------------------------
  // Decision checker
  // ---------------------------------------------------------------------------
  bvr_opt_chk u_opt_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (enabled),
      .bvr_dpwm_period   (bvr_dpwm_period),
      .bvr_opt_dt_lh     (bvr_opt_dt_lh),
      .bvr_opt_dt_hl     (bvr_opt_dt_hl),
      .bvr_opt_floor_lh  (bvr_opt_floor_lh),
      .bvr_opt_floor_hl  (bvr_opt_floor_hl),
      .bvr_pe_verdict_vld(bvr_pe_verdict_vld),
      .bvr_pe_verdict    (bvr_pe_verdict),
      .sw_dt_write       (chk_sw_write),
      .ref_decided       (chk_decided),
      .ref_flagged       (chk_flagged)
  );

endmodule
