// =============================================================================
// regs_harness.sv : register block stimulus and checks, one build
// =============================================================================

// Every task and the larger functions are kept out of line (no_inline_task),
// because inlining them into the test sequence gave about 57 MB of C++ and a
// six-minute build. Verilator reports IMPURE for out-of-line tasks that touch
// module signals. It is waived because these tasks run only from the test
// process, and the DUT's combinational logic is evaluated on the same clock,
// delay and start triggers as when the tasks are inlined.
// verilator lint_off IMPURE
module regs_harness #(
    parameter int RAILS = 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output logic failed
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"
  `include "bvr_coef_reset.vh"

  // Offset coefficients as the estimator shows them after reset (HL 490 and
  // LH -268 on each rail), rail-1 half zero with one rail
  localparam logic [63:0] OFFS_RESET = (RAILS == 2) ? 64'h01EA_FEF4_01EA_FEF4 :
                                                      64'h0000_0000_01EA_FEF4;

  // PE_PAIR reset word of the Interface Specification, section 12.3
  localparam logic [31:0] PE_PAIR_RESET = 32'h0003_09C4;

  typedef enum int {
    NONE,
    RO,
    RW,
    RWI,
    W1C,
    W1S,
    W1P
  } access_e;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                  rst_n = 1'b0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [11:0]           paddr = '0;
  logic [31:0]           pwdata = '0;
  logic [3:0]            pstrb = '0;
  logic [2:0]            pprot = '0;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  logic                  period = 1'b0;
  logic [RAILS*2-1:0]    seq_state = '0;
  logic [RAILS*3-1:0]    seq_nactive = '0;
  logic [RAILS*8-1:0]    seq_fault = '0;
  logic [RAILS-1:0]      seq_fault_evt = '0;
  logic [RAILS-1:0]      commit_done = '0;
  logic [RAILS-1:0]      commit_auto;
  bit                    commit_answer = 1'b0;
  logic [RAILS*14-1:0]   comp_duty = '0;
  logic [RAILS*13-1:0]   prot_irail = '0;
  logic [15:0]           oc_cnt = '0;
  logic [95:0]           shoot_cnt = '0;
  logic                  oc_evt = 1'b0;
  logic [5:0]            prot_shoot = '0;
  logic [47:0]           opt_dt_lh = {6{8'd205}};
  logic [47:0]           opt_dt_hl = {6{8'd205}};
  logic [47:0]           opt_floor_lh = '0;
  logic [47:0]           opt_floor_hl = '0;
  logic [RAILS*2-1:0]    opt_band = '0;
  logic [159:0]          rej_cnt = '0;
  logic                  rej_evt = 1'b0;
  logic [23:0]           pe_dp = '0;
  logic [23:0]           pe_z = '0;
  logic [45:0]           pe_var = 46'h0100_0000;
  logic                  pe_verdict_vld = 1'b0;
  logic [1:0]            pe_verdict = '0;
  logic                  pe_group_flag = 1'b0;
  logic                  pe_busy = 1'b0;
  logic                  pe_flag = 1'b0;
  logic                  pe_pair_done = 1'b0;
  logic                  pe_order = 1'b0;
  logic                  pe_lead = 1'b0;
  logic [4:0]            pe_pool_n = '0;
  logic [4:0]            pe_groups = '0;
  logic [28:0]           pe_sum = '0;
  logic [31:0]           pe_contrast = '0;
  logic                  pe_pair_flag = 1'b0;
  logic [63:0]           pe_offs = OFFS_RESET;
  logic [31:0]           pe_pair_c = '0;
  logic [31:0]           pe_pair_o = '0;
  logic [45:0]           pe_var_d = 46'h0100_0000;
  logic [23:0]           pe_d = '0;
  logic [RAILS-1:0]      opt_converged = '0;
  logic [RAILS-1:0]      opt_trim_settled = '0;
  logic [RAILS-1:0]      opt_stalled = '0;
  logic [15:0]           opt_decisions = '0;
  logic [15:0]           opt_drops = '0;
  logic [17:0]           opt_learn;
  logic [4:0]            opt_group = '0;
  logic [7:0]            opt_step = 8'd16;
  logic [17:0]           dpwm_state = '0;

  wire  [RAILS-1:0]      rail_en;
  wire  [7:0]            min_pulse;
  wire  [7:0]            err_adv;
  wire  [7:0]            iph_lead;
  wire  [13:0]           umin;
  wire  [13:0]           umax;
  wire  [RAILS*96-1:0]   coef;
  wire  [RAILS*5-1:0]    shift;
  wire  [RAILS-1:0]      commit;
  wire  [9:0]            oc_limit;
  wire  [3:0]            oc_persist;
  wire  [7:0]            ov_thr;
  wire  [7:0]            uv_thr;
  wire  [7:0]            uv_count;
  wire  [3:0]            share_shift;
  wire  [9:0]            trim_limit;
  wire  [7:0]            backoff;
  wire  [15:0]           err_frozen;
  wire  [ 2:0]           err_soft_shift;
  wire  [119:0]          fe_min;
  wire  [119:0]          fe_max;
  wire  [9:0]            fe_med;
  wire  [79:0]           fe_stuck;
  wire  [79:0]           fe_stale;
  wire                   cnt_clr;
  wire  [RAILS*10-1:0]   vset;
  wire  [RAILS*8-1:0]    slew;
  wire  [RAILS*3-1:0]    force_n;
  wire  [RAILS-1:0]      auto_shed;
  wire  [RAILS*8-1:0]    dwell;
  wire  [RAILS*10-1:0]   add_thr;
  wire  [RAILS*10-1:0]   shed_thr;
  wire  [RAILS*8-1:0]    err_band;
  wire  [RAILS*8-1:0]    fault_clr;
  wire  [5:0]            dt_wr;
  wire  [47:0]           dt_lh;
  wire  [47:0]           dt_hl;
  wire  [5:0]            floor_wr;
  wire  [47:0]           floor_lh;
  wire  [47:0]           floor_hl;
  wire  [RAILS*64-1:0]   table_out;
  wire  [RAILS*39-1:0]   band_thr;
  wire  [RAILS*13-1:0]   band_hyst;
  wire  [3:0]            share_pshift;
  wire                   opt_en;
  wire  [15:0]           opt_settle;
  wire  [7:0]            opt_start_step;
  wire  [7:0]            opt_step_max;
  wire  [7:0]            opt_conv;
  wire  [4:0]            learn_sel;
  wire  [4:0]            pe_win;
  wire  [7:0]            pe_settle;
  wire  [3:0]            pe_var_shift;
  wire  [7:0]            pe_k;
  wire  [31:0]           pe_var_init;
  wire                   pe_var_load;
  wire  [15:0]           pe_rej_limit;
  wire  [9:0]            pe_load_delta;
  wire  [15:0]           pe_contrast_limit;
  wire  [3:0]            opt_pairs;
  wire  [3:0]            opt_pairs_max;
  wire  [7:0]            opt_trim_step_max;
  wire  [3:0]            opt_reruns;
  wire  [15:0]           pe_pair_limit;
  wire  [3:0]            pe_offs_shift;

  bvr_regs #(
      .RAILS (RAILS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bvr_psel_i             (psel),
      .bvr_penable_i          (penable),
      .bvr_pwrite_i           (pwrite),
      .bvr_paddr_i            (paddr),
      .bvr_pwdata_i           (pwdata),
      .bvr_pstrb_i            (pstrb),
      .bvr_pprot_i            (pprot),
      .bvr_prdata_o           (prdata),
      .bvr_pready_o           (pready),
      .bvr_pslverr_o          (pslverr),
      .bvr_irq_o              (irq),
      .bvr_dpwm_period_i      (period),
      .bvr_seq_state_i        (seq_state),
      .bvr_seq_nactive_i      (seq_nactive),
      .bvr_seq_fault_i        (seq_fault),
      .bvr_seq_fault_evt_i    (seq_fault_evt),
      .bvr_comp_commit_done_i (commit_done | commit_auto),
      .bvr_comp_duty_i        (comp_duty),
      .bvr_prot_irail_i       (prot_irail),
      .bvr_prot_oc_cnt_i      (oc_cnt),
      .bvr_prot_shoot_cnt_i   (shoot_cnt),
      .bvr_prot_oc_evt_i      (oc_evt),
      .bvr_prot_shoot_i       (prot_shoot),
      .bvr_opt_dt_lh_i        (opt_dt_lh),
      .bvr_opt_dt_hl_i        (opt_dt_hl),
      .bvr_opt_floor_lh_i     (opt_floor_lh),
      .bvr_opt_floor_hl_i     (opt_floor_hl),
      .bvr_opt_band_i         (opt_band),
      .bvr_fe_rej_cnt_i       (rej_cnt),
      .bvr_fe_rej_evt_i       (rej_evt),
      .bvr_pe_dp_i            (pe_dp),
      .bvr_pe_z_i             (pe_z),
      .bvr_pe_var_i           (pe_var),
      .bvr_pe_verdict_vld_i   (pe_verdict_vld),
      .bvr_pe_verdict_i       (pe_verdict),
      .bvr_pe_group_flag_i    (pe_group_flag),
      .bvr_pe_busy_i          (pe_busy),
      .bvr_pe_flag_i          (pe_flag),
      .bvr_pe_pair_done_i     (pe_pair_done),
      .bvr_pe_order_i         (pe_order),
      .bvr_pe_lead_i          (pe_lead),
      .bvr_pe_pool_n_i        (pe_pool_n),
      .bvr_pe_groups_i        (pe_groups),
      .bvr_pe_sum_i           (pe_sum),
      .bvr_pe_contrast_i      (pe_contrast),
      .bvr_pe_pair_flag_i     (pe_pair_flag),
      .bvr_pe_offs_i          (pe_offs),
      .bvr_pe_pair_c_i        (pe_pair_c),
      .bvr_pe_pair_o_i        (pe_pair_o),
      .bvr_pe_var_d_i         (pe_var_d),
      .bvr_pe_d_i             (pe_d),
      .bvr_opt_converged_i    (opt_converged),
      .bvr_opt_trim_settled_i (opt_trim_settled),
      .bvr_opt_stalled_i      (opt_stalled),
      .bvr_opt_decisions_i    (opt_decisions),
      .bvr_opt_drops_i        (opt_drops),
      .bvr_opt_learn_i        (opt_learn),
      .bvr_opt_group_i        (opt_group),
      .bvr_opt_step_i         (opt_step),
      .bvr_dpwm_state_i       (dpwm_state),
      .bvr_regs_rail_en_o     (rail_en),
      .bvr_regs_min_pulse_o   (min_pulse),
      .bvr_regs_err_adv_o     (err_adv),
      .bvr_regs_iph_lead_o    (iph_lead),
      .bvr_regs_umin_o        (umin),
      .bvr_regs_umax_o        (umax),
      .bvr_regs_coef_o        (coef),
      .bvr_regs_shift_o       (shift),
      .bvr_regs_commit_o      (commit),
      .bvr_regs_oc_limit_o    (oc_limit),
      .bvr_regs_oc_persist_o  (oc_persist),
      .bvr_regs_ov_thr_o      (ov_thr),
      .bvr_regs_uv_thr_o      (uv_thr),
      .bvr_regs_uv_count_o    (uv_count),
      .bvr_regs_share_shift_o (share_shift),
      .bvr_regs_share_pshift_o(share_pshift),
      .bvr_regs_trim_limit_o  (trim_limit),
      .bvr_regs_backoff_o     (backoff),
      .bvr_regs_err_frozen_o  (err_frozen),
      .bvr_regs_err_soft_shift_o(err_soft_shift),
      .bvr_regs_fe_min_o      (fe_min),
      .bvr_regs_fe_max_o      (fe_max),
      .bvr_regs_fe_med_o      (fe_med),
      .bvr_regs_fe_stuck_o    (fe_stuck),
      .bvr_regs_fe_stale_o    (fe_stale),
      .bvr_regs_cnt_clr_o     (cnt_clr),
      .bvr_regs_vset_o        (vset),
      .bvr_regs_slew_o        (slew),
      .bvr_regs_force_n_o     (force_n),
      .bvr_regs_auto_shed_o   (auto_shed),
      .bvr_regs_dwell_o       (dwell),
      .bvr_regs_add_thr_o     (add_thr),
      .bvr_regs_shed_thr_o    (shed_thr),
      .bvr_regs_err_band_o    (err_band),
      .bvr_regs_fault_clr_o   (fault_clr),
      .bvr_regs_dt_wr_o       (dt_wr),
      .bvr_regs_dt_lh_o       (dt_lh),
      .bvr_regs_dt_hl_o       (dt_hl),
      .bvr_regs_floor_wr_o    (floor_wr),
      .bvr_regs_floor_lh_o    (floor_lh),
      .bvr_regs_floor_hl_o    (floor_hl),
      .bvr_regs_table_o       (table_out),
      .bvr_regs_band_thr_o    (band_thr),
      .bvr_regs_band_hyst_o   (band_hyst),
      .bvr_regs_opt_en_o      (opt_en),
      .bvr_regs_opt_settle_o  (opt_settle),
      .bvr_regs_opt_step_o    (opt_start_step),
      .bvr_regs_opt_step_max_o(opt_step_max),
      .bvr_regs_opt_conv_o    (opt_conv),
      .bvr_regs_learn_sel_o   (learn_sel),
      .bvr_regs_pe_win_o      (pe_win),
      .bvr_regs_pe_settle_o   (pe_settle),
      .bvr_regs_pe_var_shift_o(pe_var_shift),
      .bvr_regs_pe_k_o        (pe_k),
      .bvr_regs_pe_var_init_o (pe_var_init),
      .bvr_regs_pe_var_load_o (pe_var_load),
      .bvr_regs_pe_rej_limit_o(pe_rej_limit),
      .bvr_regs_pe_load_delta_o(pe_load_delta),
      .bvr_regs_pe_contrast_o (pe_contrast_limit),
      .bvr_regs_opt_pairs_o   (opt_pairs),
      .bvr_regs_opt_pairs_max_o(opt_pairs_max),
      .bvr_regs_opt_trim_step_max_o(opt_trim_step_max),
      .bvr_regs_opt_reruns_o  (opt_reruns),
      .bvr_regs_pe_pair_limit_o(pe_pair_limit),
      .bvr_regs_pe_offs_shift_o(pe_offs_shift)
  );

  // ---------------------------------------------------------------------------
  // Learned-optimum readback of the optimizer, one register behind the select
  // ---------------------------------------------------------------------------
  logic [17:0] learn_table[32];

  initial foreach (learn_table[i]) learn_table[i] = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) opt_learn <= '0;
    else opt_learn <= learn_table[learn_sel];
  end

  // ---------------------------------------------------------------------------
  // Register map as specified
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] at(int address);
    return 12'(address);
  endfunction

  // Reset bank of the rail's full phase count
  function automatic logic [31:0] coef_bank(int rail, int word);
    /*verilator no_inline_task*/
    logic [BVR_RST_BANK_W-1:0] bank;
    bank = (RAILS == 1) ? BVR_RST_BANK_6P : (rail == 0) ? BVR_RST_BANK_4P : BVR_RST_BANK_2P;
    if (word == 3) return {27'd0, bank[96+:5]};
    return bank[word*32+:32];
  endfunction

  // Front-end channel words by channel type
  function automatic logic [31:0] fe_range_spec(int channel, bit want_mask);
    if (channel < 2) return want_mask ? 32'h00FF_00FF : 32'h007F_0080;
    if (channel < 8) return want_mask ? 32'h03FF_03FF : 32'h01FF_0200;
    return want_mask ? 32'h0FFF_0FFF : 32'h0FFF_0000;
  endfunction

  function automatic logic [31:0] fe_chan_reset_spec(int channel);
    if (channel < 2) return 32'h0040_0000;
    if (channel < 8) return 32'h0040_4001;
    if (channel == 8) return 32'h0040_0001;
    return 32'h0040_4001;
  endfunction

  function automatic void spec(input logic [11:0] addr, output access_e access,
                               output logic [31:0] reset, output logic [31:0] mask);
    /*verilator no_inline_task*/
    int offset;
    access = NONE;
    reset  = '0;
    mask   = '0;
    if (addr[1:0] != 2'b00) return;

    case (addr)
      12'h000: begin access = RO;  reset = 32'h4256_5243; end
      12'h004: begin access = RO;  reset = (RAILS == 1) ? 32'h0000_0616 : 32'h0000_2426; end
      12'h008: begin access = RW;  reset = (1 << RAILS) - 1; mask = (1 << RAILS) - 1; end
      12'h00C: begin access = RO; end
      12'h010: begin access = W1C; mask = (RAILS == 1) ? 32'h3D : 32'h3F; end
      12'h014: begin access = RW;  mask = (RAILS == 1) ? 32'h3D : 32'h3F; end
      12'h018: begin access = W1C; mask = 32'h7F; end
      12'h01C: if (RAILS == 2) begin access = W1C; mask = 32'h7F; end
      12'h020: begin access = W1S; mask = (1 << RAILS) - 1; end
      12'h024: begin access = W1P; mask = 32'h1; end
      12'h028: begin access = RW;  reset = 32'h0018_3020; mask = 32'h00FF_FFFF; end
      12'h02C: begin access = RW;  reset = 32'h2000_0040; mask = 32'h3FFF_3FFF; end
      12'h030: begin access = RW;  reset = 32'h0008_0190; mask = 32'h000F_03FF; end
      12'h034: begin access = RW;  reset = 32'h0008_CE32; mask = 32'h00FF_FFFF; end
      12'h038: begin access = RW;  reset = 32'h0100_0016; mask = 32'h03FF_00FF; end
      12'h03C: begin access = RW;  reset = 32'h0000_0008; mask = 32'h0000_00FF; end
      12'h044: begin access = RW;  reset = 32'h0300_0000; mask = 32'h0700_0000; end
      12'h048: begin access = RW;  reset = 32'h0000_0100; mask = 32'h0000_FFFF; end
      12'h080: begin access = RW;  reset = 32'h4010_0400; mask = 32'hFFFF_FF01; end
      12'h084: begin access = RW;  reset = 32'h0000_0100; mask = 32'h0000_FFFF; end
      12'h088: begin access = RW;  reset = 32'h3004_0807; mask = 32'hFF0F_FF1F; end
      12'h08C: begin access = RW;  reset = 32'h0100_0000; mask = 32'hFFFF_FFFF; end
      12'h090: begin access = RW;  reset = 32'h0014_0008; mask = 32'h03FF_FFFF; end
      12'h094: begin access = RWI; mask = 32'h0000_001F; end
      12'h098: begin access = RO; end
      12'h09C: begin access = RO;  reset = 32'h0010_0000; end
      12'h0A0: begin access = RO; end
      12'h0A4: begin access = RO; end
      12'h0A8: begin access = RO; end
      12'h0AC: begin access = RO;  reset = 32'h0100_0000; end
      12'h0B0: begin access = RO; end
      12'h0B4: begin access = RO; end
      12'h0B8: begin access = RO; end
      12'h0BC: begin access = RW;  reset = 32'h0004_1082; mask = 32'h000F_FFFF; end
      12'h0C0: begin access = RW;  reset = 32'h0000_0FA0; mask = 32'h0000_FFFF; end
      12'h0C4: begin access = RO; end
      12'h0C8: begin access = RO; end
      12'h0CC: begin access = RW;  reset = PE_PAIR_RESET; mask = 32'h000F_FFFF; end
      12'h0D0: begin access = RO;  reset = OFFS_RESET[31:0]; end
      12'h0D4: if (RAILS == 2) begin access = RO; reset = OFFS_RESET[63:32]; end
      12'h0D8: begin access = RO; end
      12'h0DC: begin access = RO; end
      12'h0E0: begin access = RO;  reset = 32'h0100_0000; end
      12'h0E4: begin access = RO; end
      12'h0E8: begin access = RO; end
      12'h330: begin access = RO; end
      default: ;
    endcase

    // Rail registers
    for (int rail = 0; rail < RAILS; rail++) begin
      offset = int'(addr) - ('h100 + 'h40 * rail);
      case (offset)
        'h00: begin access = RW; reset = 32'h0001_0320; mask = 32'h00FF_03FF; end
        'h04: begin access = RW; reset = 32'h0040_0000; mask = 32'h00FF_0107; end
        'h08: begin access = RW; reset = 32'h0064_0096; mask = 32'h03FF_03FF; end
        'h0C: begin access = RW; reset = 32'h0000_000A; mask = 32'h0000_00FF; end
        'h10: begin access = RW; reset = coef_bank(rail, 0); mask = 32'hFFFF_FFFF; end
        'h14: begin access = RW; reset = coef_bank(rail, 1); mask = 32'hFFFF_FFFF; end
        'h18: begin access = RW; reset = coef_bank(rail, 2); mask = 32'hFFFF_FFFF; end
        'h1C: begin access = RW; reset = coef_bank(rail, 3); mask = 32'h0000_001F; end
        'h20: begin access = RW; reset = 32'h015E_0096; mask = 32'h1FFF_1FFF; end
        'h24: begin access = RW; reset = 32'h0014_0258; mask = 32'h1FFF_1FFF; end
        'h28: access = RO;
        'h2C: access = RO;
        default: ;
      endcase
    end

    // Phase, table and counter arrays
    for (int p = 0; p < 6; p++) begin
      if (addr == at('h200 + 4 * p)) begin access = RO; reset = 32'h0000_CDCD; end
      if (addr == at('h220 + 4 * p)) begin access = RW; reset = 32'h0000_CDCD; mask = 32'hFFFF; end
      if (addr == at('h240 + 4 * p)) begin access = RW; mask = 32'hFFFF; end
      if (addr == at('h334 + 4 * p)) access = RO;
    end
    for (int i = 0; i < 4 * RAILS; i++) begin
      if (addr == at('h260 + 4 * i)) begin access = RW; reset = 32'h0000_CDCD; mask = 32'hFFFF; end
    end
    for (int c = 0; c < 10; c++) begin
      if (addr == at('h300 + 4 * c) && (c != 1 || RAILS == 2)) access = RO;
      if (addr == at('h180 + 4 * c) && (c != 1 || RAILS == 2)) begin
        access = RW;
        reset  = fe_range_spec(c, 1'b0);
        mask   = fe_range_spec(c, 1'b1);
      end
      if (addr == at('h1C0 + 4 * c) && (c != 1 || RAILS == 2)) begin
        access = RW;
        reset  = fe_chan_reset_spec(c);
        mask   = 32'h00FF_FF01;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int errors = 0;

  function automatic void check(bit condition, string message);
    /*verilator no_inline_task*/
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("[%0t] regs %0d-rail: %s", $time, RAILS, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // APB master, driven and sampled on the falling edge
  // ---------------------------------------------------------------------------
  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata,
                          output bit slverr, input bit strobe_period = 1'b0);
    /*verilator no_inline_task*/
    int waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 50) begin
        check(0, "PREADY never rose");
        break;
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    period = strobe_period;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    period  = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit slverr;
    apb_xfer(1'b1, addr, data, strb, rdata, slverr);
    check(!slverr, $sformatf("write to 0x%03h returned PSLVERR", addr));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected);
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit slverr;
    apb_xfer(1'b0, addr, '0, '0, rdata, slverr);
    check(!slverr && rdata === expected,
          $sformatf("read 0x%03h: got 0x%08h err %0d, expected 0x%08h", addr, rdata, slverr,
                    expected));
  endtask

  task automatic period_strobe();
    /*verilator no_inline_task*/
    @(negedge clk);
    period = 1'b1;
    @(negedge clk);
    period = 1'b0;
  endtask

  task automatic do_reset();
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Write model
  // ---------------------------------------------------------------------------
  logic [31:0] model[logic [11:0]];

  // Sharing, estimator and optimizer words with a live copy
  logic [11:0] opt_words[9] = '{
      12'h038, 12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h0BC, 12'h0C0, 12'h0CC
  };

  int var_loads = 0;

  always @(posedge clk) if (pe_var_load === 1'b1) var_loads <= var_loads + 1;

  function automatic logic [31:0] merge(logic [11:0] addr, logic [31:0] old, logic [31:0] data,
                                        logic [3:0] strb, logic [31:0] mask);
    /*verilator no_inline_task*/
    logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    logic [31:0] value = (old & ~(bytes & mask)) | (data & bytes & mask);
    if (addr >= 12'h240 && addr < 12'h258) begin
      if (value[7:0] > 8'd205) value[7:0] = 8'd205;
      if (value[15:8] > 8'd205) value[15:8] = 8'd205;
    end
    return value;
  endfunction

  function automatic logic [31:0] shadow(logic [11:0] addr);
    /*verilator no_inline_task*/
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
    if (model.exists(addr)) return model[addr];
    spec(addr, access, reset, mask);
    return reset;
  endfunction

  // Live outputs against the model, fields placed as in the map
  task automatic check_live(string where);
    /*verilator no_inline_task*/
    logic [31:0] w;
    w = shadow(12'h008);
    check(rail_en === w[RAILS-1:0], {where, ": RAIL_EN"});
    w = shadow(12'h028);
    check({iph_lead, err_adv, min_pulse} === w[23:0], {where, ": PWM_CFG"});
    w = shadow(12'h02C);
    check(umin === w[13:0] && umax === w[29:16], {where, ": COMP_CLAMP"});
    w = shadow(12'h030);
    check(oc_limit === w[9:0] && oc_persist === w[19:16], {where, ": PROT_OC"});
    w = shadow(12'h034);
    check({uv_count, uv_thr, ov_thr} === w[23:0], {where, ": PROT_VOLT"});
    w = shadow(12'h038);
    check(share_shift === w[3:0] && share_pshift === w[7:4] && trim_limit === w[25:16],
          {where, ": SHARE"});
    w = shadow(12'h03C);
    check(backoff === w[7:0], {where, ": DT_CFG"});
    check(err_soft_shift === shadow(12'h044) [26:24], {where, ": FE_ERR_CFG"});
    check(err_frozen === shadow(12'h048) [15:0], {where, ": FE_ERR_FROZEN"});
    for (int c = 0; c < 10; c++) begin
      if (c != 1 || RAILS == 2) begin
        w = shadow(at('h180 + 4 * c));
        check(fe_min[c*12+:12] === w[11:0] && fe_max[c*12+:12] === w[27:16],
              $sformatf("%s: FE_RANGE of channel %0d", where, c));
        w = shadow(at('h1C0 + 4 * c));
        check(fe_med[c] === w[0] && fe_stuck[c*8+:8] === w[15:8] && fe_stale[c*8+:8] === w[23:16],
              $sformatf("%s: FE_CHAN of channel %0d", where, c));
      end
    end
    w = shadow(12'h080);
    check(opt_en === w[0] && opt_conv === w[15:8] && opt_start_step === w[23:16] &&
          opt_step_max === w[31:24], {where, ": OPT_CTRL"});
    check(opt_settle === shadow(12'h084) [15:0], {where, ": OPT_SETTLE"});
    w = shadow(12'h088);
    check(pe_win === w[4:0] && pe_settle === w[15:8] && pe_var_shift === w[19:16] &&
          pe_k === w[31:24], {where, ": PE_CFG"});
    check(pe_var_init === shadow(12'h08C), {where, ": PE_VAR_INIT"});
    w = shadow(12'h090);
    check(pe_rej_limit === w[15:0] && pe_load_delta === w[25:16], {where, ": PE_LIMITS"});
    w = shadow(12'h0BC);
    check(opt_pairs === w[3:0] && opt_pairs_max === w[7:4] && opt_trim_step_max === w[15:8] &&
          opt_reruns === w[19:16], {where, ": OPT_POOL"});
    check(pe_contrast_limit === shadow(12'h0C0) [15:0], {where, ": PE_CONTRAST"});
    w = shadow(12'h0CC);
    check(pe_pair_limit === w[15:0] && pe_offs_shift === w[19:16], {where, ": PE_PAIR"});

    for (int r = 0; r < RAILS; r++) begin
      logic [11:0] base = at('h100 + 'h40 * r);
      w = shadow(base);
      check(vset[r*10+:10] === w[9:0] && slew[r*8+:8] === w[23:16], {where, ": VSET"});
      w = shadow(base + 12'h04);
      check(force_n[r*3+:3] === w[2:0] && auto_shed[r] === w[8] && dwell[r*8+:8] === w[23:16],
            {where, ": SHED"});
      w = shadow(base + 12'h08);
      check(add_thr[r*10+:10] === w[9:0] && shed_thr[r*10+:10] === w[25:16],
            {where, ": SHED_THR"});
      check(err_band[r*8+:8] === shadow(base + 12'h0C) [7:0], {where, ": ERR_BAND"});
      check(band_thr[r*39+:39] === {shadow(base + 12'h24) [12:0], shadow(base + 12'h20) [28:16],
                                    shadow(base + 12'h20) [12:0]}, {where, ": BAND_THR"});
      check(band_hyst[r*13+:13] === shadow(base + 12'h24) [28:16], {where, ": HYST"});
      for (int b = 0; b < 4; b++) begin
        check(table_out[(r*4+b)*16+:16] === shadow(12'h260 + 12'(4 * (4 * r + b))) [15:0],
              {where, ": DT_TABLE"});
      end
    end
  endtask

  // Coefficients, dead-time shadows and the learn select drive their outputs at once
  task automatic check_direct(string where);
    /*verilator no_inline_task*/
    check(learn_sel === shadow(12'h094) [4:0], {where, ": LEARN_SEL"});
    for (int r = 0; r < RAILS; r++) begin
      logic [11:0] base = at('h100 + 'h40 * r);
      check(coef[r*96+:96] === {shadow(base + 12'h18), shadow(base + 12'h14),
                                shadow(base + 12'h10)}, {where, ": coefficients"});
      check(shift[r*5+:5] === shadow(base + 12'h1C) [4:0], {where, ": shift"});
    end
    for (int p = 0; p < 6; p++) begin
      check({dt_hl[p*8+:8], dt_lh[p*8+:8]} === shadow(12'h220 + 12'(4 * p)) [15:0],
            {where, ": DT_CMD outputs"});
      check({floor_hl[p*8+:8], floor_lh[p*8+:8]} === shadow(12'h240 + 12'(4 * p)) [15:0],
            {where, ": FLOOR outputs"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Every word of the map and a few misaligned addresses, then RO and
  // unmapped writes, which must leave every register as it was
  task automatic test_reset_values();
    /*verilator no_inline_task*/
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
    logic [31:0] rdata;
    bit slverr;

    for (int pass = 0; pass < 2; pass++) begin
      for (int a = 0; a < 12'h400; a += 4) begin
        spec(12'(a), access, reset, mask);
        apb_xfer(1'b0, 12'(a), '0, '0, rdata, slverr);
        if (access == NONE) check(slverr, $sformatf("unmapped 0x%03h without PSLVERR", a));
        else
          check(!slverr && rdata === reset,
                $sformatf("reset of 0x%03h: got 0x%08h err %0d, expected 0x%08h", a, rdata,
                          slverr, reset));
      end
      if (pass == 0) begin
        for (int a = 0; a < 12'h400; a += 4) begin
          spec(12'(a), access, reset, mask);
          if (access == NONE || access == RO) begin
            apb_xfer(1'b1, 12'(a), 32'hFFFF_FFFF, 4'hF, rdata, slverr);
            check(slverr, $sformatf("write to 0x%03h without PSLVERR", a));
          end
        end
        apb_xfer(1'b0, 12'h009, '0, '0, rdata, slverr);
        check(slverr, "misaligned read without PSLVERR");
        apb_xfer(1'b1, 12'h02A, 32'hFFFF_FFFF, 4'hF, rdata, slverr);
        check(slverr, "misaligned write without PSLVERR");
        period_strobe();
      end
    end
    check_live("after reset");
    check_direct("after reset");
    check(irq === 1'b0 && commit === '0 && dt_wr === '0 && floor_wr === '0 && cnt_clr === 1'b0 &&
          pe_var_load === 1'b0, "control outputs not idle after reset");
  endtask

  // Random read-write traffic with byte strobes against the model
  task automatic test_rw_random();
    /*verilator no_inline_task*/
    logic [11:0] writable[$];
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
    logic [31:0] rdata;
    bit slverr;

    for (int a = 0; a < 12'h400; a += 4) begin
      spec(12'(a), access, reset, mask);
      if (access == RW || access == RWI) writable.push_back(12'(a));
    end

    for (int n = 0; n < 1500; n++) begin
      logic [11:0] addr = writable[$urandom_range(writable.size() - 1)];
      spec(addr, access, reset, mask);
      if ($urandom_range(2) != 0) begin
        logic [31:0] data = $urandom;
        logic [3:0] strb = 4'($urandom);
        apb_xfer(1'b1, addr, data, strb, rdata, slverr);
        check(!slverr, $sformatf("write 0x%03h PSLVERR", addr));
        model[addr] = merge(addr, shadow(addr), data, strb, mask);
      end else begin
        apb_xfer(1'b0, addr, '0, '0, rdata, slverr);
        check(!slverr && rdata === shadow(addr),
              $sformatf("read 0x%03h: got 0x%08h, expected 0x%08h", addr, rdata, shadow(addr)));
      end
      check_direct("random traffic");
      if (n % 100 == 99) begin
        period_strobe();
        check_live("random traffic");
      end
    end
  endtask

  // Shadow to live at the boundary, UPDATE_PENDING, and a write that lands
  // in the boundary cycle itself
  task automatic test_shadow_live();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit slverr;
    int loads_before;

    period_strobe();
    reg_expect(12'h00C, 32'h0);

    reg_write(12'h028, 32'h0011_2233);
    model[12'h028] = 32'h0011_2233;
    check(min_pulse === 8'h20 && err_adv === 8'h30, "PWM_CFG went live before the boundary");
    reg_expect(12'h028, 32'h0011_2233);
    reg_expect(12'h00C, 32'h0001_0000);
    period_strobe();
    check(min_pulse === 8'h33 && err_adv === 8'h22 && iph_lead === 8'h11,
          "PWM_CFG not live after the boundary");
    reg_expect(12'h00C, 32'h0);

    // Write completing in the period-strobe cycle goes live one boundary later
    apb_xfer(1'b1, at('h100 + 'h40 * (RAILS - 1)), 32'h0005_02BC, 4'hF, rdata, slverr, 1'b1);
    model[at('h100+'h40*(RAILS-1))] = 32'h0005_02BC;
    check(!slverr, "VSET write PSLVERR");
    check(vset[(RAILS-1)*10+:10] === 10'd800, "VSET live in its own boundary cycle");
    reg_expect(12'h00C, 32'h0001_0000);
    period_strobe();
    check(vset[(RAILS-1)*10+:10] === 10'd700 && slew[(RAILS-1)*8+:8] === 8'd5,
          "VSET not live at the following boundary");
    reg_expect(12'h00C, 32'h0);

    // Coefficient writes are shadow only and do not flag a pending update
    reg_write(12'h110, 32'h1234_5678);
    model[12'h110] = 32'h1234_5678;
    check(coef[31:0] === 32'h1234_5678, "coefficient shadow not on the output");
    reg_expect(12'h00C, 32'h0);

    // Dead-time command and floor pulses in the period-strobe cycle
    reg_write(12'h228, 32'h0000_3C14);
    reg_write(12'h24C, 32'h0000_F00A);
    model[12'h228] = 32'h0000_3C14;
    model[12'h24C] = 32'h0000_CD0A;
    reg_expect(12'h24C, 32'h0000_CD0A);
    check(dt_wr === '0 && floor_wr === '0, "dead-time pulse before the boundary");
    @(negedge clk);
    period = 1'b1;
    #0.1;
    check(dt_wr === 6'b000100 && floor_wr === 6'b001000, "dead-time pulses missing");
    check(dt_lh[16+:8] === 8'h14 && dt_hl[16+:8] === 8'h3C, "DT_CMD values");
    check(floor_lh[24+:8] === 8'h0A && floor_hl[24+:8] === 8'hCD, "FLOOR saturation");
    @(negedge clk);
    period = 1'b0;
    check(dt_wr === '0 && floor_wr === '0, "dead-time pulse outside the boundary");
    period_strobe();
    check_live("shadow and live");
    check_direct("shadow and live");

    // Optimizer, estimator and sharing words hold their live value until the boundary
    foreach (opt_words[k]) begin
      access_e access;
      logic [31:0] reset;
      logic [31:0] mask;
      logic [31:0] data = $urandom;
      int loads = var_loads;
      spec(opt_words[k], access, reset, mask);
      reg_write(opt_words[k], data);
      check_live($sformatf("0x%03h written, before the boundary", opt_words[k]));
      reg_expect(12'h00C, 32'h0001_0000);
      model[opt_words[k]] = merge(opt_words[k], shadow(opt_words[k]), data, 4'hF, mask);
      reg_expect(opt_words[k], model[opt_words[k]]);
      period_strobe();
      check_live($sformatf("0x%03h written, after the boundary", opt_words[k]));
      reg_expect(12'h00C, 32'h0);
      check(var_loads - loads == int'(opt_words[k] == 12'h08C),
            $sformatf("0x%03h written: %0d variance reloads", opt_words[k], var_loads - loads));
    end

    // PE_VAR_INIT reload pulse, one cycle long, in the first cycle the value is live
    loads_before = var_loads;
    reg_write(12'h08C, 32'h00AB_CDEF);
    @(negedge clk);
    check(pe_var_load === 1'b0 && var_loads == loads_before, "variance reload before the boundary");
    period = 1'b1;
    #0.1;
    check(pe_var_load === 1'b0, "variance reload in the boundary cycle");
    @(negedge clk);
    period = 1'b0;
    #0.1;
    check(pe_var_load === 1'b1 && pe_var_init === 32'h00AB_CDEF,
          "variance reload missing with the new value");
    @(negedge clk);
    check(pe_var_load === 1'b0, "variance reload longer than one cycle");
    model[12'h08C] = 32'h00AB_CDEF;
    loads_before = var_loads;
    period_strobe();
    repeat (2) @(negedge clk);
    check(var_loads == loads_before, "variance reload at a boundary with nothing written");

    // A write completing in the boundary cycle reloads at the following boundary
    apb_xfer(1'b1, 12'h08C, 32'h0000_1234, 4'h3, rdata, slverr, 1'b1);
    check(!slverr, "PE_VAR_INIT write PSLVERR");
    model[12'h08C] = 32'h00AB_1234;
    repeat (2) @(negedge clk);
    check(var_loads == loads_before && pe_var_init === 32'h00AB_CDEF,
          "write in the boundary cycle went live at once");
    period_strobe();
    #0.1;
    check(pe_var_load === 1'b1 && pe_var_init === 32'h00AB_1234, "late write not reloaded");
    @(negedge clk);
    check_live("variance reload");
  endtask

  // Learn select acts at once and a LEARN read right after it sees the new entry
  task automatic test_learn_sel();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit slverr;

    foreach (learn_table[i]) learn_table[i] = 18'($urandom);
    for (int n = 0; n < 40; n++) begin
      logic [4:0] select = 5'($urandom);
      logic [31:0] data = {27'($urandom), select};
      logic [3:0] strb = (n % 4 == 3) ? 4'hE : 4'hF;

      // Write access immediately followed by the setup phase of the read
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = 12'h094;
      pwdata  = data;
      pstrb   = strb;
      @(negedge clk);
      penable = 1'b1;
      #0.1;
      check(pready === 1'b1 && pslverr === 1'b0, "LEARN_SEL write not accepted");
      @(negedge clk);
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = 12'h098;
      pstrb   = 4'h0;
      if (strb[0]) model[12'h094] = {27'd0, select};
      check(learn_sel === shadow(12'h094) [4:0], "LEARN_SEL not applied at once");
      @(negedge clk);
      penable = 1'b1;
      #0.1;
      check(pready === 1'b1 && pslverr === 1'b0 &&
            prdata === {14'd0, learn_table[shadow(12'h094) [4:0]]},
            $sformatf("LEARN after select 0x%02h: got 0x%08h, expected 0x%08h",
                      shadow(12'h094) [4:0], prdata, {14'd0, learn_table[shadow(12'h094) [4:0]]}));
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;

      reg_expect(12'h094, shadow(12'h094));
      reg_expect(12'h00C, 32'h0);
      if (n % 8 == 7) begin
        learn_table[shadow(12'h094) [4:0]] = 18'($urandom);
        repeat (2) @(negedge clk);
        reg_expect(12'h098, {14'd0, learn_table[shadow(12'h094) [4:0]]});
      end
    end
    period_strobe();
    check_live("learn select");
  endtask

  // Interrupt status, enables, fault clear, counter clear and commit
  task automatic test_events();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit slverr;
    logic [1:0] fault_bits = (RAILS == 2) ? 2'b11 : 2'b01;

    // Each source sets its bit, the interrupt follows the enable
    @(negedge clk);
    rej_evt = 1'b1;
    oc_evt = 1'b1;
    prot_shoot = 6'b010000;
    seq_fault_evt = '1;
    @(negedge clk);
    rej_evt = 1'b0;
    oc_evt = 1'b0;
    prot_shoot = '0;
    seq_fault_evt = '0;
    reg_expect(12'h010, {27'd0, 3'b111, fault_bits});
    check(irq === 1'b0, "interrupt without enable");
    reg_write(12'h014, 32'hFFFF_FFFF);
    reg_expect(12'h014, (RAILS == 2) ? 32'h3F : 32'h3D);
    @(negedge clk);
    check(irq === 1'b1, "interrupt missing");

    // Strobe off means no clear
    reg_write(12'h010, 32'h1F, 4'h0);
    reg_expect(12'h010, {27'd0, 3'b111, fault_bits});
    reg_write(12'h010, 32'h1F);
    reg_expect(12'h010, 32'h0);
    @(negedge clk);
    check(irq === 1'b0, "interrupt held after clear");

    // A set meeting a clear wins
    @(negedge clk);
    rej_evt = 1'b1;
    @(negedge clk);
    rej_evt = 1'b0;
    fork
      apb_xfer(1'b1, 12'h010, 32'h10, 4'hF, rdata, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        rej_evt = 1'b1;
        @(negedge clk);
        rej_evt = 1'b0;
      end
    join
    reg_expect(12'h010, 32'h10);
    reg_write(12'h014, 32'h0);
    @(negedge clk);
    check(irq === 1'b0, "interrupt after enable cleared");
    reg_write(12'h010, 32'h10);

    // STALLED sets when a rail's bit rises, and not while the bit stays high
    reg_write(12'h014, 32'h20);
    @(negedge clk);
    opt_stalled[RAILS-1] = 1'b1;
    @(negedge clk);
    check(irq === 1'b1, "interrupt missing in the cycle after STALLED rose");
    reg_expect(12'h010, 32'h20);
    reg_write(12'h010, 32'h20);
    repeat (4) @(negedge clk);
    reg_expect(12'h010, 32'h0);
    check(irq === 1'b0, "interrupt held while STALLED stays high after the clear");
    opt_stalled[0] = 1'b1;
    repeat (2) @(negedge clk);
    reg_expect(12'h010, (RAILS == 2) ? 32'h20 : 32'h0);
    reg_write(12'h010, 32'h20);
    opt_stalled = '0;
    repeat (2) @(negedge clk);
    reg_expect(12'h010, 32'h0);
    opt_stalled[0] = 1'b1;
    @(negedge clk);
    opt_stalled[0] = 1'b0;
    reg_expect(12'h010, 32'h20);
    reg_write(12'h010, 32'h20);
    reg_write(12'h014, 32'h0);
    @(negedge clk);
    check(irq === 1'b0, "interrupt after STALLED cleared");

    // Fault causes read through, a write pulses the clear in its access cycle
    seq_fault = {RAILS{8'hFF}};
    reg_expect(12'h018, 32'h7F);
    fork
      apb_xfer(1'b1, at('h018 + 'h4 * (RAILS - 1)), 32'hFFFF_FF41, 4'hF, rdata, slverr);
      begin
        @(negedge clk);
        #0.1;
        check(fault_clr === '0, "fault clear in the setup phase");
        @(negedge clk);
        #0.1;
        check(fault_clr === ({{(RAILS * 8 - 8) {1'b0}}, 8'h41} << (8 * (RAILS - 1))),
              "fault clear pulse");
        @(negedge clk);
        #0.1;
        check(fault_clr === '0, "fault clear longer than one cycle");
      end
    join
    seq_fault = '0;

    // Counter clear pulses and reads zero
    fork
      reg_write(12'h024, 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        #0.1;
        check(cnt_clr === 1'b1, "counter clear pulse");
        @(negedge clk);
        #0.1;
        check(cnt_clr === 1'b0, "counter clear longer than one cycle");
      end
    join
    reg_expect(12'h024, 32'h0);

    // Commit: pending, armed at the boundary, done drops it
    reg_write(12'h020, 32'h1);
    reg_expect(12'h020, 32'h1);
    reg_expect(12'h00C, 32'h0002_0000);
    check(commit === '0, "commit armed before the boundary");
    period_strobe();
    check(commit[0] === 1'b1, "commit not armed at the boundary");
    reg_write(12'h020, 32'h1);
    check(commit[0] === 1'b1, "commit dropped while armed");
    @(negedge clk);
    commit_done[0] = 1'b1;
    @(negedge clk);
    commit_done[0] = 1'b0;
    check(commit === '0, "commit held after done");
    reg_expect(12'h020, 32'h0);
    period_strobe();
    check(commit === '0, "commit re-armed after absorbed write");
    if (RAILS == 2) begin
      reg_write(12'h020, 32'h2);
      period_strobe();
      check(commit[RAILS-1] === 1'b1 && commit[0] === 1'b0, "rail-1 commit not armed");
      @(negedge clk);
      commit_done[RAILS-1] = 1'b1;
      @(negedge clk);
      commit_done = '0;
      reg_expect(12'h020, 32'h0);
    end
  endtask

  // Requests meeting on one register
  task automatic commit_done_pulse(int rail);
    /*verilator no_inline_task*/
    @(negedge clk);
    commit_done[rail] = 1'b1;
    @(negedge clk);
    commit_done[rail] = 1'b0;
  endtask

  task automatic test_races();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit slverr;

    // Two commits while pending arm one copy
    reg_write(12'h020, 32'h1);
    reg_write(12'h020, 32'h1);
    reg_expect(12'h00C, 32'h0002_0000);
    period_strobe();
    check(commit[0] === 1'b1, "commit not armed at the boundary");
    commit_done_pulse(0);
    check(commit === '0, "commit held after done");
    reg_expect(12'h020, 32'h0);
    period_strobe();
    check(commit === '0, "a second copy armed from a commit written while pending");

    // A commit completing in the arming cycle is absorbed
    reg_write(12'h020, 32'h1);
    apb_xfer(1'b1, 12'h020, 32'h1, 4'hF, rdata, slverr, 1'b1);
    check(!slverr && commit[0] === 1'b1, "commit not armed when written again in the arming cycle");
    commit_done_pulse(0);
    reg_expect(12'h020, 32'h0);
    period_strobe();
    check(commit === '0, "commit written in the arming cycle armed again");

    // A commit while armed is ignored, and a shadow write reaches the bank output at once
    reg_write(12'h020, 32'h1);
    period_strobe();
    reg_write(12'h110, 32'h0BAD_F00D);
    model[12'h110] = 32'h0BAD_F00D;
    reg_write(12'h020, 32'h1);
    check(commit[0] === 1'b1 && coef[31:0] === 32'h0BAD_F00D, "armed commit or shadow bank");
    commit_done_pulse(0);
    reg_expect(12'h020, 32'h0);
    period_strobe();
    check(commit === '0, "commit written while armed armed again");

    // Enable written in the cycle a source sets its status bit: line high in the next cycle
    fork
      apb_xfer(1'b1, 12'h014, 32'h10, 4'hF, rdata, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        rej_evt = 1'b1;
        @(negedge clk);
        rej_evt = 1'b0;
        check(irq === 1'b1, "interrupt not high after enable and set in one cycle");
      end
    join
    reg_write(12'h010, 32'h10);
    reg_write(12'h014, 32'h0);
    model[12'h014] = 32'h0;
    @(negedge clk);
    check(irq === 1'b0, "interrupt held after clear");

    // DT_CMD written before a boundary and again in the boundary cycle: the
    // first value goes at this boundary and the second at the next
    reg_write(12'h230, 32'h0000_6464);
    fork
      apb_xfer(1'b1, 12'h230, 32'h0000_5050, 4'hF, rdata, slverr, 1'b1);
      begin
        @(negedge clk);
        @(negedge clk);
        #0.1;
        check(dt_wr[4] === 1'b1 && dt_lh[4*8+:8] === 8'h64 && dt_hl[4*8+:8] === 8'h64,
              "first DT_CMD value not handed over at the boundary");
      end
    join
    model[12'h230] = 32'h0000_5050;
    #0.1;
    check(dt_wr === '0, "dead-time pulse outside the boundary");
    @(negedge clk);
    period = 1'b1;
    #0.1;
    check(dt_wr[4] === 1'b1 && dt_lh[4*8+:8] === 8'h50 && dt_hl[4*8+:8] === 8'h50,
          "DT_CMD written in the boundary cycle not handed over at the next boundary");
    @(negedge clk);
    period = 1'b0;
    period_strobe();
    check(dt_wr === '0, "dead-time pulse repeated");
    reg_expect(12'h00C, 32'h0);
    check_live("races");
    check_direct("races");
  endtask

  // Read-only views of unit outputs
  task automatic test_ro_views();
    /*verilator no_inline_task*/
    for (int n = 0; n < 20; n++) begin
      seq_state    = (RAILS * 2)'($urandom);
      seq_nactive  = (RAILS * 3)'($urandom);
      comp_duty    = (RAILS * 14)'({$urandom, $urandom});
      prot_irail   = (RAILS * 13)'({$urandom, $urandom});
      opt_band     = (RAILS * 2)'($urandom);
      oc_cnt       = 16'($urandom);
      shoot_cnt    = {$urandom, $urandom, $urandom};
      opt_dt_lh    = 48'({$urandom, $urandom});
      opt_dt_hl    = 48'({$urandom, $urandom});
      opt_floor_lh = 48'({$urandom, $urandom});
      opt_floor_hl = 48'({$urandom, $urandom});
      rej_cnt      = {$urandom, $urandom, $urandom, $urandom, $urandom};
      pe_dp         = 24'($urandom);
      pe_z          = 24'($urandom);
      pe_var        = 46'({$urandom, $urandom});
      pe_busy       = 1'($urandom);
      pe_flag       = 1'($urandom);
      pe_order      = 1'($urandom);
      pe_lead       = 1'($urandom);
      pe_pool_n     = 5'($urandom);
      pe_groups     = 5'($urandom);
      pe_sum        = 29'($urandom);
      pe_contrast   = $urandom;
      opt_converged = RAILS'($urandom);
      opt_trim_settled = RAILS'($urandom);
      opt_decisions = 16'($urandom);
      opt_drops     = 16'($urandom);
      opt_stalled   = RAILS'($urandom);
      pe_offs       = {$urandom, $urandom};
      pe_pair_c     = $urandom;
      pe_pair_o     = $urandom;
      pe_var_d      = 46'({$urandom, $urandom});
      pe_d          = 24'($urandom);
      opt_group     = 5'($urandom);
      opt_step      = 8'($urandom);
      dpwm_state    = 18'($urandom);

      begin
        logic [31:0] status = '0;
        for (int r = 0; r < RAILS; r++) begin
          status[2*r+:2]   = seq_state[2*r+:2];
          status[4+4*r+:3] = seq_nactive[3*r+:3];
        end
        reg_expect(12'h00C, status);
      end
      for (int r = 0; r < RAILS; r++) begin
        reg_expect(at('h128 + 'h40 * r), {14'd0, opt_band[2*r+:2], 2'd0, comp_duty[14*r+:14]});
        reg_expect(at('h12C + 'h40 * r), {19'd0, prot_irail[13*r+:13]});
      end
      for (int p = 0; p < 6; p++) begin
        reg_expect(12'h200 + 12'(4 * p), {opt_floor_hl[8*p+:8], opt_floor_lh[8*p+:8],
                                          opt_dt_hl[8*p+:8], opt_dt_lh[8*p+:8]});
        reg_expect(12'h334 + 12'(4 * p), {16'd0, shoot_cnt[16*p+:16]});
      end
      for (int c = 0; c < 10; c++) begin
        if (c != 1 || RAILS == 2) reg_expect(12'h300 + 12'(4 * c), {16'd0, rej_cnt[16*c+:16]});
      end
      reg_expect(12'h330, {16'd0, oc_cnt});

      reg_expect(12'h09C, {8'd0, opt_step, 3'd0, opt_group, 2'd0, 2'(opt_stalled), 2'(opt_trim_settled),
                           2'(opt_converged)});
      reg_expect(12'h0A0, {opt_drops, opt_decisions});
      reg_expect(12'h0D0, pe_offs[31:0]);
      if (RAILS == 2) reg_expect(12'h0D4, pe_offs[63:32]);
      reg_expect(12'h0D8, pe_pair_c);
      reg_expect(12'h0DC, pe_pair_o);
      reg_expect(12'h0E0, pe_var_d[31:0]);
      reg_expect(12'h0E4, {18'd0, pe_var_d[45:32]});
      reg_expect(12'h0E8, {{8{pe_d[23]}}, pe_d});
      reg_expect(12'h0A4, {{8{pe_dp[23]}}, pe_dp});
      reg_expect(12'h0A8, {{8{pe_z[23]}}, pe_z});
      reg_expect(12'h0AC, pe_var[31:0]);
      reg_expect(12'h0B0, {18'd0, pe_var[45:32]});
      reg_expect(12'h0B8, {14'd0, dpwm_state});
      reg_expect(12'h0C4, {{3{pe_sum[28]}}, pe_sum});
      reg_expect(12'h0C8, pe_contrast);

      // Verdict, group flag and pair mark follow the valid strobe only
      begin
        logic [1:0] verdict = 2'($urandom_range(2));
        logic flagged = 1'($urandom);
        logic pair = 1'($urandom);
        logic pair_flagged = 1'($urandom);
        @(negedge clk);
        pe_verdict     = verdict;
        pe_group_flag  = flagged;
        pe_pair_done   = pair;
        pe_pair_flag   = pair_flagged;
        pe_verdict_vld = 1'b1;
        @(negedge clk);
        pe_verdict_vld = 1'b0;
        pe_verdict     = ~verdict;
        pe_group_flag  = ~flagged;
        pe_pair_done   = ~pair;
        pe_pair_flag   = ~pair_flagged;
        reg_expect(12'h0B4, {10'd0, pair_flagged, pe_groups, 3'd0, pe_pool_n, pair, pe_lead,
                             pe_order, pe_flag, pe_busy, flagged, verdict});
      end
    end
  endtask

  // Reset held over an access, and reset during an access
  task automatic test_reset_access();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit slverr;
    int waits;

    reg_write(12'h028, 32'h0000_0001);

    // Read set up while reset is held completes after release with reset data
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h028;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      check(pready === 1'b0, "PREADY high in reset");
    end
    rst_n = 1'b1;
    #0.1;
    check(pready === 1'b0, "PREADY high in the release cycle");
    waits = 0;
    while (!pready && waits < 10) begin
      @(negedge clk);
      waits++;
    end
    check(waits == 1, $sformatf("read completed %0d cycles after release", waits));
    check(prdata === 32'h0018_3020 && !pslverr,
          $sformatf("read across release returned 0x%08h", prdata));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    // Write set up in the first cycle after release
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    apb_xfer(1'b1, 12'h03C, 32'h0000_0011, 4'hF, rdata, slverr);
    check(!slverr, "write after release PSLVERR");
    reg_expect(12'h03C, 32'h0000_0011);

    // Reset during the access phase of a write
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h03C;
    pwdata  = 32'h22;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
    @(negedge clk);
    model.delete();
    reg_expect(12'h03C, 32'h0000_0008);
    reg_expect(12'h028, 32'h0018_3020);
    @(negedge clk);
    check_live("after reset in traffic");
  endtask

`include "regs_header.svh"

  // FE_RANGE and FE_CHAN of each channel in turn. A write shows in its own
  // shadow only, goes live at the boundary and leaves every other channel as
  // the model holds it. Channel 1 answers PSLVERR in the six-phase build.
  task automatic test_fe_channels();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    bit          slverr;
    logic [31:0] range_word;
    logic [31:0] chan_word;
    logic [11:0] range_addr;
    logic [11:0] chan_addr;

    period_strobe();
    for (int c = 0; c < 10; c++) begin
      range_addr = at('h180 + 4 * c);
      chan_addr  = at('h1C0 + 4 * c);
      if (c == 1 && RAILS == 1) begin
        apb_xfer(1'b1, range_addr, 32'h0011_0022, 4'hF, rdata, slverr);
        check(slverr, "channel-1 FE_RANGE write without PSLVERR");
        apb_xfer(1'b1, chan_addr, 32'h0011_2201, 4'hF, rdata, slverr);
        check(slverr, "channel-1 FE_CHAN write without PSLVERR");
        apb_xfer(1'b0, range_addr, '0, '0, rdata, slverr);
        check(slverr, "channel-1 FE_RANGE read without PSLVERR");
        apb_xfer(1'b0, chan_addr, '0, '0, rdata, slverr);
        check(slverr, "channel-1 FE_CHAN read without PSLVERR");
        reg_expect(12'h00C, 32'h0);
        period_strobe();
        check_live("after channel-1 writes");
        continue;
      end

      range_word = ($urandom & fe_range_spec(c, 1'b1)) | 32'h0001_0001;
      chan_word  = {8'd0, 8'(20 + c), 8'(3 + c), 7'd0, ~fe_chan_reset_spec(c) [0]};
      reg_write(range_addr, range_word);
      reg_write(chan_addr, chan_word);
      model[range_addr] = range_word & fe_range_spec(c, 1'b1);
      model[chan_addr]  = chan_word;

      check(fe_stuck[c*8+:8] !== 8'(3 + c) && fe_stale[c*8+:8] !== 8'(20 + c),
            $sformatf("channel %0d FE_CHAN live before the boundary", c));
      reg_expect(range_addr, model[range_addr]);
      reg_expect(chan_addr, chan_word);
      reg_expect(12'h00C, 32'h0001_0000);
      for (int other = 0; other < 10; other++) begin
        if (other != c && (other != 1 || RAILS == 2)) begin
          reg_expect(at('h180 + 4 * other), shadow(at('h180 + 4 * other)));
          reg_expect(at('h1C0 + 4 * other), shadow(at('h1C0 + 4 * other)));
        end
      end

      period_strobe();
      reg_expect(12'h00C, 32'h0);
      check_live($sformatf("after channel %0d writes", c));
    end
  endtask

  // Reset asserted at a random point of back-to-back random traffic. The
  // master samples PREADY on falling edges, so reset is asserted just after a
  // rising edge and the model is cleared only after the transfer that ended
  // at that edge has been recorded. A transfer in flight completes after the
  // release and counts as written after the reset.
  task automatic test_reset_traffic();
    /*verilator no_inline_task*/
    logic [11:0] writable[$];
    access_e     access;
    logic [31:0] reset;
    logic [31:0] mask;
    logic [31:0] rdata;
    bit          slverr;

    for (int a = 0; a < 12'h400; a += 4) begin
      spec(12'(a), access, reset, mask);
      if (access == RW || access == RWI) writable.push_back(12'(a));
    end

    for (int round = 0; round < 6; round++) begin
      int cut = $urandom_range(10, 400);
      fork
        for (int n = 0; n < 200; n++) begin
          logic [11:0] addr = writable[$urandom_range(writable.size() - 1)];
          spec(addr, access, reset, mask);
          if ($urandom_range(1) != 0) begin
            logic [31:0] data = $urandom;
            logic [3:0] strb = 4'($urandom);
            apb_xfer(1'b1, addr, data, strb, rdata, slverr);
            check(!slverr, $sformatf("write 0x%03h PSLVERR", addr));
            model[addr] = merge(addr, shadow(addr), data, strb, mask);
          end else begin
            apb_xfer(1'b0, addr, '0, '0, rdata, slverr);
            check(!slverr && rdata === shadow(addr),
                  $sformatf("read 0x%03h around a reset: got 0x%08h, expected 0x%08h", addr, rdata,
                            shadow(addr)));
          end
        end
        begin
          repeat (cut) @(posedge clk);
          #0.3;
          rst_n = 1'b0;
          @(negedge clk);
          #0.3;
          model.delete();
          repeat ($urandom_range(1, 4)) @(negedge clk);
          rst_n = 1'b1;
        end
      join

      // Every register as the model holds it after the reset and later writes
      for (int a = 0; a < 12'h400; a += 4) begin
        spec(12'(a), access, reset, mask);
        if (access != NONE && access != RO) begin
          apb_xfer(1'b0, 12'(a), '0, '0, rdata, slverr);
          check(!slverr && rdata === shadow(12'(a)),
                $sformatf("round %0d, 0x%03h after the reset: got 0x%08h, expected 0x%08h", round, a,
                          rdata, shadow(12'(a))));
        end
      end
      period_strobe();
      check_live($sformatf("reset in traffic, round %0d", round));
      check_direct($sformatf("reset in traffic, round %0d", round));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  string test_name;

  initial begin
    done   = 1'b0;
    failed = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    wait (start);
    do_reset();
    case (test_name)
      "reset_values": test_reset_values();
      "rw_random":    test_rw_random();
      "shadow_live":  test_shadow_live();
      "events":       test_events();
      "ro_views":     test_ro_views();
      "learn_sel":    test_learn_sel();
      "reset_access": test_reset_access();
      "races":        test_races();
      "reset_traffic": test_reset_traffic();
      "header_map":   test_header_map();
      "sw_program":   test_sw_program();
      "fe_channels":  test_fe_channels();
      default:        check(0, {"unknown test ", test_name});
    endcase
    failed = (errors != 0);
    done   = 1'b1;
  end

endmodule
