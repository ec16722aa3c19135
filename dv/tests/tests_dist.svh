// =============================================================================
// tests_dist.svh : optimizer disturbance, corner-case and shoot-through tests
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int  DIST_MV          = 800;
localparam int  DIST_RING        = 4096;
localparam int  DIST_OPT_SETTLE  = 32;
localparam real DIST_TICK_S      = 3.125e-9 / 32.0;
localparam real DIST_LOAD_MARGIN = 1.0;
localparam int  DIST_RANGE_MAX   = 4000;
localparam real DIST_WORSE_PCT   = 0.3;

// One sample of input V times I is P / (2 mV x 5 mA), and dP sums two B and
// two A windows of 2W samples each before the shift by 8.
localparam real DIST_DP_PER_WATT = 1.0 / (2.0e-3 * 5.0e-3) / 256.0;

// Spread of dP from 3 LSB rms on input current at a 2,500-code input
// voltage, over four windows of 512 samples, shifted by 8. The median filter
// only lowers it.
localparam real DIST_DP_SIGMA    = 2500.0 * 3.0 * 45.2548 / 256.0;

// -----------------------------------------------------------------------------
// Settings read back from the block
// -----------------------------------------------------------------------------
int  dist_w;
int  dist_g;
int  dist_rej_limit;
real dist_load_delta;
int  dist_err_band;
int  dist_backoff;
int  dist_iin_min;
int  dist_iin_max;
int  dist_iin_stuck;
int  dist_vin_min;
int  dist_vin_max;
int  dist_vin_stuck;

task automatic dist_read_config();
  logic [31:0] data;
  apb_read(BVR_REG_PE_CFG, data);
  dist_w = 32 * (int'(data[4:0]) + 1);
  dist_g = int'(data[15:8]);
  apb_read(BVR_REG_PE_LIMITS, data);
  dist_rej_limit  = int'(data[15:0]);
  dist_load_delta = 0.1 * real'(data[25:16]);
  apb_read(rail_reg(0, BVR_RREG_ERR_BAND), data);
  dist_err_band = int'(data[7:0]);
  apb_read(BVR_REG_DT_CFG, data);
  dist_backoff = int'(data[7:0]);
  apb_read(BVR_REG_FE_RANGE + 12'd36, data);
  dist_iin_min = int'(data[11:0]);
  dist_iin_max = int'(data[27:16]);
  apb_read(BVR_REG_FE_CHAN + 12'd36, data);
  dist_iin_stuck = int'(data[15:8]);
  apb_read(BVR_REG_FE_RANGE + 12'd32, data);
  dist_vin_min = int'(data[11:0]);
  dist_vin_max = int'(data[27:16]);
  apb_read(BVR_REG_FE_CHAN + 12'd32, data);
  dist_vin_stuck = int'(data[15:8]);
endtask

function automatic int dist_group_periods();
  return 4 * (dist_g + dist_w);
endfunction

// -----------------------------------------------------------------------------
// Period log
// -----------------------------------------------------------------------------
// Flag events, modelled input rejects and true load, per period since reset
int  dist_period;
int  dist_ev      [DIST_RING];
int  dist_rej     [DIST_RING];
real dist_amps    [DIST_RING];
int  dist_cycles  [DIST_RING];
bit  dist_pe_flag [DIST_RING];
bit  dist_pe_busy [DIST_RING];
bit  dist_write_pend;

int         dist_iin_last;
int         dist_iin_run;
int         dist_vin_last;
int         dist_vin_run;
logic [1:0] dist_state_q;
logic [2:0] dist_nact_q;
logic [11:0] dist_skip_mask;
int          dist_shoot_period = -8;
logic [5:0] dist_shoot_q;

function automatic void dist_clear_slot(int slot);
  dist_ev[slot]      = 0;
  dist_rej[slot]     = 0;
  dist_amps[slot]    = 0.0;
  dist_cycles[slot]  = 0;
  dist_pe_flag[slot] = 1'b0;
  dist_pe_busy[slot] = 1'b0;
endfunction

localparam int DIST_EV_ERROR = 1;
localparam int DIST_EV_STATE = 2;
localparam int DIST_EV_COUNT = 4;
localparam int DIST_EV_SHOOT = 8;
localparam int DIST_EV_WRITE = 16;

function automatic string dist_ev_name(int events);
  string name;
  name = "";
  if ((events & DIST_EV_ERROR) != 0) name = {name, " error band"};
  if ((events & DIST_EV_STATE) != 0) name = {name, " rail state"};
  if ((events & DIST_EV_COUNT) != 0) name = {name, " phase count"};
  if ((events & DIST_EV_SHOOT) != 0) name = {name, " shoot-through"};
  if ((events & DIST_EV_WRITE) != 0) name = {name, " dead-time write"};
  return name.substr(1, name.len() - 1);
endfunction

// Stuck and range checks of the front end on one input channel
function automatic int dist_reject(int code, inout int last, inout int run, input int min,
                                   input int max, input int stuck);
  if (code == last) run = (run < 255) ? run + 1 : 255;
  else run = 1;
  last = code;
  return ((stuck != 0 && run >= stuck) || code < min || code > max) ? 1 : 0;
endfunction

always @(posedge clk) begin
  int slot;
  int code;

  if (rst_n !== 1'b1) begin
    dist_period     = 0;
    dist_write_pend = 1'b0;
    dist_iin_last   = -1;
    dist_iin_run    = 0;
    dist_vin_last   = -1;
    dist_vin_run    = 0;
    dist_clear_slot(0);
  end else begin
    if (u_dut.bvr_dpwm_period === 1'b1) begin
      dist_period++;
      dist_clear_slot(dist_period % DIST_RING);
      if (dist_write_pend) dist_ev[dist_period%DIST_RING] |= DIST_EV_WRITE;
      dist_write_pend = 1'b0;
    end
    slot = dist_period % DIST_RING;
    dist_amps[slot] += u_load.amps[0];
    dist_cycles[slot]++;

    // Error band
    if (bvr_err_vld_i[0] && rail_state(0) == BVR_RAIL_REGULATE) begin
      code = int'($signed(bvr_err_data_i[7:0]));
      if (code > dist_err_band || code < -dist_err_band) dist_ev[slot] |= DIST_EV_ERROR;
    end

    // Rail state, phase count and qualified shoot-through
    if (rail_state(0) != dist_state_q || rail_state(0) == BVR_RAIL_SOFT_START)
      dist_ev[slot] |= DIST_EV_STATE;
    if (u_dut.bvr_seq_nactive[2:0] != dist_nact_q) dist_ev[slot] |= DIST_EV_COUNT;
    if ((bvr_shoot_i & dist_shoot_q) != '0) begin
      dist_ev[slot] |= DIST_EV_SHOOT;
      dist_shoot_period = dist_period;
      for (int p = 0; p < 6; p++) if (bvr_shoot_i[p] && dist_shoot_q[p]) dist_skip_mask[2*p+:2] = 2'b11;
    end

    // A dead-time or floor write goes live at the next boundary, so both
    // periods are marked.
    if (bvr_psel_i && bvr_penable_i && bvr_pwrite_i && bvr_pready_o &&
        bvr_paddr_i >= BVR_REG_DT_CMD && bvr_paddr_i < BVR_REG_DT_TABLE) begin
      dist_ev[slot] |= DIST_EV_WRITE;
      dist_write_pend = 1'b1;
    end

    // Input rejects
    if (bvr_iin_vld_i)
      dist_rej[slot] += dist_reject(int'(bvr_iin_data_i), dist_iin_last, dist_iin_run,
                                    dist_iin_min, dist_iin_max, dist_iin_stuck);
    if (bvr_vin_vld_i)
      dist_rej[slot] += dist_reject(int'(bvr_vin_data_i), dist_vin_last, dist_vin_run,
                                    dist_vin_min, dist_vin_max, dist_vin_stuck);
  end
  dist_state_q = rail_state(0);
  dist_nact_q  = u_dut.bvr_seq_nactive[2:0];
  dist_shoot_q = bvr_shoot_i;
end

function automatic real dist_window_amps(int start);
  real sum;
  int  cycles;
  sum    = 0.0;
  cycles = 0;
  for (int n = start + dist_g; n < start + dist_g + dist_w; n++) begin
    sum += dist_amps[n%DIST_RING];
    cycles += dist_cycles[n%DIST_RING];
  end
  return (cycles > 0) ? sum / real'(cycles) : 0.0;
endfunction

function automatic int dist_window_rejects(int g0, int k);
  int start;
  int rejects;
  start   = g0 + k * (dist_g + dist_w);
  rejects = 0;
  for (int n = start + dist_g; n < start + dist_g + dist_w; n++) rejects += dist_rej[n%DIST_RING];
  return rejects;
endfunction

// Window k of the group whose A1 settle starts at period g0. Only certain
// flags count: an event away from the window's first and last period, more
// modelled rejects than the limit, or a load change clearly above the load
// delta.
function automatic bit dist_window_flagged(int g0, int k, output string why);
  int  start;
  int  rejects;
  real amps;
  real amps_prev;

  start = g0 + k * (dist_g + dist_w);
  why   = "";
  for (int n = start + 1; n < start + dist_g + dist_w - 1; n++) begin
    if (dist_ev[n%DIST_RING] != 0) begin
      why = $sformatf("%s in period %0d", dist_ev_name(dist_ev[n%DIST_RING]), n);
      return 1'b1;
    end
  end

  rejects = 0;
  for (int n = start + dist_g; n < start + dist_g + dist_w; n++) rejects += dist_rej[n%DIST_RING];
  if (rejects > dist_rej_limit) begin
    why = $sformatf("%0d input rejects", rejects);
    return 1'b1;
  end

  if (k > 0) begin
    amps      = dist_window_amps(start);
    amps_prev = dist_window_amps(start - dist_g - dist_w);
    if (amps - amps_prev > dist_load_delta + DIST_LOAD_MARGIN ||
        amps_prev - amps > dist_load_delta + DIST_LOAD_MARGIN) begin
      why = $sformatf("load %.2f A after %.2f A", amps, amps_prev);
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// -----------------------------------------------------------------------------
// Estimator status poll
// -----------------------------------------------------------------------------
// PE_STATUS is read late in every period, so a window's own flag is the
// value logged in its last period.
bit dist_poll_on;

task automatic dist_poll();
  logic [31:0] data;
  int          period;
  while (dist_poll_on) begin
    @(posedge clk);
    if (int'(u_dut.bvr_dpwm_cnt) == BVR_PERIOD_CYCLES - 40) begin
      period = dist_period;
      apb_read(BVR_REG_PE_STATUS, data);
      dist_pe_flag[period%DIST_RING] = data[4];
      dist_pe_busy[period%DIST_RING] = data[3];
    end
  end
endtask

// -----------------------------------------------------------------------------
// Dead time at the gates
// -----------------------------------------------------------------------------
// Floors are taken at the cycle's latch and apply from its start.
logic [5:0] dist_hs_q;
logic [5:0] dist_ls_q;
longint     dist_ls_off [6];
longint     dist_hs_off [6];
bit         dist_ls_off_vld[6];
bit         dist_hs_off_vld[6];
int         dist_flh_pend[6];
int         dist_fhl_pend[6];
bit         dist_f_pend [6];
int         dist_flh_cur[6];
int         dist_fhl_cur[6];
int         dist_margin_min;
longint     dist_dt_count;
int         dist_dt_low;
bit         dist_rec_on;
int         dist_rec_phase;
int         dist_rec_lh[$];
int         dist_rec_hl[$];

function automatic real dist_abs(real value);
  return (value < 0.0) ? -value : value;
endfunction

function automatic int dist_eff_floor(logic [7:0] floor_reg);
  return (int'(floor_reg) > BVR_DT_HARD_FLOOR) ? int'(floor_reg) : BVR_DT_HARD_FLOOR;
endfunction

initial begin
  dist_margin_min = 1 << 20;
  dist_dt_count   = 0;
  dist_dt_low     = 0;
  dist_poll_on    = 1'b0;
  dist_rec_on     = 1'b0;
end

always @(posedge clk) begin
  for (int p = 0; p < 6; p++) begin
    longint now_hs;
    longint now_ls;
    int     dt;

    now_hs = 32 * cycle_count + longint'(bvr_fine_hs_o[p*5+:5]);
    now_ls = 32 * cycle_count + longint'(bvr_fine_ls_o[p*5+:5]);

    if (rst_n !== 1'b1) begin
      dist_ls_off_vld[p] = 1'b0;
      dist_hs_off_vld[p] = 1'b0;
      dist_f_pend[p]     = 1'b0;
      dist_flh_cur[p]    = BVR_DT_HARD_FLOOR;
      dist_fhl_cur[p]    = BVR_DT_HARD_FLOOR;
    end else begin
      if (u_dut.bvr_dpwm_latch[p]) begin
        dist_flh_pend[p] = dist_eff_floor(u_dut.bvr_opt_floor_lh[p*8+:8]);
        dist_fhl_pend[p] = dist_eff_floor(u_dut.bvr_opt_floor_hl[p*8+:8]);
        dist_f_pend[p]   = 1'b1;
      end
      if ((u_dut.bvr_dpwm_start[p] || (dist_ls_q[p] && !bvr_gate_ls_o[p])) && dist_f_pend[p]) begin
        dist_flh_cur[p] = dist_flh_pend[p];
        dist_fhl_cur[p] = dist_fhl_pend[p];
        dist_f_pend[p]  = 1'b0;
      end

      if (dist_ls_q[p] && !bvr_gate_ls_o[p]) begin
        dist_ls_off[p]     = now_ls;
        dist_ls_off_vld[p] = 1'b1;
      end
      if (dist_hs_q[p] && !bvr_gate_hs_o[p]) begin
        dist_hs_off[p]     = now_hs;
        dist_hs_off_vld[p] = 1'b1;
      end

      if (!dist_hs_q[p] && bvr_gate_hs_o[p] && dist_ls_off_vld[p]) begin
        dt = int'(now_hs - dist_ls_off[p]);
        dist_dt_count++;
        if (dist_rec_on && p == dist_rec_phase) dist_rec_lh.push_back(dt);
        if (dt - dist_flh_cur[p] < dist_margin_min) dist_margin_min = dt - dist_flh_cur[p];
        if (dt < dist_flh_cur[p] || bvr_gate_ls_o[p]) begin
          dist_dt_low++;
          tb_check(1'b0, $sformatf("phase %0d DT_LH %0d ticks at the gates, floor %0d", p, dt,
                                   dist_flh_cur[p]));
        end
      end
      if (!dist_ls_q[p] && bvr_gate_ls_o[p] && dist_hs_off_vld[p]) begin
        dt = int'(now_ls - dist_hs_off[p]);
        dist_dt_count++;
        if (dist_rec_on && p == dist_rec_phase) dist_rec_hl.push_back(dt);
        if (dt - dist_fhl_cur[p] < dist_margin_min) dist_margin_min = dt - dist_fhl_cur[p];
        if (dt < dist_fhl_cur[p] || bvr_gate_hs_o[p]) begin
          dist_dt_low++;
          tb_check(1'b0, $sformatf("phase %0d DT_HL %0d ticks at the gates, floor %0d", p, dt,
                                   dist_fhl_cur[p]));
        end
      end
    end
  end
  dist_hs_q = bvr_gate_hs_o;
  dist_ls_q = bvr_gate_ls_o;
end

// -----------------------------------------------------------------------------
// Group watch
// -----------------------------------------------------------------------------
// Store moves, group begins and verdicts are logged every cycle. A move
// outside a group is the B setting of a new group unless it follows a verdict
// (an accept). The group is placed at the estimator's last begin, because a B
// withheld by the optimizer's hold can first appear at W4's settle.
typedef struct {
  longint      cycle;
  int          period;
  logic [47:0] old_lh;
  logic [47:0] old_hl;
  logic [47:0] new_lh;
  logic [47:0] new_hl;
} dist_move_t;

typedef struct {
  longint     cycle;
  int         period;
  logic [1:0] code;
  bit         flag;
} dist_verdict_t;

typedef struct {
  longint cycle;
  int     period;
  bit     order;
} dist_begin_t;

dist_move_t    dist_moves[$];
dist_verdict_t dist_verdicts[$];
dist_begin_t   dist_begins[$];
logic [47:0]   dist_lh_q;
logic [47:0]   dist_hl_q;
bit            dist_begin_q;

// A begin is logged one cycle late, once the period count has moved on at
// the boundary that begins the group.
always @(posedge clk) begin
  dist_move_t    move;
  dist_verdict_t verdict;
  dist_begin_t   group_begin;
  if (rst_n === 1'b1) begin
    if (dist_begin_q) begin
      group_begin.cycle  = cycle_count;
      group_begin.period = dist_period;
      group_begin.order  = u_dut.bvr_pe_order;
      dist_begins.push_back(group_begin);
    end
    dist_begin_q = u_dut.bvr_pe_group_begin === 1'b1;
    if (u_dut.bvr_opt_dt_lh !== dist_lh_q || u_dut.bvr_opt_dt_hl !== dist_hl_q) begin
      move.cycle  = cycle_count;
      move.period = dist_period;
      move.old_lh = dist_lh_q;
      move.old_hl = dist_hl_q;
      move.new_lh = u_dut.bvr_opt_dt_lh;
      move.new_hl = u_dut.bvr_opt_dt_hl;
      dist_moves.push_back(move);
    end
    if (u_dut.bvr_pe_verdict_vld === 1'b1) begin
      verdict.cycle  = cycle_count;
      verdict.period = dist_period;
      verdict.code   = u_dut.bvr_pe_verdict;
      verdict.flag   = u_dut.bvr_pe_group_flag;
      dist_verdicts.push_back(verdict);
    end
  end else begin
    dist_begin_q = 1'b0;
  end
  dist_lh_q = u_dut.bvr_opt_dt_lh;
  dist_hl_q = u_dut.bvr_opt_dt_hl;
end

function automatic int dist_edge(logic [47:0] lh, logic [47:0] hl, int edge_index);
  int p;
  p = edge_index / 2;
  return (edge_index % 2 == 0) ? int'(lh[p*8+:8]) : int'(hl[p*8+:8]);
endfunction

function automatic logic [11:0] dist_diff(logic [47:0] a_lh, logic [47:0] a_hl,
                                          logic [47:0] b_lh, logic [47:0] b_hl);
  logic [11:0] mask;
  for (int e = 0; e < 12; e++) mask[e] = dist_edge(a_lh, a_hl, e) != dist_edge(b_lh, b_hl, e);
  return mask;
endfunction

// Watch state and counts
bit          dist_watch_on;
bit          dist_in_group;
int          dist_tb;
int          dist_g0;
bit          dist_order;
int          dist_accept_until;
logic [11:0] dist_members;
logic [47:0] dist_a_lh;
logic [47:0] dist_a_hl;
logic [47:0] dist_b_lh;
logic [47:0] dist_b_hl;
logic [31:0] dist_dec_before;
bit          dist_retry_pend;
bit          dist_retry_order;
logic [11:0] dist_retry_members;
logic [47:0] dist_retry_lh;
logic [47:0] dist_retry_hl;
int          dist_groups;
int          dist_b_applies;
int          dist_verdict_count;
int          dist_decided;
int          dist_flagged;
int          dist_flag_decided;
int          dist_no_verdict;
int          dist_accepts;
int          dist_retries;
int          dist_early_a;
bit          dist_last_flagged;
logic [1:0]  dist_last_code;
int          dist_early_period;
int          dist_last_g0;
int          dist_begin_period;
bit          dist_begin_order;
bit          dist_b_late;
int          dist_b_late_count;
int          dist_b_withheld;

// Last group begin at or before a cycle
function automatic void dist_take_begin(longint cycle);
  while (dist_begins.size() > 0 && dist_begins[0].cycle <= cycle) begin
    dist_begin_period = dist_begins[0].period;
    dist_begin_order  = dist_begins[0].order;
    void'(dist_begins.pop_front());
  end
endfunction

task automatic dist_watch_clear();
  dist_in_group            = 1'b0;
  dist_accept_until        = -1;
  dist_skip_mask           = '0;
  dist_retry_pend          = 1'b0;
  dist_groups              = 0;
  dist_b_applies           = 0;
  dist_verdict_count       = 0;
  dist_decided             = 0;
  dist_flagged             = 0;
  dist_flag_decided        = 0;
  dist_no_verdict          = 0;
  dist_accepts             = 0;
  dist_retries             = 0;
  dist_early_a             = 0;
  dist_margin_min          = 1 << 20;
  dist_dt_count            = 0;
  dist_dt_low              = 0;
  dist_b_late              = 1'b0;
  dist_b_late_count        = 0;
  dist_b_withheld          = 0;
  dist_begin_period        = -1;
  dist_moves.delete();
  dist_verdicts.delete();
  dist_begins.delete();
endtask

// Boundaries inside a group at which the group's edges may move: to B and
// back to A for A-B-B-A, and B, A, B, A for B-A-A-B.
function automatic bit dist_schedule_move(int period, output bit to_b);
  int s;
  s    = dist_g + dist_w;
  to_b = 1'b0;
  if (!dist_order) return period == dist_g0 + 3 * s;
  if (period == dist_g0 + 3 * s) to_b = 1'b1;
  return period == dist_g0 + s || period == dist_g0 + 3 * s || period == dist_g0 + 4 * s;
endfunction

task automatic dist_on_move(dist_move_t move);
  logic [11:0] changed;
  bit          to_b;
  changed = dist_diff(move.old_lh, move.old_hl, move.new_lh, move.new_hl);

  if (dist_in_group) begin
    if (dist_schedule_move(move.period, to_b)) begin
      for (int e = 0; e < 12; e++) begin
        if (dist_members[e] && !dist_skip_mask[e])
          tb_check(dist_edge(move.new_lh, move.new_hl, e) ==
                   (to_b ? dist_edge(dist_b_lh, dist_b_hl, e) : dist_edge(dist_a_lh, dist_a_hl, e)),
                   $sformatf("edge %0d moves to %0d in period %0d of the group, %s is %0d", e,
                             dist_edge(move.new_lh, move.new_hl, e), move.period - dist_g0,
                             to_b ? "B" : "A",
                             to_b ? dist_edge(dist_b_lh, dist_b_hl, e) : dist_edge(dist_a_lh, dist_a_hl, e)));
      end
      return;
    end

    // A move away from A on the group's edges, with the store at A before
    // it, is the B setting of a new group after this one was dropped. Edges
    // of a phase that flagged shoot-through have backed off and are left out.
    if ((dist_diff(move.old_lh, move.old_hl, dist_a_lh, dist_a_hl) & ~dist_skip_mask) == '0 &&
        (changed & ~dist_members) == '0 && move.period > dist_tb + 1 &&
        move.period > dist_shoot_period + 2) begin
      $display("[%0d] dist: group from period %0d dropped, new B setting in its period %0d",
               cycle_count, dist_g0, move.period - dist_g0);
      dist_close_group("dropped");
    end else begin
      dist_early_a++;
      dist_early_period = move.period;
      $display("[%0d] dist: store moves in period %0d of a group, edges %03h, LH %h, HL %h",
               cycle_count, move.period - dist_g0, changed, move.new_lh, move.new_hl);
      return;
    end
  end

  if (move.period <= dist_accept_until) begin
    dist_accepts++;
    return;
  end

  // B setting of a new group, placed at the last group begin. B first seen
  // at W4's settle of a B-A-A-B group was withheld at W1's, which ran at A.
  dist_take_begin(move.cycle);
  tb_check(dist_begin_period >= 0,
           $sformatf("B setting in period %0d with no group begin", move.period));
  dist_order     = dist_begin_order;
  dist_in_group  = 1'b1;
  dist_groups++;
  dist_b_applies++;
  dist_tb        = move.period;
  dist_g0        = dist_begin_period;
  dist_b_late    = dist_order && move.period == dist_g0 + 3 * (dist_g + dist_w);
  if (dist_b_late) dist_b_late_count++;
  tb_check(move.period == (dist_order ? dist_g0 : dist_g0 + dist_g + dist_w) || dist_b_late,
           $sformatf("B setting in period %0d of the %s group that began in period %0d",
                     move.period - dist_g0, dist_order ? "B-A-A-B" : "A-B-B-A", dist_g0));
  dist_last_g0   = dist_g0;
  dist_members   = changed;
  dist_skip_mask = '0;
  dist_a_lh      = move.old_lh;
  dist_a_hl      = move.old_hl;
  dist_b_lh      = move.new_lh;
  dist_b_hl      = move.new_hl;
  $display("[%0d] dist: group %s, B in period %0d, edges %03h, first settle in period %0d, LH %h to %h, HL %h to %h%s",
           cycle_count, dist_order ? "B-A-A-B" : "A-B-B-A", dist_tb, dist_members, dist_g0,
           dist_a_lh, dist_b_lh, dist_a_hl, dist_b_hl, dist_b_late ? ", withheld at W1" : "");
  if (dist_retry_pend) begin
    dist_retries++;
    for (int e = 0; e < 12; e++) begin
      if (!dist_members[e]) continue;
      tb_check(dist_edge(dist_b_lh, dist_b_hl, e) == dist_edge(dist_retry_lh, dist_retry_hl, e),
               $sformatf("retried group sets edge %0d to %0d, the flagged group had %0d", e,
                         dist_edge(dist_b_lh, dist_b_hl, e),
                         dist_edge(dist_retry_lh, dist_retry_hl, e)));
    end
    tb_check((dist_members & ~dist_retry_members) == '0,
             $sformatf("retried group moves edges %03h, the flagged group moved %03h",
                       dist_members, dist_retry_members));
    tb_check(dist_order == dist_retry_order,
             $sformatf("retried group runs order %0d, the flagged group ran %0d", dist_order,
                       dist_retry_order));
    dist_retry_pend = 1'b0;
  end
  apb_read(BVR_REG_OPT_DECISIONS, dist_dec_before);
endtask

task automatic dist_on_verdict(dist_verdict_t verdict);
  bit          flagged;
  string       why;
  logic [31:0] after;
  int          g0;

  dist_last_code    = verdict.code;
  dist_last_flagged = 1'b0;
  // A group whose B the optimizer's hold withheld ran at A throughout, so it
  // must be flagged and give no decision.
  if (!dist_in_group) begin
    dist_take_begin(verdict.cycle);
    dist_b_withheld++;
    $display("[%0d] dist: verdict %0d, flag %0d in period %0d with no B setting seen, group from period %0d",
             cycle_count, verdict.code, verdict.flag, verdict.period, dist_begin_period);
    tb_check(verdict.code == 2'd0,
             $sformatf("verdict %0d from a group that never applied B", verdict.code));
    tb_check(verdict.flag,
             $sformatf("group from period %0d never applied B and is reported clean",
                       dist_begin_period));
    dist_last_flagged = verdict.flag;
    dist_verdict_count++;
    return;
  end

  g0      = dist_g0;
  flagged = 1'b0;
  tb_check(verdict.period == g0 + dist_group_periods(),
           $sformatf("group result in period %0d, the group began in period %0d", verdict.period, g0));
  $display("[%0d] dist: verdict %0d for the group from period %0d, window rejects %0d %0d %0d %0d",
           cycle_count, verdict.code, g0, dist_window_rejects(g0, 0), dist_window_rejects(g0, 1),
           dist_window_rejects(g0, 2), dist_window_rejects(g0, 3));
  for (int k = 0; k < 4 && !flagged; k++) begin
    if (dist_window_flagged(g0, k, why)) begin
      flagged = 1'b1;
      $display("[%0d] dist: group from period %0d, window %0d flagged (%s)", cycle_count, g0, k,
               why);
    end
  end
  if (dist_b_late) begin
    flagged = 1'b1;
    $display("[%0d] dist: group from period %0d ran W1 at A, B withheld", cycle_count, g0);
    tb_check(verdict.flag,
             $sformatf("group from period %0d ran W1 at A and is reported clean", g0));
  end

  // At the verdict every edge of the group is back at A
  for (int e = 0; e < 12; e++) begin
    if (dist_members[e] && !dist_skip_mask[e])
      tb_check(dist_edge(u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl, e) ==
               dist_edge(dist_a_lh, dist_a_hl, e),
               $sformatf("edge %0d at %0d at the verdict, A was %0d", e,
                         dist_edge(u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl, e),
                         dist_edge(dist_a_lh, dist_a_hl, e)));
  end

  while (cycle_count < verdict.cycle + 24) @(posedge clk);
  apb_read(BVR_REG_OPT_DECISIONS, after);
  if (flagged) begin
    dist_flagged++;
    if (verdict.code != 2'd0 || after[15:0] != dist_dec_before[15:0]) dist_flag_decided++;
    tb_check(verdict.code == 2'd0,
             $sformatf("verdict %0d taken on a flagged window (group from period %0d)",
                       verdict.code, g0));
    tb_check(after[15:0] == dist_dec_before[15:0],
             $sformatf("OPT_DECISIONS moves from %0d to %0d on a flagged group", dist_dec_before[15:0],
                       after[15:0]));
    dist_last_flagged  = 1'b1;
    dist_retry_pend    = dist_skip_mask == '0;
    dist_retry_order   = dist_order;
    dist_retry_members = dist_members;
    dist_retry_lh      = dist_b_lh;
    dist_retry_hl      = dist_b_hl;
  end else if (after[15:0] != dist_dec_before[15:0]) begin
    dist_decided++;
    tb_check(dist_order, "decision taken at the end of an A-B-B-A group, before its pair was whole");
  end

  // Only a decision moves the store outside a group, at the next boundary
  dist_accept_until = (after[15:0] != dist_dec_before[15:0]) ? verdict.period + 2 : -1;
  dist_in_group     = 1'b0;
  dist_verdict_count++;
endtask

task automatic dist_watch();
  dist_move_t    move;
  dist_verdict_t verdict;
  while (dist_watch_on) begin
    @(posedge clk);
    while (dist_moves.size() > 0 || dist_verdicts.size() > 0) begin
      if (dist_moves.size() > 0 &&
          (dist_verdicts.size() == 0 || dist_moves[0].cycle <= dist_verdicts[0].cycle)) begin
        move = dist_moves.pop_front();
        dist_on_move(move);
      end else begin
        verdict = dist_verdicts.pop_front();
        dist_on_verdict(verdict);
      end
    end

    // A group that ends without a verdict must not count as a decision
    if (dist_in_group && dist_period > dist_g0 + dist_group_periods() + 3)
      dist_close_group("ended with no verdict");
  end
endtask

task automatic dist_close_group(string why);
  logic [31:0] after;
  dist_no_verdict++;
  apb_read(BVR_REG_OPT_DECISIONS, after);
  tb_check(after[15:0] == dist_dec_before[15:0],
           $sformatf("OPT_DECISIONS moves from %0d to %0d on a group with no verdict",
                     dist_dec_before[15:0], after[15:0]));
  $display("[%0d] dist: group from period %0d %s", cycle_count, dist_g0, why);
  dist_in_group = 1'b0;
endtask

task automatic dist_watch_start();
  $display("dist: W %0d, G %0d, REJ_LIMIT %0d, LOAD_DELTA %.1f A, ERR_BAND %0d, input I range %0d to %0d stuck %0d, input V range %0d to %0d stuck %0d",
           dist_w, dist_g, dist_rej_limit, dist_load_delta, dist_err_band, dist_iin_min,
           dist_iin_max, dist_iin_stuck, dist_vin_min, dist_vin_max, dist_vin_stuck);
  dist_watch_clear();
  dist_watch_on = 1'b1;
  dist_poll_on  = 1'b1;
  fork
    dist_watch();
    dist_poll();
  join_none
endtask

task automatic dist_watch_stop();
  dist_watch_on = 1'b0;
  dist_poll_on  = 1'b0;
  wait_cycles(8);
endtask

// Wait for a number of verdicts or groups that ended without one
task automatic dist_wait_groups(int groups, int max_periods, string what);
  longint limit;
  limit = cycle_count + longint'(max_periods) * BVR_PERIOD_CYCLES;
  while (dist_verdict_count + dist_no_verdict < groups) begin
    if (cycle_count > limit)
      tb_fail($sformatf("%s: %0d of %0d groups in %0d periods", what,
                        dist_verdict_count + dist_no_verdict, groups, max_periods));
    if (rail_state(0) != BVR_RAIL_REGULATE) tb_fail($sformatf("%s: rail left REGULATE", what));
    wait_periods(1);
  end
endtask

task automatic dist_wait_b_apply(int max_periods, string what);
  int     count;
  longint limit;
  count = dist_b_applies;
  limit = cycle_count + longint'(max_periods) * BVR_PERIOD_CYCLES;
  while (dist_b_applies == count) begin
    if (cycle_count > limit) tb_fail($sformatf("%s: no group applied B in %0d periods", what,
                                               max_periods));
    @(posedge clk);
  end
endtask

task automatic dist_wait_period(int period);
  while (dist_period < period) @(posedge clk);
endtask

task automatic dist_summary(string what);
  $display("%s: %0d groups, %0d verdicts, %0d decisions, %0d flagged, %0d retried, %0d without verdict, %0d accepts",
           what, dist_groups, dist_verdict_count, dist_decided, dist_flagged, dist_retries,
           dist_no_verdict, dist_accepts);
  $display("%s: %0d dead times measured at the gates, smallest margin over the floor %0d ticks",
           what, dist_dt_count, dist_margin_min);
  tb_check(dist_dt_low == 0, $sformatf("%s: %0d dead times below the floor", what, dist_dt_low));
  tb_check(dist_dt_count > 0, $sformatf("%s: no dead time measured", what));
endtask

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------
task automatic dist_start(real amps);
  reset_dut(8);
  wait_cycles(8);
  set_load(0, amps);
  start_rail(0, DIST_MV);
  wait_periods(20);
  apb_write(BVR_REG_OPT_SETTLE, DIST_OPT_SETTLE);
endtask

task automatic dist_opt_enable(int start_step = 16, int max_step = 64, int conv_r = 4);
  apb_write(BVR_REG_OPT_CTRL, {8'(max_step), 8'(start_step), 8'(conv_r), 8'h01});
endtask

// Full-scale codes lie outside the sensor's range, so the range check rejects
// them and they count toward the window's reject limit.
task automatic dist_range_limit();
  apb_write(BVR_REG_FE_RANGE + 12'd36, {4'd0, 12'(DIST_RANGE_MAX), 4'd0, 12'd0});
  apb_write(BVR_REG_FE_RANGE + 12'd32, {4'd0, 12'(DIST_RANGE_MAX), 4'd0, 12'd0});
endtask

task automatic dist_set_edges(int lh[6], int hl[6], int floor_lh[6], int floor_hl[6]);
  logic [31:0] data;
  for (int p = 0; p < 6; p++) begin
    apb_write(BVR_REG_FLOOR + 12'(4 * p), {16'd0, 8'(floor_hl[p]), 8'(floor_lh[p])});
    apb_write(BVR_REG_DT_CMD + 12'(4 * p), {16'd0, 8'(hl[p]), 8'(lh[p])});
  end
  wait_periods(3);
  for (int p = 0; p < 6; p++) begin
    apb_read(BVR_REG_DT_LIVE + 12'(4 * p), data);
    tb_check(int'(data[7:0]) == lh[p] && int'(data[15:8]) == hl[p],
             $sformatf("phase %0d live %0d/%0d after setup, written %0d/%0d", p, data[7:0],
                       data[15:8], lh[p], hl[p]));
  end
endtask

// Smallest dead time that the plant's part on phase p survives
function automatic int dist_safe_ticks(int p);
  return int'($ceil(u_plant.t_shoot[p] / DIST_TICK_S));
endfunction

// -----------------------------------------------------------------------------
// Disturbances
// -----------------------------------------------------------------------------
localparam real DIST_TOGGLE_LOW  = 20.0;
localparam real DIST_TOGGLE_HIGH = 25.0;
localparam real DIST_TOGGLE_HALF = 125.0;
localparam real DIST_RIPPLE_V    = 0.150;
localparam real DIST_RIPPLE_HZ   = 2.5e3;
localparam real DIST_OUTLIERS    = 0.01;

// A nonzero rate sets the toggle and ripple frequency as a multiple of the
// window rate, 1 / (W + G) periods.
typedef struct {
  bit  outliers;
  bit  stuck;
  bit  toggle;
  bit  ripple;
  bit  ramp;
  bit  locked;
  real rate;
} dist_mix_t;

function automatic string dist_mix_name(dist_mix_t mix);
  string name;
  name = "";
  if (mix.outliers) name = {name, " outliers"};
  if (mix.stuck) name = {name, " stuck"};
  if (mix.toggle) name = {name, " toggle"};
  if (mix.ripple) name = {name, " ripple"};
  if (mix.ramp) name = {name, " ramp"};
  if (mix.locked) name = {name, " group-locked ripple"};
  if (mix.rate != 0.0) name = {name, $sformatf(" at %.2f of the window rate", mix.rate)};
  return (name == "") ? " none" : name;
endfunction

// The ripple amplitude is taken as the peak of the sine, the harder reading
// of 150 mV.
task automatic dist_apply(dist_mix_t mix, real amps);
  real window_us;
  window_us = real'(dist_w + dist_g);
  if (mix.outliers) u_vi_adc.outlier_rate[1] = DIST_OUTLIERS;
  if (mix.toggle)
    load_toggle(0, DIST_TOGGLE_LOW, DIST_TOGGLE_HIGH,
                (mix.rate != 0.0) ? window_us / (2.0 * mix.rate) : DIST_TOGGLE_HALF);
  if (mix.ripple)
    u_plant.set_ripple(DIST_RIPPLE_V, (mix.rate != 0.0) ? 1.0e6 * mix.rate / window_us : DIST_RIPPLE_HZ);
  if (mix.locked) u_plant.set_ripple(DIST_RIPPLE_V, dist_locked_hz());
endtask

// Three ripple cycles in exactly one group of four windows, so that without
// the lead-in every group would see the ripple at the same phase
function automatic real dist_locked_hz();
  return 3.0 / (real'(dist_group_periods()) * 1.0e-6);
endfunction

task automatic dist_remove(real amps);
  u_vi_adc.outlier_rate[1] = 0.0;
  u_vi_adc.freeze(1, 1'b0);
  u_plant.set_ripple(0.0, 0.0);
  set_load(0, amps);
endtask

// Load ramps between two currents, one window's worth of change at a time
// well below the load delta.
bit dist_ramp_on;

task automatic dist_ramp_loop(real low, real high, real amps_per_window);
  real    us;
  longint stop_at;
  us = real'(dist_g + dist_w) * (high - low) / amps_per_window;
  while (dist_ramp_on) begin
    load_ramp(0, high, us);
    stop_at = cycle_count + longint'(us * 320.0);
    while (dist_ramp_on && cycle_count < stop_at) @(posedge clk);
    if (!dist_ramp_on) break;
    load_ramp(0, low, us);
    stop_at = cycle_count + longint'(us * 320.0);
    while (dist_ramp_on && cycle_count < stop_at) @(posedge clk);
  end
endtask

// A stuck episode of the input-current converter, started early in a
// group's B1 settle so that the group is certain to be flagged. No decision
// may be counted from the first rejected sample to the release.
task automatic dist_stuck_episode(int periods);
  logic [31:0] dec_start;
  logic [31:0] after;
  int          first;
  int          decided;

  dist_wait_b_apply(4 * dist_group_periods(), "stuck episode");
  wait_periods(2);
  first = dist_period;
  u_vi_adc.freeze(1);
  wait_periods(dist_iin_stuck / 2 + 2);
  apb_read(BVR_REG_OPT_DECISIONS, dec_start);
  decided = dist_decided;
  wait_periods(periods);
  apb_read(BVR_REG_OPT_DECISIONS, after);
  u_vi_adc.freeze(1, 1'b0);
  $display("[%0d] input current frozen in periods %0d to %0d, OPT_DECISIONS %0d to %0d, modelled run %0d of code %0d, STUCK %0d",
           cycle_count, first, dist_period, dec_start[15:0], after[15:0], dist_iin_run,
           dist_iin_last, dist_iin_stuck);
  tb_check(after[15:0] == dec_start[15:0],
           $sformatf("OPT_DECISIONS moves from %0d to %0d while the input ADC is stuck",
                     dec_start[15:0], after[15:0]));
  tb_check(dist_decided == decided, "decision counted while the input ADC is stuck");
endtask

// -----------------------------------------------------------------------------
// CI disturbance runs
// -----------------------------------------------------------------------------
// The optimizer runs at production windows for a bounded number of groups
// while the watch checks floors at the gates and decisions on flagged
// windows.
task automatic run_dist(dist_mix_t mix, int groups, int min_flagged);
  localparam real AMPS = 20.0;
  int stuck_groups;

  dist_start(AMPS);
  dist_read_config();
  if (mix.outliers) begin
    dist_range_limit();
    wait_periods(2);
    dist_read_config();
  end
  dist_watch_start();
  if (opt_ref_on()) opt_readback();
  dist_apply(mix, AMPS);
  if (mix.ramp) begin
    dist_ramp_on = 1'b1;
    fork
      dist_ramp_loop(AMPS - 2.0, AMPS + 10.0, 1.0);
    join_none
  end
  dist_opt_enable();

  if (mix.stuck) begin
    stuck_groups = groups / 3;
    dist_wait_groups(stuck_groups, (stuck_groups + 2) * dist_group_periods(), "before stuck");
    dist_stuck_episode(2 * dist_group_periods());
  end
  dist_wait_groups(groups, (groups + 4) * dist_group_periods(), "disturbance run");
  dist_ramp_on = 1'b0;
  dist_watch_stop();

  dist_summary({"disturbance", dist_mix_name(mix)});
  tb_check(dist_flagged >= min_flagged,
           $sformatf("only %0d groups with a certain flag, %0d expected", dist_flagged,
                     min_flagged));
  tb_check(dist_decided + dist_flagged + dist_no_verdict > 0, "no group ran");
  check_no_fault(0, "disturbance run");
  if (opt_ref_on()) begin
    opt_readback_on = 1'b0;
    opt_check_model({"disturbance", dist_mix_name(mix)});
  end
endtask

task automatic test_dist_outliers();
  dist_mix_t mix = '{outliers: 1'b1, default: 1'b0};
  run_dist(mix, 16, 0);
endtask

task automatic test_dist_stuck_iin();
  dist_mix_t mix = '{stuck: 1'b1, default: 1'b0};
  run_dist(mix, 9, 1);
endtask

task automatic test_dist_toggle();
  dist_mix_t mix = '{toggle: 1'b1, default: 1'b0};
  run_dist(mix, 16, 0);
endtask

task automatic test_dist_ripple();
  dist_mix_t mix = '{ripple: 1'b1, default: 1'b0};
  run_dist(mix, 16, 0);
endtask

task automatic test_dist_ramp();
  dist_mix_t mix = '{ramp: 1'b1, default: 1'b0};
  run_dist(mix, 16, 0);
endtask

task automatic test_dist_combined();
  dist_mix_t mix = '{outliers: 1'b1, stuck: 1'b1, toggle: 1'b1, ripple: 1'b1, default: 1'b0};
  run_dist(mix, 18, 1);
endtask

// -----------------------------------------------------------------------------
// LH decision log at the observation points
// -----------------------------------------------------------------------------
// One line per LH decision of the optimizer, written when the next decision
// starts: OPT_STATUS group and step read at its first start, the group's
// summed B - A, its pairs and flagged results, and S, n, V and V_D after its
// last clean pair with that pair's verdict. A decision that stopped without a
// verdict on its last pair ended inconclusive, was dropped at the rerun limit
// (DROPS moved) or was dropped by an event.
bit          dist_lh_log_on;
bit          dist_lh_open;
int          dist_lh_count;
int          dist_lh_group;
int          dist_lh_step;
int          dist_lh_delta;
int          dist_lh_pairs;
int          dist_lh_pair_flags;
int          dist_lh_group_flags;
int          dist_lh_drops;
longint      dist_lh_sum;
int          dist_lh_n;
longint      dist_lh_var;
longint      dist_lh_var_d;
logic [1:0]  dist_lh_verdict;

task automatic dist_lh_close(int decisions_before, int decisions_after, int drops_now);
  string outcome;
  if (dist_lh_pairs > 0 && dist_lh_verdict == 2'd1) outcome = "B better";
  else if (dist_lh_pairs > 0 && dist_lh_verdict == 2'd2) outcome = "A better";
  else if (drops_now != dist_lh_drops) outcome = "dropped at the rerun limit";
  else if (decisions_after != decisions_before) outcome = "inconclusive";
  else outcome = "dropped by an event";
  if (dist_lh_pairs == 0)
    $display("[%0d] LH decision %0d: group %0d, step %0d, delta %0d, no clean pair, flagged pairs %0d, flagged groups %0d, %s",
             cycle_count, dist_lh_count, dist_lh_group, dist_lh_step, dist_lh_delta,
             dist_lh_pair_flags, dist_lh_group_flags, outcome);
  else
    $display("[%0d] LH decision %0d: group %0d, step %0d, delta %0d, pairs %0d, flagged pairs %0d, flagged groups %0d, S %0d, n %0d, V %0d, V_D %0d, verdict %0d, %s",
             cycle_count, dist_lh_count, dist_lh_group, dist_lh_step, dist_lh_delta, dist_lh_pairs,
             dist_lh_pair_flags, dist_lh_group_flags, dist_lh_sum, dist_lh_n, dist_lh_var,
             dist_lh_var_d, dist_lh_verdict, outcome);
  dist_lh_count++;
endtask

task automatic dist_lh_log();
  logic [31:0] status;
  logic [31:0] counts;
  int          decisions_open;
  int          delta;
  bit          type_hl;
  dist_lh_open  = 1'b0;
  dist_lh_count = 0;
  while (dist_lh_log_on) begin
    @(posedge clk);
    if (rst_n !== 1'b1) dist_lh_open = 1'b0;
    if (u_dut.bvr_opt_group_start === 1'b1 && u_dut.bvr_opt_group_first === 1'b1 &&
        u_dut.bvr_pe_busy !== 1'b1) begin
      type_hl = u_dut.bvr_opt_group_type;
      delta   = int'($signed(u_dut.bvr_opt_group_delta));
      apb_read(BVR_REG_OPT_STATUS, status);
      apb_read(BVR_REG_OPT_DECISIONS, counts);
      if (dist_lh_open) dist_lh_close(decisions_open, int'(counts[15:0]), int'(counts[31:16]));
      dist_lh_open = !type_hl;
      if (dist_lh_open) begin
        dist_lh_delta       = delta;
        decisions_open      = int'(counts[15:0]);
        dist_lh_drops       = int'(counts[31:16]);
        dist_lh_group       = int'(status[BVR_OPT_GROUP_LSB+:5]);
        dist_lh_step        = int'(status[BVR_OPT_CUR_STEP_LSB+:8]);
        dist_lh_pairs       = 0;
        dist_lh_pair_flags  = 0;
        dist_lh_group_flags = 0;
        dist_lh_verdict     = 2'd0;
      end
    end
    if (u_dut.bvr_pe_verdict_vld === 1'b1 && dist_lh_open) begin
      if (u_dut.bvr_pe_group_flag === 1'b1) dist_lh_group_flags++;
      if (u_dut.bvr_pe_pair_flag === 1'b1) dist_lh_pair_flags++;
      if (u_dut.bvr_pe_pair_done === 1'b1) begin
        dist_lh_pairs++;
        dist_lh_sum     = longint'($signed(u_dut.bvr_pe_sum));
        dist_lh_n       = int'(u_dut.bvr_pe_pool_n);
        dist_lh_var     = longint'(u_dut.bvr_pe_var);
        dist_lh_var_d   = longint'(u_dut.bvr_pe_var_d);
        dist_lh_verdict = u_dut.bvr_pe_verdict;
      end
    end
  end
endtask

// -----------------------------------------------------------------------------
// Converged power with and without a disturbance (long list)
// -----------------------------------------------------------------------------
localparam int DIST_CONV_HOLD    = 20_000;
localparam int DIST_CONV_LIMIT   = 1_500_000;
localparam int DIST_CONV_POLL    = 100;
localparam int DIST_MEASURE      = 2_000;
localparam int DIST_STUCK_GROUPS = 3;

typedef struct {
  bit  converged;
  int  conv_periods;
  int  decisions;
  int  reg_decisions;
  int  flagged;
  int  flag_decided;
  int  dt_low;
  int  margin;
  int  status_drops;
  bit  trim_settled;
  real watts;
  real excess_pct;
} dist_conv_t;

// The stuck episode starts a few groups after OPT_EN, because common mode
// can converge within a few tens of groups and the episode must fall before
// convergence is taken.
task automatic dist_converge(dist_mix_t mix, real amps, output dist_conv_t run);
  logic [31:0] data;
  bit          stuck_done;
  int          enabled_period;
  int          conv_period;
  real         pin_sum;
  real         loss_sum;
  real         loss_min;

  // Start and disturbance
  dist_start(amps);
  dist_read_config();
  if (mix.outliers) begin
    dist_range_limit();
    wait_periods(2);
    dist_read_config();
  end
  dist_watch_start();
  if (opt_ref_on()) opt_readback();
  dist_apply(mix, amps);
  if (mix.ramp) begin
    dist_ramp_on = 1'b1;
    fork
      dist_ramp_loop(amps - 2.0, amps + 10.0, 1.0);
    join_none
  end
  dist_opt_enable();
  enabled_period = dist_period;

  // Run to convergence
  run         = '{default: 0};
  stuck_done  = !mix.stuck;
  conv_period = -1;
  while (dist_period - enabled_period < DIST_CONV_LIMIT) begin
    wait_periods(DIST_CONV_POLL);
    if (rail_state(0) != BVR_RAIL_REGULATE) tb_fail("rail left REGULATE while converging");
    if (!stuck_done && dist_verdict_count + dist_no_verdict >= DIST_STUCK_GROUPS) begin
      dist_stuck_episode(2 * dist_group_periods());
      stuck_done = 1'b1;
    end
    apb_read(BVR_REG_OPT_STATUS, data);
    if (data[BVR_OPT_CONVERGED_LSB] && stuck_done) begin
      conv_period = dist_period;
      break;
    end
  end
  run.converged    = conv_period >= 0;
  run.conv_periods = (conv_period >= 0) ? conv_period - enabled_period : dist_period - enabled_period;
  run.decisions    = dist_decided;
  apb_read(BVR_REG_OPT_DECISIONS, data);
  run.reg_decisions = int'(data[15:0]);
  $display("[%0d] %s: converged %0d after %0d periods, %0d decisions (OPT_DECISIONS %0d), %0d flagged groups",
           cycle_count, dist_mix_name(mix), run.converged, run.conv_periods, run.decisions,
           run.reg_decisions, dist_flagged);

  // Hold with the disturbance still applied. CONVERGED must stay set through
  // tracking, because nothing in this run resets the group state.
  for (int n = 0; n < DIST_CONV_HOLD / DIST_CONV_POLL; n++) begin
    wait_periods(DIST_CONV_POLL);
    if (rail_state(0) != BVR_RAIL_REGULATE) tb_fail("rail left REGULATE in the hold");
    apb_read(BVR_REG_OPT_STATUS, data);
    if (run.converged && !data[BVR_OPT_CONVERGED_LSB]) run.status_drops++;
  end
  run.trim_settled = data[BVR_OPT_TRIM_SETTLED_LSB];
  tb_check(run.status_drops == 0,
           $sformatf("%s: CONVERGED read clear %0d times in the hold", dist_mix_name(mix),
                     run.status_drops));
  dist_ramp_on = 1'b0;
  dist_watch_stop();
  dist_summary({"converge", dist_mix_name(mix)});
  run.flagged      = dist_flagged;
  run.flag_decided = dist_flag_decided;
  run.dt_low       = dist_dt_low;
  run.margin       = dist_margin_min;

  // Freeze at A and measure without the disturbance
  dist_remove(amps);
  apb_write(BVR_REG_OPT_CTRL, 32'h4010_0400);
  wait_periods(400);
  for (int p = 0; p < 6; p++) begin
    apb_read(BVR_REG_DT_LIVE + 12'(4 * p), data);
    $display("%s: phase %0d converged DT_LH %0d (best %0d) DT_HL %0d (best %0d) ticks, floors %0d/%0d",
             dist_mix_name(mix), p, data[7:0], u_plant.dt_best(p, 1'b0, amps, 6), data[15:8],
             u_plant.dt_best(p, 1'b1, amps, 6), data[23:16], data[31:24]);
  end
  pin_sum  = 0.0;
  loss_sum = 0.0;
  for (int i = 0; i < DIST_MEASURE; i++) begin
    wait_periods(1);
    pin_sum  += u_plant.pin;
    loss_sum += u_plant.dt_loss_seen(0, amps, 6);
  end
  loss_min       = u_plant.dt_loss_min(0, amps, 6);
  run.watts      = pin_sum / real'(DIST_MEASURE);
  run.excess_pct = 100.0 * (loss_sum / real'(DIST_MEASURE) - loss_min) /
                   (run.watts - loss_sum / real'(DIST_MEASURE) + loss_min);
  check_no_fault(0, "converged power");
endtask

task automatic dist_show_run(string name, string what, dist_conv_t run);
  $display("RUN %s %s: converged %0d after %.1f ms, %0d decisions (OPT_DECISIONS %0d), %0d flagged groups, %0d decided on a flagged window, %0d dead times below floor, smallest margin %0d ticks, CONVERGED cleared %0d times in the hold, TRIM_SETTLED %0d, power %.4f W, %.3f %% above the grid minimum",
           name, what, run.converged, 1.0e-3 * real'(run.conv_periods), run.decisions,
           run.reg_decisions, run.flagged, run.flag_decided, run.dt_low, run.margin,
           run.status_drops, run.trim_settled, run.watts, run.excess_pct);
endtask

// The baseline converges undisturbed from reset at the same load. Both runs
// are measured the same way, so the difference is where the optimizer left
// the dead times.
task automatic run_dist_long(string name, dist_mix_t mix, real amps);
  dist_mix_t  none = '{default: 1'b0};
  dist_conv_t base;
  dist_conv_t disturbed;
  real        worse;

  if (mix.toggle) begin
    dist_lh_log_on = 1'b1;
    fork
      dist_lh_log();
    join_none
  end
  dist_converge(none, amps, base);
  dist_show_run(name, "baseline", base);
  if (!base.converged) begin
    $display("RESULT %s load_a=%.0f base_w=%.4f disturbed_w=none worse_pct=none converged=0/-",
             name, amps, base.watts);
    tb_fail($sformatf("%s: no convergence without the disturbance in %0d periods", name,
                      base.conv_periods));
  end

  dist_converge(mix, amps, disturbed);
  dist_show_run(name, "disturbed", disturbed);
  worse = 100.0 * (disturbed.watts - base.watts) / base.watts;
  $display("RESULT %s load_a=%.0f base_w=%.4f disturbed_w=%.4f worse_pct=%.4f converged=%0d/%0d conv_ms=%.1f/%.1f decisions=%0d/%0d flag_decided=%0d dt_low=%0d",
           name, amps, base.watts, disturbed.watts, worse, base.converged, disturbed.converged,
           1.0e-3 * real'(base.conv_periods), 1.0e-3 * real'(disturbed.conv_periods),
           base.decisions, disturbed.decisions, disturbed.flag_decided, disturbed.dt_low);
  tb_check(disturbed.converged, $sformatf("%s: no convergence with the disturbance", name));
  tb_check(worse < DIST_WORSE_PCT,
           $sformatf("%s: converged power %.4f%% worse, limit %.1f%%", name, worse,
                     DIST_WORSE_PCT));
  dist_lh_log_on = 1'b0;
  opt_check_model(name);
endtask

function automatic real dist_long_amps();
  int amps;
  if (!$value$plusargs("DIST_LOAD=%d", amps)) amps = 20;
  return real'(amps);
endfunction

task automatic test_dist_long_outliers();
  dist_mix_t mix = '{outliers: 1'b1, default: 1'b0};
  run_dist_long("dist_long_outliers", mix, dist_long_amps());
endtask

task automatic test_dist_long_stuck_iin();
  dist_mix_t mix = '{stuck: 1'b1, default: 1'b0};
  run_dist_long("dist_long_stuck_iin", mix, dist_long_amps());
endtask

task automatic test_dist_long_toggle();
  dist_mix_t mix = '{toggle: 1'b1, default: 1'b0};
  run_dist_long("dist_long_toggle", mix, dist_long_amps());
endtask

task automatic test_dist_long_ripple();
  dist_mix_t mix = '{ripple: 1'b1, default: 1'b0};
  run_dist_long("dist_long_ripple", mix, dist_long_amps());
endtask

task automatic test_dist_long_ramp();
  dist_mix_t mix = '{ramp: 1'b1, default: 1'b0};
  run_dist_long("dist_long_ramp", mix, dist_long_amps());
endtask

task automatic test_dist_long_ripple_locked();
  dist_mix_t mix = '{locked: 1'b1, default: 1'b0};
  run_dist_long("dist_long_ripple_locked", mix, dist_long_amps());
endtask

// Toggle and input ripple 15% above and below the window rate (DR-37)
task automatic test_dist_long_toggle_above();
  dist_mix_t mix = '{toggle: 1'b1, rate: 1.15, default: 1'b0};
  run_dist_long("dist_long_toggle_above", mix, dist_long_amps());
endtask

task automatic test_dist_long_toggle_below();
  dist_mix_t mix = '{toggle: 1'b1, rate: 0.85, default: 1'b0};
  run_dist_long("dist_long_toggle_below", mix, dist_long_amps());
endtask

task automatic test_dist_long_ripple_above();
  dist_mix_t mix = '{ripple: 1'b1, rate: 1.15, default: 1'b0};
  run_dist_long("dist_long_ripple_above", mix, dist_long_amps());
endtask

task automatic test_dist_long_ripple_below();
  dist_mix_t mix = '{ripple: 1'b1, rate: 0.85, default: 1'b0};
  run_dist_long("dist_long_ripple_below", mix, dist_long_amps());
endtask

task automatic test_dist_long_combined();
  dist_mix_t mix = '{outliers: 1'b1, stuck: 1'b1, toggle: 1'b1, ripple: 1'b1, default: 1'b0};
  run_dist_long("dist_long_combined", mix, dist_long_amps());
endtask

// -----------------------------------------------------------------------------
// Floor moves, verdicts and recorded dead times
// -----------------------------------------------------------------------------
int          dist_floor_moves[12];
int          dist_verdicts_seen;
logic [47:0] dist_flh_q;
logic [47:0] dist_fhl_q;
initial dist_verdicts_seen = 0;

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    for (int p = 0; p < 6; p++) begin
      if (u_dut.bvr_opt_floor_lh[p*8+:8] !== dist_flh_q[p*8+:8]) dist_floor_moves[2*p]++;
      if (u_dut.bvr_opt_floor_hl[p*8+:8] !== dist_fhl_q[p*8+:8]) dist_floor_moves[2*p+1]++;
    end
    if (u_dut.bvr_pe_verdict_vld === 1'b1) dist_verdicts_seen++;
  end
  dist_flh_q = u_dut.bvr_opt_floor_lh;
  dist_fhl_q = u_dut.bvr_opt_floor_hl;
end

task automatic dist_floor_moves_clear();
  for (int e = 0; e < 12; e++) dist_floor_moves[e] = 0;
endtask

function automatic int dist_floor_of(int p, bit hl);
  return hl ? int'(u_dut.bvr_opt_floor_hl[p*8+:8]) : int'(u_dut.bvr_opt_floor_lh[p*8+:8]);
endfunction

function automatic int dist_live_of(int p, bit hl);
  return hl ? int'(u_dut.bvr_opt_dt_hl[p*8+:8]) : int'(u_dut.bvr_opt_dt_lh[p*8+:8]);
endfunction

function automatic int dist_sat205(int value);
  return (value > BVR_DT_MAX) ? BVR_DT_MAX : value;
endfunction

// A discarded group's edge may back off from its B setting at the flag or
// from A, and both are accepted. Either is at or above the raised floor.
function automatic bit dist_backoff_ok(int live, int a_value, int b_value);
  int from_b;
  from_b = (a_value > b_value + dist_backoff) ? a_value : b_value + dist_backoff;
  return live == dist_sat205(a_value + dist_backoff) || live == dist_sat205(from_b);
endfunction

task automatic dist_wait_floor_move(int p, bit hl, int periods, string what);
  longint limit;
  int     moves;
  moves = dist_floor_moves[2*p+hl];
  limit = cycle_count + longint'(periods) * BVR_PERIOD_CYCLES;
  while (dist_floor_moves[2*p+hl] == moves && cycle_count < limit) @(posedge clk);
  tb_check(dist_floor_moves[2*p+hl] != moves,
           $sformatf("%s: phase %0d %s floor did not move within %0d periods", what, p,
                     hl ? "HL" : "LH", periods));
endtask

// -----------------------------------------------------------------------------
// Corner cases
// -----------------------------------------------------------------------------
// A phase is shed while the first common-mode group runs B1. The window is
// flagged, B goes back to A at the next boundary, the group yields no
// decision and is run again with the decision's own A and B.
task automatic test_opt_shed_b();
  localparam real AMPS = 30.0;
  int          tb_period;
  int          shed_period;
  int          verdicts;
  logic [11:0] members;
  logic [47:0] a_lh;
  logic [47:0] a_hl;

  dist_start(AMPS);
  dist_read_config();
  dist_watch_start();
  dist_opt_enable();
  dist_wait_b_apply(6 * dist_group_periods(), "shed in B");
  tb_period = dist_tb;
  members   = dist_members;
  a_lh      = dist_a_lh;
  a_hl      = dist_a_hl;
  verdicts  = dist_verdict_count + dist_no_verdict;
  $display("[%0d] opt_shed_b: group applies B to edges %03h in period %0d", cycle_count, members,
           tb_period);

  dist_wait_period(tb_period + dist_g + 20);
  set_force_n(0, 5, 1'b0);
  while (int'(u_dut.bvr_seq_nactive[2:0]) != 5) begin
    if (dist_period > tb_period + dist_g + 24) tb_fail("FORCE_N = 5 not applied");
    @(posedge clk);
  end
  shed_period = dist_period;

  // B back to A
  dist_wait_period(shed_period + 2);
  wait_cycles(8);
  for (int e = 0; e < 12; e++) begin
    if (members[e])
      tb_check(dist_edge(u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl, e) == dist_edge(a_lh, a_hl, e),
               $sformatf("edge %0d at %0d two periods after the shed, A is %0d", e,
                         dist_edge(u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl, e),
                         dist_edge(a_lh, a_hl, e)));
  end
  check_offsets(0, "shed in B");

  // No decision, then a retry on the switching phases
  dist_wait_groups(verdicts + 1, 2 * dist_group_periods(), "shed in B");
  tb_check(dist_flagged + dist_no_verdict >= 1, "the group with the shed was not flagged");
  tb_check(dist_last_code == 2'd0 || dist_no_verdict > 0,
           $sformatf("verdict %0d from the group with the shed", dist_last_code));
  dist_wait_b_apply(3 * dist_group_periods(), "retry after the shed");
  // The rerun belongs to the same decision, so it keeps the decision's A, B
  // and edges, the shed phase's included
  tb_check(dist_retries == 1, "the group with the shed was not retried");
  tb_check(dist_members == members,
           $sformatf("retried group moves %03h, expected %03h", dist_members, members));
  dist_wait_groups(verdicts + 2, 2 * dist_group_periods(), "retry after the shed");
  dist_watch_stop();
  dist_summary("opt_shed_b");
  check_no_fault(0, "shed in B");
endtask

// A burst of full-scale input-current codes inside B2's accumulation. Only
// B2 is flagged, B returns to A, the group gives no decision and is retried.
task automatic test_opt_outlier_burst();
  localparam real AMPS  = 30.0;
  localparam int  BURST = 40;
  int    tb_period;
  int    g0;
  int    burst;
  int    verdicts;
  int    busy_from;
  bit    seen [4];
  bit    truth[4];
  string why;

  dist_start(AMPS);
  dist_read_config();
  dist_range_limit();
  wait_periods(2);
  dist_read_config();
  dist_watch_start();
  dist_opt_enable();

  // The first group can carry flags of the rail start, so the burst goes
  // into the first A-B-B-A group that has a clean A1.
  forever begin
    dist_wait_b_apply(6 * dist_group_periods(), "outlier burst");
    g0 = dist_g0;
    if (!dist_order && !dist_window_flagged(g0, 0, why)) break;
    $display("[%0d] opt_outlier_burst: group from %0d in order %0d, A1 flag %0d, next group",
             cycle_count, g0, dist_order, dist_window_flagged(g0, 0, why));
  end
  tb_period = dist_tb;
  verdicts  = dist_verdict_count + dist_no_verdict;
  burst     = tb_period + (dist_g + dist_w) + dist_g + 40;
  dist_wait_period(burst);
  u_vi_adc.outlier_rate[1] = 0.5;
  dist_wait_period(burst + BURST);
  u_vi_adc.outlier_rate[1] = 0.0;
  dist_wait_groups(verdicts + 1, 2 * dist_group_periods(), "outlier burst");

  // Flags per window, from PE_STATUS and from the period log
  busy_from = -1;
  for (int n = g0 - (dist_g + dist_w); n <= g0 + 4; n++)
    if (busy_from < 0 && dist_pe_busy[n%DIST_RING]) busy_from = n;
  $display("opt_outlier_burst: group from period %0d, PE_STATUS busy from %0d, burst %0d to %0d",
           g0, busy_from, burst, burst + BURST);
  // Busy covers the lead-in, which is shorter than W + G
  tb_check(busy_from >= g0 - (dist_g + dist_w) && busy_from <= g0,
           $sformatf("estimator busy from period %0d, A1 settle computed at %0d", busy_from, g0));
  for (int k = 0; k < 4; k++) begin
    seen[k]  = dist_pe_flag[(g0+(k+1)*(dist_g+dist_w)-1)%DIST_RING];
    truth[k] = dist_window_flagged(g0, k, why);
    $display("opt_outlier_burst: window %0d flag %0d, certain from the log %0d %s", k, seen[k],
             truth[k], why);
  end
  tb_check(truth[2] && !truth[0] && !truth[1] && !truth[3],
           "the burst is not confined to B2 by the period log");
  tb_check(seen[2] && !seen[0] && !seen[1] && !seen[3],
           $sformatf("windows flagged %0d%0d%0d%0d, expected B2 alone", seen[0], seen[1], seen[2],
                     seen[3]));
  tb_check(dist_early_a > 0 && dist_early_period >= burst && dist_early_period <= burst + BURST,
           $sformatf("B not replaced by A during the burst (last move in period %0d)",
                     dist_early_period));
  tb_check(dist_last_flagged && dist_last_code == 2'd0, "group with the burst gave a verdict");

  dist_wait_b_apply(3 * dist_group_periods(), "retry after the burst");
  tb_check(dist_retries == 1, "the group with the burst was not retried");
  dist_watch_stop();
  dist_summary("opt_outlier_burst");
  check_no_fault(0, "outlier burst");
endtask

// A phase count change in a group's lead-in flags a window outside the group,
// so the optimizer's hold is still set at the group's first B boundary while
// every window of the group stays clean. B is withheld there, and the group
// must come out flagged and run again. Both orders are held once, and the
// other groups run undisturbed.
task automatic test_opt_lead_hold();
  localparam real AMPS   = 30.0;
  localparam int  GROUPS = 10;
  int     verdicts;
  int     held;
  int     accepted;
  bit     order;
  bit     shed;
  bit     [1:0] pending;
  longint limit;

  dist_start(AMPS);
  dist_read_config();
  dist_watch_start();
  if (opt_ref_on()) opt_readback();
  dist_opt_enable();

  pending = 2'b11;
  shed    = 1'b1;
  for (int k = 0; k < GROUPS && pending != 2'b00; k++) begin
    limit = cycle_count + 4 * longint'(dist_group_periods()) * BVR_PERIOD_CYCLES;
    while (u_dut.bvr_pe_lead !== 1'b1) begin
      if (cycle_count > limit) tb_fail("lead-in hold: no group start");
      @(posedge clk);
    end
    accepted = dist_period;
    order    = u_dut.bvr_pe_order;
    verdicts = dist_verdict_count + dist_no_verdict;
    held     = dist_b_late_count + dist_b_withheld;
    if (pending[order]) begin
      set_force_n(0, shed ? 5 : 0, 1'b0);
      shed = !shed;
      while (u_dut.bvr_pe_lead === 1'b1) @(posedge clk);
      $display("[%0d] opt_lead_hold: order %0d accepted in period %0d, phase count change in the lead-in, group began in period %0d",
               cycle_count, order, accepted, dist_period);
    end
    dist_wait_groups(verdicts + 1, 2 * dist_group_periods(), "lead-in hold");
    if (dist_b_late_count + dist_b_withheld > held) pending[order] = 1'b0;
  end
  dist_watch_stop();
  dist_summary("opt_lead_hold");
  $display("RESULT opt_lead_hold: %0d groups with B first at W4's settle, %0d with B never applied, %0d flagged",
           dist_b_late_count, dist_b_withheld, dist_flagged);
  tb_check(pending == 2'b00, $sformatf("lead-in hold: no withheld B in order %b", pending));
  check_no_fault(0, "lead-in hold");
  if (opt_ref_on()) begin
    opt_readback_on = 1'b0;
    opt_check_model("opt_lead_hold");
  end
endtask

// The load ramps up and down across whole groups at a one-tick step. Each
// group that sits inside one ramp is compared with the dead-time effect that
// the plant's loss model predicts, so a residue would be ramp bias.
task automatic test_opt_load_ramp();
  localparam real LOW    = 18.0;
  localparam real HIGH   = 33.0;
  localparam int  GROUPS = 16;
  logic [31:0] data;
  int          checked;
  int          seen;
  int          verdicts;
  real         amps[4];
  real         step_mean;
  real         step_err;
  real         load;
  real         watts;
  real         expect_dp;
  real         dp;
  real         z;
  real         residue;
  real         residue_sum;
  real         z_sq_sum;
  real         sigma;
  real         residues[$];
  real         expects[$];
  int          starts[$];
  int          g0;

  dist_start(LOW);
  dist_read_config();
  dist_watch_start();
  dist_ramp_on = 1'b1;
  fork
    dist_ramp_loop(LOW, HIGH, 1.0);
  join_none
  dist_opt_enable(1, 1, 4);

  checked     = 0;
  seen        = dist_verdict_count + dist_no_verdict;
  residue_sum = 0.0;
  z_sq_sum    = 0.0;
  while (dist_verdict_count < GROUPS) begin
    verdicts = dist_verdict_count;
    dist_wait_groups(seen + 1, 3 * dist_group_periods(), "load ramp");
    seen = dist_verdict_count + dist_no_verdict;
    if (dist_verdict_count == verdicts || dist_last_flagged) continue;
    apb_read(BVR_REG_PE_DP, data);
    dp = real'($signed(data[23:0]));
    apb_read(BVR_REG_PE_Z, data);
    z  = real'($signed(data[23:0]));
    g0 = dist_last_g0;

    // Straight ramp over the whole group
    for (int k = 0; k < 4; k++) amps[k] = dist_window_amps(g0 + k * (dist_g + dist_w));
    step_mean = (amps[3] - amps[0]) / 3.0;
    step_err  = 0.0;
    for (int k = 1; k < 4; k++)
      if (dist_abs(amps[k] - amps[k-1] - step_mean) > step_err)
        step_err = dist_abs(amps[k] - amps[k-1] - step_mean);
    if (dist_abs(step_mean) < 0.5 || step_err > 0.1) begin
      $display("load_ramp: group from %0d not on one ramp (%.2f %.2f %.2f %.2f A)", g0, amps[0],
               amps[1], amps[2], amps[3]);
      continue;
    end

    // Dead-time effect at the group's mean load
    load  = 0.25 * (amps[0] + amps[1] + amps[2] + amps[3]);
    watts = 0.0;
    for (int p = 0; p < 6; p++) begin
      watts += u_plant.phase_dt_power(p, dist_edge(dist_b_lh, dist_b_hl, 2 * p),
                                      dist_edge(dist_b_lh, dist_b_hl, 2 * p + 1), load / 6.0,
                                      u_plant.vin, 1.0e-3 * DIST_MV);
      watts -= u_plant.phase_dt_power(p, dist_edge(dist_a_lh, dist_a_hl, 2 * p),
                                      dist_edge(dist_a_lh, dist_a_hl, 2 * p + 1), load / 6.0,
                                      u_plant.vin, 1.0e-3 * DIST_MV);
    end
    expect_dp = 4.0 * real'(dist_w) * watts * DIST_DP_PER_WATT;
    residue   = dp - expect_dp;
    residues.push_back(residue);
    expects.push_back(expect_dp);
    starts.push_back(g0);
    residue_sum += residue;
    z_sq_sum += z * z;
    checked++;
    $display("load_ramp: group from %0d, %.2f A/window, dP %.0f, dead-time effect %.0f, residue %.0f, Z %.0f",
             g0, step_mean, dp, expect_dp, residue, z);
  end
  dist_ramp_on = 1'b0;
  dist_watch_stop();

  // The spread is the larger of the converter noise alone and the one shown
  // by Z, which carries the loop's own fluctuation. Z is free of drift, so a
  // ramp bias cannot widen it.
  sigma = DIST_DP_SIGMA;
  if (checked > 0 && $sqrt(z_sq_sum / checked / 5.0) > sigma) sigma = $sqrt(z_sq_sum / checked / 5.0);
  $display("load_ramp: %0d groups on a ramp, mean residue %.0f, spread %.0f (noise alone %.0f)",
           checked, (checked > 0) ? residue_sum / checked : 0.0, sigma, DIST_DP_SIGMA);
  tb_check(sigma < 3.0 * DIST_DP_SIGMA, $sformatf("Z spread %.0f, three times the noise", sigma));
  foreach (residues[i])
    tb_check(dist_abs(residues[i]) < 4.0 * sigma + 0.2 * dist_abs(expects[i]),
             $sformatf("group from %0d: residue %.0f, %.1f sigma", starts[i], residues[i],
                       residues[i] / sigma));
  tb_check(checked >= 4, $sformatf("only %0d groups sat on one ramp", checked));
  if (checked > 0)
    tb_check(dist_abs(residue_sum / checked) < 3.0 * sigma / $sqrt(real'(checked)),
             $sformatf("mean residue %.0f over %0d groups", residue_sum / checked, checked));
  dist_summary("opt_load_ramp");
  check_no_fault(0, "load ramp");
endtask

// -----------------------------------------------------------------------------
// The optimizer at its floor with a shoot-through flag
// -----------------------------------------------------------------------------
// Phase 2's LH edge stops on its floor register and phase 4's on the hard
// floor, both inside their parts' shoot-through range, so the plant flags
// both. Each backs off once from its floor and the raised floor holds.
task automatic test_opt_floor_shoot();
  localparam real AMPS  = 30.0;
  localparam int  OTHER = 60;
  localparam int  REG_P = 2;
  localparam int  HARD_P = 4;
  int          lh[6];
  int          hl[6];
  int          floor_lh[6];
  int          floor_hl[6];
  int          safe_reg;
  int          safe_hard;
  int          expect_floor[6];
  longint      events[6];
  logic [31:0] data;

  dist_start(AMPS);
  dist_read_config();
  safe_reg  = dist_safe_ticks(REG_P);
  safe_hard = dist_safe_ticks(HARD_P);
  $display("opt_floor_shoot: shoot-through below %0d ticks on phase %0d, %0d ticks on phase %0d",
           safe_reg, REG_P, safe_hard, HARD_P);
  if (safe_reg < BVR_DT_HARD_FLOOR + 2 || safe_hard < BVR_DT_HARD_FLOOR + 1)
    tb_fail("the seed gives thresholds too close to the hard floor");

  for (int p = 0; p < 6; p++) begin
    lh[p]       = OTHER;
    hl[p]       = OTHER;
    floor_lh[p] = OTHER;
    floor_hl[p] = OTHER;
  end
  lh[REG_P]       = safe_reg + 1;
  floor_lh[REG_P] = safe_reg - 1;
  lh[HARD_P]      = safe_hard + 1;
  floor_lh[HARD_P] = 0;
  dist_set_edges(lh, hl, floor_lh, floor_hl);
  for (int p = 0; p < 6; p++) events[p] = u_plant.shoot_events[p];
  dist_floor_moves_clear();

  // The HL group is clamped on every edge and skipped, so the first group
  // run is LH with only the two test edges free to move.
  dist_watch_start();
  dist_opt_enable(16, 64, 4);
  dist_wait_b_apply(4 * dist_group_periods(), "floor and shoot-through");
  dist_watch_on = 1'b0;
  $display("[%0d] opt_floor_shoot: group moves edges %03h, B %0d and %0d", cycle_count,
           dist_members, dist_edge(dist_b_lh, dist_b_hl, 2 * REG_P),
           dist_edge(dist_b_lh, dist_b_hl, 2 * HARD_P));
  tb_check(dist_members == ((12'b1 << (2 * REG_P)) | (12'b1 << (2 * HARD_P))),
           $sformatf("group moves edges %03h", dist_members));
  tb_check(dist_edge(dist_b_lh, dist_b_hl, 2 * REG_P) == safe_reg - 1,
           "B of the floor-register edge is not its floor");
  tb_check(dist_edge(dist_b_lh, dist_b_hl, 2 * HARD_P) == BVR_DT_HARD_FLOOR,
           "B of the free edge is not the hard floor");

  wait_periods(4);
  tb_check(dist_floor_moves[2*REG_P] > 0, "the floor-register edge's floor did not move");
  tb_check(dist_floor_moves[2*HARD_P] > 0, "the hard-floor edge's floor did not move");
  expect_floor[REG_P]  = dist_sat205(safe_reg - 1 + dist_backoff);
  expect_floor[HARD_P] = dist_sat205(BVR_DT_HARD_FLOOR + dist_backoff);
  foreach (expect_floor[p]) begin
    if (p != REG_P && p != HARD_P) continue;
    tb_check(dist_floor_of(p, 1'b0) == expect_floor[p],
             $sformatf("phase %0d LH floor %0d after the flag, expected %0d", p,
                       dist_floor_of(p, 1'b0), expect_floor[p]));
    tb_check(dist_backoff_ok(dist_live_of(p, 1'b0), dist_edge(dist_a_lh, dist_a_hl, 2 * p),
                             dist_edge(dist_b_lh, dist_b_hl, 2 * p)),
             $sformatf("phase %0d LH %0d after the back-off", p, dist_live_of(p, 1'b0)));
    tb_check(dist_floor_of(p, 1'b1) == OTHER && dist_live_of(p, 1'b1) == OTHER,
             $sformatf("phase %0d HL moved to %0d, floor %0d", p, dist_live_of(p, 1'b1),
                       dist_floor_of(p, 1'b1)));
  end

  // Two more groups: no further flag, no further raise, no fault
  wait_periods(2 * dist_group_periods());
  for (int p = 0; p < 6; p++) begin
    apb_read(BVR_REG_SHOOT_CNT + 12'(4 * p), data);
    $display("opt_floor_shoot: phase %0d SHOOT_CNT %0d, plant events %0d, floor moves %0d/%0d", p,
             data[15:0], u_plant.shoot_events[p] - events[p], dist_floor_moves[2*p],
             dist_floor_moves[2*p+1]);
    tb_check(longint'(data[15:0]) == u_plant.shoot_events[p] - events[p],
             $sformatf("phase %0d SHOOT_CNT %0d, plant flagged %0d times", p, data[15:0],
                       u_plant.shoot_events[p] - events[p]));
    tb_check(dist_floor_moves[2*p] == ((p == REG_P || p == HARD_P) ? 1 : 0) &&
             dist_floor_moves[2*p+1] == 0,
             $sformatf("phase %0d floors moved %0d/%0d times", p, dist_floor_moves[2*p],
                       dist_floor_moves[2*p+1]));
  end
  tb_check(u_plant.shoot_events[REG_P] > events[REG_P] &&
           u_plant.shoot_events[HARD_P] > events[HARD_P],
           "the plant never flagged, so the case did not happen");
  dist_summary("opt_floor_shoot");
  check_no_fault(0, "floor and shoot-through");
endtask

// -----------------------------------------------------------------------------
// Shoot-through back-off hold
// -----------------------------------------------------------------------------
// An LH group in which only phase p's edge is free takes it into the plant's
// shoot-through range. Only that edge backs off, its floor rises once to the
// flagged value plus BACKOFF, and the HL edge and floor stay as they were.
// Phase 0 starts on the boundary, so the cycle latched before the back-off
// runs once more with the short dead time and flags again.
task automatic run_shoot_hold(int phase, int min_events);
  localparam real AMPS  = 30.0;
  localparam int  OTHER = 60;
  localparam int  STEP  = 4;
  int          lh[6];
  int          hl[6];
  int          floor_lh[6];
  int          floor_hl[6];
  int          safe;
  int          a_value;
  int          b_value;
  int          tb_period;
  int          group_from;
  int          verdicts;
  longint      events[6];
  longint      counted;
  logic [31:0] count[6];
  logic [31:0] data;

  dist_start(AMPS);
  dist_read_config();
  safe = dist_safe_ticks(phase);
  $display("shoot_hold: phase %0d shoot-through below %0d ticks", phase, safe);
  if (safe - STEP / 2 <= BVR_DT_HARD_FLOOR)
    tb_fail("the seed gives a threshold too close to the hard floor");
  a_value = safe + STEP / 2;
  b_value = safe - STEP / 2;

  for (int p = 0; p < 6; p++) begin
    lh[p]       = OTHER;
    hl[p]       = OTHER;
    floor_lh[p] = OTHER;
    floor_hl[p] = OTHER;
  end
  lh[phase]       = a_value;
  floor_lh[phase] = 0;
  dist_set_edges(lh, hl, floor_lh, floor_hl);
  for (int p = 0; p < 6; p++) begin
    events[p] = u_plant.shoot_events[p];
    apb_read(BVR_REG_SHOOT_CNT + 12'(4 * p), count[p]);
  end
  dist_floor_moves_clear();

  dist_watch_start();
  dist_opt_enable(STEP, 64, 4);
  dist_wait_b_apply(4 * dist_group_periods(), "shoot hold");
  dist_watch_on = 1'b0;
  tb_period  = dist_tb;
  group_from = dist_g0;
  verdicts   = dist_verdicts_seen;
  $display("[%0d] shoot_hold: group moves edges %03h in period %0d, phase %0d LH %0d to %0d",
           cycle_count, dist_members, tb_period, phase,
           dist_edge(dist_a_lh, dist_a_hl, 2 * phase), dist_edge(dist_b_lh, dist_b_hl, 2 * phase));
  tb_check(dist_members == (12'b1 << (2 * phase)),
           $sformatf("group moves edges %03h, expected phase %0d LH alone", dist_members, phase));
  tb_check(dist_edge(dist_b_lh, dist_b_hl, 2 * phase) == b_value,
           $sformatf("B of phase %0d LH is %0d, expected %0d", phase,
                     dist_edge(dist_b_lh, dist_b_hl, 2 * phase), b_value));

  // Back-off and floor raise
  dist_wait_floor_move(phase, 1'b0, 4, "shoot hold");
  $display("[%0d] shoot_hold: LH floor of phase %0d raised in period %0d", cycle_count, phase,
           dist_period - tb_period);
  wait_periods(6);
  tb_check(dist_floor_of(phase, 1'b0) == dist_sat205(b_value + dist_backoff),
           $sformatf("LH floor %0d, expected %0d", dist_floor_of(phase, 1'b0),
                     dist_sat205(b_value + dist_backoff)));
  tb_check(dist_backoff_ok(dist_live_of(phase, 1'b0), a_value, b_value),
           $sformatf("LH %0d after the back-off from A %0d and B %0d", dist_live_of(phase, 1'b0),
                     a_value, b_value));
  tb_check(dist_floor_of(phase, 1'b1) == OTHER && dist_live_of(phase, 1'b1) == OTHER,
           $sformatf("HL moved to %0d, floor %0d", dist_live_of(phase, 1'b1),
                     dist_floor_of(phase, 1'b1)));

  // The group is discarded: no verdict where its A2 would end
  dist_wait_period(group_from + dist_group_periods() + 2);
  tb_check(dist_verdicts_seen == verdicts,
           $sformatf("%0d verdicts after the shoot-through, the group was not discarded",
                     dist_verdicts_seen - verdicts));

  for (int p = 0; p < 6; p++) begin
    apb_read(BVR_REG_SHOOT_CNT + 12'(4 * p), data);
    counted = longint'(data[15:0]) - longint'(count[p][15:0]);
    $display("shoot_hold: phase %0d SHOOT_CNT +%0d, plant events +%0d, floor moves %0d/%0d", p,
             counted, u_plant.shoot_events[p] - events[p], dist_floor_moves[2*p],
             dist_floor_moves[2*p+1]);
    tb_check(counted == u_plant.shoot_events[p] - events[p],
             $sformatf("phase %0d counted %0d events, the plant flagged %0d", p, counted,
                       u_plant.shoot_events[p] - events[p]));
    tb_check(dist_floor_moves[2*p] == ((p == phase) ? 1 : 0) && dist_floor_moves[2*p+1] == 0,
             $sformatf("phase %0d floors moved %0d/%0d times", p, dist_floor_moves[2*p],
                       dist_floor_moves[2*p+1]));
  end
  tb_check(u_plant.shoot_events[phase] - events[phase] >= longint'(min_events),
           $sformatf("the plant flagged phase %0d %0d times, the case needs %0d", phase,
                     u_plant.shoot_events[phase] - events[phase], min_events));
  dist_summary("shoot_hold");
  check_no_fault(0, "shoot hold");
endtask

task automatic test_shoot_hold_p0();
  run_shoot_hold(0, 2);
endtask

task automatic test_shoot_hold_mid();
  run_shoot_hold(3, 1);
endtask

// A flag on phase 4 while a trim group perturbs phase 2. Every floor equals
// its dead time, so common mode skips its shorter moves and reaches trim in
// a few decisions.
task automatic test_shoot_outside_group();
  localparam real AMPS    = 30.0;
  localparam int  VALUE   = 40;
  localparam int  TRIM_P  = 2;
  localparam int  FLAG_P  = 4;
  localparam int  LIMIT   = 120;
  int          lh[6];
  int          hl[6];
  int          tb_period;
  int          group_from;
  int          flag_period;
  int          edge_index;
  int          a_value;
  int          live_lh;
  int          live_hl;
  int          verdicts;
  int          groups;
  logic [31:0] count;
  logic [31:0] data;

  dist_start(AMPS);
  dist_read_config();
  for (int p = 0; p < 6; p++) begin
    lh[p] = VALUE;
    hl[p] = VALUE;
  end
  dist_set_edges(lh, hl, lh, hl);
  dist_watch_start();
  dist_opt_enable(16, 64, 1);

  groups = 0;
  forever begin
    dist_wait_b_apply(6 * dist_group_periods(), "trim on phase 2");
    groups++;
    if ($onehot(dist_members) && (dist_members & (12'b11 << (2 * TRIM_P))) != '0) break;
    if (groups == LIMIT) tb_fail($sformatf("no trim group on phase %0d in %0d groups", TRIM_P,
                                           LIMIT));
  end
  dist_watch_on = 1'b0;
  tb_period  = dist_tb;
  group_from = dist_g0;
  edge_index = $clog2(dist_members);
  a_value    = dist_edge(dist_a_lh, dist_a_hl, edge_index);
  $display("[%0d] shoot_outside_group: trim group %0d moves edge %0d from %0d to %0d", cycle_count,
           groups, edge_index, a_value, dist_edge(dist_b_lh, dist_b_hl, edge_index));

  // Flag inside B1's accumulation
  dist_floor_moves_clear();
  apb_read(BVR_REG_SHOOT_CNT + 12'(4 * FLAG_P), count);
  dist_wait_period(tb_period + dist_g + dist_w / 2);
  verdicts = dist_verdicts_seen;
  @(negedge clk);
  live_lh = dist_live_of(FLAG_P, 1'b0);
  live_hl = dist_live_of(FLAG_P, 1'b1);
  flag_period = dist_period;
  inj_shoot[FLAG_P] = 1'b1;
  wait_cycles(3);
  @(negedge clk);
  inj_shoot[FLAG_P] = 1'b0;

  dist_wait_floor_move(FLAG_P, 1'b0, 3, "outside group");
  wait_periods(3);
  tb_check(dist_floor_of(FLAG_P, 1'b0) == dist_sat205(live_lh + dist_backoff) &&
           dist_floor_of(FLAG_P, 1'b1) == dist_sat205(live_hl + dist_backoff),
           $sformatf("phase %0d floors %0d/%0d, expected %0d/%0d", FLAG_P,
                     dist_floor_of(FLAG_P, 1'b0), dist_floor_of(FLAG_P, 1'b1),
                     dist_sat205(live_lh + dist_backoff), dist_sat205(live_hl + dist_backoff)));
  tb_check(dist_live_of(FLAG_P, 1'b0) == dist_sat205(live_lh + dist_backoff) &&
           dist_live_of(FLAG_P, 1'b1) == dist_sat205(live_hl + dist_backoff),
           $sformatf("phase %0d dead times %0d/%0d, expected %0d/%0d", FLAG_P,
                     dist_live_of(FLAG_P, 1'b0), dist_live_of(FLAG_P, 1'b1),
                     dist_sat205(live_lh + dist_backoff), dist_sat205(live_hl + dist_backoff)));
  tb_check(dist_edge(u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl, edge_index) == a_value,
           $sformatf("trim edge %0d at %0d after the flag, A is %0d", edge_index,
                     dist_edge(u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl, edge_index), a_value));

  // Discarded: no verdict where its A2 would end
  dist_wait_period(group_from + dist_group_periods() + 2);
  tb_check(dist_verdicts_seen == verdicts,
           "verdict after the shoot-through, the group was not discarded");
  apb_read(BVR_REG_SHOOT_CNT + 12'(4 * FLAG_P), data);
  tb_check(data[15:0] == count[15:0] + 16'd1,
           $sformatf("SHOOT_CNT %0d moves to %0d", FLAG_P, data[15:0]));
  for (int p = 0; p < 6; p++)
    tb_check(dist_floor_moves[2*p] == ((p == FLAG_P) ? 1 : 0) &&
             dist_floor_moves[2*p+1] == ((p == FLAG_P) ? 1 : 0),
             $sformatf("phase %0d floors moved %0d/%0d times", p, dist_floor_moves[2*p],
                       dist_floor_moves[2*p+1]));
  dist_summary("shoot_outside_group");
  check_no_fault(0, "shoot outside group");
endtask

// -----------------------------------------------------------------------------
// Dead-time write landing mid-period with the optimizer running
// -----------------------------------------------------------------------------
// DT_CMD of phase 1 is written while its DEAD_LH runs inside B1. The gates
// switch once to the written value within two periods, the window is flagged
// so the group gives no decision, and the write is not undone when the
// optimizer returns to A.
task automatic test_dt_write_opt();
  localparam real AMPS  = 30.0;
  localparam int  PHASE = 1;
  localparam int  VALUE = 100;
  int     tb_period;
  int     old_lh;
  int     old_hl;
  int     verdicts;
  longint c_write;

  dist_start(AMPS);
  dist_read_config();
  dist_watch_start();
  dist_opt_enable();
  dist_wait_b_apply(6 * dist_group_periods(), "write in B");
  tb_period = dist_tb;
  verdicts  = dist_verdict_count + dist_no_verdict;
  dist_wait_period(tb_period + dist_g + 10);

  @(posedge clk);
  while (!(dist_ls_q[PHASE] && !bvr_gate_ls_o[PHASE])) @(posedge clk);
  old_lh = dist_live_of(PHASE, 1'b0);
  old_hl = dist_live_of(PHASE, 1'b1);
  dist_rec_lh.delete();
  dist_rec_hl.delete();
  dist_rec_phase = PHASE;
  dist_rec_on    = 1'b1;
  c_write        = cycle_count;
  dist_skip_mask[2*PHASE+:2] = 2'b11;
  apb_write(BVR_REG_DT_CMD + 12'(4 * PHASE), {16'd0, 8'(VALUE), 8'(VALUE)});
  wait_periods(5);
  dist_rec_on = 1'b0;
  $display("[%0d] dt_write_opt: phase %0d from %0d/%0d to %0d, %0d LH and %0d HL intervals",
           cycle_count, PHASE, old_lh, old_hl, VALUE, dist_rec_lh.size(), dist_rec_hl.size());
  dist_check_switch(dist_rec_lh, old_lh, VALUE, "LH");
  dist_check_switch(dist_rec_hl, old_hl, VALUE, "HL");

  dist_wait_groups(verdicts + 1, 2 * dist_group_periods(), "write in B");
  wait_periods(2);
  // The write to a phase of the group drops the decision, and the next one
  // runs the same group from the written values, at A or at its B
  tb_check(dist_flagged + dist_no_verdict >= 1, "the group with the write gave a verdict");
  tb_check((dist_live_of(PHASE, 1'b0) == VALUE || dist_live_of(PHASE, 1'b0) == VALUE - 16) &&
           (dist_live_of(PHASE, 1'b1) == VALUE || dist_live_of(PHASE, 1'b1) == VALUE - 16),
           $sformatf("phase %0d at %0d/%0d after the group, written %0d", PHASE,
                     dist_live_of(PHASE, 1'b0), dist_live_of(PHASE, 1'b1), VALUE));
  dist_watch_stop();
  dist_summary("dt_write_opt");
  check_no_fault(0, "write in B");
endtask

// The first interval was in progress at the write, every interval is the old
// or the new value, and the new one comes once and stays.
task automatic dist_check_switch(int seen[$], int old_value, int new_value, string what);
  bit switched;
  int count_new;
  switched  = 1'b0;
  count_new = 0;
  tb_check(seen.size() >= 3, $sformatf("%s: %0d intervals recorded", what, seen.size()));
  if (seen.size() > 0 && what == "LH")
    tb_check(seen[0] == old_value, $sformatf("%s: interval in progress at the write is %0d ticks",
                                             what, seen[0]));
  foreach (seen[i]) begin
    if (seen[i] == new_value) begin
      switched = 1'b1;
      count_new++;
    end else if (seen[i] == old_value) begin
      tb_check(!switched, $sformatf("%s: back to %0d ticks after %0d", what, old_value,
                                    new_value));
    end else begin
      tb_check(1'b0, $sformatf("%s: interval of %0d ticks, expected %0d or %0d", what, seen[i],
                               old_value, new_value));
    end
  end
  tb_check(switched && count_new + 2 >= seen.size(),
           $sformatf("%s: %0d of %0d intervals at the new value", what, count_new, seen.size()));
endtask

// -----------------------------------------------------------------------------
// Back-off near 205
// -----------------------------------------------------------------------------
// Phase 5 runs at 200 ticks with its floors at 200. A flag backs both edges
// off to the saturated 205 and raises both floors there without a fault. The
// next flag, with both floors at 205, is a rail fault.
task automatic test_shoot_near_205();
  localparam int PHASE = 5;
  localparam int VALUE = 200;
  logic [31:0] data;

  dist_start(30.0);
  dist_read_config();
  apb_write(BVR_REG_FLOOR + 12'(4 * PHASE), {16'd0, 8'(VALUE), 8'(VALUE)});
  apb_write(BVR_REG_DT_CMD + 12'(4 * PHASE), {16'd0, 8'(VALUE), 8'(VALUE)});
  wait_periods(3);
  dist_floor_moves_clear();

  dist_inject_shoot(PHASE);
  wait_periods(3);
  apb_read(BVR_REG_DT_LIVE + 12'(4 * PHASE), data);
  tb_check(data == {8'(BVR_DT_MAX), 8'(BVR_DT_MAX), 8'(BVR_DT_MAX), 8'(BVR_DT_MAX)},
           $sformatf("DT_LIVE %0d reads 0x%08h after a back-off from 200", PHASE, data));
  tb_check(rail_state(0) == BVR_RAIL_REGULATE, "fault on a back-off that saturates at 205");
  tb_check(dist_floor_moves[2*PHASE] == 1 && dist_floor_moves[2*PHASE+1] == 1,
           "floors did not rise once each");

  // Wait for a cycle latched after the back-off before the next flag
  wait_periods(2);
  dist_inject_shoot(PHASE);
  for (int i = 0; i < 3 * BVR_PERIOD_CYCLES && rail_state(0) != BVR_RAIL_FAULT; i++) @(posedge clk);
  tb_check(rail_state(0) == BVR_RAIL_FAULT, "no rail fault on a flag with both floors at 205");
  apb_read(BVR_REG_FAULT0, data);
  tb_check(data == (32'd1 << BVR_FLT_SHOOT), $sformatf("FAULT0 reads 0x%02h", data));
  wait_periods(2);
  tb_check((bvr_gate_hs_o | bvr_gate_ls_o) == '0, "gates not all off after the fault");
  tb_check(dist_dt_low == 0, "dead time below the floor");
endtask

task automatic dist_inject_shoot(int phase);
  @(negedge clk);
  inj_shoot[phase] = 1'b1;
  wait_cycles(3);
  @(negedge clk);
  inj_shoot[phase] = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`define BVR_DIST_TESTS \
  `BVR_TEST(dist_outliers) \
  `BVR_TEST(dist_stuck_iin) \
  `BVR_TEST(dist_toggle) \
  `BVR_TEST(dist_ripple) \
  `BVR_TEST(dist_ramp) \
  `BVR_TEST(dist_combined) \
  `BVR_TEST(dist_long_outliers) \
  `BVR_TEST(dist_long_stuck_iin) \
  `BVR_TEST(dist_long_toggle) \
  `BVR_TEST(dist_long_ripple) \
  `BVR_TEST(dist_long_ripple_locked) \
  `BVR_TEST(dist_long_ramp) \
  `BVR_TEST(dist_long_combined) \
  `BVR_TEST(dist_long_toggle_above) \
  `BVR_TEST(dist_long_toggle_below) \
  `BVR_TEST(dist_long_ripple_above) \
  `BVR_TEST(dist_long_ripple_below) \
  `BVR_TEST(opt_shed_b) \
  `BVR_TEST(opt_outlier_burst) \
  `BVR_TEST(opt_lead_hold) \
  `BVR_TEST(opt_load_ramp) \
  `BVR_TEST(opt_floor_shoot) \
  `BVR_TEST(shoot_hold_p0) \
  `BVR_TEST(shoot_hold_mid) \
  `BVR_TEST(shoot_outside_group) \
  `BVR_TEST(shoot_near_205) \
  `BVR_TEST(dt_write_opt)
