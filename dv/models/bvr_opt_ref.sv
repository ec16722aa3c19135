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
    input logic [ RAILS*10-1:0] bvr_vset_code_o,
    input logic [          5:0] bvr_iph_req_o,
    input logic [          5:0] bvr_iph_vld_i,
    input logic [         59:0] bvr_iph_data_i,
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
    input logic [          5:0] bvr_prot_shoot,
    input logic                 bvr_opt_group_start,
    input logic                 bvr_opt_group_order,
    input logic                 bvr_opt_group_first,
    input logic                 bvr_opt_group_abort,
    input logic                 bvr_pe_group_begin,
    input logic                 bvr_pe_verdict_vld,
    input logic [          1:0] bvr_pe_verdict,
    input logic                 bvr_opt_group_rail  = 1'b0,
    input logic                 bvr_opt_group_type  = 1'b0,
    input logic [         11:0] bvr_opt_group_delta = 12'd0,
    input logic                 bvr_pe_pair_flag    = 1'b0
);

`include "bvr_defs.vh"
`include "bvr_regmap.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int     Phases       = 6;
  localparam int     Edges        = 12;
  localparam int     Channels     = 10;
  localparam longint Ring         = 8192;
  localparam int     DtMax        = 205;
  localparam int     HardFloor    = 10;
  localparam longint VerdictDelay = 72;
  localparam longint StartDelay   = 5;
  localparam longint AbortSlack   = 8;
  localparam int     PoolMax      = 31;
  localparam int     StallMax     = 255;
  localparam int     CountMax     = 65535;
  localparam longint CloseLag     = 100;
  localparam longint ReadbackWait = 4000;
  localparam longint StatusLag    = 320;
  localparam int     ReportLimit  = 20;
  localparam logic [11:0] LhEdges = 12'b0101_0101_0101;
  localparam logic [11:0] HlEdges = 12'b1010_1010_1010;

  // A qualified shoot-through event follows the first clock in which the
  // flag is high at the port by two synchronizer and two qualification
  // cycles.
  localparam longint ShootQualify = 4;

  // Events this close to a group's first or last boundary may fall on either
  // side of it in the design's pipeline, so the flag read back decides.
  localparam longint EdgeSlack = 8;


  localparam int VerdictNone = 0;
  localparam int VerdictB    = 1;
  localparam int VerdictA    = 2;

  localparam int OrderAbba = 0;
  localparam int OrderBaab = 1;

  // ---------------------------------------------------------------------------
  // Pair test, reading offset and look factor
  // ---------------------------------------------------------------------------
  localparam logic [11:0] RegPePair   = 12'h0CC;
  localparam logic [11:0] RegPeOffs0  = 12'h0D0;
  localparam logic [11:0] RegPeOffs1  = 12'h0D4;
  localparam logic [11:0] RegPePairC  = 12'h0D8;
  localparam logic [11:0] RegPePairO  = 12'h0DC;
  localparam logic [11:0] RegPeVarDLo = 12'h0E0;
  localparam logic [11:0] RegPeVarDHi = 12'h0E4;
  localparam logic [11:0] RegPeD      = 12'h0E8;
  localparam int          PairFlagBit = 21;
  localparam int          StalledLsb  = 4;
  localparam int          DropsLsb    = 16;
  localparam int          IrqStalled  = 5;

  localparam logic [31:0] PePairReset = 32'h0003_09C4;
  localparam longint      OffsReset[2] = '{-64'sd268, 64'sd490};
  localparam int          LookFrac    = 4;
  localparam int          LookLast    = 15;
  localparam int          Look[16]    = '{16, 23, 23, 23, 23, 23, 23, 23, 23, 23, 23, 23, 23, 23,
                                          23, 23};
  localparam longint      VarMax      = (64'sd1 <<< 46) - 1;
  localparam longint      DiffMax     = 64'sd8388607;

  // Group codes per rail: 0 and 1 are the common LH and HL groups, 2 + e is
  // edge e
  localparam int GroupLh    = 0;
  localparam int GroupHl    = 1;
  localparam int GroupCodes = Edges + 2;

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
  int     group_cnt;
  int     flagged_cnt;
  int     undetected_flag_cnt;
  int     load_flag_cnt;
  int     certain_flag_cnt;
  int     no_readback_cnt;
  int     skip_cnt;
  int     clamped_cnt;
  int     abort_cnt;
  int     drop_cnt;
  int     backoff_cnt;
  int     lead_checked;
  int     edges_checked;
  int     pair_cnt;
  int     pair_flag_cnt;
  int     side_checked;
  int     pe_pair_checked;
  int     inconclusive_cnt;
  bit     busy;
  bit     converged;
  bit     trim_settled;
  bit     conv_rail   [2];
  bit     settled_rail[2];
  bit     in_trim     [2];
  int     status_checked;
  int     settled_checked;
  int     converged_decision;
  longint converged_cycle;
  int     rail_decisions[2];

  // Group decided, for the bound checker
  bit        chk_group_end;
  bit        chk_flagged;
  bit        chk_sw_write;
  bit        ref_decided;
  bit        ref_group_end;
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
  logic [31:0] opt_settle_shadow;
  logic [31:0] opt_settle_live;
  logic [31:0] pe_cfg_shadow;
  logic [31:0] pe_cfg_live;
  logic [31:0] var_init_shadow;
  logic [31:0] pe_limits_shadow;
  logic [31:0] pe_limits_live;
  logic [31:0] dt_cfg_shadow;
  logic [31:0] dt_cfg_live;
  logic [31:0] opt_pool_shadow;
  logic [31:0] opt_pool_live;
  logic [31:0] contrast_shadow;
  logic [31:0] contrast_live;
  logic [31:0] pe_pair_shadow;
  logic [31:0] pe_pair_live;
  logic [31:0] band_shadow [2];
  logic [31:0] band_live   [2];
  logic [31:0] fe_range_shadow[Channels];
  logic [31:0] fe_range_live  [Channels];
  logic [31:0] fe_chan_shadow [Channels];
  logic [31:0] fe_chan_live   [Channels];
  logic [31:0] dt_cmd_shadow  [Phases];
  logic [31:0] floor_shadow   [Phases];
  bit          dt_cmd_pend    [Phases];
  bit          floor_pend     [Phases];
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

  function automatic longint slot_periods();
    return window_periods() + settle_periods();
  endfunction

  function automatic int conv_runs();
    return int'(opt_ctrl_live[15:8]);
  endfunction

  function automatic int start_step();
    return (opt_ctrl_live[23:16] == 0) ? 1 : int'(opt_ctrl_live[23:16]);
  endfunction

  function automatic int max_step(input int code);
    int limit;
    limit = (opt_ctrl_live[31:24] == 0) ? 1 : int'(opt_ctrl_live[31:24]);
    if (code >= 2) limit = trim_max_step();
    return limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Pooling, trim step and load contrast fields
  // ---------------------------------------------------------------------------
  function automatic int trim_max_step();
    return (opt_pool_live[15:8] == 0) ? 1 : int'(opt_pool_live[15:8]);
  endfunction

  function automatic int pair_limit();
    return (opt_pool_live[3:0] == 0) ? 1 : int'(opt_pool_live[3:0]);
  endfunction

  function automatic longint contrast_limit();
    return longint'(contrast_live[15:0]);
  endfunction

  function automatic int pairs_max();
    return int'(opt_pool_live[7:4]);
  endfunction

  function automatic int rerun_limit();
    return int'(opt_pool_live[19:16]);
  endfunction

  function automatic longint pair_load_limit();
    return longint'(pe_pair_live[15:0]);
  endfunction

  function automatic int offs_shift();
    return int'(pe_pair_live[19:16]);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-period records, indexed by period modulo Ring
  // ---------------------------------------------------------------------------
  longint    period_idx;
  longint    boundary_at[Ring];
  longint    product_sum[Ring];
  int        reject_cnt [Ring];
  longint    event_first[Ring];
  longint    event_last [Ring];
  bit [1:0]  regulating [Ring];
  longint    irail      [2][Ring];
  int        vset_at    [2][Ring];
  int        seen_dt    [Edges][Ring];
  int        a_dt       [Edges][Ring];

  function automatic int slot(input longint n);
    return int'(n % Ring);
  endfunction

  // Flag events are kept as the first and last cycle with one in each period
  function automatic void flag_event(input string what);
    int s;
    if (period_idx < 0) return;
    s = slot(period_idx);
    if (event_first[s] < 0) event_first[s] = cycle_q;
    event_last[s] = cycle_q;
    if (trace) $display("[%0d] bvr_opt_ref: flag source %s in period %0d", cycle_q, what, period_idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Front end of the input V and I and phase-current channels
  // ---------------------------------------------------------------------------
  bit     fe_open    [Channels];
  longint fe_req_at  [Channels];
  int     fe_last_raw[Channels];
  int     fe_run     [Channels];
  int     fe_hist    [Channels][3];
  int     fe_accepted[Channels];
  int     fe_out     [Channels];
  int     fe_queue   [Channels][$];
  bit     fe_tag     [Channels][$];
  int     mid_value  [Phases][$];
  longint mid_time   [Phases][$];

  function automatic int median3(input int a, input int b, input int c);
    if ((a <= b && b <= c) || (c <= b && b <= a)) return b;
    if ((b <= a && a <= c) || (c <= a && a <= b)) return a;
    return c;
  endfunction

  function automatic int signed_field(input logic [31:0] word, input int lsb, input int width);
    int value;
    value = int'((word >> lsb) & ((32'd1 << width) - 1));
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  // One output sample per request, in request order
  //
  // The channel is matched in a loop over constant indices, because Verilator
  // builds a queue temporary per clock for every indexed queue access, and
  // with the call inlined in twelve places that was most of a run's time.
  function automatic void fe_emit(input int c, input int value);
    bit mid;
    mid = 1'b0;
    for (int k = 0; k < Channels; k++) begin
      if (k == c) begin
        if (fe_tag[k].size() > 0) mid = fe_tag[k].pop_front();
        if (k >= BVR_FE_CH_VIN) begin
          fe_queue[k].push_back(value);
        end else if (mid && k >= BVR_FE_CH_IPH) begin
          mid_value[k-BVR_FE_CH_IPH].push_back(value);
          mid_time[k-BVR_FE_CH_IPH].push_back(cycle_q);
          if (mid_value[k-BVR_FE_CH_IPH].size() > 4) begin
            void'(mid_value[k-BVR_FE_CH_IPH].pop_front());
            void'(mid_time[k-BVR_FE_CH_IPH].pop_front());
          end
        end
      end
    end
  endfunction

  function automatic void fe_reject(input int c);
    if (c >= BVR_FE_CH_VIN && period_idx >= 0) reject_cnt[slot(period_idx)]++;
    fe_emit(c, fe_out[c]);
  endfunction

  function automatic void fe_sample(input int c, input int code);
    int stuck_limit;
    int low;
    int high;
    bit stuck;

    stuck_limit = int'(fe_chan_live[c][15:8]);
    if (c >= BVR_FE_CH_VIN) begin
      low  = int'(fe_range_live[c][11:0]);
      high = int'(fe_range_live[c][27:16]);
    end else begin
      low  = signed_field(fe_range_live[c], 0, 10);
      high = signed_field(fe_range_live[c], 16, 10);
    end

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
    if (fe_chan_live[c][0] && fe_accepted[c] >= 3)
      fe_out[c] = median3(fe_hist[c][0], fe_hist[c][1], fe_hist[c][2]);
    else fe_out[c] = code;
    fe_emit(c, fe_out[c]);
  endfunction

  function automatic void fe_cycle(input int c, input bit req, input bit vld, input int code,
                                   input bit mid);
    longint stale;
    stale = longint'(fe_chan_live[c][23:16]);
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
      fe_tag[c].push_back(mid);
    end
  endfunction

  function automatic int rail_of(input int p);
    return (RAILS == 2 && p >= 4) ? 1 : 0;
  endfunction

  function automatic bit [11:0] rail_mask(input int r);
    bit [11:0] mask;
    mask = '0;
    for (int p = 0; p < Phases; p++) if (rail_of(p) == r) mask[2*p+:2] = 2'b11;
    return mask;
  endfunction

  // Rail current of the phases switching in the boundary cycle, from each
  // one's latest mid-pulse sample valid at least 3 cycles before it
  function automatic longint mid_before(input int p, input longint limit);
    for (int k = mid_value[p].size() - 1; k >= 0; k--)
      if (mid_time[p][k] <= limit) return longint'(mid_value[p][k]);
    return 0;
  endfunction

  function automatic void take_irail();
    longint sum;
    for (int r = 0; r < RAILS; r++) begin
      sum = 0;
      for (int p = 0; p < Phases; p++)
        if (rail_of(p) == r && bvr_seq_phase_on[p]) sum += mid_before(p, cycle_q - 3);
      irail[r][slot(period_idx)] = sum;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Gate edges
  // ---------------------------------------------------------------------------
  longint     cycle_q;
  logic [5:0] hs_q;
  logic [5:0] ls_q;
  longint     ls_off_at   [Phases];
  longint     hs_off_at   [Phases];
  longint     cycle_period[Phases];
  longint     latch_at    [Phases];
  longint     latch_set   [Phases];

  typedef struct {
    longint at;
    longint latch_at;
    longint setting;
  } start_t;

  localparam int StartDepth = 32;
  start_t starts[Phases][$];

  // A cycle is filed under the period whose values it latched, so a latch in
  // the boundary cycle belongs to the period before.
  function automatic void gate_cycle();
    longint tick_hs;
    longint tick_ls;
    for (int p = 0; p < Phases; p++) begin
      tick_hs = 32 * cycle_q + longint'(bvr_fine_hs_o[p*5+:5]);
      tick_ls = 32 * cycle_q + longint'(bvr_fine_ls_o[p*5+:5]);
      if (ls_q[p] && !bvr_gate_ls_o[p]) begin
        ls_off_at[p]    = tick_ls;
        cycle_period[p] = latch_set[p];
        starts[p].push_back('{cycle_q, latch_at[p], latch_set[p]});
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
  // Dead-time store
  // ---------------------------------------------------------------------------
  int live   [Edges];
  int floor_v[Edges];

  function automatic int low_of(input int e);
    return (floor_v[e] > HardFloor) ? floor_v[e] : HardFloor;
  endfunction

  function automatic int clamp_edge(input int e, input int value);
    int v;
    v = (value > DtMax) ? DtMax : value;
    return (v < low_of(e)) ? low_of(e) : v;
  endfunction

  function automatic int sat205(input int value);
    return (value > DtMax) ? DtMax : value;
  endfunction

  // Software loads at a boundary, after any optimizer move: DT_CMD, then the
  // floor write, then the clamp to the new floor. Returns the edges of the
  // phases written.
  function automatic bit [11:0] store_writes();
    bit [11:0] loaded;
    loaded = '0;
    for (int p = 0; p < Phases; p++) begin
      if (dt_cmd_pend[p]) begin
        live[2*p]          = int'(dt_cmd_shadow[p][7:0]);
        live[2*p+1]        = int'(dt_cmd_shadow[p][15:8]);
        loaded[2*p+:2]     = 2'b11;
      end
      if (floor_pend[p]) begin
        floor_v[2*p]   = sat205(int'(floor_shadow[p][7:0]));
        floor_v[2*p+1] = sat205(int'(floor_shadow[p][15:8]));
        loaded[2*p+:2] = 2'b11;
      end
      dt_cmd_pend[p] = 1'b0;
      floor_pend[p]  = 1'b0;
    end
    for (int e = 0; e < Edges; e++) live[e] = clamp_edge(e, live[e]);
    return loaded;
  endfunction

  // ---------------------------------------------------------------------------
  // Optimizer state
  // ---------------------------------------------------------------------------
  group_t    groups   [2][GroupCodes];
  bit        next_hl  [2];
  int        trim_next[2];
  int        serve_rail;
  longint    regulating_for[2];

  // Decision in hand: rail, group, settings and the pooled evidence
  int        cur_rail;
  int        cur_code;
  bit [11:0] cur_members;
  int        set_a[Edges];
  int        set_b[Edges];
  int        cur_order;
  int        cur_pair;
  longint    pooled_sum;
  int        pooled_n;
  bit        have_group;

  longint    after_period;
  int        after_value[Edges];
  longint    b_from;
  longint    last_end;

  // Estimator variances, the order-0 group held for its pair, and the
  // learned reading offsets per rail and edge type
  longint    variance;
  longint    var_d;
  bit        pend_valid;
  longint    pend_dp;
  longint    pend_z;
  longint    pend_c[3];
  longint    offs[2][2];
  longint    last_d;
  longint    shown_pair_c;
  longint    shown_pair_o;
  int        reruns_used;

  // Drops at the rerun limit and the stall status
  int        limit_drops;
  int        stall_cnt[2];
  bit        stalled[2];
  bit        irq_stalled;

  function automatic string edge_name(input int e);
    return $sformatf("%s%0d", (e % 2 != 0) ? "HL" : "LH", e / 2);
  endfunction

  function automatic string group_name(input int code);
    string name;
    if (code == GroupLh) name = "common LH";
    else if (code == GroupHl) name = "common HL";
    else name = $sformatf("trim %s", edge_name(code - 2));
    if (RAILS == 2) name = $sformatf("rail %0d %s", cur_rail, name);
    return name;
  endfunction

  function automatic bit [11:0] switching_edges(input int r);
    bit [11:0] mask;
    mask = '0;
    for (int p = 0; p < Phases; p++)
      if (bvr_seq_phase_on[p] && rail_of(p) == r) mask[2*p+:2] = 2'b11;
    return mask;
  endfunction

  function automatic void fresh_group(input int r, input int g);
    groups[r][g].step           = start_step();
    if (g >= 2 && trim_max_step() < groups[r][g].step) groups[r][g].step = trim_max_step();
    groups[r][g].shorter        = 1'b1;
    groups[r][g].settled        = 1'b0;
    groups[r][g].counting       = 1'b0;
    groups[r][g].run            = 0;
    groups[r][g].conv           = 1'b0;
    groups[r][g].accepted       = 1'b0;
    groups[r][g].accept_shorter = 1'b0;
  endfunction

  function automatic void restart_rail(input int r);
    for (int g = 0; g < GroupCodes; g++) fresh_group(r, g);
    in_trim[r]      = 1'b0;
    stall_cnt[r]    = 0;
    stalled[r]      = 1'b0;
    next_hl[r]      = 1'b1;
    trim_next[r]    = 0;
    conv_rail[r]    = 1'b0;
    settled_rail[r] = 1'b0;
    if (r == 0) begin
      converged    = 1'b0;
      trim_settled = 1'b0;
    end
  endfunction

  function automatic void drop_decision();
    cur_order   = OrderAbba;
    cur_pair    = 0;
    pooled_sum  = 0;
    pooled_n    = 0;
    pend_valid  = 1'b0;
    reruns_used = 0;
    dec_started = 1'b0;
  endfunction

  // A drop keeps the group state and runs the same group next, from the live
  // values. A running group must be aborted.
  function automatic void drop(input string why);
    drop_cnt++;
    if (est_busy) abort_due = cycle_q;
    if (trace) $display("[%0d] bvr_opt_ref: %s dropped, %s", cycle_q, group_name(cur_code), why);
    drop_decision();
    void'(build_group(cur_rail, cur_code));
    b_from = -1;
  endfunction

  // Values the registers show after a group result
  logic [31:0] readback_word;
  longint      shown_sum;
  longint      shown_loadc;
  bit          shown_valid;
  int          sum_checked;
  int          loadc_checked;
  int          loadc_exact;
  longint      loadc_worst;

  // PE_SUM until the next first start clears it, PE_LOADC until the next
  // result
  function automatic void result_snoop();
    logic signed [31:0] value;
    if (!(bvr_psel_i && bvr_penable_i && bvr_pready_o && !bvr_pwrite_i && !bvr_pslverr_o)) return;
    if (!shown_valid || verdict_open) return;
    value = bvr_prdata_o;
    if (bvr_paddr_i == BVR_REG_PE_SUM) begin
      sum_checked++;
      if (longint'(value) != shown_sum)
        mismatch($sformatf("PE_SUM %0d, expected %0d", value, shown_sum));
    end
    if (bvr_paddr_i >= RegPeOffs0 && bvr_paddr_i <= RegPeD) pair_snoop(bvr_paddr_i, bvr_prdata_o);
    if (bvr_paddr_i == BVR_REG_PE_LOADC) begin
      loadc_checked++;
      if (longint'(value) == shown_loadc) loadc_exact++;
      if (labs(longint'(value) - shown_loadc) > loadc_worst) loadc_worst = labs(longint'(value) - shown_loadc);
      if (longint'(value) != shown_loadc)
        mismatch($sformatf("PE_LOADC %0d, expected %0d", value, shown_loadc));
    end
  endfunction

  // Pair registers after a result: offsets, the last pair's C1 + C2 and O,
  // V_D and the last clean pair's D
  function automatic void pair_snoop(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] want;
    logic [63:0] var_bits;
    var_bits = 64'(var_d);
    case (addr)
      RegPeOffs0:  want = {16'(offs[0][1]), 16'(offs[0][0])};
      RegPeOffs1:  want = {16'(offs[1][1]), 16'(offs[1][0])};
      RegPePairC:  want = 32'(shown_pair_c);
      RegPePairO:  want = 32'(shown_pair_o);
      RegPeVarDLo: want = var_bits[31:0];
      RegPeVarDHi: want = {18'd0, var_bits[45:32]};
      RegPeD:      want = 32'(last_d);
      default:     return;
    endcase
    if (RAILS == 1 && addr == RegPeOffs1) return;
    pe_pair_checked++;
    if (data != want) mismatch($sformatf("register 0x%03h reads 0x%08h, expected 0x%08h", addr, data, want));
  endfunction

  // Estimator state seen from the starts, results and aborts
  bit     dec_started;
  bit     est_busy;
  longint begin_due;
  longint began_at;
  longint abort_due;
  int     start_cnt;

  // Members and B setting of a group code from the live values
  function automatic bit [11:0] members_of(input int r, input int code);
    bit [11:0] active;
    bit [11:0] members;
    active  = switching_edges(r);
    members = '0;
    if (code == GroupLh) members = active & LhEdges;
    else if (code == GroupHl) members = active & HlEdges;
    else members[code-2] = 1'b1;
    return members;
  endfunction

  function automatic bit moves_to(input int r, input int code, input bit shorter);
    bit [11:0] members;
    int        step;
    members = members_of(r, code);
    step    = groups[r][code].step;
    for (int e = 0; e < Edges; e++)
      if (members[e] && clamp_edge(e, shorter ? live[e] - step : live[e] + step) != live[e])
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit build_group(input int r, input int code);
    bit moves;
    int step;
    cur_rail    = r;
    cur_code    = code;
    cur_members = members_of(r, code);
    step        = groups[r][code].step;
    moves       = 1'b0;
    for (int e = 0; e < Edges; e++) begin
      set_a[e] = live[e];
      set_b[e] = live[e];
      if (cur_members[e]) begin
        set_b[e] = clamp_edge(e, groups[r][code].shorter ? live[e] - step : live[e] + step);
        if (set_b[e] != set_a[e]) moves = 1'b1;
      end
    end
    return moves;
  endfunction

  function automatic int next_trim_code(input int r);
    bit [11:0] active;
    active = switching_edges(r);
    for (int k = 0; k < Edges; k++)
      if (active[(trim_next[r]+k)%Edges]) return 2 + (trim_next[r] + k) % Edges;
    return 2;
  endfunction

  function automatic void advance_from(input int r, input int code);
    if (code < 2) next_hl[r] = (code == GroupLh);
    else trim_next[r] = (code - 2 + 1) % Edges;
  endfunction

  function automatic bit eligible(input int r);
    return regulating_for[r] >= longint'(opt_settle_live[15:0]);
  endfunction

  // Next group in turn, skipping groups whose clamp leaves B equal to A. A
  // group clamped both ways is converged. In the 4+2 build a clamp skip, like
  // a decision, passes the turn to the other rail.
  function automatic void choose_group();
    int code;
    int r;
    for (int tries = 0; tries < 4 * Edges + 8; tries++) begin
      r = 0;
      if (RAILS == 2) begin
        r = serve_rail;
        if (!eligible(r) && eligible(1 - r)) r = 1 - r;
      end
      code = in_trim[r] ? next_trim_code(r) : (next_hl[r] ? GroupHl : GroupLh);
      if (build_group(r, code)) return;
      if (!moves_to(r, code, !groups[r][code].shorter)) begin
        if (!groups[r][code].conv) clamped_cnt++;
        groups[r][code].conv = 1'b1;
        if (trace) $display("[%0d] bvr_opt_ref: %s clamped both ways", cycle_q, group_name(code));
      end else begin
        skip_cnt++;
        if (trace) $display("[%0d] bvr_opt_ref: %s skipped", cycle_q, group_name(code));
      end
      groups[r][code].shorter = !groups[r][code].shorter;
      advance_from(r, code);
      check_common(r);
      if (RAILS == 2) serve_rail = 1 - r;
    end

    // Every group of the eligible rails is clamped, so choose again at a
    // later boundary, when the other rail may have become eligible
    need_choose = 1'b1;
  endfunction

  function automatic void check_common(input int r);
    if (!in_trim[r] && groups[r][GroupLh].conv && groups[r][GroupHl].conv) begin
      in_trim[r]   = 1'b1;
      trim_next[r] = 0;
      for (int e = 0; e < Edges; e++) fresh_group(r, 2 + e);
    end
    update_converged(r);
  endfunction

  // Converged holds from the move to trim until the group state is reset
  function automatic void update_converged(input int r);
    bit [11:0] active;
    active          = switching_edges(r);
    settled_rail[r] = in_trim[r] && active != '0;
    for (int e = 0; e < Edges; e++) if (active[e] && !groups[r][2+e].conv) settled_rail[r] = 1'b0;
    if (r == 0 && in_trim[r] && !conv_rail[r]) begin
      converged_decision = decision_cnt;
      converged_cycle    = cycle_q;
    end
    conv_rail[r] = in_trim[r];
    if (r == 0) begin
      converged    = conv_rail[0];
      trim_settled = settled_rail[0];
    end
  endfunction

  // The status register may trail a decision by a few cycles, so a read is
  // compared only once a period has passed since the last verdict.
  function automatic bit status_steady();
    return !verdict_open && (verdict_at < 0 || cycle_q > verdict_at + StatusLag);
  endfunction

  function automatic void status_snoop();
    if (!(bvr_psel_i && bvr_penable_i && bvr_pready_o && !bvr_pwrite_i && !bvr_pslverr_o)) return;
    if (bvr_paddr_i != BVR_REG_OPT_STATUS || !status_steady()) return;
    status_checked++;
    for (int r = 0; r < RAILS; r++) begin
      if (bvr_prdata_o[BVR_OPT_CONVERGED_LSB+r] != conv_rail[r])
        mismatch($sformatf("OPT_STATUS CONVERGED of rail %0d %0d, expected %0d after %0d decisions",
                           r, bvr_prdata_o[BVR_OPT_CONVERGED_LSB+r], conv_rail[r], decision_cnt));
      if (bvr_prdata_o[BVR_OPT_TRIM_SETTLED_LSB+r] != settled_rail[r])
        mismatch($sformatf("OPT_STATUS TRIM_SETTLED of rail %0d %0d, expected %0d after %0d decisions",
                           r, bvr_prdata_o[BVR_OPT_TRIM_SETTLED_LSB+r], settled_rail[r],
                           decision_cnt));
      if (settled_rail[r]) settled_checked++;
      if (bvr_prdata_o[StalledLsb+r] != stalled[r])
        mismatch($sformatf("OPT_STATUS STALLED of rail %0d %0d, expected %0d after %0d drops in a row",
                           r, bvr_prdata_o[StalledLsb+r], stalled[r], stall_cnt[r]));
    end
  endfunction

  function automatic void drops_snoop();
    if (!(bvr_psel_i && bvr_penable_i && bvr_pready_o && !bvr_pwrite_i && !bvr_pslverr_o)) return;
    if (!status_steady()) return;
    if (bvr_paddr_i == BVR_REG_OPT_DECISIONS && int'(bvr_prdata_o[DropsLsb+:16]) != limit_drops)
      mismatch($sformatf("OPT_DECISIONS DROPS %0d, expected %0d", bvr_prdata_o[DropsLsb+:16],
                         limit_drops));
    if (bvr_paddr_i == BVR_REG_IRQ_STATUS && bvr_prdata_o[IrqStalled] != irq_stalled)
      mismatch($sformatf("IRQ_STATUS STALLED %0d, expected %0d", bvr_prdata_o[IrqStalled],
                         irq_stalled));
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void mismatch(input string what);
    mismatch_cnt++;
    if (mismatch_cnt <= ReportLimit) $display("[%0d] bvr_opt_ref: MISMATCH %s", cycle_q, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Step rules, once per decision
  // ---------------------------------------------------------------------------
  // A reversal clears the last accept, so an accept after reversals keeps its
  // step.
  function automatic void reversal(input int r, input int code);
    groups[r][code].accepted = 1'b0;
    groups[r][code].shorter  = !groups[r][code].shorter;
    groups[r][code].step     = (groups[r][code].step > 1) ? groups[r][code].step / 2 : 1;
    groups[r][code].settled  = 1'b1;
    if (groups[r][code].counting) groups[r][code].run = groups[r][code].run + 1;
    else groups[r][code].run = 1;
    groups[r][code].counting = 1'b1;
  endfunction

  function automatic void decide(input int r, input int code, input int verdict);
    int limit;
    limit = max_step(code);

    if (verdict == VerdictB) begin
      if (groups[r][code].accepted && groups[r][code].accept_shorter == groups[r][code].shorter)
        groups[r][code].step = (2 * groups[r][code].step < limit) ? 2 * groups[r][code].step : limit;
      groups[r][code].accepted       = 1'b1;
      groups[r][code].accept_shorter = groups[r][code].shorter;
      groups[r][code].run            = 0;
      for (int e = 0; e < Edges; e++) if (cur_members[e]) live[e] = set_b[e];
    end else if (verdict == VerdictA) begin
      reversal(r, code);
    end else if (!groups[r][code].settled && groups[r][code].step < limit) begin
      groups[r][code].step = (2 * groups[r][code].step < limit) ? 2 * groups[r][code].step : limit;
    end else begin
      reversal(r, code);
    end
    groups[r][code].conv = groups[r][code].counting && groups[r][code].run >= conv_runs();
    stall_cnt[r] = 0;
    stalled[r]   = 1'b0;

    advance_from(r, code);
    check_common(r);
    if (RAILS == 2) serve_rail = 1 - r;
  endfunction

  // Drop at the rerun limit: no move, the step halves with the direction and
  // the convergence count kept, and the turn passes as after a decision
  function automatic void drop_at_limit(input int r, input int code);
    groups[r][code].step = (groups[r][code].step > 1) ? groups[r][code].step / 2 : 1;
    if (limit_drops < CountMax) limit_drops++;
    if (stall_cnt[r] < StallMax) stall_cnt[r]++;
    if (stall_cnt[r] >= conv_runs()) begin
      if (!stalled[r]) irq_stalled = 1'b1;
      stalled[r] = 1'b1;
    end
    if (trace)
      $display("[%0d] bvr_opt_ref: %s dropped at the rerun limit, step %0d, %0d in a row", cycle_q,
               group_name(code), groups[r][code].step, stall_cnt[r]);
    advance_from(r, code);
    check_common(r);
    if (RAILS == 2) serve_rail = 1 - r;
  endfunction

  // Side band of a start: edge type and summed B - A of the group. The sum
  // is taken at the decision's first start and every later group repeats it,
  // even when a phase has been shed since.
  int dec_delta;

  function automatic int group_type(input int code);
    if (code == GroupLh) return 0;
    if (code == GroupHl) return 1;
    return (code - 2) % 2;
  endfunction

  function automatic int group_delta();
    int sum;
    sum = 0;
    for (int e = 0; e < Edges; e++) if (cur_members[e]) sum += set_b[e] - set_a[e];
    return sum;
  endfunction

  // Pairs a decision may pool before it ends inconclusive
  function automatic int pool_limit();
    int pairs;
    pairs = pair_limit();
    if (cur_code < 2 && groups[cur_rail][cur_code].step >= max_step(cur_code) &&
        pairs_max() > pairs)
      return pairs_max();
    return pairs;
  endfunction

  // ---------------------------------------------------------------------------
  // Random lead-in
  // ---------------------------------------------------------------------------
  // The generator takes 16 steps at every accepted start, and the lead-in is
  // the new state masked to the largest power of two not above W + G.
  logic [15:0] lfsr;
  int          lead_draws;

  function automatic logic [15:0] lfsr_step(input logic [15:0] value);
    return {value[0] ^ value[2] ^ value[3] ^ value[5], value[15:1]};
  endfunction

  function automatic logic [15:0] lfsr_draw(input logic [15:0] value);
    logic [15:0] next;
    next = value;
    for (int i = 0; i < 16; i++) next = lfsr_step(next);
    return next;
  endfunction

  function automatic longint lead_span();
    longint span;
    span = 1;
    while (2 * span <= slot_periods()) span = 2 * span;
    return span;
  endfunction

  // ---------------------------------------------------------------------------
  // Group check at its end
  // ---------------------------------------------------------------------------
  function automatic longint window_sum(input longint first, input longint count);
    longint sum;
    sum = 0;
    for (longint n = first; n < first + count; n++) sum += product_sum[slot(n)];
    return sum;
  endfunction

  function automatic longint load_sum(input int r, input longint first, input longint count);
    longint sum;
    sum = 0;
    for (longint n = first; n < first + count; n++) sum += irail[r][slot(n)];
    return sum;
  endfunction

  function automatic longint contrast(input longint value);
    longint shifted;
    shifted = value >>> 8;
    if (shifted > 64'sd8388607) return 64'sd8388607;
    if (shifted < -64'sd8388607) return -64'sd8388607;
    return shifted;
  endfunction

  function automatic longint labs(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic bit b_window(input int order, input int k);
    return (order == OrderAbba) ? (k == 1 || k == 2) : (k == 0 || k == 3);
  endfunction

  // Dead times at the gates over the group against A and B. A flagged group
  // may return its B windows to A early.
  function automatic void check_span(input longint n0, input int order, input bit flag);
    int     seen;
    int     wanted;
    bit     in_b;
    bit     reported[Edges];
    longint slot_len;
    slot_len = slot_periods();
    for (int e = 0; e < Edges; e++) reported[e] = 1'b0;
    for (longint n = n0; n < n0 + 4 * slot_len; n++) begin
      in_b = b_window(order, int'((n - n0) / slot_len));
      for (int e = 0; e < Edges; e++) begin
        seen = seen_dt[e][slot(n)];
        if (seen < 0) continue;
        edges_checked++;
        wanted = (in_b && cur_members[e]) ? set_b[e] : a_dt[e][slot(n)];
        if (seen == wanted) continue;
        if (flag && cur_members[e] && (seen == set_b[e] || seen == a_dt[e][slot(n)])) continue;
        if (!reported[e])
          mismatch($sformatf("group %s edge %s in period %0d of %0d (%s, %s), expected %0d ticks, seen %0d",
                             group_name(cur_code), edge_name(e), n - n0, 4 * slot_len,
                             (order == OrderAbba) ? "A-B-B-A" : "B-A-A-B", in_b ? "B" : "A",
                             wanted, seen));
        reported[e] = 1'b1;
      end
    end

    // Resynchronize the A settings to the gates after a mismatch so that one
    // fault is not reported again at every later group.
    for (int e = 0; e < Edges; e++) begin
      seen = seen_dt[e][slot(n0 + 4 * slot_len - 1)];
      if (reported[e] && seen >= 0) begin
        live[e]  = seen;
        set_a[e] = seen;
      end
    end
  endfunction

  // Flag sources the model derives. Returns 2 when certain, 1 when only the
  // design's pipeline decides, 0 when clean.
  function automatic int derived_flag(input longint n0, input longint n_end, output string why);
    longint slot_len;
    longint w;
    longint g;
    longint start_cycle;
    longint end_cycle;
    longint first;
    longint last;
    int     rejects;
    int     result;

    slot_len    = slot_periods();
    w           = window_periods();
    g           = settle_periods();
    start_cycle = boundary_at[slot(n0)];
    end_cycle   = boundary_at[slot(n_end)];
    result      = 0;
    why         = "";

    // Events from the first settle to the end of the last window
    event_state = 0;
    for (longint n = n0 - 1; n <= n_end; n++) begin
      first = event_first[slot(n)];
      last  = event_last[slot(n)];
      if (first < 0) continue;
      if (last >= start_cycle + EdgeSlack && first < end_cycle - EdgeSlack) begin
        if (event_state < 2) why = $sformatf("event in period %0d of the group", n - n0);
        event_state = 2;
      end else if (last >= start_cycle - EdgeSlack && first < end_cycle + EdgeSlack &&
                   event_state == 0) begin
        why         = $sformatf("event near the group's edge, period %0d", n - n0);
        event_state = 1;
      end
    end
    result = event_state;

    // A rail regulating at the start and not at the end
    for (int r = 0; r < RAILS; r++)
      if (regulating[slot(n0)][r] && !regulating[slot(n_end)][r] && result < 2) begin
        why    = $sformatf("rail %0d stopped regulating", r);
        result = 2;
      end

    // Rejects of each window's accumulated periods
    for (int k = 0; k < 4; k++) begin
      rejects = 0;
      for (longint n = n0 + longint'(k) * slot_len + g; n < n0 + longint'(k) * slot_len + slot_len; n++)
        rejects += reject_cnt[slot(n)];
      if (rejects > int'(pe_limits_live[15:0]) && result < 2) begin
        why    = $sformatf("%0d rejects in window %0d", rejects, k + 1);
        result = 2;
      end
    end

    // Load delta and contrast, certain only when the rail-current sums taken
    // one period early or late give the same answer
    load_states(n0, n_end, w, g);
    if ((delta_state == 2 || contrast_state == 2) && result < 2) begin
      why    = (delta_state == 2) ? "load delta" : $sformatf("load contrast %0d", last_contrast);
      result = 2;
    end
    if ((delta_state == 1 || contrast_state == 1) && result == 0) begin
      why    = (delta_state == 1) ? "load delta near its limit" : "load contrast near its limit";
      result = 1;
    end
    if (delta_state == 2 || contrast_state == 2) load_flag_cnt++;
    return result;
  endfunction

  int     event_state;
  int     delta_state;
  int     contrast_state;
  longint last_contrast;
  longint shift_contrast[3];
  longint rail_contrast[2];

  function automatic int agree(input int above, input int shifts);
    if (above == shifts) return 2;
    return (above == 0) ? 0 : 1;
  endfunction

  function automatic void load_states(input longint n0, input longint n_end, input longint w,
                                      input longint g);
    longint slot_len;
    longint sums[2][4];
    longint limit;
    longint power;
    longint vset;
    int     delta_above;
    int     contrast_above;
    bit     above;

    slot_len       = slot_periods();
    delta_above    = 0;
    contrast_above = 0;
    for (int shift = -1; shift <= 1; shift++) begin
      above = 1'b0;
      power = 0;
      for (int r = 0; r < RAILS; r++) begin
        for (int k = 0; k < 4; k++)
          sums[r][k] = load_sum(r, n0 + longint'(k) * slot_len + g + longint'(shift), w);
        limit = longint'(pe_limits_live[25:16]) * w;
        for (int k = 1; k < 4; k++) if (labs(sums[r][k] - sums[r][k-1]) > limit) above = 1'b1;
        if (!regulating[slot(n_end)][r]) continue;
        vset = longint'(vset_at[r][slot(n_end)]);
        if (shift == 0) rail_contrast[r] = 0;
        for (int k = 0; k < 4; k++) begin
          power += (b_window(cur_order, k) ? vset : -vset) * sums[r][k];
          if (shift == 0) rail_contrast[r] += (b_window(cur_order, k) ? vset : -vset) * sums[r][k];
        end
      end
      if (above) delta_above++;
      if (labs(power) > 2 * w * contrast_limit()) contrast_above++;
      if (shift == 0) last_contrast = power;
      shift_contrast[shift+1] = power;
    end
    delta_state    = agree(delta_above, 3);
    contrast_state = agree(contrast_above, 3);
  endfunction

  // Pooled test over the clean pairs of the decision, with K raised by the
  // look factor beyond PAIRS and the larger variance from before the pair
  function automatic int look_factor(input int looks);
    if (looks <= pair_limit()) return Look[0];
    return Look[(looks - pair_limit() > LookLast) ? LookLast : looks - pair_limit()];
  endfunction

  function automatic int pooled_verdict(input int looks, input longint vmax);
    logic signed [127:0] lhs;
    logic signed [127:0] rhs;
    longint              k;
    k   = longint'(pe_cfg_live[31:24]) * longint'(look_factor(looks));
    lhs = 128'sd5 * 128'(pooled_sum) * 128'(pooled_sum) * 128'sd256 * (128'sd1 <<< (2 * LookFrac));
    rhs = 128'(pooled_n) * 128'(k) * 128'(k) * 128'(vmax);
    if (pooled_sum < 0 && lhs > rhs) return VerdictB;
    if (pooled_sum > 0 && lhs > rhs) return VerdictA;
    return VerdictNone;
  endfunction

  // Pair test on C1 + C2 against the learned offset, at the rail-current
  // shifts of the load tests. Returns 2 when flagged at every shift, 1 when
  // the shifts disagree, 0 when clean.
  function automatic int pair_test(input longint offset, input longint w);
    int above;
    above = 0;
    for (int k = 0; k < 3; k++)
      if (labs(pend_c[k] + shift_contrast[k] - offset) > 2 * w * pair_load_limit()) above++;
    return agree(above, 3);
  endfunction

  function automatic int bit_length(input longint value);
    int n;
    n = 0;
    for (longint v = labs(value); v != 0; v = v >>> 1) n++;
    return n;
  endfunction

  function automatic longint saturate(input longint value, input int bits);
    longint top;
    top = (64'sd1 <<< (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // Normalized sign step. The shift grows with the bit lengths of |x| - 1
  // (at least 8) and of WIN, so one step never removes more than
  // 2^-OFFS_SHIFT of the coefficient's error.
  function automatic void learn_offset(input int r, input int t, input longint error,
                                       input longint x);
    longint step;
    int     h;
    int     x_bits;
    if (x == 0) return;
    x_bits = bit_length(labs(x) - 1);
    h      = offs_shift() + ((x_bits > 8) ? x_bits : 8) + bit_length(longint'(pe_cfg_live[4:0])) - 2;
    step   = error >>> h;
    if (x < 0) step = -step;
    offs[r][t] = saturate(offs[r][t] + step, 16);
  endfunction

  function automatic void process_group(input longint n_end, input int design_verdict,
                                        input bit have_readback, input bit readback_flag,
                                        input bit design_pair_flag);
    longint    offset;
    longint    x;
    longint    vmax;
    longint    target;
    int        pair_state;
    bit        pair_flag;
    bit        pair_ran;
    bit        limit_drop;
    longint    slot_len;
    longint    w;
    longint    g;
    longint    n0;
    longint    sums[4];
    longint    dp;
    longint    z;
    int        verdict;
    int        derived;
    bit        flag;
    bit        decided;
    string     why;

    slot_len = slot_periods();
    w        = window_periods();
    g        = settle_periods();
    n0       = n_end - 4 * slot_len;
    verdict_cnt++;
    group_cnt++;

    // Flag, from the model where it is certain and from PE_STATUS otherwise
    derived = derived_flag(n0, n_end, why);
    flag = (derived == 2) || (derived == 1 && have_readback && readback_flag);
    if (derived == 2) certain_flag_cnt++;
    if (have_readback && derived == 2 && !readback_flag)
      mismatch($sformatf("group %s flagged (%s) but PE_STATUS shows it clean", group_name(cur_code), why));
    if (have_readback && derived == 0 && readback_flag) begin
      undetected_flag_cnt++;
      flag = 1'b1;
    end
    if (!have_readback) no_readback_cnt++;

    // Window sums and the group's own statistics
    for (int k = 0; k < 4; k++) sums[k] = window_sum(n0 + k * slot_len + g, w);
    dp = (cur_order == OrderAbba) ? sums[1] + sums[2] - sums[0] - sums[3]
                                  : sums[0] + sums[3] - sums[1] - sums[2];
    dp = contrast(dp);
    z  = contrast(sums[0] - 3 * sums[1] + 3 * sums[2] - sums[3]);

    check_span(n0, cur_order, flag);
    if (n0 != began_at)
      mismatch($sformatf("group %s ends in period %0d, it began in period %0d", group_name(cur_code),
                         n_end, began_at));

    // An order-0 group waits for its pair. The pair is tested on its load
    // contrast and teaches the offset, and a clean pair enters the pool and
    // both variances and runs the pooled test.
    verdict    = VerdictNone;
    decided    = 1'b0;
    pair_flag  = 1'b0;
    pair_ran   = 1'b0;
    limit_drop = 1'b0;
    if (!flag && cur_order == OrderAbba) begin
      pend_valid = 1'b1;
      pend_dp    = dp;
      pend_z     = z;
      pend_c     = shift_contrast;
    end else if (!flag && pend_valid) begin
      x            = 2 * longint'(dec_delta);
      offset       = (offs[cur_rail][group_type(cur_code)] * x * (longint'(pe_cfg_live[4:0]) + 1)) >>> 2;
      pair_state   = pair_test(offset, w);
      pair_flag    = (pair_state == 2) || (pair_state == 1 && design_pair_flag);
      shown_pair_c = saturate(pend_c[1] + shift_contrast[1], 32);
      shown_pair_o = saturate(offset, 32);
      if (pair_state != 1 && pair_flag != design_pair_flag)
        mismatch($sformatf("group %s pair flag %0d, expected %0d (C1 + C2 %0d, O %0d)",
                           group_name(cur_code), design_pair_flag, pair_flag,
                           pend_c[1] + shift_contrast[1], offset));
      learn_offset(cur_rail, group_type(cur_code), pend_c[1] + shift_contrast[1] - offset, x);
      if (!pair_flag) begin
        vmax = (var_d > variance) ? var_d : variance;
        for (int k = 0; k < 2; k++)
          if (pooled_n < PoolMax) begin
            pooled_sum += (k == 0) ? pend_dp : dp;
            pooled_n++;
          end
        variance = variance + ((pend_z * pend_z - variance) >>> int'(pe_cfg_live[19:16]));
        variance = variance + ((z * z - variance) >>> int'(pe_cfg_live[19:16]));
        last_d   = pend_dp - dp;
        if (last_d > DiffMax) last_d = DiffMax;
        if (last_d < -DiffMax) last_d = -DiffMax;
        target   = (5 * last_d * last_d) >>> 1;
        var_d    = var_d + ((target - var_d) >>> int'(pe_cfg_live[19:16]));
        if (var_d > VarMax) var_d = VarMax;
        pair_ran = 1'b1;
        pair_cnt++;
        verdict  = pooled_verdict(cur_pair + 1, vmax);
        decided  = (verdict != VerdictNone) || (cur_pair + 1 >= pool_limit());
      end else begin
        pair_flag_cnt++;
      end
      pend_valid = 1'b0;
    end
    if (flag || pair_flag) begin
      if (reruns_used >= rerun_limit()) limit_drop = 1'b1;
      else reruns_used++;
    end

    // Status of the result and of the decision so far
    shown_sum    = pooled_sum;
    shown_loadc  = (last_contrast > 64'sd2147483647) ? 64'sd2147483647 :
                   (last_contrast < -64'sd2147483648) ? -64'sd2147483648 : last_contrast;
    shown_valid  = 1'b1;
    if (have_readback) begin
      if (readback_word[BVR_PE_ORDER] != cur_order[0] || readback_word[BVR_PE_PAIR] != pair_ran ||
          readback_word[PairFlagBit] != pair_flag ||
          int'(readback_word[BVR_PE_POOL_N_LSB+:5]) != pooled_n)
        mismatch($sformatf("PE_STATUS 0x%08h after group %s, expected order %0d, pair %0d, pair flag %0d, n %0d",
                           readback_word, group_name(cur_code), cur_order, pair_ran, pair_flag,
                           pooled_n));
    end

    if (trace)
      $display("[%0d] bvr_opt_ref: %s %s pair %0d A %p B %p flag %0d (%s) C %0d (%0d, %0d) dP %0d pair flag %0d C1 + C2 %0d O %0d offsets %p pooled %0d over %0d, V %0d V_D %0d, reruns %0d, verdict %0d, step %0d %s",
               cycle_q, group_name(cur_code), (cur_order == OrderAbba) ? "A-B-B-A" : "B-A-A-B",
               cur_pair, set_a, set_b, flag, why, last_contrast, rail_contrast[0],
               rail_contrast[1], dp, pair_flag, shown_pair_c, shown_pair_o, offs, pooled_sum,
               pooled_n, variance, var_d, reruns_used, verdict,
               groups[cur_rail][cur_code].step,
               groups[cur_rail][cur_code].shorter ? "shorter" : "longer");

    if (int'(verdict) != design_verdict) begin
      verdict_mismatch_cnt++;
      mismatch($sformatf("group %s verdict %0d, expected %0d (pooled %0d over %0d, V %0d, flag %0d)",
                         group_name(cur_code), design_verdict, verdict, pooled_sum, pooled_n,
                         variance, flag));
    end

    ref_flagged   = flag;
    ref_members   = cur_members;
    ref_decided   = decided;
    ref_group_end = 1'b1;

    if (flag) flagged_cnt++;
    if (decided) begin
      decision_cnt++;
      rail_decisions[cur_rail]++;
      if (verdict == VerdictNone) inconclusive_cnt++;
      decide(cur_rail, cur_code, verdict);
      drop_decision();
      choose_group();
    end else if (limit_drop) begin
      drop_at_limit(cur_rail, cur_code);
      drop_decision();
      choose_group();
    end else begin
      if (pair_flag) begin
        cur_order = OrderAbba;
      end else if (!flag && cur_order == OrderBaab) begin
        cur_pair++;
        cur_order = OrderAbba;
      end else if (!flag) begin
        cur_order = OrderBaab;
      end
      // The decision keeps its edges, A and B for all its groups, so a phase
      // shed or added since its start changes none of them
    end
    last_end = n_end;
    b_from   = -1;
  endfunction


  // ---------------------------------------------------------------------------
  // Shoot-through events
  // ---------------------------------------------------------------------------
  logic [5:0] shoot_q;
  logic [5:0] shoot_high;
  longint     shoot_at    [Phases][$];
  longint     shoot_first [Phases][$];
  longint     shoot_due   [Phases][$];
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

  // B live in the cycles latched in period s, seen from the group's edges
  function automatic bit b_live_in(input longint s);
    int seen;
    if (s < 0) return 1'b0;
    for (int e = 0; e < Edges; e++) begin
      seen = seen_dt[e][slot(s)];
      if (cur_members[e] && set_b[e] != set_a[e] && seen >= 0 && seen == set_b[e] &&
          seen != a_dt[e][slot(s)])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Back-off of every qualified event of one period, applied at the boundary
  // that ends it (events in the boundary cycle itself included)
  function automatic void apply_shoot(input longint n);
    longint    start;
    longint    stop;
    bit [11:0] backed;
    bit [11:0] charged;
    int        raise  [Edges];
    int        backoff;
    int        ran;
    int        value;
    int        k;
    start_t    cycle;
    bit [11:0] touched;
    bit        any;
    bit        live_b;
    bit        fault;

    start   = boundary_at[slot(n)];
    stop    = boundary_at[slot(n + 1)];
    backoff = int'(dt_cfg_live[7:0]);
    any     = 1'b0;

    for (int p = 0; p < Phases; p++) begin
      backed = '0;
      for (int e = 0; e < Edges; e++) raise[e] = 0;

      // Charge each event to its cycle
      while (shoot_at[p].size() > 0 && shoot_at[p][0] <= stop) begin
        if (shoot_at[p][0] > start && !held(p, shoot_at[p][0])) begin
          k = producer(p, shoot_first[p][0]);
          charged = '0;
          live_b  = 1'b0;
          if (k >= 0) begin
            cycle  = starts[p][k];
            live_b = b_live_in(cycle.setting);
            for (int e = 2 * p; e < 2 * p + 2; e++)
              if (live_b && cur_members[e] && set_b[e] < set_a[e]) charged[e] = 1'b1;
          end
          if (charged == '0) charged[2*p+:2] = 2'b11;
          for (int e = 2 * p; e < 2 * p + 2; e++) begin
            if (!charged[e]) continue;
            ran = DtMax;
            if (k >= 0 && cycle.setting >= 0 && seen_dt[e][slot(cycle.setting)] >= 0)
              ran = seen_dt[e][slot(cycle.setting)];
            else if (k >= 0 && cycle.setting >= 0)
              ran = (live_b && cur_members[e]) ? set_b[e] : a_dt[e][slot(cycle.setting)];
            value = sat205(ran + backoff);
            if (value > raise[e]) raise[e] = value;
          end
          backed |= charged;
          if (trace)
            $display("[%0d] bvr_opt_ref: phase %0d event at %0d charged to cycle %0d latched in %0d, edges %03h",
                     cycle_q, p, shoot_at[p][0], (k >= 0) ? cycle.at : -1,
                     (k >= 0) ? cycle.setting : -1, charged);
        end
        void'(shoot_at[p].pop_front());
        void'(shoot_first[p].pop_front());
      end
      if (backed == '0) continue;

      // Every edge to back off already at 205 is a rail fault instead
      fault = 1'b1;
      for (int e = 2 * p; e < 2 * p + 2; e++) if (backed[e] && floor_v[e] < DtMax) fault = 1'b0;
      if (fault) begin
        if (trace) $display("[%0d] bvr_opt_ref: phase %0d shoot-through at 205", cycle_q, p);
        continue;
      end

      // Merged events of the phase
      for (int e = 2 * p; e < 2 * p + 2; e++) begin
        if (!backed[e]) continue;
        if (raise[e] > floor_v[e]) floor_v[e] = raise[e];
        live[e] = clamp_edge(e, sat205(live[e] + backoff));
      end
      backoff_from[p] = n + 1;
      hold_from[p]    = stop;
      backoff_mask   |= backed;
      backoff_cnt++;
      any = 1'b1;
      if (trace)
        $display("[%0d] bvr_opt_ref: shoot-through on phase %0d in period %0d, backed %03h, LH %0d/%0d HL %0d/%0d",
                 cycle_q, p, n, backed, live[2*p], floor_v[2*p], live[2*p+1], floor_v[2*p+1]);
    end
    if (!any) return;

    // The event drops the decision. The period after the back-off must run A
    // on every edge of the group and the backed-off values on the rest.
    touched = '0;
    for (int q = 0; q < Phases; q++)
      if (backoff_from[q] == n + 1) touched[2*q+:2] = 2'b11;
    if (dec_started) touched |= cur_members;
    abort_cnt++;
    drop("shoot-through");
    after_period = n + 1;
    for (int e = 0; e < Edges; e++) after_value[e] = touched[e] ? live[e] : -1;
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
    if (b_from >= 0) return;
    if (b_live_in(n)) b_from = n;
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
  bit                 verdict_pair_flag;
  longint             close_at;
  longint             close_period;

  function automatic void restart_all();
    for (int r = 0; r < 2; r++) restart_rail(r);
    drop_decision();
    serve_rail = 0;
    last_end   = -1;
    cur_rail   = 0;
    void'(build_group(0, GroupHl));
    need_choose = 1'b1;
  endfunction

  // The first group, or the clamp skips before it, waits for a start
  // opportunity: OPT_EN live and a rail that has settled in REGULATE.
  bit need_choose;

  function automatic void first_choice();
    if (!need_choose || !opt_ctrl_live[0]) return;
    for (int r = 0; r < RAILS; r++)
      if (eligible(r) && switching_edges(r) != '0) begin
        need_choose = 1'b0;
        choose_group();
        return;
      end
  endfunction

  function automatic void reset_model();
    cycle_q              = 0;
    period_idx           = -1;
    mismatch_cnt         = 0;
    verdict_mismatch_cnt = 0;
    decision_cnt         = 0;
    verdict_cnt          = 0;
    group_cnt            = 0;
    flagged_cnt          = 0;
    undetected_flag_cnt  = 0;
    load_flag_cnt        = 0;
    certain_flag_cnt     = 0;
    no_readback_cnt      = 0;
    skip_cnt             = 0;
    clamped_cnt          = 0;
    abort_cnt            = 0;
    drop_cnt             = 0;
    backoff_cnt          = 0;
    lead_checked         = 0;
    edges_checked        = 0;
    pair_cnt             = 0;
    pair_flag_cnt        = 0;
    side_checked         = 0;
    pe_pair_checked      = 0;
    limit_drops          = 0;
    irq_stalled          = 1'b0;
    inconclusive_cnt     = 0;
    busy                 = 1'b0;
    status_checked       = 0;
    settled_checked      = 0;
    converged_decision   = -1;
    converged_cycle      = -1;
    rail_decisions[0]    = 0;
    rail_decisions[1]    = 0;
    verdict_at           = -1;
    ref_decided          = 1'b0;
    ref_flagged          = 1'b0;
    ref_members          = '0;
    opt_ctrl_shadow      = BVR_RESET_OPT_CTRL;
    opt_settle_shadow    = BVR_RESET_OPT_SETTLE;
    pe_cfg_shadow        = BVR_RESET_PE_CFG;
    var_init_shadow      = BVR_RESET_PE_VAR_INIT;
    pe_limits_shadow     = BVR_RESET_PE_LIMITS;
    dt_cfg_shadow        = BVR_RESET_DT_CFG;
    opt_pool_shadow      = BVR_RESET_OPT_POOL;
    contrast_shadow      = BVR_RESET_PE_CONTRAST;
    pe_pair_shadow       = PePairReset;
    for (int r = 0; r < 2; r++) band_shadow[r] = BVR_RESET_ERR_BAND;
    for (int c = 0; c < Channels; c++) begin
      fe_range_shadow[c] = (c < BVR_FE_CH_IPH) ? BVR_RESET_FE_ERR_RANGE :
                           (c < BVR_FE_CH_VIN) ? BVR_RESET_FE_IPH_RANGE : BVR_RESET_FE_VI_RANGE;
      fe_chan_shadow[c]  = (c < BVR_FE_CH_IPH) ? BVR_RESET_FE_ERR_CHAN :
                           (c < BVR_FE_CH_VIN) ? BVR_RESET_FE_IPH_CHAN :
                           (c == BVR_FE_CH_VIN) ? BVR_RESET_FE_VIN_CHAN : BVR_RESET_FE_IIN_CHAN;
    end
    for (int p = 0; p < Phases; p++) begin
      dt_cmd_shadow[p] = BVR_RESET_DT_PAIR;
      floor_shadow[p]  = BVR_RESET_FLOOR;
      dt_cmd_pend[p]   = 1'b0;
      floor_pend[p]    = 1'b0;
    end
    opt_ctrl_live        = opt_ctrl_shadow;
    opt_settle_live      = opt_settle_shadow;
    pe_cfg_live          = pe_cfg_shadow;
    pe_limits_live       = pe_limits_shadow;
    dt_cfg_live          = dt_cfg_shadow;
    opt_pool_live        = opt_pool_shadow;
    contrast_live        = contrast_shadow;
    pe_pair_live         = pe_pair_shadow;
    band_live            = band_shadow;
    fe_range_live        = fe_range_shadow;
    fe_chan_live         = fe_chan_shadow;
    var_reload           = 1'b0;
    sw_dt_write          = 1'b0;
    sw_write_seen        = 1'b0;
    variance             = longint'(BVR_RESET_PE_VAR_INIT);
    var_d                = longint'(BVR_RESET_PE_VAR_INIT);
    last_d               = 0;
    shown_pair_c         = 0;
    dec_delta            = 0;
    shown_pair_o         = 0;
    for (int r = 0; r < 2; r++)
      for (int t = 0; t < 2; t++) offs[r][t] = (r < RAILS) ? OffsReset[t] : 0;
    verdict_open         = 1'b0;
    close_at             = -1;
    opt_en_q             = 1'b0;
    b_from               = -1;
    after_period         = -1;
    hs_q                 = '0;
    ls_q                 = '0;
    shoot_q              = '0;
    shoot_high           = '0;
    state_q              = '0;
    nact_q               = '0;
    lfsr                 = 16'hACE1;
    lead_draws           = 0;
    est_busy             = 1'b0;
    shown_sum            = 0;
    shown_loadc          = 0;
    shown_valid          = 1'b0;
    sum_checked          = 0;
    loadc_checked        = 0;
    loadc_exact          = 0;
    loadc_worst          = 0;
    begin_due            = -1;
    began_at             = -1;
    abort_due            = -1;
    start_cnt            = 0;
    regulating_for[0]    = 0;
    regulating_for[1]    = 0;
    for (int n = 0; n < int'(Ring); n++) begin
      boundary_at[n] = -1;
      product_sum[n] = 0;
      reject_cnt[n]  = 0;
      event_first[n] = -1;
      event_last[n]  = -1;
      regulating[n]  = '0;
      for (int r = 0; r < 2; r++) begin
        irail[r][n]   = 0;
        vset_at[r][n] = 0;
      end
      for (int e = 0; e < Edges; e++) begin
        seen_dt[e][n] = -1;
        a_dt[e][n]    = DtMax;
      end
    end
    for (int c = 0; c < Channels; c++) begin
      fe_open[c]     = 1'b0;
      fe_last_raw[c] = -1;
      fe_run[c]      = 0;
      fe_accepted[c] = 0;
      fe_out[c]      = 0;
      fe_queue[c].delete();
      fe_tag[c].delete();
      for (int i = 0; i < 3; i++) fe_hist[c][i] = 0;
    end
    for (int p = 0; p < Phases; p++) begin
      mid_value[p].delete();
      mid_time[p].delete();
      ls_off_at[p]    = 0;
      hs_off_at[p]    = 0;
      cycle_period[p] = -1;
      backoff_from[p] = -1;
      hold_from[p]    = -1;
      first_high[p]   = -1;
      latch_at[p]     = -1;
      latch_set[p]    = -1;
      starts[p].delete();
      shoot_at[p].delete();
      shoot_first[p].delete();
      shoot_due[p].delete();
    end
    for (int e = 0; e < Edges; e++) begin
      live[e]    = DtMax;
      floor_v[e] = 0;
    end
    restart_all();
  endfunction

  function automatic void apb_snoop();
    logic [11:0] addr;
    int          index;
    if (!(bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i && !bvr_pslverr_o)) return;
    addr = bvr_paddr_i;
    if (addr == BVR_REG_OPT_CTRL) opt_ctrl_shadow = merge(opt_ctrl_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_OPT_SETTLE)
      opt_settle_shadow = merge(opt_settle_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_PE_CFG) pe_cfg_shadow = merge(pe_cfg_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_PE_LIMITS) pe_limits_shadow = merge(pe_limits_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_DT_CFG) dt_cfg_shadow = merge(dt_cfg_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_OPT_POOL) opt_pool_shadow = merge(opt_pool_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_PE_CONTRAST)
      contrast_shadow = merge(contrast_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == RegPePair) pe_pair_shadow = merge(pe_pair_shadow, bvr_pwdata_i, bvr_pstrb_i);
    if (addr == BVR_REG_IRQ_STATUS && bvr_pstrb_i[0] && bvr_pwdata_i[IrqStalled]) irq_stalled = 1'b0;
    for (int r = 0; r < RAILS; r++)
      if (addr == BVR_REG_RAIL_BASE + BVR_REG_RAIL_STRIDE * 12'(r) + BVR_RREG_ERR_BAND)
        band_shadow[r] = merge(band_shadow[r], bvr_pwdata_i, bvr_pstrb_i);
    if (addr >= BVR_REG_FE_RANGE && addr < BVR_REG_FE_RANGE + 12'(4 * Channels)) begin
      index = (int'(addr) - int'(BVR_REG_FE_RANGE)) / 4;
      fe_range_shadow[index] = merge(fe_range_shadow[index], bvr_pwdata_i, bvr_pstrb_i);
    end
    if (addr >= BVR_REG_FE_CHAN && addr < BVR_REG_FE_CHAN + 12'(4 * Channels)) begin
      index = (int'(addr) - int'(BVR_REG_FE_CHAN)) / 4;
      fe_chan_shadow[index] = merge(fe_chan_shadow[index], bvr_pwdata_i, bvr_pstrb_i);
    end
    if (addr == BVR_REG_PE_VAR_INIT) begin
      var_init_shadow = merge(var_init_shadow, bvr_pwdata_i, bvr_pstrb_i);
      var_reload      = 1'b1;
    end
    if (addr >= BVR_REG_DT_CMD && addr < BVR_REG_FLOOR) begin
      index = (int'(addr) - int'(BVR_REG_DT_CMD)) / 4;
      dt_cmd_shadow[index] = merge(dt_cmd_shadow[index], bvr_pwdata_i, bvr_pstrb_i);
      dt_cmd_pend[index]   = bvr_pstrb_i[1:0] != 2'b00;
    end
    if (addr >= BVR_REG_FLOOR && addr < BVR_REG_DT_TABLE) begin
      index = (int'(addr) - int'(BVR_REG_FLOOR)) / 4;
      floor_shadow[index] = merge(floor_shadow[index], bvr_pwdata_i, bvr_pstrb_i);
      floor_pend[index]   = bvr_pstrb_i[1:0] != 2'b00;
    end
    if (addr >= BVR_REG_DT_CMD && addr < BVR_REG_DT_TABLE) begin
      sw_dt_write = 1'b1;
      flag_event("dead-time or floor write");
    end
  endfunction

  // Optimizer start and stop, rail state and phase count at a boundary
  function automatic void boundary_control();
    bit stop_all;
    stop_all = opt_en_q && !opt_ctrl_live[0];
    for (int r = 0; r < RAILS; r++)
      if (state_q[r*2+:2] == BVR_RAIL_REGULATE) regulating_for[r]++;
      else regulating_for[r] = 0;
    if (stop_all) begin
      if (est_busy) abort_due = cycle_q;
      drop_cnt++;
      restart_all();
      b_from = -1;
    end
    if (!opt_en_q && opt_ctrl_live[0]) restart_all();
    opt_en_q = opt_ctrl_live[0];
  endfunction

  bit [11:0] written;
  bit [11:0] backoff_mask;
  bit [11:0] chk_backoff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (enabled) reset_model();
    end else if (enabled) begin
      cycle_q++;
      ref_decided   = 1'b0;
      ref_group_end = 1'b0;

      // Period boundary, live copies and store loads
      if (bvr_dpwm_period) begin
        period_idx++;
        boundary_at[slot(period_idx)] = cycle_q;
        product_sum[slot(period_idx)] = 0;
        reject_cnt[slot(period_idx)]  = 0;
        event_first[slot(period_idx)] = -1;
        event_last[slot(period_idx)]  = -1;
        for (int e = 0; e < Edges; e++) seen_dt[e][slot(period_idx)] = -1;
        opt_ctrl_live   = opt_ctrl_shadow;
        opt_settle_live = opt_settle_shadow;
        pe_cfg_live     = pe_cfg_shadow;
        pe_limits_live  = pe_limits_shadow;
        dt_cfg_live     = dt_cfg_shadow;
        opt_pool_live   = opt_pool_shadow;
        contrast_live   = contrast_shadow;
        pe_pair_live    = pe_pair_shadow;
        band_live       = band_shadow;
        fe_range_live   = fe_range_shadow;
        fe_chan_live    = fe_chan_shadow;
        if (var_reload) begin
          variance = longint'(var_init_shadow);
          var_d    = longint'(var_init_shadow);
        end
        var_reload = 1'b0;
        written = store_writes();
        if ((written & cur_members) != '0 && dec_started) begin
          drop("DT_CMD or FLOOR write to a phase of the group");
        end else if (written != '0 && !dec_started) begin
          void'(build_group(cur_rail, cur_code));
        end
        backoff_mask = '0;
        if (period_idx > 0) apply_shoot(period_idx - 1);
        if (sw_dt_write) flag_event("dead-time write going live");
        sw_write_seen = sw_dt_write;
        sw_dt_write   = 1'b0;
        boundary_control();
        first_choice();
        for (int e = 0; e < Edges; e++) a_dt[e][slot(period_idx)] = live[e];
        for (int r = 0; r < RAILS; r++) begin
          regulating[slot(period_idx)][r] = bvr_seq_state[r*2+:2] == BVR_RAIL_REGULATE;
          vset_at[r][slot(period_idx)]    = int'(bvr_vset_code_o[r*10+:10]);
        end
        close_at     = cycle_q + CloseLag;
        close_period = period_idx - 1;
        take_irail();
      end
      apb_snoop();

      // Rail state, phase count and error band
      for (int r = 0; r < RAILS; r++) begin
        if (bvr_seq_state[r*2+:2] != state_q[r*2+:2]) flag_event("rail state change");
        if (bvr_seq_state[r*2+:2] == BVR_RAIL_SOFT_START) flag_event("soft start");
        if (bvr_seq_nactive[r*3+:3] != nact_q[r*3+:3]) flag_event("phase count");
        if (bvr_seq_state[r*2+:2] != BVR_RAIL_REGULATE && state_q[r*2+:2] == BVR_RAIL_REGULATE) begin
          restart_rail(r);
          if (r == cur_rail) begin
            if (est_busy && dec_started) abort_due = cycle_q;
            drop_cnt++;
            drop_decision();
            need_choose = 1'b1;
            b_from      = -1;
          end
        end
        if (bvr_err_vld_i[r] && bvr_seq_state[r*2+:2] == BVR_RAIL_REGULATE) begin
          int code;
          code = int'($signed(bvr_err_data_i[r*8+:8]));
          if (code > int'(band_live[r][7:0]) || -code > int'(band_live[r][7:0])) flag_event("error band");
        end
      end
      state_q = bvr_seq_state;
      nact_q  = bvr_seq_nactive;

      // Gates and latches. A latch in the boundary cycle still takes the old
      // period's values.
      for (int p = 0; p < Phases; p++)
        if (bvr_dpwm_latch[p]) begin
          latch_at[p]  = cycle_q;
          latch_set[p] = bvr_dpwm_period ? period_idx - 1 : period_idx;
        end
      if ({bvr_gate_hs_o, bvr_gate_ls_o} != {hs_q, ls_q}) gate_cycle();

      // Converters
      if (period_idx >= 0) begin
        for (int p = 0; p < Phases; p++)
          fe_cycle(BVR_FE_CH_IPH + p, bvr_iph_req_o[p], bvr_iph_vld_i[p],
                   signed_field({22'd0, bvr_iph_data_i[p*10+:10]}, 0, 10), bvr_gate_hs_o[p]);
        fe_cycle(BVR_FE_CH_VIN, bvr_vin_req_o, bvr_vin_vld_i, int'(bvr_vin_data_i), 1'b0);
        fe_cycle(BVR_FE_CH_IIN, bvr_iin_req_o, bvr_iin_vld_i, int'(bvr_iin_data_i), 1'b0);
        while (fe_queue[BVR_FE_CH_VIN].size() > 0 && fe_queue[BVR_FE_CH_IIN].size() > 0)
          product_sum[slot(period_idx)] += longint'(fe_queue[BVR_FE_CH_VIN].pop_front()) *
                                           longint'(fe_queue[BVR_FE_CH_IIN].pop_front());
      end

      // Shoot-through flags held for two samples count once per rising edge,
      // and the qualified event follows the first high cycle by 4 cycles
      for (int p = 0; p < Phases; p++) begin
        bit due;
        due = shoot_due[p].size() > 0 && shoot_due[p][0] == cycle_q;
        if (due) void'(shoot_due[p].pop_front());
        if (bvr_prot_shoot[p] != due)
          mismatch($sformatf("bvr_prot_shoot of phase %0d %0d, expected %0d", p, bvr_prot_shoot[p], due));
        if (due) flag_event("shoot-through");
        if (bvr_shoot_i[p] && !shoot_q[p]) first_high[p] = cycle_q;
        if (bvr_shoot_i[p] && shoot_q[p] && !shoot_high[p]) begin
          shoot_at[p].push_back(first_high[p] + ShootQualify);
          shoot_first[p].push_back(first_high[p]);
          shoot_due[p].push_back(first_high[p] + ShootQualify);
          shoot_high[p] = 1'b1;
          if (trace)
            $display("[%0d] bvr_opt_ref: shoot-through flag of phase %0d at count %0d of period %0d, cycle latched in %0d",
                     cycle_q, p, cycle_q - boundary_at[slot(period_idx)], period_idx, cycle_period[p]);
        end
        if (!bvr_shoot_i[p]) shoot_high[p] = 1'b0;
      end
      shoot_q = bvr_shoot_i;

      // Closed period: B application and the period after a back-off
      if (cycle_q == close_at && close_period >= 0) begin
        close_b(close_period);
        close_after(close_period);
      end

      // Group starts, begins and aborts
      if (bvr_opt_group_start) begin
        if (period_idx < 0 || cycle_q - boundary_at[slot(period_idx)] != StartDelay)
          mismatch($sformatf("group start %0d cycles after the boundary", cycle_q - boundary_at[slot(period_idx)]));
        if (!est_busy) begin
          start_cnt++;
          lfsr      = lfsr_draw(lfsr);
          lead_draws++;
          begin_due = period_idx + (longint'(lfsr) & (lead_span() - 1)) + 1;
          if (bvr_opt_group_order != cur_order[0])
            mismatch($sformatf("group %s started in order %0d, expected %0d", group_name(cur_code),
                               bvr_opt_group_order, cur_order));
          if (bvr_opt_group_first == dec_started)
            mismatch($sformatf("group %s start marked first %0d, expected %0d", group_name(cur_code),
                               bvr_opt_group_first, !dec_started));
          if (!dec_started) dec_delta = group_delta();
          side_checked++;
          if (int'(bvr_opt_group_rail) != cur_rail || int'(bvr_opt_group_type) != group_type(cur_code) ||
              int'($signed(bvr_opt_group_delta)) != dec_delta)
            mismatch($sformatf("group %s start side band rail %0d type %0d delta %0d, expected %0d %0d %0d",
                               group_name(cur_code), bvr_opt_group_rail, bvr_opt_group_type,
                               $signed(bvr_opt_group_delta), cur_rail, group_type(cur_code),
                               dec_delta));
          if (bvr_opt_group_first) shown_sum = 0;
          dec_started = 1'b1;
          if (trace)
            $display("[%0d] bvr_opt_ref: %s start accepted, order %0d, lead-in %0d", cycle_q,
                     group_name(cur_code), cur_order, begin_due - period_idx - 1);
        end
      end
      if (bvr_pe_group_begin) begin
        if (!bvr_dpwm_period || period_idx != begin_due)
          mismatch($sformatf("group begins in period %0d, expected %0d", period_idx, begin_due));
        began_at = period_idx;
        lead_checked++;
      end
      if (bvr_opt_group_abort) begin
        if (abort_due < 0) mismatch("group abort with no drop in the model");
        abort_due = -1;
      end else if (abort_due >= 0 && cycle_q > abort_due + AbortSlack) begin
        mismatch("dropped decision with no group abort");
        abort_due = -1;
      end

      // Group result, resolved once PE_STATUS has been read back
      if (bvr_pe_verdict_vld) begin
        if (verdict_open) mismatch("verdict while the previous one is unresolved");
        verdict_open = 1'b1;
        verdict_at   = cycle_q;
        verdict_end  = period_idx;
        verdict_code = int'(bvr_pe_verdict);
        verdict_pair_flag = bvr_pe_pair_flag;
        if (cycle_q - boundary_at[slot(period_idx)] != VerdictDelay)
          mismatch($sformatf("verdict %0d cycles after the boundary", cycle_q - boundary_at[slot(period_idx)]));
      end
      if (verdict_open && cycle_q > verdict_at && bvr_psel_i && bvr_penable_i && bvr_pready_o &&
          !bvr_pwrite_i && bvr_paddr_i == BVR_REG_PE_STATUS) begin
        verdict_open = 1'b0;
        if (int'(bvr_prdata_o[1:0]) != verdict_code)
          mismatch($sformatf("PE_STATUS verdict %0d, verdict net %0d", bvr_prdata_o[1:0], verdict_code));
        readback_word = bvr_prdata_o;
        process_group(verdict_end, verdict_code, 1'b1, bvr_prdata_o[BVR_PE_GROUP_FLAG],
                      verdict_pair_flag);
      end else if (verdict_open && cycle_q > verdict_at + ReadbackWait) begin
        verdict_open = 1'b0;
        process_group(verdict_end, verdict_code, 1'b0, 1'b0, verdict_pair_flag);
      end
      busy = verdict_open;
      if (bvr_pe_verdict_vld || bvr_opt_group_abort) est_busy = 1'b0;
      else if (bvr_opt_group_start) est_busy = 1'b1;

      // Status reads against the model
      status_snoop();
      drops_snoop();
      result_snoop();
    end

    // Checker inputs change only on the clock edge
    if (!rst_n) begin
      chk_group_end <= 1'b0;
      chk_flagged   <= 1'b0;
      chk_backoff   <= '0;
      chk_sw_write <= 1'b0;
    end else begin
      chk_group_end <= enabled && ref_group_end;
      chk_flagged   <= ref_flagged;
      chk_backoff   <= bvr_dpwm_period ? backoff_mask : '0;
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
      .ref_group_end     (chk_group_end),
      .backoff_edges     (chk_backoff),
      .ref_flagged       (chk_flagged)
  );

endmodule
