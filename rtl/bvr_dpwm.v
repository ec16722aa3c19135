// =============================================================================
// bvr_dpwm.v : hybrid DPWM, counter, offsets and edge schedulers
// =============================================================================

module bvr_dpwm #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    // Commands
    input wire [RAILS*14-1:0] bvr_comp_duty_i,
    input wire [        59:0] bvr_prot_trim_i,
    input wire [        47:0] bvr_opt_dt_lh_i,
    input wire [        47:0] bvr_opt_dt_hl_i,
    input wire [        47:0] bvr_opt_floor_lh_i,
    input wire [        47:0] bvr_opt_floor_hl_i,
    input wire [         5:0] bvr_seq_phase_on_i,
    input wire [   RAILS-1:0] bvr_seq_all_off_i,
    input wire [   RAILS-1:0] bvr_seq_crowbar_i,
    input wire [         5:0] bvr_prot_oc_cut_i,

    // Configuration
    input wire [7:0] bvr_regs_min_pulse_i,
    input wire [7:0] bvr_regs_err_adv_i,
    input wire [7:0] bvr_regs_iph_lead_i,

    // Time base
    output wire       bvr_dpwm_period_o,
    output wire [8:0] bvr_dpwm_cnt_o,

    // Gates and fine codes
    output wire [ 5:0] bvr_dpwm_gate_hs_o,
    output wire [ 5:0] bvr_dpwm_gate_ls_o,
    output wire [29:0] bvr_dpwm_fine_hs_o,
    output wire [29:0] bvr_dpwm_fine_ls_o,

    // Sample requests
    output wire [RAILS-1:0] bvr_dpwm_err_req_o,
    output wire [      5:0] bvr_dpwm_iph_req_o,
    output wire [      5:0] bvr_dpwm_iph_pre_o,
    output wire             bvr_dpwm_vi_req_o,

    // Phase events
    output wire [ 5:0] bvr_dpwm_start_o,
    output wire [ 5:0] bvr_dpwm_latch_o,
    output wire [17:0] bvr_dpwm_state_o
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer L_LATCH = 5;
  localparam integer VI_SPACE = 160;
  localparam integer VI_STEP = (RAILS == 1) ? 1707 : 1280;
  localparam integer VI_ACC_W = 16;
  localparam integer VI_UPDATE = 300;
  localparam integer WALK_W = 5;
  localparam integer NFULL_0 = (RAILS == 1) ? 6 : 4;
  localparam integer NFULL_1 = 2;
  localparam integer ERR_SPACE = 40;
  localparam integer SPACE_W = 6;
  localparam [BVR_CNT_W-1:0] LAST_CNT = BVR_PERIOD_CYCLES[BVR_CNT_W-1:0] - 1'b1;
  localparam [BVR_CNT_W:0] PERIOD_CNT = BVR_PERIOD_CYCLES[BVR_CNT_W:0];
  localparam [BVR_CNT_W:0] LATCH_LEAD = L_LATCH[BVR_CNT_W:0];

  // Offset in ticks of rank r out of n active phases, round(r * 10240 / n)
  function automatic [BVR_TICK_W-1:0] offset_ticks;
    input [2:0] n;
    input [2:0] r;
    begin
      case ({
        n, r
      })
        {3'd2, 3'd1} : offset_ticks = 14'd5120;
        {3'd3, 3'd1} : offset_ticks = 14'd3413;
        {3'd3, 3'd2} : offset_ticks = 14'd6827;
        {3'd4, 3'd1} : offset_ticks = 14'd2560;
        {3'd4, 3'd2} : offset_ticks = 14'd5120;
        {3'd4, 3'd3} : offset_ticks = 14'd7680;
        {3'd5, 3'd1} : offset_ticks = 14'd2048;
        {3'd5, 3'd2} : offset_ticks = 14'd4096;
        {3'd5, 3'd3} : offset_ticks = 14'd6144;
        {3'd5, 3'd4} : offset_ticks = 14'd8192;
        {3'd6, 3'd1} : offset_ticks = 14'd1707;
        {3'd6, 3'd2} : offset_ticks = 14'd3413;
        {3'd6, 3'd3} : offset_ticks = 14'd5120;
        {3'd6, 3'd4} : offset_ticks = 14'd6827;
        {3'd6, 3'd5} : offset_ticks = 14'd8533;
        default:       offset_ticks = 14'd0;
      endcase
    end
  endfunction

  function automatic integer rail_of;
    input integer phase;
    begin
      rail_of = ((RAILS == 2) && (phase >= 4)) ? 1 : 0;
    end
  endfunction

  // Start cycle of error slot s, coarse part of the offset at the full count
  function automatic [BVR_CNT_W-1:0] slot_cycle;
    input rail;
    input [2:0] slot;
    begin
      case ({
        RAILS == 2, rail, slot
      })
        {1'b0, 1'b0, 3'd1} : slot_cycle = 9'd53;
        {1'b0, 1'b0, 3'd2} : slot_cycle = 9'd106;
        {1'b0, 1'b0, 3'd3} : slot_cycle = 9'd160;
        {1'b0, 1'b0, 3'd4} : slot_cycle = 9'd213;
        {1'b0, 1'b0, 3'd5} : slot_cycle = 9'd266;
        {1'b1, 1'b0, 3'd1} : slot_cycle = 9'd80;
        {1'b1, 1'b0, 3'd2} : slot_cycle = 9'd160;
        {1'b1, 1'b0, 3'd3} : slot_cycle = 9'd240;
        {1'b1, 1'b1, 3'd0} : slot_cycle = 9'd40;
        {1'b1, 1'b1, 3'd1} : slot_cycle = 9'd200;
        default:             slot_cycle = 9'd0;
      endcase
    end
  endfunction

  // Cycles from the start of slot s to the start of the rail's next slot
  function automatic [BVR_CNT_W-1:0] slot_gap;
    input rail;
    input [2:0] slot;
    input [2:0] last;
    begin
      if (slot == last)
        slot_gap = PERIOD_CNT[BVR_CNT_W-1:0] + slot_cycle(rail, 3'd0) - slot_cycle(rail, slot);
      else slot_gap = slot_cycle(rail, slot + 3'd1) - slot_cycle(rail, slot);
    end
  endfunction

  // First slot that starts later than the reset ERR_ADV after the boundary
  function automatic [2:0] first_slot;
    input rail;
    input [2:0] last;
    reg [2:0] slot;
    reg       found;
    begin
      first_slot = 3'd0;
      found      = 1'b0;
      for (slot = 3'd0; slot <= last; slot = slot + 3'd1) begin
        if (!found && slot_cycle(rail, slot) > {1'b0, BVR_RST_ERR_ADV}) begin
          first_slot = slot;
          found      = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Period counter
  // ---------------------------------------------------------------------------
  reg  [BVR_CNT_W-1:0] cnt_q;
  reg                  period_q;
  wire                 cnt_wrap = (cnt_q == LAST_CNT);
  wire [BVR_CNT_W-1:0] cnt_nx = cnt_wrap ? {BVR_CNT_W{1'b0}} : cnt_q + 1'b1;

  // The boundary strobe is a flop set in the last cycle of the period, so it
  // is high exactly while the count is 0. It passes combinationally through
  // other units, which leaves no time for a compare behind the counter.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q    <= {BVR_CNT_W{1'b0}};
      period_q <= 1'b1;
    end else begin
      cnt_q    <= cnt_nx;
      period_q <= cnt_wrap;
    end
  end

  assign bvr_dpwm_period_o = period_q;
  assign bvr_dpwm_cnt_o    = cnt_q;

  // ---------------------------------------------------------------------------
  // Rank and active count
  // ---------------------------------------------------------------------------
  reg [2:0] active_count[0:1];
  reg [2:0] rank[0:BVR_PHASES-1];
  integer k;

  always @* begin
    active_count[0] = 3'd0;
    active_count[1] = 3'd0;
    for (k = 0; k < BVR_PHASES; k = k + 1) begin
      rank[k] = active_count[rail_of(k)];
      if (bvr_seq_phase_on_i[k]) active_count[rail_of(k)] = active_count[rail_of(k)] + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Error sample requests
  // ---------------------------------------------------------------------------
  // Each rail keeps the slot it requests next and the cycles left to that
  // slot's start, so an ERR_ADV change can neither repeat nor skip a slot. A
  // slot whose request point a raised ERR_ADV has passed is requested late, but
  // never within ERR_SPACE cycles of the previous request, so samples stay 24
  // cycles apart at any converter latency up to 16 cycles.
  genvar e;
  generate
    for (e = 0; e < RAILS; e = e + 1) begin : g_err
      localparam integer FULL = (e == 1) ? NFULL_1 : NFULL_0;
      localparam [2:0] LAST = FULL[2:0] - 3'd1;
      localparam [2:0] FIRST = first_slot(e, LAST);
      localparam [SPACE_W-1:0] SPACE_READY = ERR_SPACE[SPACE_W-1:0] - 1'b1;

      reg [2:0] slot_q;
      reg [BVR_CNT_W-1:0] lead_q;
      reg [SPACE_W-1:0] space_q;
      reg req_q;

      wire [BVR_CNT_W-1:0] lead_nx = lead_q - 1'b1;
      wire due = (lead_nx <= {1'b0, bvr_regs_err_adv_i}) && (space_q == SPACE_READY);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_q  <= FIRST;
          lead_q  <= slot_cycle(e, FIRST);
          space_q <= SPACE_READY;
          req_q   <= 1'b0;
        end else begin
          req_q <= due;
          if (due) begin
            slot_q  <= (slot_q == LAST) ? 3'd0 : slot_q + 3'd1;
            lead_q  <= lead_nx + slot_gap(e, slot_q, LAST);
            space_q <= {SPACE_W{1'b0}};
          end else begin
            lead_q <= lead_nx;
            if (space_q != SPACE_READY) space_q <= space_q + 1'b1;
          end
        end
      end

      assign bvr_dpwm_err_req_o[e] = req_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Input V and I walk
  // ---------------------------------------------------------------------------
  // The walk steps at count 300, after both requests of the period.
  reg [   WALK_W-1:0] walk_idx_q;
  reg [ VI_ACC_W-1:0] walk_acc_q;
  reg [BVR_CNT_W-1:0] vi_first_q;
  reg [BVR_CNT_W-1:0] vi_second_q;
  reg                 vi_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_idx_q  <= {WALK_W{1'b0}};
      walk_acc_q  <= {VI_ACC_W{1'b0}};
      vi_first_q  <= {BVR_CNT_W{1'b0}};
      vi_second_q <= VI_SPACE[BVR_CNT_W-1:0];
      vi_req_q    <= 1'b0;
    end else begin
      if (cnt_q == VI_UPDATE[BVR_CNT_W-1:0]) begin
        walk_idx_q <= walk_idx_q + 1'b1;
        if (walk_idx_q == {WALK_W{1'b1}}) walk_acc_q <= {VI_ACC_W{1'b0}};
        else walk_acc_q <= walk_acc_q + VI_STEP[VI_ACC_W-1:0];
      end
      vi_first_q  <= {3'd0, walk_acc_q[VI_ACC_W-1:10]};
      vi_second_q <= {3'd0, walk_acc_q[VI_ACC_W-1:10]} + VI_SPACE[BVR_CNT_W-1:0];
      vi_req_q    <= (cnt_nx == vi_first_q) || (cnt_nx == vi_second_q);
    end
  end

  assign bvr_dpwm_vi_req_o = vi_req_q;

  // ---------------------------------------------------------------------------
  // Phase schedulers
  // ---------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < BVR_PHASES; p = p + 1) begin : g_phase
      localparam integer RAIL = rail_of(p);
      localparam [BVR_TICK_W-1:0] SHIFT = (RAIL == 1) ? BVR_SLOT_TICKS_B[BVR_TICK_W-1:0] : 14'd0;

      reg  [BVR_TICK_W-1:0] target_q;
      reg  [ BVR_CNT_W-1:0] latch_cyc_q;
      reg  [BVR_FINE_W-1:0] latch_fine_q;
      reg                   pre_done_q;
      reg                   latch_due_q;
      reg  [BVR_FINE_W-1:0] due_fine_q;

      wire [ BVR_CNT_W-1:0] coarse = target_q[BVR_TICK_W-1:BVR_FINE_W];
      wire [   BVR_CNT_W:0] latch_diff = {1'b0, coarse} - LATCH_LEAD;

      // Pre-start request, once per start. The start's distance in the next
      // cycle is C - cnt - 1 modulo the period, so an IPH_LEAD change or a
      // moved C can neither repeat nor skip the request of a start.
      wire [   BVR_CNT_W:0] pre_diff = {1'b0, coarse} - {1'b0, cnt_q} - 1'b1;
      wire [ BVR_CNT_W-1:0] pre_ahead = pre_diff[BVR_CNT_W] ?
                                        pre_diff[BVR_CNT_W-1:0] + BVR_PERIOD_CYCLES[BVR_CNT_W-1:0] :
                                        pre_diff[BVR_CNT_W-1:0];
      wire                  pre_soon = !pre_done_q && (pre_ahead <= {1'b0, bvr_regs_iph_lead_i});

      // Offset target, held while the phase is shed
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          target_q     <= {BVR_TICK_W{1'b0}};
          latch_cyc_q  <= {BVR_CNT_W{1'b0}};
          latch_fine_q <= {BVR_FINE_W{1'b0}};
          pre_done_q   <= 1'b0;
          latch_due_q  <= 1'b0;
          due_fine_q   <= {BVR_FINE_W{1'b0}};
        end else begin
          if (bvr_seq_phase_on_i[p]) target_q <= offset_ticks(active_count[RAIL], rank[p]) + SHIFT;
          latch_cyc_q  <= latch_diff[BVR_CNT_W] ?
                          latch_diff[BVR_CNT_W-1:0] + BVR_PERIOD_CYCLES[BVR_CNT_W-1:0] :
                          latch_diff[BVR_CNT_W-1:0];
          latch_fine_q <= target_q[BVR_FINE_W-1:0];
          if (pre_ahead == {BVR_CNT_W{1'b0}}) pre_done_q <= 1'b0;
          else if (pre_soon) pre_done_q <= 1'b1;
          latch_due_q <= (cnt_nx == latch_cyc_q);
          due_fine_q <= latch_fine_q;
        end
      end

      bvr_dpwm_phase #(
          .L_LATCH(L_LATCH)
      ) u_phase (
          .clk         (clk),
          .rst_n       (rst_n),
          .latch_due_i (latch_due_q),
          .latch_fine_i(due_fine_q),
          .pre_soon_i  (pre_soon),
          .phase_on_i  (bvr_seq_phase_on_i[p]),
          .all_off_i   (bvr_seq_all_off_i[RAIL]),
          .crowbar_i   (bvr_seq_crowbar_i[RAIL]),
          .oc_cut_i    (bvr_prot_oc_cut_i[p]),
          .duty_i      (bvr_comp_duty_i[RAIL*BVR_DUTY_W+:BVR_DUTY_W]),
          .trim_i      (bvr_prot_trim_i[p*BVR_TRIM_W+:BVR_TRIM_W]),
          .dt_lh_i     (bvr_opt_dt_lh_i[p*BVR_DT_W+:BVR_DT_W]),
          .dt_hl_i     (bvr_opt_dt_hl_i[p*BVR_DT_W+:BVR_DT_W]),
          .floor_lh_i  (bvr_opt_floor_lh_i[p*BVR_DT_W+:BVR_DT_W]),
          .floor_hl_i  (bvr_opt_floor_hl_i[p*BVR_DT_W+:BVR_DT_W]),
          .min_pulse_i (bvr_regs_min_pulse_i),
          .gate_hs_o   (bvr_dpwm_gate_hs_o[p]),
          .gate_ls_o   (bvr_dpwm_gate_ls_o[p]),
          .fine_hs_o   (bvr_dpwm_fine_hs_o[p*BVR_FINE_W+:BVR_FINE_W]),
          .fine_ls_o   (bvr_dpwm_fine_ls_o[p*BVR_FINE_W+:BVR_FINE_W]),
          .state_o     (bvr_dpwm_state_o[p*3+:3]),
          .start_o     (bvr_dpwm_start_o[p]),
          .latch_o     (bvr_dpwm_latch_o[p]),
          .iph_req_o   (bvr_dpwm_iph_req_o[p]),
          .iph_pre_o   (bvr_dpwm_iph_pre_o[p])
      );
    end
  endgenerate

endmodule
