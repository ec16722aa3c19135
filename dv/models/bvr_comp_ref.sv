// =============================================================================
// bvr_comp_ref.sv : bit-exact error-to-duty reference model
// =============================================================================

`timescale 1ps / 1ps

// Model state is updated in step order within each clock, so blocking
// assignments in clocked processes are intended.
/* verilator lint_off BLKSEQ */

// Register images keep whole words although only some fields are modelled.
/* verilator lint_off UNUSEDSIGNAL */

module bvr_comp_ref #(
    parameter int RAILS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    RAILS-1:0] bvr_err_req_o,
    input logic [    RAILS-1:0] bvr_err_vld_i,
    input logic [  RAILS*8-1:0] bvr_err_data_i,
    input logic                 bvr_psel_i,
    input logic                 bvr_penable_i,
    input logic                 bvr_pwrite_i,
    input logic [         11:0] bvr_paddr_i,
    input logic [         31:0] bvr_pwdata_i,
    input logic [          3:0] bvr_pstrb_i,
    input logic                 bvr_pready_o,
    input logic                 bvr_pslverr_o,
    input logic                 bvr_dpwm_period,
    input logic [  RAILS*2-1:0] bvr_seq_state,
    input logic [  RAILS*3-1:0] bvr_seq_nactive,
    input logic [ RAILS*14-1:0] bvr_comp_duty,
    input logic [    RAILS-1:0] bvr_comp_duty_vld,
    input logic [    RAILS-1:0] bvr_seq_preset,
    input logic [ RAILS*14-1:0] bvr_seq_preset_duty
);

`include "bvr_regmap.vh"
`include "bvr_coef_reset.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int MaxLatency = 24;
  localparam longint EdgeSlack = 4;
  localparam longint DutyGrace = 32;
  localparam logic [1:0] StateSoftStart = 2'd1;
  localparam logic [1:0] StateRegulate = 2'd2;

  typedef struct {
    longint coef[6];
    int     shift;
  } bank_t;

  typedef struct {
    longint err;
    longint in_cycle;
    bit     at_edge;
  } sample_t;

  // Filter state under one assumption about when a commit took effect. After
  // a preset the first update takes its partial sum from preset_sum.
  typedef struct {
    longint e_hist[3];
    longint u_hist[3];
    bank_t  bank;
    bit     switched;
    bit     preset;
    longint preset_sum;
  } hyp_t;

  // ---------------------------------------------------------------------------
  // Register images
  // ---------------------------------------------------------------------------
  // Shadow images follow completed APB writes, live images follow the period
  // boundary, as seen by software.
  logic [31:0] clamp_shadow;
  logic [31:0] clamp_live;
  logic [31:0] range_shadow[2];
  logic [31:0] range_live[2];
  logic [31:0] cfg_shadow[2];
  logic [31:0] cfg_live[2];
  logic [31:0] soft_shadow;
  logic [31:0] soft_live;
  logic [31:0] bank_reg     [2][4];
  bank_t       live_bank    [2];
  int          commit_state [2];
  int          armed_outputs[2];

  // ---------------------------------------------------------------------------
  // Rail model state
  // ---------------------------------------------------------------------------
  sample_t     pending      [2][$];
  hyp_t        hyps         [2][$];
  bit          req_open     [2];
  longint      req_cycle    [2];
  longint      last_good    [2];
  longint      raw_last     [2];
  int          raw_run      [2];
  longint      med_hist     [2][3];
  bit          running_q    [2];
  longint      idle_since   [2];
  longint      run_since    [2];

  // Visible to tests
  bit          enabled;
  int          checked_cnt;
  int          max_latency;
  int          bank_switches;

  longint      cycle_q;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int full_of(input int rail);
    if (RAILS == 1) return 6;
    return (rail == 1) ? 2 : 4;
  endfunction

  // K = round(16 * N_full / N_active), and a third of that with one phase
  function automatic longint k_of(input int rail, input int nact);
    int nfull;
    int count;
    int k;
    nfull = full_of(rail);
    count = (nact < 1 || nact > nfull) ? nfull : nact;
    k     = (32 * nfull + count) / (2 * count);
    if (count == 1) k = (32 * nfull + 3) / 6;
    return longint'(k);
  endfunction

  function automatic longint sext16(input logic [15:0] value);
    return longint'($signed(value));
  endfunction

  // Reset bank of the rail's full phase count, as register words
  function automatic logic [31:0] reset_word(input int rail, input int word);
    logic [BVR_RST_BANK_W-1:0] bank;
    bank = (RAILS == 1) ? BVR_RST_BANK_6P : (rail == 0) ? BVR_RST_BANK_4P : BVR_RST_BANK_2P;
    if (word == 3) return {27'd0, bank[96+:5]};
    return bank[word*32+:32];
  endfunction

  function automatic bank_t reset_bank(input int rail);
    bank_t b;
    for (int i = 0; i < 6; i++) b.coef[i] = sext16(16'(reset_word(rail, i / 2) >> (16 * (i % 2))));
    b.shift = int'(reset_word(rail, 3));
    return b;
  endfunction

  function automatic bank_t shadow_bank(input int rail);
    bank_t b;
    b.coef[0] = sext16(bank_reg[rail][0][15:0]);
    b.coef[1] = sext16(bank_reg[rail][0][31:16]);
    b.coef[2] = sext16(bank_reg[rail][1][15:0]);
    b.coef[3] = sext16(bank_reg[rail][1][31:16]);
    b.coef[4] = sext16(bank_reg[rail][2][15:0]);
    b.coef[5] = sext16(bank_reg[rail][2][31:16]);
    b.shift   = int'(bank_reg[rail][3][4:0]);
    return b;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
    return value;
  endfunction

  // One filter step, returning the clamped output and the advanced state
  function automatic longint step(input hyp_t h, input longint e_now, output hyp_t next);
    longint acc;
    longint umin;
    longint umax;
    if (h.preset)
      acc = h.bank.coef[0] * e_now + h.preset_sum;
    else
      acc = h.bank.coef[0] * e_now + h.bank.coef[1] * h.e_hist[0] + h.bank.coef[2] * h.e_hist[1] +
            h.bank.coef[3] * h.u_hist[0] + h.bank.coef[4] * h.u_hist[1] +
            h.bank.coef[5] * h.u_hist[2];
    acc  = acc >>> h.bank.shift;
    umin = longint'(clamp_live[13:0]) * 256;
    umax = longint'(clamp_live[29:16]) * 256;
    if (acc > umax) acc = umax;
    if (acc < umin) acc = umin;
    next           = h;
    next.preset    = 1'b0;
    next.e_hist[2] = h.e_hist[1];
    next.e_hist[1] = h.e_hist[0];
    next.e_hist[0] = e_now;
    next.u_hist[2] = h.u_hist[1];
    next.u_hist[1] = h.u_hist[0];
    next.u_hist[0] = acc;
    return acc;
  endfunction

  function automatic bit same_hyp(input hyp_t a, input hyp_t b);
    if (a.switched != b.switched || a.bank.shift != b.bank.shift) return 1'b0;
    if (a.preset != b.preset || (a.preset && a.preset_sum != b.preset_sum)) return 1'b0;
    for (int i = 0; i < 3; i++)
      if (a.e_hist[i] != b.e_hist[i] || a.u_hist[i] != b.u_hist[i]) return 1'b0;
    for (int i = 0; i < 6; i++) if (a.bank.coef[i] != b.bank.coef[i]) return 1'b0;
    return 1'b1;
  endfunction

  // History to zero, keeping the live bank of the surviving assumption
  function automatic void clear_rail(input int rail);
    hyp_t h;
    while (pending[rail].size() > 0 && cycle_q - pending[rail][0].in_cycle > EdgeSlack)
      void'(pending[rail].pop_front());
    h.bank = live_bank[rail];
    if (hyps[rail].size() > 0) h.bank = hyps[rail][0].bank;
    for (int i = 0; i < 3; i++) begin
      h.e_hist[i] = 0;
      h.u_hist[i] = 0;
    end
    h.switched   = 1'b0;
    h.preset     = 1'b0;
    h.preset_sum = 0;
    hyps[rail].delete();
    hyps[rail].push_back(h);
  endfunction

  // Preset at the start of running: the clamped duty fills the output
  // history and the first partial sum is that value times 2^SHIFT
  function automatic void preset_rail(input int rail, input longint duty);
    longint umin;
    longint umax;
    longint u0;
    umin = longint'(clamp_live[13:0]);
    umax = longint'(clamp_live[29:16]);
    u0   = duty;
    if (u0 < umin) u0 = umin;
    else if (u0 > umax) u0 = umax;
    u0 = u0 * 256;
    foreach (hyps[rail][i]) begin
      for (int k = 0; k < 3; k++) begin
        hyps[rail][i].e_hist[k] = 0;
        hyps[rail][i].u_hist[k] = u0;
      end
      hyps[rail][i].preset     = 1'b1;
      hyps[rail][i].preset_sum = u0 <<< hyps[rail][i].bank.shift;
    end
    if (trace) $display("[%0d] bvr_comp_ref: rail %0d preset duty %0d", cycle_q, rail, u0 >>> 8);
  endfunction

  // Front end with the live error-channel configuration
  function automatic void front_end(input int rail, input bit stale, input longint raw,
                                    input int nact, input bit reduced);
    longint code;
    longint lo;
    longint hi;
    int     stuck;
    bit     reject;
    sample_t s;

    lo     = longint'($signed(range_live[rail][7:0]));
    hi     = longint'($signed(range_live[rail][23:16]));
    stuck  = int'(cfg_live[rail][15:8]);
    reject = stale;
    if (!stale) begin
      raw_run[rail]  = (raw == raw_last[rail]) ? raw_run[rail] + 1 : 1;
      raw_last[rail] = raw;
      if (stuck != 0 && raw_run[rail] >= stuck) reject = 1'b1;
      if (raw < lo || raw > hi) reject = 1'b1;
    end

    if (reject) begin
      code = last_good[rail];
    end else if (cfg_live[rail][0]) begin
      longint a;
      longint b;
      longint c;
      med_hist[rail][2] = med_hist[rail][1];
      med_hist[rail][1] = med_hist[rail][0];
      med_hist[rail][0] = raw;
      a = med_hist[rail][0];
      b = med_hist[rail][1];
      c = med_hist[rail][2];
      code = (a > b) ? ((b > c) ? b : ((a > c) ? c : a)) : ((a > c) ? a : ((b > c) ? c : b));
      last_good[rail] = code;
    end else begin
      code = raw;
      last_good[rail] = code;
    end

    // A sample that reaches the port next to the start of running may or may
    // not be taken, so it is dropped quietly if no update follows it.
    // The error is shifted right by SOFT_SHIFT while the rail is not regulating
    s.err      = code * k_of(rail, nact);
    if (reduced) s.err = s.err >>> soft_live[26:24];
    s.in_cycle = cycle_q;
    s.at_edge  = !running_q[rail] || (cycle_q - run_since[rail] < EdgeSlack);
    pending[rail].push_back(s);
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  bit trace;
  initial begin
    enabled = $test$plusargs("COMP_REF");
    trace   = $test$plusargs("COMP_REF_TRACE");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_q       = 0;
      checked_cnt   = 0;
      max_latency   = 0;
      bank_switches = 0;
      clamp_shadow  = {2'b00, BVR_RST_UMAX, 2'b00, BVR_RST_UMIN};
      clamp_live    = clamp_shadow;
      range_shadow  = '{2{BVR_RESET_FE_ERR_RANGE}};
      range_live    = range_shadow;
      cfg_shadow    = '{2{BVR_RESET_FE_ERR_CHAN}};
      cfg_live      = cfg_shadow;
      soft_shadow   = BVR_RESET_FE_ERR_CFG;
      soft_live     = soft_shadow;
      for (int r = 0; r < 2; r++) begin
        live_bank[r]     = reset_bank(r);
        hyps[r].delete();
        pending[r].delete();
        for (int i = 0; i < 4; i++) bank_reg[r][i] = reset_word(r, i);
        commit_state[r]  = 0;
        armed_outputs[r] = 0;
        req_open[r]      = 1'b0;
        last_good[r]     = 0;
        raw_last[r]      = 0;
        raw_run[r]       = 0;
        running_q[r]     = 1'b0;
        idle_since[r]    = 0;
        run_since[r]     = 0;
        for (int i = 0; i < 3; i++) med_hist[r][i] = 0;
        clear_rail(r);
      end
    end else begin
      cycle_q++;

      // Period boundary: live copies and commit arming
      if (bvr_dpwm_period) begin
        clamp_live = clamp_shadow;
        range_live = range_shadow;
        cfg_live   = cfg_shadow;
        soft_live  = soft_shadow;
        for (int r = 0; r < RAILS; r++)
          if (commit_state[r] == 1) begin
            commit_state[r]  = 2;
            armed_outputs[r] = 0;
          end
      end

      // APB write snoop
      if (bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i && !bvr_pslverr_o) begin
        if (bvr_paddr_i == BVR_REG_COMP_CLAMP)
          clamp_shadow = merge(clamp_shadow, bvr_pwdata_i, bvr_pstrb_i);
        if (bvr_paddr_i == BVR_REG_FE_ERR_CFG)
          soft_shadow = merge(soft_shadow, bvr_pwdata_i, bvr_pstrb_i);
        for (int r = 0; r < RAILS; r++) begin
          if (bvr_paddr_i == BVR_REG_FE_RANGE + 12'(4 * r))
            range_shadow[r] = merge(range_shadow[r], bvr_pwdata_i, bvr_pstrb_i);
          if (bvr_paddr_i == BVR_REG_FE_CHAN + 12'(4 * r))
            cfg_shadow[r] = merge(cfg_shadow[r], bvr_pwdata_i, bvr_pstrb_i);
        end
        if (bvr_paddr_i == BVR_REG_COMMIT && bvr_pstrb_i[0])
          for (int r = 0; r < RAILS; r++)
            if (bvr_pwdata_i[r] && commit_state[r] == 0) commit_state[r] = 1;
        for (int r = 0; r < RAILS; r++)
          for (int i = 0; i < 4; i++)
            if (bvr_paddr_i == BVR_REG_RAIL_BASE + BVR_REG_RAIL_STRIDE * r[11:0] +
                               BVR_RREG_COEF01 + 12'(4 * i))
            begin
              bank_reg[r][i] = merge(bank_reg[r][i], bvr_pwdata_i, bvr_pstrb_i);
              if (trace) $display("[%0d] bvr_comp_ref: rail %0d bank word %0d = 0x%08h", cycle_q, r, i, bank_reg[r][i]);
            end
      end

      for (int r = 0; r < RAILS; r++) begin
        logic [1:0] state;
        bit         running;
        int         nact;

        state   = bvr_seq_state[r*2+:2];
        running = (state == StateSoftStart) || (state == StateRegulate);
        nact    = int'(bvr_seq_nactive[r*3+:3]);
        if (!running) begin
          if (running_q[r]) idle_since[r] = cycle_q;
          clear_rail(r);
        end else if (!running_q[r]) begin
          run_since[r] = cycle_q;
        end
        if (running && bvr_seq_preset[r]) preset_rail(r, longint'(bvr_seq_preset_duty[r*14+:14]));
        running_q[r] = running;

        // Samples that never produced an update
        while (pending[r].size() > 0 && cycle_q - pending[r][0].in_cycle > longint'(MaxLatency)) begin
          if (!pending[r][0].at_edge && enabled)
            $error("bvr_comp_ref: rail %0d error sample at cycle %0d gave no duty update", r,
                   pending[r][0].in_cycle);
          void'(pending[r].pop_front());
        end

        // Error channel requests, results and stale timeouts
        if (req_open[r] && (bvr_err_req_o[r] || cycle_q - req_cycle[r] > longint'(cfg_live[r][23:16]))) begin
          req_open[r] = 1'b0;
          front_end(r, 1'b1, 0, nact, state != StateRegulate);
        end
        if (bvr_err_vld_i[r] && req_open[r]) begin
          req_open[r] = 1'b0;
          front_end(r, 1'b0, longint'($signed(bvr_err_data_i[r*8+:8])), nact,
                    state != StateRegulate);
        end
        if (bvr_err_req_o[r]) begin
          req_open[r]  = 1'b1;
          req_cycle[r] = cycle_q;
        end

        // Duty updates
        if (enabled && bvr_comp_duty_vld[r] && running) begin
          if (pending[r].size() == 0) begin
            $error("bvr_comp_ref: rail %0d duty update with no error sample", r);
          end else begin
            sample_t s;
            longint  seen;
            int      latency;

            s       = pending[r].pop_front();
            latency = int'(cycle_q - s.in_cycle);
            if (latency > max_latency) max_latency = latency;
            if (latency > MaxLatency)
              $error("bvr_comp_ref: rail %0d error-to-duty latency %0d cycles", r, latency);

            seen = longint'(bvr_comp_duty[r*14+:14]);
            begin
              hyp_t   kept[$];
              hyp_t   next;
              hyp_t   alt;
              longint u;
              bit     any_old;

              // Every assumption that predicts the duty seen survives
              kept.delete();
              foreach (hyps[r][i]) begin
                u = step(hyps[r][i], s.err, next);
                if ((u >>> 8) == seen) kept.push_back(next);
                if (commit_state[r] == 2 && !hyps[r][i].switched) begin
                  alt          = hyps[r][i];
                  alt.bank     = shadow_bank(r);
                  alt.switched = 1'b1;
                  // A running rail copies a bank only after an update, so a
                  // switch ahead of the first update after a preset was made
                  // while the rail was stopped, and the preset took its SHIFT.
                  if (alt.preset) alt.preset_sum = alt.u_hist[0] <<< alt.bank.shift;
                  u = step(alt, s.err, next);
                  if ((u >>> 8) == seen) kept.push_back(next);
                end
              end
              if (trace)
                $display("[%0d] bvr_comp_ref: rail %0d e %0d duty %0d, %0d of %0d assumptions hold",
                         cycle_q, r, s.err, seen, kept.size(), hyps[r].size());

              if (kept.size() == 0) begin
                u = step(hyps[r][0], s.err, next);
                $error("bvr_comp_ref: rail %0d duty %0d, expected %0d (e %0d)", r, seen, u >>> 8,
                       s.err);
                kept.push_back(next);
              end

              // A commit must be live by the second update after the boundary
              if (commit_state[r] == 2) begin
                armed_outputs[r]++;
                any_old = 1'b0;
                foreach (kept[i]) if (!kept[i].switched) any_old = 1'b1;
                if (any_old && armed_outputs[r] >= 2) begin
                  hyp_t moved[$];
                  moved.delete();
                  foreach (kept[i]) if (kept[i].switched) moved.push_back(kept[i]);
                  if (moved.size() == 0)
                    $error("bvr_comp_ref: rail %0d committed bank not live two updates after the boundary", r);
                  else kept = moved;
                  any_old = (moved.size() == 0);
                end
                if (!any_old) begin
                  commit_state[r] = 0;
                  bank_switches++;
                  foreach (kept[i]) kept[i].switched = 1'b0;
                end
              end

              // Merge identical assumptions
              hyps[r].delete();
              foreach (kept[i]) begin
                bit dup;
                dup = 1'b0;
                foreach (hyps[r][j]) if (same_hyp(hyps[r][j], kept[i])) dup = 1'b1;
                if (!dup) hyps[r].push_back(kept[i]);
              end
            end
            checked_cnt++;
          end
        end

        // Idle rail holds a zero duty
        if (enabled && !running && cycle_q - idle_since[r] > DutyGrace &&
            bvr_comp_duty[r*14+:14] != '0)
          $error("bvr_comp_ref: rail %0d not running but duty %0d", r, bvr_comp_duty[r*14+:14]);
      end
    end
  end

endmodule
