// =============================================================================
// tests_rej_begin.svh : reject limit crossed as a group begins
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
localparam int          REJ_MV            = 790;
localparam real         REJ_LOAD_AMPS     = 8.0;
localparam logic [31:0] REJ_OPT_SETTLE    = 32'd4;
localparam logic [31:0] REJ_OPT_CTRL      = 32'h4010_0401;
localparam longint      REJ_WIN           = 0;
localparam longint      REJ_SETTLE        = 2;
localparam logic [31:0] REJ_PE_CFG        = 32'h3004_0000 | 32'(REJ_SETTLE << 8) | 32'(REJ_WIN);
localparam int          REJ_LIMIT         = 2;
localparam logic [31:0] REJ_PE_LIMITS     = 32'h0014_0000 | REJ_LIMIT;
localparam int          REJ_VIN_MIN       = 256;
localparam logic [31:0] REJ_VIN_RANGE     = 32'h0FFF_0000 | REJ_VIN_MIN;
localparam longint      REJ_PERIOD        = 64'(BVR_PERIOD_CYCLES);
localparam longint      REJ_WINDOW        = 32 * (REJ_WIN + 1);
localparam longint      REJ_SPAN          = REJ_WINDOW + REJ_SETTLE;
localparam longint      REJ_RESULT        = 72;
localparam longint      REJ_START_LIMIT   = 200;
localparam longint      REJ_RERUN_LIMIT   = 3;
localparam longint      REJ_HALF          = 160;
localparam longint      REJ_COUNT_LAG     = 3;
localparam longint      REJ_CHECK_CNT     = 240;
localparam longint      REJ_FORCE_LEAD    = 20;
localparam longint      REJ_DROP_AFTER    = 80;
localparam longint      REJ_STATUS_CNT    = 280;
localparam longint      REJ_COUNT_READ    = 16;
localparam longint      REJ_W1_READ       = REJ_SETTLE + 4;
localparam logic [15:0] REJ_LFSR_SEED     = 16'hACE1;

// -----------------------------------------------------------------------------
// Monitor
// -----------------------------------------------------------------------------
bit          rej_on;
longint      rej_first_boundary;
longint      rej_boundary;
int          rej_accepts;
longint      rej_accept_cycle;
longint      rej_accept_boundary;
longint      rej_begin_cycle;
longint      rej_apply_b_cycle;
bit          rej_apply_b_order;
longint      rej_result_cycle;
bit          rej_result_flag;
longint      rej_iin_req_cycle;
longint      rej_iin_vld_cycle;
longint      rej_vin_low[$];
longint      rej_first_req[longint];
longint      rej_starts[$];
bit          rej_start_first[$];
bit          rej_start_order[$];
logic [11:0] rej_start_delta[$];
bit          rej_watch;
logic [47:0] rej_a_lh;
logic [47:0] rej_a_hl;
longint      rej_moved_cycle;

initial begin
  rej_on    = 1'b0;
  rej_watch = 1'b0;
end

function automatic longint rej_period_index(longint cycle);
  return (cycle - rej_first_boundary) / REJ_PERIOD;
endfunction

always @(posedge clk) begin
  if (rej_on && rst_n !== 1'b1) begin
    rej_first_boundary = -1;
    rej_accepts        = 0;
  end else if (rej_on) begin
    if (u_dut.bvr_dpwm_period === 1'b1) begin
      if (rej_first_boundary < 0) rej_first_boundary = cycle_count;
      rej_boundary = cycle_count;
    end

    // Input V and I ports
    if (rej_first_boundary >= 0 && bvr_vin_req_o === 1'b1 &&
        !rej_first_req.exists(rej_period_index(cycle_count)))
      rej_first_req[rej_period_index(cycle_count)] = longint'(u_dut.bvr_dpwm_cnt);
    if (bvr_iin_req_o === 1'b1) rej_iin_req_cycle = cycle_count;
    if (bvr_iin_vld_i === 1'b1) rej_iin_vld_cycle = cycle_count;
    if (bvr_vin_vld_i === 1'b1 && int'(bvr_vin_data_i) < REJ_VIN_MIN)
      rej_vin_low.push_back(cycle_count);

    // Optimizer and estimator
    if (u_dut.bvr_opt_group_start === 1'b1) begin
      rej_starts.push_back(cycle_count);
      rej_start_first.push_back(u_dut.bvr_opt_group_first);
      rej_start_order.push_back(u_dut.bvr_opt_group_order);
      rej_start_delta.push_back(u_dut.bvr_opt_group_delta);
      if (u_dut.bvr_pe_busy === 1'b0) begin
        rej_accepts++;
        rej_accept_cycle    = cycle_count;
        rej_accept_boundary = rej_boundary;
      end
    end
    if (u_dut.bvr_pe_group_begin === 1'b1) rej_begin_cycle = cycle_count;
    if (u_dut.bvr_pe_apply_b === 1'b1) begin
      rej_apply_b_cycle = cycle_count;
      rej_apply_b_order = u_dut.bvr_pe_order;
    end
    if (u_dut.bvr_pe_verdict_vld === 1'b1) begin
      rej_result_cycle = cycle_count;
      rej_result_flag  = u_dut.bvr_pe_group_flag;
    end

    // Live dead times against A
    if (rej_watch && rej_moved_cycle < 0 &&
        (u_dut.bvr_opt_dt_lh !== rej_a_lh || u_dut.bvr_opt_dt_hl !== rej_a_hl))
      rej_moved_cycle = cycle_count;
  end
end

// -----------------------------------------------------------------------------
// Steps
// -----------------------------------------------------------------------------
// Request offset of the input V and I channels in period p modulo 32
function automatic longint rej_request_cnt(longint period);
  longint p;
  p = period % 32;
  return (RAILS == 1) ? (5 * p) / 3 : (5 * p) / 4;
endfunction

// Lead-in LFSR after a number of accepted starts
function automatic logic [15:0] rej_lfsr(int accepts);
  logic [15:0] state;
  state = REJ_LFSR_SEED;
  for (int n = 0; n < 16 * accepts; n++)
    state = {state[0] ^ state[2] ^ state[3] ^ state[5], state[15:1]};
  return state;
endfunction

function automatic int rej_lead_bits();
  int bits;
  bits = 0;
  while ((64'd2 << bits) <= REJ_SPAN) bits++;
  return bits;
endfunction

task automatic rej_wait_cycle(longint cycle);
  while (cycle_count < cycle) @(negedge clk);
endtask

task automatic run_rej_group_begin(string name);
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] vin_before;
  logic [31:0] iin_before;
  logic [31:0] vin_after;
  logic [31:0] iin_after;
  longint      limit;
  longint      accept_boundary;
  longint      begin_due;
  longint      last_before;
  longint      request;
  longint      w2_boundary;
  longint      w4_end;
  longint      result_seen;
  longint      rerun;
  longint      period;
  longint      lead;
  longint      offset;
  longint      stale;
  int          first;
  int          low_before;

  // Short windows with a settle, two rejects allowed per window
  rej_on             = 1'b1;
  rej_begin_cycle    = -1;
  rej_apply_b_cycle  = -1;
  rej_result_cycle   = -1;
  rej_iin_req_cycle  = -1;
  rej_iin_vld_cycle  = -1;
  rej_moved_cycle    = -1;
  rej_vin_low.delete();
  rej_first_req.delete();
  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_PE_CFG, REJ_PE_CFG);
  apb_write(BVR_REG_PE_LIMITS, REJ_PE_LIMITS);
  apb_write(BVR_REG_OPT_SETTLE, REJ_OPT_SETTLE);
  apb_write(BVR_REG_FE_RANGE + 12'(4 * BVR_FE_CH_VIN), REJ_VIN_RANGE);
  set_load(0, REJ_LOAD_AMPS);
  start_rail(0, REJ_MV);

  // First group of the first decision
  apb_write(BVR_REG_OPT_CTRL, REJ_OPT_CTRL);
  limit = cycle_count + REJ_START_LIMIT * REJ_PERIOD;
  while (rej_accepts == 0) begin
    @(negedge clk);
    if (cycle_count > limit)
      tb_fail($sformatf("%s: no group start within %0d periods", name, REJ_START_LIMIT));
  end
  rej_a_lh        = u_dut.bvr_opt_dt_lh;
  rej_a_hl        = u_dut.bvr_opt_dt_hl;
  rej_watch       = 1'b1;
  first           = rej_starts.size() - 1;
  accept_boundary = rej_accept_boundary;
  lead            = longint'(rej_lfsr(rej_accepts)) & ((64'd1 << rej_lead_bits()) - 1);
  begin_due       = accept_boundary + longint'(lead + 1) * REJ_PERIOD;
  last_before     = begin_due - REJ_PERIOD;
  offset          = rej_request_cnt(rej_period_index(last_before));
  stale           = REJ_HALF - offset - REJ_COUNT_LAG;
  $display("[%0d] %s: accept %0d cycles after its boundary, lead-in %0d, begin due at cycle %0d, input requests at count %0d and %0d before it",
           cycle_count, name, rej_accept_cycle - accept_boundary, lead, begin_due, offset,
           offset + REJ_HALF);
  if (lead < 1)
    tb_fail($sformatf("%s: set-up missed, lead-in %0d leaves no period to set the stale timeout",
                      name, lead));
  if (rej_period_index(begin_due) % REJ_WINDOW == 0)
    tb_fail($sformatf("%s: set-up missed, a monitor window closes at the group begin", name));
  tb_check(rej_start_first[first] && rej_start_order[first] == 1'b0 &&
           rej_start_delta[first] != 12'd0,
           $sformatf("%s: first start first %0d, order %0d, delta %0d, expected a first order-0 group with B apart from A",
                     name, rej_start_first[first], rej_start_order[first],
                     $signed(rej_start_delta[first])));

  // Request offsets checked on the accept period
  rej_wait_cycle(accept_boundary + REJ_CHECK_CNT);
  period = rej_period_index(accept_boundary);
  if (!rej_first_req.exists(period) || rej_first_req[period] != rej_request_cnt(period))
    tb_fail($sformatf("%s: set-up missed, input request of period %0d at count %0d, expected %0d",
                      name, period % 32,
                      rej_first_req.exists(period) ? rej_first_req[period] : -1,
                      rej_request_cnt(period)));

  // Stale timeout that ends the last input-current conversion 3 cycles
  // before the begin, so that its reject is counted in the begin cycle.
  // Answered samples arrive by count 227 of a period, so only a stale
  // conversion can be counted in a boundary cycle.
  apb_read(BVR_REG_FE_CHAN + 12'(4 * BVR_FE_CH_IIN), data);
  data[BVR_FE_STALE_LSB+:8] = 8'(stale);
  apb_write(BVR_REG_FE_CHAN + 12'(4 * BVR_FE_CH_IIN), data);
  apb_read(BVR_REG_REJ_CNT + 12'(4 * BVR_FE_CH_VIN), vin_before);
  apb_read(BVR_REG_REJ_CNT + 12'(4 * BVR_FE_CH_IIN), iin_before);
  if (cycle_count >= last_before - REJ_FORCE_LEAD)
    tb_fail($sformatf("%s: set-up missed, stale timeout written at cycle %0d, too late for cycle %0d",
                      name, cycle_count, last_before));

  // Both input-voltage samples of the last period out of range
  rej_wait_cycle(last_before - REJ_FORCE_LEAD);
  low_before = rej_vin_low.size();
  u_vi_adc.force_code(0, 0, REJ_LIMIT);

  // Its second input-current conversion left unanswered
  rej_wait_cycle(last_before + offset + REJ_DROP_AFTER);
  period = rej_period_index(last_before);
  if (!rej_first_req.exists(period) || rej_first_req[period] != offset)
    tb_fail($sformatf("%s: set-up missed, input request of the last period at count %0d, expected %0d",
                      name, rej_first_req.exists(period) ? rej_first_req[period] : -1, offset));
  u_vi_adc.no_answer[1] = 1'b1;
  rej_wait_cycle(last_before + offset + REJ_HALF + REJ_DROP_AFTER);
  u_vi_adc.no_answer[1] = 1'b0;
  request = rej_iin_req_cycle;
  if (request != last_before + offset + REJ_HALF)
    tb_fail($sformatf("%s: set-up missed, last input-current request at cycle %0d, expected %0d",
                      name, request, last_before + offset + REJ_HALF));
  if (rej_vin_low.size() != low_before + REJ_LIMIT ||
      rej_vin_low[rej_vin_low.size()-1] != request + longint'(u_vi_adc.latency[0]))
    tb_fail($sformatf("%s: set-up missed, %0d input-voltage codes below %0d in the last period, expected %0d",
                      name, rej_vin_low.size() - low_before, REJ_VIN_MIN, REJ_LIMIT));

  // Monitor window clean at the limit, still in the lead-in
  rej_wait_cycle(last_before + REJ_STATUS_CNT);
  apb_read(BVR_REG_PE_STATUS, status);
  if (status[BVR_PE_WIN_FLAG] || !status[BVR_PE_LEAD] || cycle_count >= begin_due)
    tb_fail($sformatf("%s: set-up missed, PE_STATUS 0x%08h at cycle %0d before the begin, expected the window clean in the lead-in",
                      name, status, cycle_count));

  // Group begin and the stale reject counted in its cycle
  limit = begin_due + REJ_PERIOD;
  while (rej_begin_cycle < rej_accept_cycle) begin
    @(negedge clk);
    if (cycle_count > limit) tb_fail($sformatf("%s: no group begin by cycle %0d", name, limit));
  end
  if (rej_begin_cycle != begin_due)
    tb_fail($sformatf("%s: set-up missed, group began at cycle %0d, expected %0d", name,
                      rej_begin_cycle, begin_due));
  if (rej_iin_vld_cycle > request || request + stale + REJ_COUNT_LAG != rej_begin_cycle)
    tb_fail($sformatf("%s: set-up missed, input-current request at %0d, answer at %0d, stale %0d, begin at %0d",
                      name, request, rej_iin_vld_cycle, stale, rej_begin_cycle));
  rej_wait_cycle(begin_due + REJ_COUNT_READ);
  apb_read(BVR_REG_REJ_CNT + 12'(4 * BVR_FE_CH_VIN), vin_after);
  apb_read(BVR_REG_REJ_CNT + 12'(4 * BVR_FE_CH_IIN), iin_after);
  $display("[%0d] %s: group begin at cycle %0d, input-current request %0d cycles before it with STALE %0d, REJ_CNT input V +%0d, input I +%0d",
           cycle_count, name, rej_begin_cycle, rej_begin_cycle - request, stale,
           vin_after - vin_before, iin_after - iin_before);
  if (vin_after - vin_before != 32'(REJ_LIMIT) || iin_after - iin_before != 32'd1)
    tb_fail($sformatf("%s: set-up missed, REJ_CNT input V +%0d and input I +%0d, expected +%0d and +1",
                      name, vin_after - vin_before, iin_after - iin_before, REJ_LIMIT));

  // W1 flagged
  rej_wait_cycle(begin_due + REJ_W1_READ * REJ_PERIOD);
  apb_read(BVR_REG_PE_STATUS, status);
  $display("RESULT %s: PE_STATUS 0x%08h in W1", name, status);
  tb_check(status[BVR_PE_BUSY] && !status[BVR_PE_LEAD] && status[BVR_PE_WIN_FLAG],
           $sformatf("%s: PE_STATUS 0x%08h in W1, expected busy with the current window flagged",
                     name, status));

  // B withheld at the start of W2
  w2_boundary = begin_due + REJ_SPAN * REJ_PERIOD;
  rej_wait_cycle(w2_boundary + 8);
  tb_check(rej_apply_b_cycle == w2_boundary && rej_apply_b_order == 1'b0,
           $sformatf("%s: apply B at cycle %0d order %0d, expected order 0 at cycle %0d", name,
                     rej_apply_b_cycle, rej_apply_b_order, w2_boundary));
  tb_check(rej_moved_cycle < 0,
           $sformatf("%s: dead times left A at cycle %0d, %0d cycles after W2 began", name,
                     rej_moved_cycle, rej_moved_cycle - w2_boundary));

  // Group result
  w4_end = begin_due + 4 * REJ_SPAN * REJ_PERIOD;
  limit  = w4_end + REJ_RESULT + REJ_PERIOD;
  while (rej_result_cycle < begin_due) begin
    @(negedge clk);
    if (cycle_count > limit) tb_fail($sformatf("%s: no group result by cycle %0d", name, limit));
  end
  result_seen = rej_result_cycle;
  rej_watch   = 1'b0;
  $display("RESULT %s: group result %0d cycles after W4, flag %0d, dead times %s", name,
           result_seen - w4_end, rej_result_flag, (rej_moved_cycle < 0) ? "at A" : "moved");
  tb_check(result_seen == w4_end + REJ_RESULT,
           $sformatf("%s: group result at cycle %0d, expected %0d", name, result_seen,
                     w4_end + REJ_RESULT));
  tb_check(rej_result_flag, $sformatf("%s: group reported clean", name));
  tb_check(rej_moved_cycle < 0,
           $sformatf("%s: dead times left A at cycle %0d while the group ran", name,
                     rej_moved_cycle));
  wait_cycles(4);
  apb_read(BVR_REG_PE_STATUS, status);
  tb_check(status[BVR_PE_GROUP_FLAG],
           $sformatf("%s: PE_STATUS 0x%08h after the result, last group not flagged", name,
                     status));

  // Rerun of the flagged group
  limit = result_seen + REJ_RERUN_LIMIT * REJ_PERIOD;
  while (rej_starts.size() == first + 1 && cycle_count <= limit) @(negedge clk);
  if (rej_starts.size() == first + 1) begin
    tb_check(1'b0, $sformatf("%s: no start within %0d periods of the flagged result", name,
                             REJ_RERUN_LIMIT));
  end else begin
    rerun = rej_starts[first+1];
    tb_check(!rej_start_first[first+1] && rej_start_order[first+1] == 1'b0 &&
             rej_start_delta[first+1] == rej_start_delta[first],
             $sformatf("%s: start at cycle %0d first %0d order %0d delta %0d, expected a rerun of the order-0 group",
                       name, rerun, rej_start_first[first+1], rej_start_order[first+1],
                       $signed(rej_start_delta[first+1])));
  end
  rej_on = 1'b0;
  check_no_fault(0, name);
endtask

task automatic test_rej_group_begin();
  run_rej_group_begin("rej_group_begin");
endtask

task automatic test_rej_group_begin_two();
  run_rej_group_begin("rej_group_begin_two");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_rej_begin_6p_tests
  `BVR_TEST(rej_group_begin)
end

if (RAILS == 2) begin : g_rej_begin_4p2_tests
  `BVR_TEST(rej_group_begin_two)
end
