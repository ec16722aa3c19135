// =============================================================================
// dtopt_pkg.sv : transaction-level reference model of the optimizer
// =============================================================================

package dtopt_pkg;

  localparam int EDGES = 12;
  localparam int PHASES = 6;
  localparam int DT_MAX = 205;
  localparam int HARD_FLOOR = 10;
  localparam int REGULATE = 2;
  localparam int VERDICT_B = 1;
  localparam int VERDICT_A = 2;
  localparam int START_DELAY = 3;

  // ---------------------------------------------------------------------------
  // Inputs of one clock cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    bit       en;
    int       settle;
    int       step_start;
    int       step_max;
    int       trim_max;
    int       pairs;
    int       pairs_max;
    int       reruns;
    int       conv_r;
    int       backoff;
    bit       period;
    bit [5:0] dt_wr;
    int       dt_lh[PHASES];
    int       dt_hl[PHASES];
    bit [5:0] floor_wr;
    int       floor_lh[PHASES];
    int       floor_hl[PHASES];
    bit [5:0] shoot;
    bit [5:0] latch;
    bit [5:0] start;
    int       rail_state[2];
    bit [5:0] phase_on;
    int       irail[2];
    bit       irail_vld;
    int       thr[2][4];
    int       hyst[2];
    int       table_lh[2][4];
    int       table_hl[2][4];
    bit       busy;
    bit       apply_b;
    bit       apply_a;
    bit       flag;
    bit       win_done;
    bit       win_flag;
    bit       result;
    bit       group_flag;
    bit       pair_flag;
    bit       pair_done;
    int       verdict;
  } inputs_t;

  typedef struct {
    bit fresh;
    int step;
    bit down;
    bit early;
    bit counting;
    bit moved;
    int run;
    bit conv;
  } group_t;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class dtopt_model;
    int rails;

    // Store
    int live[EDGES];
    int floor_v[EDGES];
    int learned[EDGES][4];
    bit learned_ok[EDGES][4];
    int band[2];
    int pending[2];
    bit [5:0] hold;
    bit [5:0] latched_after;

    // Cycle records and events waiting for the boundary
    bit lat_short[EDGES];
    int lat_dt[EDGES];
    bit run_short[EDGES];
    int run_dt[EDGES];
    bit [5:0] start_hist[START_DELAY];
    bit pend_edge[EDGES];
    int pend_dt[EDGES];

    // Optimizer
    group_t groups[EDGES+4];
    bit common[2];
    bit cm_hl[2];
    int trim_ptr[2];
    int turn;
    int settle_cnt[2];
    bit [11:0] active;
    bit freeze;
    int decisions;
    int drops;
    int stall_cnt[2];
    bit stalled[2];

    // Decision and group in hand
    bit open;
    bit order;
    bit first;
    int pairs_done;
    int reruns_used;
    int start_timer;
    bit in_flight;
    bit accept_pend;
    int rail;
    int slot;
    int edge_index;
    bit is_common;
    bit [11:0] member;
    bit [11:0] in_b;
    int a[EDGES];
    int b[EDGES];
    group_t step_in;

    // Expectations of the last boundary
    bit exp_start;
    int exp_code;
    int exp_step;
    bit exp_order;
    bit exp_first;
    int exp_rail;
    int exp_type;
    int exp_delta;
    bit exp_abort;
    bit [1:0] exp_fault;
    int skips;

    function new(int rails);
      this.rails = rails;
      reset();
    endfunction

    function void reset();
      for (int e = 0; e < EDGES; e++) begin
        live[e]    = DT_MAX;
        floor_v[e] = 0;
        for (int k = 0; k < 4; k++) learned_ok[e][k] = 0;
        lat_short[e] = 0;
        lat_dt[e]    = DT_MAX;
        run_short[e] = 0;
        run_dt[e]    = DT_MAX;
        pend_edge[e] = 0;
        pend_dt[e]   = 0;
      end
      for (int k = 0; k < START_DELAY; k++) start_hist[k] = 0;
      for (int g = 0; g < EDGES + 4; g++) groups[g] = '{fresh: 1, default: 0};
      for (int r = 0; r < 2; r++) begin
        band[r]       = 0;
        pending[r]    = 0;
        common[r]     = 1;
        cm_hl[r]      = 1;
        trim_ptr[r]   = 0;
        settle_cnt[r] = 0;
        stall_cnt[r]  = 0;
        stalled[r]    = 0;
      end
      hold          = 0;
      latched_after = 0;
      turn          = 0;
      active        = 0;
      freeze        = 0;
      decisions     = 0;
      drops         = 0;
      in_flight     = 0;
      accept_pend   = 0;
      open          = 0;
      order         = 0;
      first         = 1;
      pairs_done    = 0;
      reruns_used   = 0;
      start_timer   = 0;
      member        = 0;
      in_b          = 0;
      exp_start     = 0;
      exp_abort     = 0;
      exp_fault     = 0;
      skips         = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    function int rail_of(int e);
      return (rails > 1 && e / 2 >= 4) ? 1 : 0;
    endfunction

    function bit [11:0] rail_mask(int r);
      bit [11:0] mask = 0;
      for (int e = 0; e < EDGES; e++) if (rail_of(e) == r) mask[e] = 1;
      return mask;
    endfunction

    function int low_of(int floor_value);
      return floor_value > HARD_FLOOR ? floor_value : HARD_FLOOR;
    endfunction

    function int clamp(int value, int floor_value);
      int v = value > DT_MAX ? DT_MAX : value;
      return v < low_of(floor_value) ? low_of(floor_value) : v;
    endfunction

    function int min2(int x, int y);
      return x < y ? x : y;
    endfunction

    function int step_limit(int g, inputs_t in);
      if (g < EDGES) return in.trim_max == 0 ? 1 : in.trim_max;
      return in.step_max == 0 ? 1 : in.step_max;
    endfunction

    function group_t read_group(int g, inputs_t in);
      group_t grp = groups[g];
      if (grp.fresh) begin
        grp.step     = in.step_start == 0 ? 1 : in.step_start;
        if (g < EDGES) grp.step = min2(grp.step, step_limit(g, in));
        grp.down     = 1;
        grp.early    = 1;
        grp.counting = 0;
        grp.moved    = 0;
        grp.run      = 0;
        grp.conv     = 0;
      end
      return grp;
    endfunction

    function int code();
      return is_common ? (rail * 2 + (cm_hl[rail] ? 1 : 0)) : (16 + edge_index);
    endfunction

    function bit converged(int r);
      return !common[r];
    endfunction

    function bit trim_settled(int r);
      bit [11:0] mask = active & rail_mask(r);
      if (common[r] || mask == 0) return 0;
      for (int e = 0; e < EDGES; e++) if (mask[e] && !groups[e].conv) return 0;
      return 1;
    endfunction

    function void advance(int r);
      if (rails > 1) turn = 1 - r;
      if (common[r]) cm_hl[r] = !cm_hl[r];
      else trim_ptr[r] = (edge_index + 1) % EDGES;
    endfunction

    function void restart_rail(int r);
      for (int e = 0; e < EDGES; e++) begin
        if (rail_of(e) == r) begin
          groups[e].fresh = 1;
          groups[e].conv  = 0;
        end
      end
      for (int t = 0; t < 2; t++) begin
        groups[EDGES+2*r+t].fresh = 1;
        groups[EDGES+2*r+t].conv  = 0;
      end
      common[r]    = 1;
      cm_hl[r]     = 1;
      trim_ptr[r]  = 0;
      stall_cnt[r] = 0;
      stalled[r]   = 0;
    endfunction

    // -------------------------------------------------------------------------
    // One clock cycle
    // -------------------------------------------------------------------------
    function void cycle(inputs_t in);
      bit frozen = freeze || in.flag;
      bit [5:0] events = in.shoot & ~hold;
      bit [5:0] ends = hold & latched_after & in.start;
      bit [5:0] run_started = start_hist[START_DELAY-1];
      bit next_lat_short[EDGES];
      int next_lat_dt[EDGES];
      bit next_run_short[EDGES];
      int next_run_dt[EDGES];

      // A latch records the store as the cycle sees it, before this boundary.
      // The running record follows a start 4 cycles later.
      for (int e = 0; e < EDGES; e++) begin
        next_lat_short[e] = in.latch[e/2] ? (in_b[e] && b[e] < a[e]) : lat_short[e];
        next_lat_dt[e]    = in.latch[e/2] ? live[e] : lat_dt[e];
        next_run_short[e] = run_started[e/2] ? lat_short[e] : run_short[e];
        next_run_dt[e]    = run_started[e/2] ? lat_dt[e] : run_dt[e];
      end
      charge(events);

      // Hold after a back-off, ended by a cycle latched after it
      latched_after |= hold & in.latch;
      hold &= ~ends;
      latched_after &= ~ends;

      // A start goes out 5 cycles after its boundary. OPT_EN low drops the
      // decision in any cycle once its group has started, or between groups.
      exp_abort = 0;
      if (start_timer > 0) start_timer--;
      if (in.period) begin
        boundary(in, frozen);
      end else if (open && !in.en && (!in_flight || start_timer == 0)) begin
        exp_abort = in_flight;
        in_flight = 0;
        open      = 0;
      end

      lat_short = next_lat_short;
      lat_dt    = next_lat_dt;
      run_short = next_run_short;
      run_dt    = next_run_dt;
      for (int k = START_DELAY - 1; k > 0; k--) start_hist[k] = start_hist[k-1];
      start_hist[0] = in.start;
      if (in.result && in_flight && start_timer == 0) group_end(in);
      if (in.irail_vld) for (int r = 0; r < rails; r++) band_sample(in, r);
      if (in.flag || (in.win_done && in.win_flag)) freeze = 1;
      else if (in.win_done) freeze = 0;
    endfunction

    // Events back off the edges their cycle ran shorter than A, or both
    // edges of a cycle with no B. Events meeting at one boundary keep the
    // larger raise.
    function void charge(bit [5:0] events);
      for (int p = 0; p < PHASES; p++) begin
        bit any_short = run_short[2*p] || run_short[2*p+1];
        if (!events[p]) continue;
        for (int e = 2 * p; e < 2 * p + 2; e++) begin
          if (any_short && !run_short[e]) continue;
          if (!pend_edge[e] || run_dt[e] > pend_dt[e]) pend_dt[e] = run_dt[e];
          pend_edge[e] = 1;
        end
      end
    endfunction

    // Band moves to the count of switching points passed
    function void band_sample(inputs_t in, int r);
      int up = 0;
      int down = 0;
      for (int k = 1; k <= 3; k++) begin
        if (in.irail[r] > in.thr[r][k] + in.hyst[r]) up++;
        if (in.irail[r] >= in.thr[r][k] - in.hyst[r]) down++;
      end
      if (up > pending[r]) pending[r] = up;
      else if (down < pending[r]) pending[r] = down;
    endfunction

    // -------------------------------------------------------------------------
    // Period boundary
    // -------------------------------------------------------------------------
    function void boundary(inputs_t in, bit frozen);
      bit [5:0] shoot_now = 0;
      bit regulate[2];
      bit ready[2];
      bit band_load[2];
      bit [11:0] active_now = 0;
      bit [11:0] opt_wr = 0;
      bit [11:0] learn_wr = 0;
      bit use_b = 0;
      bit drop;
      bit sw_hit = 0;
      bit was_idle = !in_flight;
      bit was_open = open;
      int new_live[EDGES];
      int new_floor[EDGES];

      exp_start = 0;
      exp_fault = 0;

      // Events applied here start a hold on their phases
      for (int p = 0; p < PHASES; p++) shoot_now[p] = pend_edge[2*p] || pend_edge[2*p+1];
      hold |= shoot_now;
      latched_after &= ~shoot_now;
      for (int e = 0; e < EDGES; e++) begin
        active_now[e]  = in.phase_on[e/2];
      end
      for (int r = 0; r < 2; r++) begin
        regulate[r]  = r < rails && in.rail_state[r] == REGULATE;
        ready[r]     = in.en && regulate[r] && settle_cnt[r] >= in.settle &&
            (active_now & rail_mask(r)) != 0;
        band_load[r] = r < rails && pending[r] != band[r];
      end

      // Optimizer moves. A drop ends the decision whether or not one of its
      // groups is running.
      for (int e = 0; e < EDGES; e++) sw_hit |= member[e] && (in.dt_wr[e/2] || in.floor_wr[e/2]);
      drop = open && (!in.en || shoot_now != 0 || band_load[rail] || !regulate[rail] || sw_hit);
      if (drop) begin
        opt_wr    = in_b;
        in_b      = 0;
        exp_abort = in_flight;
        in_flight = 0;
        open      = 0;
      end else if (in_flight) begin
        if (in.apply_b && !frozen) begin
          opt_wr = member;
          use_b  = 1;
          in_b   = member;
        end else if (in.apply_a || frozen) begin
          opt_wr = in_b;
          in_b   = 0;
        end
      end else if (accept_pend) begin
        opt_wr   = member;
        learn_wr = member;
        use_b    = 1;
      end else begin
        opt_wr = in_b;
        in_b   = 0;
      end
      accept_pend = 0;

      // Update chain: optimizer, band load, software value, software floor, shoot-through
      for (int p = 0; p < PHASES; p++) begin
        bit stuck = shoot_now[p];
        for (int t = 0; t < 2; t++) begin
          int e = 2 * p + t;
          int r = rail_of(e);
          int v = live[e];
          int fl = floor_v[e];
          bit back;
          if (in.floor_wr[p]) fl = min2((t != 0) ? in.floor_hl[p] : in.floor_lh[p], DT_MAX);
          if (opt_wr[e]) v = use_b ? b[e] : a[e];
          if (learn_wr[e]) begin
            learned[e][band[r]]    = clamp(b[e], fl);
            learned_ok[e][band[r]] = 1;
          end
          if (band_load[r]) begin
            int nb = pending[r];
            v = learned_ok[e][nb] ? learned[e][nb] : ((t != 0) ? in.table_hl[r][nb] : in.table_lh[r][nb]);
          end
          if (in.dt_wr[p]) v = (t != 0) ? in.dt_hl[p] : in.dt_lh[p];
          v = clamp(v, fl);
          back = pend_edge[e];
          if (back && fl != DT_MAX) stuck = 0;
          if (back) begin
            int raise = min2(pend_dt[e] + in.backoff, DT_MAX);
            if (raise > fl) fl = raise;
            v = clamp(min2(v + in.backoff, DT_MAX), fl);
          end
          new_live[e]  = v;
          new_floor[e] = fl;
        end
        if (stuck) exp_fault[rail_of(2*p)] = 1;
      end
      live    = new_live;
      floor_v = new_floor;
      for (int e = 0; e < EDGES; e++) pend_edge[e] = 0;

      // Rail restarts, settle count and band
      for (int r = 0; r < rails; r++) begin
        if (!in.en || !regulate[r] || band_load[r]) restart_rail(r);
        settle_cnt[r] = regulate[r] ? min2(settle_cnt[r] + 1, 65535) : 0;
        band[r] = pending[r];
      end
      active = active_now;

      // Next group: the next of the open decision, or a new decision
      if (was_idle && open && in.en && ready[rail] && !frozen && !in.busy) next_group();
      else if (was_idle && !was_open && in.en && (ready[0] || ready[1]) && !frozen && !in.busy)
        attempt(in, ready);
    endfunction

    // -------------------------------------------------------------------------
    // Pick the group of a new decision
    // -------------------------------------------------------------------------
    function void attempt(inputs_t in, bit ready[2]);
      bit [11:0] mask;
      group_t grp;
      rail = (rails > 1) ? (ready[turn] ? turn : 1 - turn) : 0;
      mask = active & rail_mask(rail);
      is_common = common[rail];
      if (is_common) begin
        member = 0;
        for (int e = 0; e < EDGES; e++) if (mask[e] && (e % 2 == (cm_hl[rail] ? 1 : 0))) member[e] = 1;
        slot = EDGES + 2 * rail + (cm_hl[rail] ? 1 : 0);
      end else begin
        edge_index = trim_ptr[rail];
        for (int k = 0; k < EDGES; k++) begin
          if (mask[(trim_ptr[rail]+k)%EDGES]) begin
            edge_index = (trim_ptr[rail] + k) % EDGES;
            break;
          end
        end
        member = 0;
        member[edge_index] = 1;
        slot = edge_index;
      end
      step_in = read_group(slot, in);

      // Clamped to A: skip and reverse, and converge when the other
      // direction is clamped too
      if (!set_ab()) begin
        grp = step_in;
        grp.conv    = grp.conv || held_both_ways();
        grp.fresh   = 0;
        grp.down    = !grp.down;
        grp.moved   = 0;
        groups[slot] = grp;
        advance(rail);
        if (is_common && grp.conv && groups[slot^1].conv && !groups[slot^1].fresh) common[rail] = 0;
        skips++;
        return;
      end
      open        = 1;
      order       = 0;
      first       = 1;
      pairs_done  = 0;
      reruns_used = 0;
      launch();
    endfunction

    function bit held_both_ways();
      for (int e = 0; e < EDGES; e++)
        if (member[e] && !(live[e] == DT_MAX && low_of(floor_v[e]) == DT_MAX)) return 0;
      return 1;
    endfunction

    // A and B of a decision, from the live values at its start
    function bit set_ab();
      bit moves = 0;
      for (int e = 0; e < EDGES; e++) begin
        a[e] = live[e];
        b[e] = live[e];
        if (member[e]) begin
          b[e] = step_in.down ? live[e] - step_in.step : live[e] + step_in.step;
          if (b[e] > DT_MAX) b[e] = DT_MAX;
          if (b[e] < low_of(floor_v[e])) b[e] = low_of(floor_v[e]);
          if (b[e] != a[e]) moves = 1;
        end
      end
      return moves;
    endfunction

    function void launch();
      exp_start = 1;
      exp_code  = code();
      exp_step  = step_in.step;
      exp_order = order;
      exp_first = first;
      exp_rail  = rail;
      exp_type  = is_common ? (cm_hl[rail] ? 1 : 0) : edge_index % 2;
      exp_delta = 0;
      for (int e = 0; e < EDGES; e++) if (member[e]) exp_delta += b[e] - a[e];
      first     = 0;
      in_flight = 1;
      start_timer = 5;
    endfunction

    // Later group of the open decision, on the same A and B
    function void next_group();
      launch();
    endfunction

    // -------------------------------------------------------------------------
    // Group end and pooled verdict
    // -------------------------------------------------------------------------
    // A flagged group reruns in its own order and a flagged pair from its
    // order-0 group, each counted as one rerun
    function void group_end(inputs_t in);
      in_flight = 0;
      if (in.group_flag || in.pair_flag) begin
        if (reruns_used >= in.reruns) begin
          drop_at_limit(in);
          return;
        end
        reruns_used++;
        if (in.pair_flag) order = 0;
        return;
      end
      if (in.pair_done) begin
        pairs_done++;
        if (in.verdict != 0 || pairs_done >= pool_limit(in)) begin
          decide(in);
          return;
        end
      end
      order = !order;
    endfunction

    // Common mode at its largest step pools up to PAIRS_MAX pairs
    function int pool_limit(inputs_t in);
      int pairs = in.pairs == 0 ? 1 : in.pairs;
      int top = in.step_max == 0 ? 1 : in.step_max;
      if (is_common && step_in.step >= top && in.pairs_max > pairs) return in.pairs_max;
      return pairs;
    endfunction

    // No move and no verdict. The step halves, direction and convergence
    // are kept, and the turn passes.
    function void drop_at_limit(inputs_t in);
      group_t grp = step_in;
      open       = 0;
      grp.step   = grp.step > 1 ? grp.step / 2 : 1;
      grp.fresh  = 0;
      groups[slot] = grp;
      if (drops < 65535) drops++;
      if (stall_cnt[rail] < 255) stall_cnt[rail]++;
      if (stall_cnt[rail] >= in.conv_r) stalled[rail] = 1;
      advance(rail);
    endfunction

    function void decide(inputs_t in);
      group_t grp;
      int limit = step_limit(slot, in);
      open = 0;
      grp  = step_in;
      if (decisions < 65535) decisions++;
      stall_cnt[rail] = 0;
      stalled[rail]   = 0;
      if (in.verdict == VERDICT_B) begin
        if (grp.moved) grp.step = min2(2 * grp.step, limit);
        grp.moved = 1;
        grp.run   = 0;
        accept_pend = 1;
      end else if (in.verdict == VERDICT_A) begin
        grp.step  = grp.step > 1 ? grp.step / 2 : 1;
        grp.down  = !grp.down;
        grp.early = 0;
        grp.moved = 0;
        grp.run   = grp.counting ? min2(grp.run + 1, 255) : 1;
        grp.counting = 1;
      end else if (grp.early && grp.step < limit) begin
        grp.step = min2(2 * grp.step, limit);
      end else begin
        // After the first reversal, or at the largest step, inconclusive is
        // a reversal
        grp.step  = grp.step > 1 ? grp.step / 2 : 1;
        grp.down  = !grp.down;
        grp.early = 0;
        grp.moved = 0;
        grp.run   = grp.counting ? min2(grp.run + 1, 255) : 1;
        grp.counting = 1;
      end
      grp.conv  = grp.counting && grp.run >= in.conv_r;
      grp.fresh = 0;
      groups[slot] = grp;
      advance(rail);
      if (is_common && grp.conv && groups[slot^1].conv && !groups[slot^1].fresh) common[rail] = 0;
    endfunction

  endclass

endpackage
