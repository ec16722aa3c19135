// =============================================================================
// bvr_cover_chk.sv : verification plan cover points
// =============================================================================

`timescale 1ps / 1ps

// Every point is an immediate cover on the clock over registered history.
// Concurrent cover properties made the top-level runs about 2.5 times slower
// under Verilator 5.052, which also mishandles $past and $rose in bound
// checkers. A point inside a generate loop is merged over its iterations, so
// per-rail points are written out one rail at a time. make coverage reports
// each label as hit or missed.

// =============================================================================
// Top level: gate states, faults, corner cases, phase counts, resets, registers
// =============================================================================
module bvr_cover_chk #(
    parameter int RAILS = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               bvr_dpwm_period,
    input logic [        8:0] bvr_dpwm_cnt,
    input logic [       17:0] bvr_dpwm_state,
    input logic [RAILS*2-1:0] bvr_seq_state,
    input logic [RAILS*3-1:0] bvr_seq_nactive,
    input logic [  RAILS-1:0] bvr_seq_crowbar,
    input logic [RAILS*8-1:0] bvr_seq_fault,
    input logic               bvr_pe_busy,
    input logic               bvr_opt_group_start,
    input logic               bvr_opt_group_first,
    input logic [        5:0] bvr_prot_shoot,
    input logic [        5:0] bvr_prot_oc_cut,
    input logic               bvr_fe_rej_evt,
    input logic               bvr_regs_cnt_clr,
    input logic [  RAILS-1:0] bvr_regs_commit_read,
    input logic               bvr_psel_i,
    input logic               bvr_penable_i,
    input logic               bvr_pwrite_i,
    input logic [       11:0] bvr_paddr_i,
    input logic               bvr_pready_o,
    input logic               bvr_pslverr_o
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"

  // Reset at time 1 from a random initial state is not a reset in operation
  localparam time FIRST_RESET_END = 1000000;

  // ---------------------------------------------------------------------------
  // Registered history, left unreset so that it still holds across a reset
  // ---------------------------------------------------------------------------
  logic               rst_q;
  logic [RAILS*2-1:0] state_q;
  logic [RAILS*3-1:0] nactive_q;
  logic [  RAILS-1:0] crowbar_q;
  logic [RAILS*8-1:0] fault_q;
  logic               busy_q;
  logic               psel_q;

  always_ff @(posedge clk) begin
    rst_q     <= rst_n;
    state_q   <= bvr_seq_state;
    nactive_q <= bvr_seq_nactive;
    crowbar_q <= bvr_seq_crowbar;
    fault_q   <= bvr_seq_fault;
    busy_q    <= bvr_pe_busy;
    psel_q    <= bvr_psel_i;
  end

  // ---------------------------------------------------------------------------
  // Gate state of a phase of the rail when its OV crowbar rises
  // ---------------------------------------------------------------------------
  function automatic bit crowbar_meets(logic [2:0] gate_state);
    for (int p = 0; p < 6; p++) begin
      int rail;
      rail = (RAILS > 1 && p >= 4) ? 1 : 0;
      if (bvr_seq_crowbar[rail] && !crowbar_q[rail] && bvr_dpwm_state[3*p+:3] == gate_state)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    ov_at_off : cover (rst_n && crowbar_meets(BVR_PH_OFF));
    ov_at_ls_on : cover (rst_n && crowbar_meets(BVR_PH_LS_ON));
    ov_at_dead_lh : cover (rst_n && crowbar_meets(BVR_PH_DEAD_LH));
    ov_at_hs_on : cover (rst_n && crowbar_meets(BVR_PH_HS_ON));
    ov_at_dead_hl : cover (rst_n && crowbar_meets(BVR_PH_DEAD_HL));
  end

  // ---------------------------------------------------------------------------
  // Fault causes per rail
  // ---------------------------------------------------------------------------
  logic [RAILS*8-1:0] fault_rise;
  assign fault_rise = bvr_seq_fault & ~fault_q & {RAILS * 8{rst_n}};

  always @(posedge clk) begin
    fault_oc_rail0 : cover (fault_rise[BVR_FLT_OC]);
    fault_ov_rail0 : cover (fault_rise[BVR_FLT_OV]);
    fault_uv_rail0 : cover (fault_rise[BVR_FLT_UV]);
    fault_stage_rail0 : cover (fault_rise[BVR_FLT_STAGE]);
    fault_err_stale_rail0 : cover (fault_rise[BVR_FLT_ERR_STALE]);
    fault_err_frozen_rail0 : cover (fault_rise[BVR_FLT_ERR_FROZEN]);
    fault_shoot_rail0 : cover (fault_rise[BVR_FLT_SHOOT]);
  end

  if (RAILS > 1) begin : g_rail1_faults
    always @(posedge clk) begin
      fault_oc_rail1 : cover (fault_rise[8+BVR_FLT_OC]);
      fault_ov_rail1 : cover (fault_rise[8+BVR_FLT_OV]);
      fault_uv_rail1 : cover (fault_rise[8+BVR_FLT_UV]);
      fault_stage_rail1 : cover (fault_rise[8+BVR_FLT_STAGE]);
      fault_err_stale_rail1 : cover (fault_rise[8+BVR_FLT_ERR_STALE]);
      fault_err_frozen_rail1 : cover (fault_rise[8+BVR_FLT_ERR_FROZEN]);
      fault_shoot_rail1 : cover (fault_rise[8+BVR_FLT_SHOOT]);
    end
  end

  // ---------------------------------------------------------------------------
  // Shed and add in REGULATE, by the count before the change
  // ---------------------------------------------------------------------------
  function automatic bit count_change(int rail, int from, bit shed);
    logic [2:0] now_n;
    logic [2:0] was_n;
    bit         regulating;
    now_n = bvr_seq_nactive[3*rail+:3];
    was_n = nactive_q[3*rail+:3];
    regulating = bvr_seq_state[2*rail+:2] == BVR_RAIL_REGULATE &&
                 state_q[2*rail+:2] == BVR_RAIL_REGULATE;
    if (!rst_n || !regulating || was_n != 3'(from)) return 1'b0;
    return shed ? (now_n < was_n) : (now_n > was_n);
  endfunction

  always @(posedge clk) begin
    shed_from_6_rail0 : cover (count_change(0, 6, 1'b1));
    shed_from_5_rail0 : cover (count_change(0, 5, 1'b1));
    shed_from_4_rail0 : cover (count_change(0, 4, 1'b1));
    shed_from_3_rail0 : cover (count_change(0, 3, 1'b1));
    shed_from_2_rail0 : cover (count_change(0, 2, 1'b1));
    add_from_5_rail0 : cover (count_change(0, 5, 1'b0));
    add_from_4_rail0 : cover (count_change(0, 4, 1'b0));
    add_from_3_rail0 : cover (count_change(0, 3, 1'b0));
    add_from_2_rail0 : cover (count_change(0, 2, 1'b0));
    add_from_1_rail0 : cover (count_change(0, 1, 1'b0));
  end

  if (RAILS > 1) begin : g_rail1_counts
    always @(posedge clk) begin
      shed_from_2_rail1 : cover (count_change(1, 2, 1'b1));
      add_from_1_rail1 : cover (count_change(1, 1, 1'b0));
    end
  end

  // ---------------------------------------------------------------------------
  // Reset asserted in mid-operation
  // ---------------------------------------------------------------------------
  logic reset_fall;
  assign reset_fall = rst_q && !rst_n && ($time > FIRST_RESET_END);

  function automatic bit any_rail_was(logic [1:0] rail_state);
    for (int r = 0; r < RAILS; r++) if (state_q[2*r+:2] == rail_state) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    reset_in_soft_start : cover (reset_fall && any_rail_was(BVR_RAIL_SOFT_START));
    reset_in_regulate : cover (reset_fall && any_rail_was(BVR_RAIL_REGULATE));
    reset_in_fault : cover (reset_fall && any_rail_was(BVR_RAIL_FAULT));
    reset_in_group : cover (reset_fall && busy_q);
    reset_in_apb : cover (reset_fall && psel_q);
  end

  // ---------------------------------------------------------------------------
  // Register writes against the period boundary
  // ---------------------------------------------------------------------------
  logic        write_done;
  logic [11:0] rail_offset;
  logic        rail_block;
  logic        dt_cmd_write;
  logic [ 2:0] dt_phase;
  logic        coef_write;
  logic        shadow_write;
  logic [11:0] last_shadow_q;
  logic        last_shadow_vld_q;
  logic [ 5:0] dt_pend_q;

  assign write_done  = rst_n && bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i &&
                       !bvr_pslverr_o;
  assign rail_block  = bvr_paddr_i >= BVR_REG_RAIL_BASE &&
                       bvr_paddr_i < BVR_REG_RAIL_BASE + 12'(RAILS) * BVR_REG_RAIL_STRIDE;
  assign rail_offset = (bvr_paddr_i - BVR_REG_RAIL_BASE) & (BVR_REG_RAIL_STRIDE - 12'd1);
  assign dt_cmd_write = write_done && bvr_paddr_i >= BVR_REG_DT_CMD &&
                        bvr_paddr_i < BVR_REG_DT_CMD + 12'd24;
  assign dt_phase = 3'((bvr_paddr_i - BVR_REG_DT_CMD) >> 2);
  assign coef_write = write_done && rail_block && rail_offset >= 12'h010 && rail_offset <= 12'h01C;

  // Configuration registers that go live at the boundary
  function automatic bit is_shadow(logic [11:0] addr);
    logic [11:0] offset;
    offset = (addr - BVR_REG_RAIL_BASE) & (BVR_REG_RAIL_STRIDE - 12'd1);
    if (addr == BVR_REG_CTRL) return 1'b1;
    if (addr >= BVR_REG_PWM_CFG && addr <= BVR_REG_DT_CFG) return 1'b1;
    if (addr == BVR_REG_FE_ERR_CFG || addr == BVR_REG_FE_ERR_FROZEN) return 1'b1;
    if (addr >= BVR_REG_OPT_CTRL && addr <= BVR_REG_PE_LIMITS) return 1'b1;
    if (addr == BVR_REG_OPT_POOL || addr == BVR_REG_PE_CONTRAST) return 1'b1;
    if (addr >= BVR_REG_RAIL_BASE && addr < BVR_REG_RAIL_BASE + 12'(RAILS) * BVR_REG_RAIL_STRIDE)
      return offset <= 12'h00C || offset == 12'h020 || offset == 12'h024;
    if (addr >= BVR_REG_FE_RANGE && addr < BVR_REG_FE_CHAN + 12'h028) return 1'b1;
    if (addr >= BVR_REG_DT_CMD && addr < BVR_REG_DT_TABLE + 12'h020) return 1'b1;
    return 1'b0;
  endfunction

  assign shadow_write = write_done && is_shadow(bvr_paddr_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_shadow_q     <= 12'd0;
      last_shadow_vld_q <= 1'b0;
      dt_pend_q         <= 6'd0;
    end else begin
      // A write completing in the boundary cycle belongs to the next period
      if (shadow_write) last_shadow_q <= bvr_paddr_i;
      if (bvr_dpwm_period) last_shadow_vld_q <= shadow_write;
      else if (shadow_write) last_shadow_vld_q <= 1'b1;
      if (bvr_dpwm_period) dt_pend_q <= dt_cmd_write ? 6'd1 << dt_phase : 6'd0;
      else if (dt_cmd_write) dt_pend_q[dt_phase] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    two_shadow_writes :
    cover (shadow_write && !bvr_dpwm_period && last_shadow_vld_q && last_shadow_q == bvr_paddr_i);
    write_in_boundary : cover (shadow_write && bvr_dpwm_period);
    dt_cmd_across_boundary : cover (dt_cmd_write && bvr_dpwm_period && dt_pend_q[dt_phase]);
    coef_write_in_commit :
    cover (coef_write && bvr_regs_commit_read[RAILS > 1 ? 1'((bvr_paddr_i - BVR_REG_RAIL_BASE) >> 6) : 1'b0]);
    cnt_clear_meets_count :
    cover (rst_n && bvr_regs_cnt_clr && (|bvr_prot_shoot || |bvr_prot_oc_cut || bvr_fe_rej_evt));
  end

  // PE_SUM read with the cycle after a decision's first start as setup cycle
  logic first_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_start_q <= 1'b0;
    else first_start_q <= bvr_opt_group_start && bvr_opt_group_first && !bvr_pe_busy;
  end

  always @(posedge clk) begin
    pe_sum_read_at_first_start :
    cover (rst_n && first_start_q && bvr_psel_i && !bvr_penable_i && bvr_paddr_i == BVR_REG_PE_SUM);
  end

  // Dead-time command written while the rail switches, away from the boundary
  always @(posedge clk) begin
    dt_write_mid_period :
    cover (dt_cmd_write && bvr_dpwm_cnt > 9'd5 && bvr_dpwm_cnt < 9'd314 && bvr_seq_state[1:0] == BVR_RAIL_REGULATE);
  end

endmodule

// =============================================================================
// Estimator: window-flag sources, B windows, bursts and ramps
// =============================================================================
module bvr_cover_pe_chk #(
    parameter int RAILS  = 1,
    parameter int LOAD_W = 24
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    open,
    input logic                    close,
    input logic [             1:0] seq_d,
    input logic [             1:0] seq_q,
    input logic [             1:0] win_q,
    input logic                    order_q,
    input logic                    busy_q,
    input logic                    hist_vld_q,
    input logic                    rej_over,
    input logic                    c2_vld_q,
    input logic                    c2_flag_q,
    input logic                    c2_cmp_q,
    input logic [       RAILS-1:0] over,
    input logic [     RAILS*2-1:0] state_q,
    input logic [     RAILS*3-1:0] nactive_q,
    input logic [     RAILS*2-1:0] band_q,
    input logic [RAILS*LOAD_W-1:0] load_acc_q,
    input logic [       RAILS-1:0] bvr_fe_err_vld_i,
    input logic [     RAILS*8-1:0] bvr_fe_verr_i,
    input logic [     RAILS*2-1:0] bvr_seq_state_i,
    input logic [     RAILS*3-1:0] bvr_seq_nactive_i,
    input logic [     RAILS*2-1:0] bvr_opt_band_i,
    input logic [             5:0] bvr_prot_shoot_i,
    input logic [             5:0] bvr_regs_dt_wr_i,
    input logic [             5:0] bvr_regs_floor_wr_i,
    input logic [     RAILS*8-1:0] bvr_regs_err_band_i,
    input logic                    bvr_regs_pe_var_load_i,
    input logic                    bvr_pe_verdict_vld_o,
    input logic                    bvr_pe_group_flag_o,
    input logic                    last_close,
    input logic                    loadc_vld,
    input logic                    loadc_flag,
    input logic                    group_flag_q,
    input logic                    reg_lost_q,
    input logic                    abort,
    input logic [            15:0] bvr_regs_pe_contrast_i
);

  `include "bvr_defs.vh"

  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_SETTLE = 2'd2;
  localparam [1:0] SEQ_ACC = 2'd3;
  localparam [1:0] WIN_1 = 2'd0;
  localparam [1:0] WIN_4 = 2'd3;

  // Source bits, in the order of the window-flag table
  localparam int SRC_ERR = 0;
  localparam int SRC_STATE = 1;
  localparam int SRC_COUNT = 2;
  localparam int SRC_BAND = 3;
  localparam int SRC_SHOOT = 4;
  localparam int SRC_DT = 5;
  localparam int SRC_FLOOR = 6;
  localparam int SRC_REJ = 7;
  localparam int SRC_LOAD = 8;
  localparam int SOURCES = 9;

  // ---------------------------------------------------------------------------
  // Sources seen in this cycle
  // ---------------------------------------------------------------------------
  logic [SOURCES-1:0] now;

  always_comb begin
    now = '0;
    for (int r = 0; r < RAILS; r++) begin
      logic [7:0] verr;
      logic [7:0] magnitude;
      verr      = bvr_fe_verr_i[8*r+:8];
      magnitude = verr[7] ? -verr : verr;
      if (bvr_fe_err_vld_i[r] && bvr_seq_state_i[2*r+:2] == BVR_RAIL_REGULATE &&
          magnitude > bvr_regs_err_band_i[8*r+:8])
        now[SRC_ERR] = 1'b1;
      if ((hist_vld_q && bvr_seq_state_i[2*r+:2] != state_q[2*r+:2]) ||
          bvr_seq_state_i[2*r+:2] == BVR_RAIL_SOFT_START)
        now[SRC_STATE] = 1'b1;
      if (hist_vld_q && bvr_seq_nactive_i[3*r+:3] != nactive_q[3*r+:3]) now[SRC_COUNT] = 1'b1;
      if (hist_vld_q && bvr_opt_band_i[2*r+:2] != band_q[2*r+:2]) now[SRC_BAND] = 1'b1;
    end
    now[SRC_SHOOT] = |bvr_prot_shoot_i;
    now[SRC_DT]    = |bvr_regs_dt_wr_i;
    now[SRC_FLOOR] = |bvr_regs_floor_wr_i;
  end

  // ---------------------------------------------------------------------------
  // Sticky sources of the window, as the estimator keeps its flag
  // ---------------------------------------------------------------------------
  logic [SOURCES-1:0] window_q;
  logic [SOURCES-1:0] closed_q;
  logic [SOURCES-1:0] closed_d1_q;
  logic [SOURCES-1:0] report;
  logic [SOURCES-1:0] report_q;
  logic [SOURCES-1:0] report_d1_q;
  logic               report_vld_q;
  logic               report_d1_vld_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q    <= '0;
      closed_q    <= '0;
      closed_d1_q <= '0;
    end else begin
      if (close) begin
        closed_q          <= window_q;
        closed_q[SRC_REJ] <= window_q[SRC_REJ] | rej_over;
      end
      closed_d1_q <= closed_q;
      if (seq_d == SEQ_IDLE) window_q <= '0;
      else if (open) window_q <= now;
      else begin
        window_q          <= window_q | now;
        window_q[SRC_REJ] <= window_q[SRC_REJ] | rej_over;
      end
    end
  end

  // The window is reported two cycles after its close, with the load test
  always_comb begin
    report           = closed_d1_q;
    report[SRC_LOAD] = c2_cmp_q && |over;
  end

  function automatic bit alone(logic [SOURCES-1:0] sources, int source);
    return sources == (SOURCES'(1) << source);
  endfunction

  always @(posedge clk) begin
    window_flag_err_band : cover (c2_vld_q && alone(report, SRC_ERR));
    window_flag_rail_state : cover (c2_vld_q && alone(report, SRC_STATE));
    window_flag_phase_count : cover (c2_vld_q && alone(report, SRC_COUNT));
    window_flag_load_band : cover (c2_vld_q && alone(report, SRC_BAND));
    window_flag_shoot : cover (c2_vld_q && alone(report, SRC_SHOOT));
    window_flag_dt_write : cover (c2_vld_q && alone(report, SRC_DT));
    window_flag_floor_write : cover (c2_vld_q && alone(report, SRC_FLOOR));
    window_flag_rejects : cover (c2_vld_q && alone(report, SRC_REJ));
    window_flag_load_delta : cover (c2_vld_q && alone(report, SRC_LOAD));
  end

  // ---------------------------------------------------------------------------
  // Outlier burst: a reject-flagged window between two clean ones
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q        <= '0;
      report_d1_q     <= '0;
      report_vld_q    <= 1'b0;
      report_d1_vld_q <= 1'b0;
    end else if (c2_vld_q) begin
      report_q        <= report;
      report_d1_q     <= report_q;
      report_vld_q    <= 1'b1;
      report_d1_vld_q <= report_vld_q;
    end
  end

  always @(posedge clk) begin
    outlier_burst_one_window :
    cover (c2_vld_q && report == '0 && report_vld_q && alone(
        report_q, SRC_REJ
    ) && report_d1_vld_q && report_d1_q == '0);
  end

  // ---------------------------------------------------------------------------
  // Phase shed while B is applied
  // ---------------------------------------------------------------------------
  function automatic bit shed_now();
    for (int r = 0; r < RAILS; r++)
    if (hist_vld_q && bvr_seq_nactive_i[3*r+:3] < nactive_q[3*r+:3] &&
          bvr_seq_state_i[2*r+:2] == BVR_RAIL_REGULATE)
      return 1'b1;
    return 1'b0;
  endfunction

  logic b_window;
  assign b_window = order_q ? (win_q == WIN_1 || win_q == WIN_4) : (win_q != WIN_1 && win_q != WIN_4);

  always @(posedge clk) begin
    shed_in_b_window :
    cover (rst_n && busy_q && (seq_q == SEQ_SETTLE || seq_q == SEQ_ACC) && b_window && shed_now());
  end

  // ---------------------------------------------------------------------------
  // Rail-0 load rising or falling through the four windows of a clean A-B-B-A
  // group
  // ---------------------------------------------------------------------------
  logic signed [LOAD_W-1:0] load_w_q [4];
  logic                     ramp_q;
  logic signed [LOAD_W-1:0] load_now;

  assign load_now = $signed(load_acc_q[LOAD_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_q <= 1'b0;
      for (int w = 0; w < 4; w++) load_w_q[w] <= '0;
    end else begin
      if (close && seq_q == SEQ_ACC) begin
        load_w_q[win_q] <= load_now;
        if (win_q == WIN_4 && !order_q)
          ramp_q <= (load_w_q[0] < load_w_q[1] && load_w_q[1] < load_w_q[2] &&
                     load_w_q[2] < load_now) ||
                    (load_w_q[0] > load_w_q[1] && load_w_q[1] > load_w_q[2] &&
                     load_w_q[2] > load_now);
      end
      if (bvr_pe_verdict_vld_o) ramp_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    load_ramp_abba : cover (rst_n && bvr_pe_verdict_vld_o && !bvr_pe_group_flag_o && ramp_q);
  end

  // ---------------------------------------------------------------------------
  // Group-wide sources alone, once the load contrast is known
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    group_flag_load_contrast :
    cover (rst_n && busy_q && loadc_vld && loadc_flag && !group_flag_q && !reg_lost_q);
  end
  // A rail that stops regulating also changes state inside a window, so this
  // source is alone only when the change falls in the cycle of the last close.
  always @(posedge clk) begin
    group_flag_regulation_lost : cover (rst_n && busy_q && loadc_vld && reg_lost_q);
  end

  // ---------------------------------------------------------------------------
  // Variance reload going live at the boundary that ends the last window
  // ---------------------------------------------------------------------------
  logic last_close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_close_q <= 1'b0;
    else last_close_q <= last_close && busy_q;
  end

  always @(posedge clk) begin
    var_init_at_group_end : cover (last_close_q && bvr_regs_pe_var_load_i);
  end

  // OPT_EN cleared at the boundary that ends the last window, and a load
  // contrast limit going live inside a group
  logic [ 2:0] last_close_hist_q;
  logic [15:0] contrast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_close_hist_q <= '0;
      contrast_q        <= '0;
    end else begin
      last_close_hist_q <= {last_close_hist_q[1:0], last_close && busy_q};
      contrast_q        <= bvr_regs_pe_contrast_i;
    end
  end

  always @(posedge clk) begin
    abort_at_group_end : cover (rst_n && abort && |last_close_hist_q);
    contrast_live_in_group : cover (rst_n && busy_q && bvr_regs_pe_contrast_i != contrast_q);
  end

endmodule

// =============================================================================
// Optimizer: pooled verdicts, step rules, skips, convergence and drops
// =============================================================================
module bvr_cover_opt_chk #(
    parameter int RAILS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                period_i,
    input logic                enable_i,
    input logic [         5:0] shoot_i,
    input logic [   RAILS-1:0] band_load_i,
    input logic [   RAILS-1:0] regulate,
    input logic [        11:0] sw_edges,
    input logic [        11:0] member_q,
    input logic [         2:0] state_q,
    input logic                open_q,
    input logic                rail_q,
    input logic [         1:0] verdict_q,
    input logic [         3:0] pairs_q,
    input logic [         3:0] pair_limit,
    input logic                pe_result_i,
    input logic                pe_group_flag_i,
    input logic                moved_cur_q,
    input logic                early_cur_q,
    input logic [         7:0] step_cur_q,
    input logic [         7:0] step_limit,
    input logic                skip,
    input logic                held_q,
    input logic                decided,
    input logic                new_conv,
    input logic [   RAILS-1:0] common_q,
    input logic [2*RAILS+11:0] conv_q,
    input logic [         3:0] slot_q
);

  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_WAIT = 3'd7;
  localparam [1:0] VERDICT_B = 2'd1;
  localparam [1:0] VERDICT_A = 2'd2;

  logic b_better;
  logic a_better;
  logic inconclusive;
  logic first_pair;
  logic last_pair;
  logic in_decision;
  logic rail_regulating;
  logic rail_band;
  logic rail_shoot;
  logic rail_write;

  assign b_better        = rst_n && decided && verdict_q == VERDICT_B;
  assign a_better        = rst_n && decided && verdict_q == VERDICT_A;
  assign inconclusive    = rst_n && decided && verdict_q != VERDICT_B && verdict_q != VERDICT_A;
  assign first_pair      = pairs_q == 4'd1 && pair_limit > 4'd1;
  assign last_pair       = pairs_q == pair_limit;
  assign in_decision     = rst_n && open_q && (state_q == ST_RUN || state_q == ST_WAIT);
  assign rail_regulating = regulate[RAILS>1?rail_q : 1'b0];
  assign rail_band       = band_load_i[RAILS>1?rail_q : 1'b0];
  assign rail_shoot      = |shoot_i;
  assign rail_write      = |(sw_edges & member_q);

  // Verdicts of pooled decisions
  always @(posedge clk) begin
    b_better_first_pair : cover (b_better && first_pair);
    b_better_last_pair : cover (b_better && last_pair);
    a_better_first_pair : cover (a_better && first_pair);
    a_better_last_pair : cover (a_better && last_pair);
    decision_inconclusive : cover (inconclusive && last_pair);
    group_flagged_retried : cover (rst_n && state_q == ST_RUN && pe_result_i && pe_group_flag_i);
  end

  // Step and setting
  always @(posedge clk) begin
    accept_same_direction : cover (b_better && moved_cur_q);
    accept_first : cover (b_better && !moved_cur_q);
    accept_at_max_step : cover (b_better && moved_cur_q && step_cur_q >= step_limit);
    reverse_a_better : cover (a_better && step_cur_q > 8'd1);
    reverse_at_one_tick : cover (a_better && step_cur_q == 8'd1);
    inconclusive_double : cover (inconclusive && early_cur_q && step_cur_q < step_limit);
    inconclusive_reverse : cover (inconclusive && !early_cur_q);
    inconclusive_at_max : cover (inconclusive && early_cur_q && step_cur_q >= step_limit);
    clamp_skip : cover (rst_n && skip && !held_q);
    clamp_both_ways : cover (rst_n && skip && held_q);
  end

  // Convergence
  always @(posedge clk) begin
    group_converged : cover (rst_n && decided && new_conv && !conv_q[slot_q]);
    rail_to_trim :
    cover (rst_n && decided && new_conv && conv_q[slot_q^4'd1] && common_q[RAILS>1?rail_q : 1'b0]);
  end

  // Decisions dropped, each cause alone, during a group or between two
  always @(posedge clk) begin
    drop_opt_en : cover (in_decision && !enable_i);
    drop_shoot :
    cover (in_decision && enable_i && period_i && rail_shoot && !rail_write && !rail_band && rail_regulating);
    drop_sw_write :
    cover (in_decision && enable_i && period_i && !rail_shoot && rail_write && !rail_band && rail_regulating);
    drop_band :
    cover (in_decision && enable_i && period_i && !rail_shoot && !rail_write && rail_band && rail_regulating);
    drop_regulate :
    cover (in_decision && enable_i && period_i && !rail_shoot && !rail_write && !rail_band && !rail_regulating);
    sw_write_flags_group :
    cover (in_decision && state_q == ST_RUN && period_i && (|sw_edges) && !rail_write);
    pairs_lowered : cover (rst_n && decided && pairs_q > pair_limit);
    drop_between_groups :
    cover (rst_n && open_q && state_q == ST_WAIT && (!enable_i || (period_i && (rail_shoot || rail_write || rail_band || !rail_regulating))));
  end

endmodule

// =============================================================================
// Dead-time store edge: loads meeting at one boundary, floor and shoot-through
// =============================================================================
module bvr_cover_edge_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       update_i,
    input logic       opt_wr_i,
    input logic       band_load_i,
    input logic       sw_dt_wr_i,
    input logic       sw_floor_wr_i,
    input logic       shoot_i,
    input logic [7:0] shoot_dt_i,
    input logic [7:0] floor_o
);

  localparam logic [7:0] HARD_FLOOR = 8'd10;

  logic [7:0] floor_effective;
  assign floor_effective = (floor_o > HARD_FLOOR) ? floor_o : HARD_FLOOR;

  always @(posedge clk) begin
    dt_cmd_meets_move : cover (rst_n && update_i && sw_dt_wr_i && opt_wr_i);
    dt_cmd_meets_band_load : cover (rst_n && update_i && sw_dt_wr_i && band_load_i);
    floor_meets_move : cover (rst_n && update_i && sw_floor_wr_i && (opt_wr_i || band_load_i));
    floor_meets_raise : cover (rst_n && update_i && sw_floor_wr_i && shoot_i);
    shoot_at_floor : cover (rst_n && update_i && shoot_i && shoot_dt_i <= floor_effective);
  end

endmodule

// =============================================================================
// Register status: write-one-to-clear, enables and commits meeting events
// =============================================================================
module bvr_cover_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] irq_set,
    input logic [4:0] irq_clear,
    input logic [4:0] irq_status_q,
    input logic [4:0] irq_enable_write,
    input logic [4:0] pwdata,
    input logic       commit_on_pending,
    input logic       commit_on_armed
);

  always @(posedge clk) begin
    irq_clear_meets_set : cover (rst_n && |(irq_clear & irq_set));
    irq_enable_meets_set : cover (rst_n && |(irq_enable_write & pwdata & irq_set & ~irq_status_q));
    commit_while_pending : cover (rst_n && commit_on_pending);
    commit_while_armed : cover (rst_n && commit_on_armed);
  end

endmodule

// =============================================================================
// Sequencer rail: fault clear meeting a new cause
// =============================================================================
module bvr_cover_seq_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] fault_clr_i,
    input logic [7:0] fault_set
);

  always @(posedge clk) begin
    fault_clear_meets_set : cover (rst_n && |(fault_clr_i & fault_set));
  end

endmodule

// =============================================================================
// Pair test, rerun limit, stall and longer pool at the observation points
// =============================================================================
module bvr_cover_pool_chk #(
    parameter int RAILS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                bvr_opt_group_start,
    input logic                bvr_opt_group_first,
    input logic                bvr_opt_group_type,
    input logic                bvr_pe_busy,
    input logic                bvr_pe_group_begin,
    input logic                bvr_pe_verdict_vld,
    input logic                bvr_pe_group_flag,
    input logic                bvr_pe_pair_done,
    input logic                bvr_pe_pair_flag,
    input logic [         3:0] bvr_regs_opt_pairs,
    input logic [         3:0] bvr_regs_opt_pairs_max,
    input logic [        15:0] bvr_opt_drops,
    input logic [   RAILS-1:0] bvr_opt_stalled,
    input logic [ RAILS*2-1:0] bvr_seq_state,
    input logic [ RAILS*3-1:0] bvr_seq_nactive,
    input logic [RAILS*10-1:0] bvr_vset_code_o,
    input logic [         5:0] bvr_prot_shoot,
    input logic                bvr_psel_i,
    input logic                bvr_penable_i,
    input logic                bvr_pwrite_i,
    input logic [        11:0] bvr_paddr_i,
    input logic                bvr_pready_o
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"

  // ---------------------------------------------------------------------------
  // Registered history
  // ---------------------------------------------------------------------------
  logic [        15:0] drops_q;
  logic [   RAILS-1:0] stalled_q;
  logic [ RAILS*2-1:0] state_q;
  logic [ RAILS*3-1:0] nactive_q;
  logic [RAILS*10-1:0] vset_q;
  logic                pair_flag_last_q;
  logic                type_q;
  logic [         4:0] pairs_q;
  logic [         4:0] pairs_now;
  logic [         4:0] pairs_limit;
  logic [         4:0] pairs_max;

  always_ff @(posedge clk) begin
    drops_q   <= bvr_opt_drops;
    stalled_q <= bvr_opt_stalled;
    state_q   <= bvr_seq_state;
    nactive_q <= bvr_seq_nactive;
    vset_q    <= bvr_vset_code_o;
  end

  // Edge type of the accepted start, and whether the last result before a
  // drop was a flagged pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      type_q           <= 1'b0;
      pair_flag_last_q <= 1'b0;
    end else begin
      if (bvr_opt_group_start && !bvr_pe_busy) type_q <= bvr_opt_group_type;
      if (bvr_pe_verdict_vld) pair_flag_last_q <= bvr_pe_pair_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair test and rerun limit
  // ---------------------------------------------------------------------------
  logic drop_now;
  assign drop_now = rst_n && bvr_opt_drops != drops_q;

  always @(posedge clk) begin
    pair_flagged : cover (rst_n && bvr_pe_verdict_vld && bvr_pe_pair_flag);
    pair_flagged_lh : cover (rst_n && bvr_pe_verdict_vld && bvr_pe_pair_flag && !type_q);
    pair_flagged_hl : cover (rst_n && bvr_pe_verdict_vld && bvr_pe_pair_flag && type_q);
    rerun_limit_drop : cover (drop_now);
    rerun_limit_drop_pair : cover (drop_now && pair_flag_last_q);
  end

  // ---------------------------------------------------------------------------
  // Stall status per rail
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    stalled_set_rail0 : cover (rst_n && bvr_opt_stalled[0] && !stalled_q[0]);
    stalled_cleared_rail0 : cover (rst_n && !bvr_opt_stalled[0] && stalled_q[0]);
  end

  // ---------------------------------------------------------------------------
  // Pairs of the running decision against PAIRS and PAIRS_MAX
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_q <= '0;
    end else begin
      if (bvr_opt_group_start && bvr_opt_group_first && !bvr_pe_busy) pairs_q <= '0;
      else if (bvr_pe_verdict_vld && bvr_pe_pair_done) pairs_q <= pairs_now;
    end
  end

  // PAIRS of 0 acts as 1, and PAIRS_MAX below PAIRS acts as PAIRS
  assign pairs_now   = (pairs_q == 5'd31) ? pairs_q : pairs_q + 5'd1;
  assign pairs_limit = (bvr_regs_opt_pairs == 4'd0) ? 5'd1 : {1'b0, bvr_regs_opt_pairs};
  assign pairs_max   = ({1'b0, bvr_regs_opt_pairs_max} > pairs_limit) ?
                       {1'b0, bvr_regs_opt_pairs_max} : pairs_limit;

  always @(posedge clk) begin
    pool_past_pairs :
    cover (rst_n && bvr_pe_verdict_vld && bvr_pe_pair_done && pairs_now > pairs_limit);
    pool_at_pairs_max :
    cover (rst_n && bvr_pe_verdict_vld && bvr_pe_pair_done && pairs_max > pairs_limit &&
           pairs_now == pairs_max);
  end

  // ---------------------------------------------------------------------------
  // Group flagged with a set-point change as its only event
  // ---------------------------------------------------------------------------
  // Events are gathered from the boundary that begins the group to its
  // result. A dead-time or floor write counts from its APB access.
  logic vset_seen_q;
  logic other_seen_q;
  logic in_group_q;
  logic vset_change;
  logic other_event;
  logic dt_write;

  always_comb begin
    vset_change = 1'b0;
    other_event = |bvr_prot_shoot;
    for (int r = 0; r < RAILS; r++) begin
      if (bvr_vset_code_o[10*r+:10] != vset_q[10*r+:10] &&
          bvr_seq_state[2*r+:2] == BVR_RAIL_REGULATE)
        vset_change = 1'b1;
      if (bvr_seq_state[2*r+:2] != state_q[2*r+:2] ||
          bvr_seq_nactive[3*r+:3] != nactive_q[3*r+:3])
        other_event = 1'b1;
    end
  end

  assign dt_write = bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i &&
                    bvr_paddr_i >= BVR_REG_DT_CMD && bvr_paddr_i < BVR_REG_DT_TABLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vset_seen_q  <= 1'b0;
      other_seen_q <= 1'b0;
      in_group_q   <= 1'b0;
    end else if (bvr_pe_group_begin) begin
      vset_seen_q  <= vset_change;
      other_seen_q <= other_event || dt_write;
      in_group_q   <= 1'b1;
    end else if (bvr_pe_verdict_vld || !bvr_pe_busy) begin
      vset_seen_q  <= 1'b0;
      other_seen_q <= 1'b0;
      in_group_q   <= 1'b0;
    end else if (in_group_q) begin
      vset_seen_q  <= vset_seen_q || vset_change;
      other_seen_q <= other_seen_q || other_event || dt_write;
    end
  end

  always @(posedge clk) begin
    group_flag_set_point :
    cover (rst_n && bvr_pe_verdict_vld && bvr_pe_group_flag && vset_seen_q && !other_seen_q);
  end

endmodule

bind bvr_top bvr_cover_pool_chk #(
    .RAILS(RAILS)
) u_cover_pool_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .bvr_opt_group_start   (bvr_opt_group_start),
    .bvr_opt_group_first   (bvr_opt_group_first),
    .bvr_opt_group_type    (bvr_opt_group_type),
    .bvr_pe_busy           (bvr_pe_busy),
    .bvr_pe_group_begin    (bvr_pe_group_begin),
    .bvr_pe_verdict_vld    (bvr_pe_verdict_vld),
    .bvr_pe_group_flag     (bvr_pe_group_flag),
    .bvr_pe_pair_done      (bvr_pe_pair_done),
    .bvr_pe_pair_flag      (bvr_pe_pair_flag),
    .bvr_regs_opt_pairs    (bvr_regs_opt_pairs),
    .bvr_regs_opt_pairs_max(bvr_regs_opt_pairs_max),
    .bvr_opt_drops         (bvr_opt_drops),
    .bvr_opt_stalled       (bvr_opt_stalled),
    .bvr_seq_state         (bvr_seq_state),
    .bvr_seq_nactive       (bvr_seq_nactive),
    .bvr_vset_code_o       (bvr_vset_code_o),
    .bvr_prot_shoot        (bvr_prot_shoot),
    .bvr_psel_i            (bvr_psel_i),
    .bvr_penable_i         (bvr_penable_i),
    .bvr_pwrite_i          (bvr_pwrite_i),
    .bvr_paddr_i           (bvr_paddr_i),
    .bvr_pready_o          (bvr_pready_o)
);
