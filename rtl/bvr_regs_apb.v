// =============================================================================
// bvr_regs_apb.v : APB4 handshake, address decode and read mux
// =============================================================================

module bvr_regs_apb #(
    parameter integer RAILS       = 1,
    parameter integer GLOBALS     = 14,
    parameter integer RAIL_SELS   = 14,
    parameter integer FE_CHANNELS = 10
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire        bvr_psel_i,
    input  wire        bvr_penable_i,
    input  wire        bvr_pwrite_i,
    input  wire [11:0] bvr_paddr_i,
    input  wire [ 3:0] bvr_pstrb_i,
    input  wire [ 7:0] pwdata_low_i,
    output wire [31:0] bvr_prdata_o,
    output wire        bvr_pready_o,
    output wire        bvr_pslverr_o,

    // Write side
    output wire                       write_o,
    output wire                       clear_write_o,
    output wire [                7:0] clear_data_o,
    output wire [               31:0] strobe_mask_o,
    output wire [        GLOBALS-1:0] wsel_global_o,
    output wire [    FE_CHANNELS-1:0] wsel_fe_range_o,
    output wire [    FE_CHANNELS-1:0] wsel_fe_chan_o,
    output wire [RAILS*RAIL_SELS-1:0] wsel_rail_o,
    output wire [                5:0] wsel_dt_cmd_o,
    output wire [                5:0] wsel_floor_o,
    output wire [          RAILS-1:0] wsel_fault_o,
    output wire                       wsel_irq_status_o,
    output wire                       wsel_irq_enable_o,
    output wire                       wsel_commit_o,
    output wire                       wsel_cnt_clear_o,
    output wire                       wsel_learn_sel_o,

    // Stored words and rail banks
    input wire [     GLOBALS*32-1:0] global_shadow_i,
    input wire [ FE_CHANNELS*32-1:0] fe_range_shadow_i,
    input wire [ FE_CHANNELS*32-1:0] fe_chan_shadow_i,
    input wire [              191:0] dt_cmd_shadow_i,
    input wire [              191:0] floor_shadow_i,
    input wire [RAILS*RAIL_SELS-1:0] rail_hit_i,
    input wire [          RAILS-1:0] rail_read_only_hit_i,
    input wire [       RAILS*32-1:0] rail_read_word_i,

    // Status and event words
    input wire [     31:0] status_word_i,
    input wire [      5:0] irq_status_i,
    input wire [      5:0] irq_enable_i,
    input wire [RAILS-1:0] commit_read_i,
    input wire [     31:0] pe_status_word_i,
    input wire [      4:0] learn_sel_i,

    // Read-only views of the units
    input wire [RAILS*8-1:0] bvr_seq_fault_i,
    input wire [       15:0] bvr_prot_oc_cnt_i,
    input wire [       95:0] bvr_prot_shoot_cnt_i,
    input wire [       47:0] bvr_opt_dt_lh_i,
    input wire [       47:0] bvr_opt_dt_hl_i,
    input wire [       47:0] bvr_opt_floor_lh_i,
    input wire [       47:0] bvr_opt_floor_hl_i,
    input wire [      159:0] bvr_fe_rej_cnt_i,
    input wire [       23:0] bvr_pe_dp_i,
    input wire [       23:0] bvr_pe_z_i,
    input wire [       45:0] bvr_pe_var_i,
    input wire [       28:0] bvr_pe_sum_i,
    input wire [       31:0] bvr_pe_contrast_i,
    input wire [       63:0] bvr_pe_offs_i,
    input wire [       31:0] bvr_pe_pair_c_i,
    input wire [       31:0] bvr_pe_pair_o_i,
    input wire [       45:0] bvr_pe_var_d_i,
    input wire [       23:0] bvr_pe_d_i,
    input wire [  RAILS-1:0] bvr_opt_converged_i,
    input wire [  RAILS-1:0] bvr_opt_trim_settled_i,
    input wire [  RAILS-1:0] bvr_opt_stalled_i,
    input wire [       15:0] bvr_opt_decisions_i,
    input wire [       15:0] bvr_opt_drops_i,
    input wire [       17:0] bvr_opt_learn_i,
    input wire [        4:0] bvr_opt_group_i,
    input wire [        7:0] bvr_opt_step_i,
    input wire [       17:0] bvr_dpwm_state_i
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"

  localparam integer WSEL_W = GLOBALS + 2 * FE_CHANNELS + RAILS * RAIL_SELS + 2 * BVR_PHASES +
                              RAILS + 5;

  // ===========================================================================
  // Build identification
  // ===========================================================================
  localparam integer SPLIT_A_PHASES = 4;
  localparam integer RAIL_A_PHASES = (RAILS > 1) ? SPLIT_A_PHASES : BVR_PHASES;
  localparam integer RAIL_B_PHASES = BVR_PHASES - RAIL_A_PHASES;
  localparam [31:0] BUILD_VALUE       = (BVR_PHASES << BVR_BUILD_PHASES_LSB) |
                                        (RAILS << BVR_BUILD_RAILS_LSB) |
                                        (RAIL_A_PHASES << BVR_BUILD_RAIL_A_LSB) |
                                        (RAIL_B_PHASES << BVR_BUILD_RAIL_B_LSB);

  // ===========================================================================
  // Map functions
  // ===========================================================================
  function [11:0] word_addr(input [11:0] base, input [11:0] index);
    begin
      word_addr = base + BVR_REG_WORD * index;
    end
  endfunction

  function [11:0] global_addr(input integer index);
    begin
      case (index)
        BVR_GLOBAL_CTRL:        global_addr = BVR_REG_CTRL;
        BVR_GLOBAL_PWM_CFG:     global_addr = BVR_REG_PWM_CFG;
        BVR_GLOBAL_COMP_CLAMP:  global_addr = BVR_REG_COMP_CLAMP;
        BVR_GLOBAL_PROT_OC:     global_addr = BVR_REG_PROT_OC;
        BVR_GLOBAL_PROT_VOLT:   global_addr = BVR_REG_PROT_VOLT;
        BVR_GLOBAL_SHARE:       global_addr = BVR_REG_SHARE;
        BVR_GLOBAL_DT_CFG:      global_addr = BVR_REG_DT_CFG;
        BVR_GLOBAL_ERR_CFG:     global_addr = BVR_REG_FE_ERR_CFG;
        BVR_GLOBAL_ERR_FROZEN:  global_addr = BVR_REG_FE_ERR_FROZEN;
        BVR_GLOBAL_OPT_CTRL:    global_addr = BVR_REG_OPT_CTRL;
        BVR_GLOBAL_OPT_SETTLE:  global_addr = BVR_REG_OPT_SETTLE;
        BVR_GLOBAL_PE_CFG:      global_addr = BVR_REG_PE_CFG;
        BVR_GLOBAL_PE_VAR_INIT: global_addr = BVR_REG_PE_VAR_INIT;
        BVR_GLOBAL_PE_LIMITS:   global_addr = BVR_REG_PE_LIMITS;
        BVR_GLOBAL_OPT_POOL:    global_addr = BVR_REG_OPT_POOL;
        BVR_GLOBAL_PE_CONTRAST: global_addr = BVR_REG_PE_CONTRAST;
        default:                global_addr = BVR_REG_PE_PAIR;
      endcase
    end
  endfunction

  // ===========================================================================
  // APB handshake
  // ===========================================================================
  reg               ready_q;
  reg  [      31:0] rdata_q;
  reg               learn_read_q;
  reg               error_q;
  reg  [WSEL_W-1:0] wsel_q;
  reg  [       7:0] clear_data_q;

  wire              apb_setup;
  wire              apb_access;
  wire              apb_capture;
  wire              apb_write;

  // Stalled access cycles reload the decode, so a transfer held over the
  // reset release completes with data of the released registers.
  assign apb_setup = bvr_psel_i & ~bvr_penable_i;
  assign apb_access = bvr_psel_i & bvr_penable_i;
  assign apb_capture = apb_setup | (apb_access & ~ready_q);
  assign apb_write = apb_access & ready_q & bvr_pwrite_i & (|bvr_pstrb_i);
  assign strobe_mask_o = {
    {8{bvr_pstrb_i[3]}}, {8{bvr_pstrb_i[2]}}, {8{bvr_pstrb_i[1]}}, {8{bvr_pstrb_i[0]}}
  };
  assign write_o = apb_write;

  // The fault and counter clears leave the block in the access cycle, so
  // their data and low strobe are registered in the setup cycle, which APB4
  // holds stable into the access cycle. Only the access strobe then follows
  // the pins, apart from the write enable that reaches every register.
  assign clear_write_o = apb_access & ready_q;
  assign clear_data_o  = clear_data_q;

  // LEARN is taken from the optimizer in the access phase rather than the
  // setup phase, because its readback flop lags a LEARN_SEL write by one cycle
  // and a read may be set up in the cycle right after that write.
  assign bvr_prdata_o = learn_read_q ? {{(32 - BVR_LEARN_W) {1'b0}}, bvr_opt_learn_i} : rdata_q;
  assign bvr_pready_o = ready_q;
  assign bvr_pslverr_o = error_q & ready_q;

  // ===========================================================================
  // Optimizer status view
  // ===========================================================================
  reg  [31:0] opt_status_comb;
  wire [31:0] opt_status_word;

  always @* begin
    opt_status_comb                                     = 32'd0;
    opt_status_comb[BVR_OPT_CONVERGED_LSB+:RAILS]       = bvr_opt_converged_i;
    opt_status_comb[BVR_OPT_TRIM_SETTLED_LSB+:RAILS]    = bvr_opt_trim_settled_i;
    opt_status_comb[BVR_OPT_STALLED_LSB+:RAILS]         = bvr_opt_stalled_i;
    opt_status_comb[BVR_OPT_GROUP_LSB+:BVR_OPT_GROUP_W] = bvr_opt_group_i;
    opt_status_comb[BVR_OPT_CUR_STEP_LSB+:BVR_DT_W]     = bvr_opt_step_i;
  end

  assign opt_status_word = opt_status_comb;

  // ===========================================================================
  // Address decode and read mux
  // ===========================================================================
  reg     [    GLOBALS-1:0] hit_global;
  reg     [FE_CHANNELS-1:0] hit_fe_range;
  reg     [FE_CHANNELS-1:0] hit_fe_chan;
  reg     [ BVR_PHASES-1:0] hit_dt_cmd;
  reg     [ BVR_PHASES-1:0] hit_floor;
  reg     [      RAILS-1:0] hit_fault;
  reg                       hit_irq_status;
  reg                       hit_irq_enable;
  reg                       hit_commit;
  reg                       hit_cnt_clear;
  reg                       hit_learn_sel;
  reg                       hit_learn;
  reg                       hit_read_only;
  reg     [           31:0] read_word;

  wire    [     WSEL_W-1:0] hit_write;
  wire                      mapped;
  integer                   i;
  integer                   r;

  always @* begin
    hit_global     = {GLOBALS{1'b0}};
    hit_fe_range   = {FE_CHANNELS{1'b0}};
    hit_fe_chan    = {FE_CHANNELS{1'b0}};
    hit_dt_cmd     = {BVR_PHASES{1'b0}};
    hit_floor      = {BVR_PHASES{1'b0}};
    hit_fault      = {RAILS{1'b0}};
    hit_irq_status = 1'b0;
    hit_irq_enable = 1'b0;
    hit_commit     = 1'b0;
    hit_cnt_clear  = 1'b0;
    hit_learn_sel  = 1'b0;
    hit_learn      = 1'b0;
    hit_read_only  = 1'b0;
    read_word      = 32'd0;

    // Fixed global registers
    case (bvr_paddr_i)
      BVR_REG_ID: begin
        hit_read_only = 1'b1;
        read_word     = BVR_ID_VALUE;
      end
      BVR_REG_BUILD: begin
        hit_read_only = 1'b1;
        read_word     = BUILD_VALUE;
      end
      BVR_REG_STATUS: begin
        hit_read_only = 1'b1;
        read_word     = status_word_i;
      end
      BVR_REG_IRQ_STATUS: begin
        hit_irq_status = 1'b1;
        read_word      = {{(32 - BVR_IRQ_W) {1'b0}}, irq_status_i};
      end
      BVR_REG_IRQ_ENABLE: begin
        hit_irq_enable = 1'b1;
        read_word      = {{(32 - BVR_IRQ_W) {1'b0}}, irq_enable_i};
      end
      BVR_REG_COMMIT: begin
        hit_commit = 1'b1;
        read_word  = {{(32 - RAILS) {1'b0}}, commit_read_i};
      end
      BVR_REG_CNT_CLEAR: begin
        hit_cnt_clear = 1'b1;
      end
      BVR_REG_OC_CNT: begin
        hit_read_only = 1'b1;
        read_word     = {16'd0, bvr_prot_oc_cnt_i} << BVR_COUNT_LSB;
      end

      // Optimizer and estimator
      BVR_REG_LEARN_SEL: begin
        hit_learn_sel = 1'b1;
        read_word     = {{(32 - BVR_LEARN_SEL_W) {1'b0}}, learn_sel_i};
      end
      BVR_REG_LEARN: begin
        hit_read_only = 1'b1;
        hit_learn     = 1'b1;
      end
      BVR_REG_OPT_STATUS: begin
        hit_read_only = 1'b1;
        read_word     = opt_status_word;
      end
      BVR_REG_OPT_DECISIONS: begin
        hit_read_only = 1'b1;
        read_word     = ({16'd0, bvr_opt_decisions_i} << BVR_OPT_DECISIONS_LSB) |
                        ({16'd0, bvr_opt_drops_i} << BVR_OPT_DROPS_LSB);
      end
      BVR_REG_PE_DP: begin
        hit_read_only = 1'b1;
        read_word     = {{8{bvr_pe_dp_i[BVR_PE_CONTRAST_W-1]}}, bvr_pe_dp_i} << BVR_PE_CONTRAST_LSB;
      end
      BVR_REG_PE_Z: begin
        hit_read_only = 1'b1;
        read_word     = {{8{bvr_pe_z_i[BVR_PE_CONTRAST_W-1]}}, bvr_pe_z_i} << BVR_PE_CONTRAST_LSB;
      end
      BVR_REG_PE_VAR_LO: begin
        hit_read_only = 1'b1;
        read_word     = bvr_pe_var_i[BVR_WORD_W-1:0];
      end
      BVR_REG_PE_VAR_HI: begin
        hit_read_only = 1'b1;
        read_word     = {18'd0, bvr_pe_var_i[BVR_PE_VAR_W-1:BVR_PE_VAR_HI_LSB]};
      end
      BVR_REG_PE_STATUS: begin
        hit_read_only = 1'b1;
        read_word     = pe_status_word_i;
      end
      BVR_REG_PHASE_STATE: begin
        hit_read_only = 1'b1;
        read_word     = {14'd0, bvr_dpwm_state_i} << BVR_PHASE_STATE_LSB;
      end
      BVR_REG_PE_SUM: begin
        hit_read_only = 1'b1;
        read_word = {{(BVR_WORD_W - BVR_PE_SUM_W) {bvr_pe_sum_i[BVR_PE_SUM_W-1]}}, bvr_pe_sum_i};
      end
      BVR_REG_PE_LOADC: begin
        hit_read_only = 1'b1;
        read_word     = bvr_pe_contrast_i;
      end
      BVR_REG_PE_OFFS0: begin
        hit_read_only = 1'b1;
        read_word     = bvr_pe_offs_i[BVR_WORD_W-1:0];
      end
      BVR_REG_PE_PAIRC: begin
        hit_read_only = 1'b1;
        read_word     = bvr_pe_pair_c_i;
      end
      BVR_REG_PE_PAIRO: begin
        hit_read_only = 1'b1;
        read_word     = bvr_pe_pair_o_i;
      end
      BVR_REG_PE_VARD_LO: begin
        hit_read_only = 1'b1;
        read_word     = bvr_pe_var_d_i[BVR_WORD_W-1:0];
      end
      BVR_REG_PE_VARD_HI: begin
        hit_read_only = 1'b1;
        read_word     = {18'd0, bvr_pe_var_d_i[BVR_PE_VAR_W-1:BVR_PE_VAR_HI_LSB]};
      end
      BVR_REG_PE_D: begin
        hit_read_only = 1'b1;
        read_word     = {{(BVR_WORD_W - BVR_PE_D_W) {bvr_pe_d_i[BVR_PE_D_W-1]}}, bvr_pe_d_i};
      end
      default: ;
    endcase

    // Rail-1 offsets, with two rails only
    if (RAILS > 1 && bvr_paddr_i == BVR_REG_PE_OFFS1) begin
      hit_read_only = 1'b1;
      read_word     = bvr_pe_offs_i[2*BVR_WORD_W-1:BVR_WORD_W];
    end

    // Configuration words
    for (i = 0; i < GLOBALS; i = i + 1) begin
      if (bvr_paddr_i == global_addr(i)) begin
        hit_global[i] = 1'b1;
        read_word     = read_word | global_shadow_i[i*32+:32];
      end
    end

    // Per rail
    for (r = 0; r < RAILS; r = r + 1) begin
      if (bvr_paddr_i == BVR_REG_FAULT0 + BVR_REG_WORD * r[11:0]) begin
        hit_fault[r] = 1'b1;
        read_word    = read_word | ({24'd0, bvr_seq_fault_i[r*8+:8]} & BVR_MASK_FAULT);
      end
      hit_read_only = hit_read_only | rail_read_only_hit_i[r];
      read_word     = read_word | rail_read_word_i[r*32+:32];
    end

    // Per phase
    for (i = 0; i < BVR_PHASES; i = i + 1) begin
      if (bvr_paddr_i == word_addr(BVR_REG_DT_LIVE, i[11:0])) begin
        hit_read_only = 1'b1;
        read_word     = read_word |
                        ({24'd0, bvr_opt_dt_lh_i[i*8+:8]} << BVR_DT_LH_LSB) |
                        ({24'd0, bvr_opt_dt_hl_i[i*8+:8]} << BVR_DT_HL_LSB) |
                        ({24'd0, bvr_opt_floor_lh_i[i*8+:8]} << BVR_DT_FLOOR_LH_LSB) |
                        ({24'd0, bvr_opt_floor_hl_i[i*8+:8]} << BVR_DT_FLOOR_HL_LSB);
      end
      if (bvr_paddr_i == word_addr(BVR_REG_DT_CMD, i[11:0])) begin
        hit_dt_cmd[i] = 1'b1;
        read_word     = read_word | dt_cmd_shadow_i[i*32+:32];
      end
      if (bvr_paddr_i == word_addr(BVR_REG_FLOOR, i[11:0])) begin
        hit_floor[i] = 1'b1;
        read_word    = read_word | floor_shadow_i[i*32+:32];
      end
      if (bvr_paddr_i == word_addr(BVR_REG_SHOOT_CNT, i[11:0])) begin
        hit_read_only = 1'b1;
        read_word     = read_word | ({16'd0, bvr_prot_shoot_cnt_i[i*16+:16]} << BVR_COUNT_LSB);
      end
    end

    // Front-end channels and reject counters, the rail-1 error channel only
    // with two rails
    for (i = 0; i < FE_CHANNELS; i = i + 1) begin
      if (i < RAILS || i >= BVR_ERR_CHANNELS) begin
        if (bvr_paddr_i == word_addr(BVR_REG_FE_RANGE, i[11:0])) begin
          hit_fe_range[i] = 1'b1;
          read_word       = read_word | fe_range_shadow_i[i*32+:32];
        end
        if (bvr_paddr_i == word_addr(BVR_REG_FE_CHAN, i[11:0])) begin
          hit_fe_chan[i] = 1'b1;
          read_word      = read_word | fe_chan_shadow_i[i*32+:32];
        end
        if (bvr_paddr_i == word_addr(BVR_REG_REJ_CNT, i[11:0])) begin
          hit_read_only = 1'b1;
          read_word     = read_word | ({16'd0, bvr_fe_rej_cnt_i[i*16+:16]} << BVR_COUNT_LSB);
        end
      end
    end
  end

  assign hit_write = {
    hit_global,
    hit_fe_range,
    hit_fe_chan,
    rail_hit_i,
    hit_dt_cmd,
    hit_floor,
    hit_fault,
    hit_irq_status,
    hit_irq_enable,
    hit_commit,
    hit_cnt_clear,
    hit_learn_sel
  };
  assign mapped = hit_read_only | (|hit_write);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      rdata_q      <= 32'd0;
      learn_read_q <= 1'b0;
      error_q      <= 1'b0;
      wsel_q       <= {WSEL_W{1'b0}};
      clear_data_q <= 8'd0;
    end else begin
      ready_q <= 1'b1;
      if (apb_capture) begin
        rdata_q      <= read_word;
        learn_read_q <= hit_learn & ~bvr_pwrite_i;
        error_q      <= ~mapped | (bvr_pwrite_i & hit_read_only);
        wsel_q       <= hit_write & {WSEL_W{bvr_pwrite_i}};
        clear_data_q <= pwdata_low_i & {8{bvr_pwrite_i & bvr_pstrb_i[0]}};
      end else begin
        learn_read_q <= 1'b0;
        error_q      <= 1'b0;
        wsel_q       <= {WSEL_W{1'b0}};
        clear_data_q <= 8'd0;
      end
    end
  end

  // Write selects, registered in the setup phase
  assign {wsel_global_o, wsel_fe_range_o, wsel_fe_chan_o, wsel_rail_o, wsel_dt_cmd_o, wsel_floor_o,
          wsel_fault_o, wsel_irq_status_o, wsel_irq_enable_o, wsel_commit_o,
          wsel_cnt_clear_o, wsel_learn_sel_o} = wsel_q;

  // The spare fault cause and, with one rail, the rail-1 channel words,
  // reject counter and offsets are read nowhere
  wire unused_inputs = ^{bvr_fe_rej_cnt_i, fe_range_shadow_i, fe_chan_shadow_i, bvr_seq_fault_i,
                         bvr_pe_offs_i};

endmodule
