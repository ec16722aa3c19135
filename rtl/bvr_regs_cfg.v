// =============================================================================
// bvr_regs_cfg.v : configuration shadow and live words
// =============================================================================

module bvr_regs_cfg #(
    parameter integer RAILS       = 1,
    parameter integer GLOBALS     = 14,
    parameter integer FE_CHANNELS = 10
) (
    input wire clk,
    input wire rst_n,

    // Write side
    input wire [           31:0] pwdata_i,
    input wire [           31:0] strobe_mask_i,
    input wire                   write_i,
    input wire [    GLOBALS-1:0] wsel_global_i,
    input wire [FE_CHANNELS-1:0] wsel_fe_range_i,
    input wire [FE_CHANNELS-1:0] wsel_fe_chan_i,
    input wire [            5:0] wsel_dt_cmd_i,
    input wire [            5:0] wsel_floor_i,
    input wire                   wsel_learn_sel_i,
    input wire [      RAILS-1:0] rail_boundary_write_i,
    input wire                   period_i,

    // Stored words
    output wire [    GLOBALS*32-1:0] global_shadow_o,
    output wire [    GLOBALS*32-1:0] global_live_o,
    output wire [FE_CHANNELS*32-1:0] fe_range_shadow_o,
    output wire [FE_CHANNELS*32-1:0] fe_range_live_o,
    output wire [FE_CHANNELS*32-1:0] fe_chan_shadow_o,
    output wire [FE_CHANNELS*32-1:0] fe_chan_live_o,
    output wire [             191:0] dt_cmd_shadow_o,
    output wire [             191:0] floor_shadow_o,
    output wire                      update_pending_o,
    output wire [               4:0] learn_sel_o,
    output wire                      var_load_o,

    // Dead-time and floor writes to the store
    output wire [ 5:0] dt_wr_o,
    output wire [47:0] dt_lh_o,
    output wire [47:0] dt_hl_o,
    output wire [ 5:0] floor_wr_o,
    output wire [47:0] floor_lh_o,
    output wire [47:0] floor_hl_o
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"

  // Bits that exist in this build
  localparam [31:0] RAIL_MASK = (32'd1 << RAILS) - 32'd1;

  // ===========================================================================
  // Map functions
  // ===========================================================================
  function [31:0] global_mask(input integer index);
    begin
      case (index)
        BVR_GLOBAL_CTRL:        global_mask = BVR_MASK_CTRL & RAIL_MASK;
        BVR_GLOBAL_PWM_CFG:     global_mask = BVR_MASK_PWM_CFG;
        BVR_GLOBAL_COMP_CLAMP:  global_mask = BVR_MASK_COMP_CLAMP;
        BVR_GLOBAL_PROT_OC:     global_mask = BVR_MASK_PROT_OC;
        BVR_GLOBAL_PROT_VOLT:   global_mask = BVR_MASK_PROT_VOLT;
        BVR_GLOBAL_SHARE:       global_mask = BVR_MASK_SHARE;
        BVR_GLOBAL_DT_CFG:      global_mask = BVR_MASK_DT_CFG;
        BVR_GLOBAL_ERR_CFG:     global_mask = BVR_MASK_FE_ERR_CFG;
        BVR_GLOBAL_ERR_FROZEN:  global_mask = BVR_MASK_FE_FROZEN;
        BVR_GLOBAL_OPT_CTRL:    global_mask = BVR_MASK_OPT_CTRL;
        BVR_GLOBAL_OPT_SETTLE:  global_mask = BVR_MASK_OPT_SETTLE;
        BVR_GLOBAL_PE_CFG:      global_mask = BVR_MASK_PE_CFG;
        BVR_GLOBAL_PE_VAR_INIT: global_mask = BVR_MASK_PE_VAR_INIT;
        BVR_GLOBAL_PE_LIMITS:   global_mask = BVR_MASK_PE_LIMITS;
        BVR_GLOBAL_OPT_POOL:    global_mask = BVR_MASK_OPT_POOL;
        BVR_GLOBAL_PE_CONTRAST: global_mask = BVR_MASK_PE_CONTRAST;
        default:                global_mask = BVR_MASK_PE_PAIR;
      endcase
    end
  endfunction

  function [31:0] global_reset(input integer index);
    begin
      case (index)
        BVR_GLOBAL_CTRL:        global_reset = BVR_RESET_CTRL & RAIL_MASK;
        BVR_GLOBAL_PWM_CFG:     global_reset = BVR_RESET_PWM_CFG;
        BVR_GLOBAL_COMP_CLAMP:  global_reset = BVR_RESET_COMP_CLAMP;
        BVR_GLOBAL_PROT_OC:     global_reset = BVR_RESET_PROT_OC;
        BVR_GLOBAL_PROT_VOLT:   global_reset = BVR_RESET_PROT_VOLT;
        BVR_GLOBAL_SHARE:       global_reset = BVR_RESET_SHARE;
        BVR_GLOBAL_DT_CFG:      global_reset = BVR_RESET_DT_CFG;
        BVR_GLOBAL_ERR_CFG:     global_reset = BVR_RESET_FE_ERR_CFG;
        BVR_GLOBAL_ERR_FROZEN:  global_reset = BVR_RESET_FE_FROZEN;
        BVR_GLOBAL_OPT_CTRL:    global_reset = BVR_RESET_OPT_CTRL;
        BVR_GLOBAL_OPT_SETTLE:  global_reset = BVR_RESET_OPT_SETTLE;
        BVR_GLOBAL_PE_CFG:      global_reset = BVR_RESET_PE_CFG;
        BVR_GLOBAL_PE_VAR_INIT: global_reset = BVR_RESET_PE_VAR_INIT;
        BVR_GLOBAL_PE_LIMITS:   global_reset = BVR_RESET_PE_LIMITS;
        BVR_GLOBAL_OPT_POOL:    global_reset = BVR_RESET_OPT_POOL;
        BVR_GLOBAL_PE_CONTRAST: global_reset = BVR_RESET_PE_CONTRAST;
        default:                global_reset = BVR_RESET_PE_PAIR;
      endcase
    end
  endfunction

  // Channels 0 and 1 are the error channels, 2 to 7 phase currents, 8 and 9 input V and I
  function [31:0] fe_range_mask(input integer channel);
    begin
      if (channel < BVR_FE_CH_IPH) fe_range_mask = BVR_MASK_FE_ERR_RANGE;
      else if (channel < BVR_FE_CH_VIN) fe_range_mask = BVR_MASK_FE_IPH_RANGE;
      else fe_range_mask = BVR_MASK_FE_VI_RANGE;
    end
  endfunction

  function [31:0] fe_range_reset(input integer channel);
    begin
      if (channel < BVR_FE_CH_IPH) fe_range_reset = BVR_RESET_FE_ERR_RANGE;
      else if (channel < BVR_FE_CH_VIN) fe_range_reset = BVR_RESET_FE_IPH_RANGE;
      else fe_range_reset = BVR_RESET_FE_VI_RANGE;
    end
  endfunction

  function [31:0] fe_chan_reset(input integer channel);
    begin
      if (channel < BVR_FE_CH_IPH) fe_chan_reset = BVR_RESET_FE_ERR_CHAN;
      else if (channel < BVR_FE_CH_VIN) fe_chan_reset = BVR_RESET_FE_IPH_CHAN;
      else if (channel == BVR_FE_CH_VIN) fe_chan_reset = BVR_RESET_FE_VIN_CHAN;
      else fe_chan_reset = BVR_RESET_FE_IIN_CHAN;
    end
  endfunction

  function [BVR_DT_W-1:0] floor_limit(input [BVR_DT_W-1:0] value);
    begin
      floor_limit = (value > BVR_DT_MAX[BVR_DT_W-1:0]) ? BVR_DT_MAX[BVR_DT_W-1:0] : value;
    end
  endfunction

  function [31:0] floor_word(input [31:0] word);
    begin
      floor_word                          = word;
      floor_word[BVR_DT_LH_LSB+:BVR_DT_W] = floor_limit(word[BVR_DT_LH_LSB+:BVR_DT_W]);
      floor_word[BVR_DT_HL_LSB+:BVR_DT_W] = floor_limit(word[BVR_DT_HL_LSB+:BVR_DT_W]);
    end
  endfunction

  function [31:0] write_merge(input [31:0] old_word, input [31:0] field_mask);
    begin
      write_merge = (old_word & ~(strobe_mask_i & field_mask)) |
                    (pwdata_i & strobe_mask_i & field_mask);
    end
  endfunction

  // ===========================================================================
  // Global shadow and live words
  // ===========================================================================
  genvar g;

  generate
    for (g = 0; g < GLOBALS; g = g + 1) begin : g_global
      reg  [31:0] shadow_q;
      reg  [31:0] live_q;
      wire [31:0] write_value = write_merge(shadow_q, global_mask(g));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= global_reset(g);
          live_q   <= global_reset(g);
        end else begin
          if (write_i && wsel_global_i[g]) begin
            shadow_q <= write_value;
          end
          if (period_i) begin
            live_q <= shadow_q;
          end
        end
      end

      assign global_shadow_o[g*32+:32] = shadow_q;
      assign global_live_o[g*32+:32]   = live_q;
    end
  endgenerate

  // ===========================================================================
  // Front-end channel words
  // ===========================================================================
  generate
    for (g = 0; g < FE_CHANNELS; g = g + 1) begin : g_fe
      if (g == 1 && RAILS == 1) begin : g_absent
        assign fe_range_shadow_o[g*32+:32] = fe_range_reset(g);
        assign fe_range_live_o[g*32+:32]   = fe_range_reset(g);
        assign fe_chan_shadow_o[g*32+:32]  = fe_chan_reset(g);
        assign fe_chan_live_o[g*32+:32]    = fe_chan_reset(g);
      end else begin : g_present
        reg  [31:0] range_shadow_q;
        reg  [31:0] range_live_q;
        reg  [31:0] chan_shadow_q;
        reg  [31:0] chan_live_q;
        wire [31:0] range_value = write_merge(range_shadow_q, fe_range_mask(g));
        wire [31:0] chan_value = write_merge(chan_shadow_q, BVR_MASK_FE_CHAN);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            range_shadow_q <= fe_range_reset(g);
            range_live_q   <= fe_range_reset(g);
            chan_shadow_q  <= fe_chan_reset(g);
            chan_live_q    <= fe_chan_reset(g);
          end else begin
            if (write_i && wsel_fe_range_i[g]) begin
              range_shadow_q <= range_value;
            end
            if (write_i && wsel_fe_chan_i[g]) begin
              chan_shadow_q <= chan_value;
            end
            if (period_i) begin
              range_live_q <= range_shadow_q;
              chan_live_q  <= chan_shadow_q;
            end
          end
        end

        assign fe_range_shadow_o[g*32+:32] = range_shadow_q;
        assign fe_range_live_o[g*32+:32]   = range_live_q;
        assign fe_chan_shadow_o[g*32+:32]  = chan_shadow_q;
        assign fe_chan_live_o[g*32+:32]    = chan_live_q;
      end
    end
  endgenerate

  // ===========================================================================
  // Dead-time and floor writes
  // ===========================================================================
  // The store takes a written phase in the period-strobe cycle itself, so the
  // write pulses are combinational from the pending flags.
  //
  // Each floor field fills one byte lane and every stored floor is already
  // saturated, so the write data is saturated once for all phases.
  wire [31:0] floor_data = floor_word(pwdata_i);
  wire [31:0] floor_mask = strobe_mask_i & BVR_MASK_DT_PAIR;

  generate
    for (g = 0; g < BVR_PHASES; g = g + 1) begin : g_phase
      reg  [31:0] dt_cmd_q;
      reg  [31:0] floor_q;
      reg         dt_pend_q;
      reg         floor_pend_q;
      wire [31:0] dt_cmd_value = write_merge(dt_cmd_q, BVR_MASK_DT_PAIR);
      wire [31:0] floor_value = (floor_q & ~floor_mask) | (floor_data & floor_mask);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_cmd_q     <= BVR_RESET_DT_PAIR;
          floor_q      <= BVR_RESET_FLOOR;
          dt_pend_q    <= 1'b0;
          floor_pend_q <= 1'b0;
        end else begin
          if (write_i && wsel_dt_cmd_i[g]) begin
            dt_cmd_q  <= dt_cmd_value;
            dt_pend_q <= 1'b1;
          end else if (period_i) begin
            dt_pend_q <= 1'b0;
          end

          if (write_i && wsel_floor_i[g]) begin
            floor_q      <= floor_value;
            floor_pend_q <= 1'b1;
          end else if (period_i) begin
            floor_pend_q <= 1'b0;
          end
        end
      end

      assign dt_cmd_shadow_o[g*32+:32] = dt_cmd_q;
      assign floor_shadow_o[g*32+:32]  = floor_q;
      assign dt_wr_o[g]                = period_i & dt_pend_q;
      assign floor_wr_o[g]             = period_i & floor_pend_q;
      assign dt_lh_o[g*8+:8]           = dt_cmd_q[BVR_DT_LH_LSB+:BVR_DT_W];
      assign dt_hl_o[g*8+:8]           = dt_cmd_q[BVR_DT_HL_LSB+:BVR_DT_W];
      assign floor_lh_o[g*8+:8]        = floor_q[BVR_DT_LH_LSB+:BVR_DT_W];
      assign floor_hl_o[g*8+:8]        = floor_q[BVR_DT_HL_LSB+:BVR_DT_W];
    end
  endgenerate

  // ===========================================================================
  // Update pending
  // ===========================================================================
  reg  update_pending_q;
  wire boundary_write;

  assign boundary_write = write_i & (|{wsel_global_i, wsel_fe_range_i, wsel_fe_chan_i,
                                       wsel_dt_cmd_i, wsel_floor_i, rail_boundary_write_i});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pending_q <= 1'b0;
    end else if (boundary_write) begin
      update_pending_q <= 1'b1;
    end else if (period_i) begin
      update_pending_q <= 1'b0;
    end
  end

  assign update_pending_o = update_pending_q;

  // ===========================================================================
  // Learned-optimum select
  // ===========================================================================
  reg [BVR_LEARN_SEL_W-1:0] learn_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_sel_q <= BVR_RST_LEARN_SEL;
    end else if (write_i && wsel_learn_sel_i && strobe_mask_i[0]) begin
      learn_sel_q <= pwdata_i[BVR_LEARN_SEL_W-1:0];
    end
  end

  assign learn_sel_o = learn_sel_q;

  // ===========================================================================
  // Variance reload
  // ===========================================================================
  // The pulse comes one cycle after the boundary, when the new PE_VAR_INIT
  // value is already live at the estimator.
  reg var_init_pend_q;
  reg var_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_init_pend_q <= 1'b0;
      var_load_q      <= 1'b0;
    end else begin
      var_load_q <= period_i & var_init_pend_q;
      if (write_i && wsel_global_i[BVR_GLOBAL_PE_VAR_INIT]) begin
        var_init_pend_q <= 1'b1;
      end else if (period_i) begin
        var_init_pend_q <= 1'b0;
      end
    end
  end

  assign var_load_o = var_load_q;

endmodule
