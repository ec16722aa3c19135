// =============================================================================
// bvr_regs_rail.v : per-rail register bank and band table
// =============================================================================

module bvr_regs_rail #(
    parameter integer RAILS = 1,
    parameter integer RAIL  = 0
) (
    input wire clk,
    input wire rst_n,

    // Decode and write, from the APB side of bvr_regs
    input  wire [11:0] paddr_i,
    input  wire [31:0] pwdata_i,
    input  wire [31:0] strobe_mask_i,
    input  wire        write_i,
    input  wire [13:0] wsel_i,
    input  wire        period_i,
    output reg  [13:0] hit_o,
    output reg         read_only_hit_o,
    output reg  [31:0] read_word_o,
    output wire        boundary_write_o,

    // Read-only views
    input wire [13:0] duty_i,
    input wire [ 1:0] band_i,
    input wire [12:0] irail_i,

    // Configuration of the rail
    output wire [ 9:0] vset_o,
    output wire [ 7:0] slew_o,
    output wire [ 2:0] force_n_o,
    output wire        auto_shed_o,
    output wire [ 7:0] dwell_o,
    output wire [ 9:0] add_thr_o,
    output wire [ 9:0] shed_thr_o,
    output wire [ 7:0] err_band_o,
    output wire [95:0] coef_o,
    output wire [ 4:0] shift_o,
    output wire [63:0] table_o,
    output wire [38:0] band_thr_o,
    output wire [12:0] band_hyst_o
);

  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"
  `include "bvr_coef_reset.vh"

  // ===========================================================================
  // Word layout
  // ===========================================================================
  localparam integer RAIL_CFGS = 6;
  localparam integer COEF_WORDS = 4;
  localparam integer COEF_BASE = RAIL_CFGS;
  localparam integer TABLE_BASE = RAIL_CFGS + COEF_WORDS;
  localparam integer WORDS = TABLE_BASE + BVR_BANDS;

  localparam integer R_VSET = 0;
  localparam integer R_SHED = 1;
  localparam integer R_SHED_THR = 2;
  localparam integer R_ERR_BAND = 3;
  localparam integer R_BAND_THR01 = 4;
  localparam integer R_BAND_THR2H = 5;
  localparam integer R_COEF01 = COEF_BASE;
  localparam integer R_COEF23 = COEF_BASE + 1;
  localparam integer R_COEF45 = COEF_BASE + 2;
  localparam integer R_SHIFT = COEF_BASE + 3;

  // Reset bank of the rail's full phase count
  localparam [BVR_RST_BANK_W-1:0] RESET_BANK = (RAILS == 1) ? BVR_RST_BANK_6P :
                                               (RAIL == 0) ? BVR_RST_BANK_4P : BVR_RST_BANK_2P;

  localparam [11:0] RAIL_BASE = BVR_REG_RAIL_BASE + BVR_REG_RAIL_STRIDE * RAIL[11:0];
  localparam [11:0] BAND_COUNT = BVR_BANDS[11:0];
  localparam [11:0] TABLE_FIRST = TABLE_BASE[11:0];
  localparam [11:0] TABLE_ADDR = BVR_REG_DT_TABLE + BVR_REG_WORD * BAND_COUNT * RAIL[11:0];

  function [11:0] word_addr(input integer index);
    begin
      case (index)
        R_VSET:       word_addr = RAIL_BASE + BVR_RREG_VSET;
        R_SHED:       word_addr = RAIL_BASE + BVR_RREG_SHED;
        R_SHED_THR:   word_addr = RAIL_BASE + BVR_RREG_SHED_THR;
        R_ERR_BAND:   word_addr = RAIL_BASE + BVR_RREG_ERR_BAND;
        R_BAND_THR01: word_addr = RAIL_BASE + BVR_RREG_BAND_THR01;
        R_BAND_THR2H: word_addr = RAIL_BASE + BVR_RREG_BAND_THR2H;
        R_COEF01:     word_addr = RAIL_BASE + BVR_RREG_COEF01;
        R_COEF23:     word_addr = RAIL_BASE + BVR_RREG_COEF23;
        R_COEF45:     word_addr = RAIL_BASE + BVR_RREG_COEF45;
        R_SHIFT:      word_addr = RAIL_BASE + BVR_RREG_COEF_SHIFT;
        default:      word_addr = TABLE_ADDR + BVR_REG_WORD * (index[11:0] - TABLE_FIRST);
      endcase
    end
  endfunction

  function [31:0] word_mask(input integer index);
    begin
      case (index)
        R_VSET:       word_mask = BVR_MASK_VSET;
        R_SHED:       word_mask = BVR_MASK_SHED;
        R_SHED_THR:   word_mask = BVR_MASK_SHED_THR;
        R_ERR_BAND:   word_mask = BVR_MASK_ERR_BAND;
        R_BAND_THR01: word_mask = BVR_MASK_BAND_THR;
        R_BAND_THR2H: word_mask = BVR_MASK_BAND_THR;
        R_COEF01:     word_mask = BVR_MASK_COEF;
        R_COEF23:     word_mask = BVR_MASK_COEF;
        R_COEF45:     word_mask = BVR_MASK_COEF;
        R_SHIFT:      word_mask = BVR_MASK_COEF_SHIFT;
        default:      word_mask = BVR_MASK_DT_PAIR;
      endcase
    end
  endfunction

  function [31:0] word_reset(input integer index);
    begin
      case (index)
        R_VSET:       word_reset = BVR_RESET_VSET;
        R_SHED:       word_reset = BVR_RESET_SHED;
        R_SHED_THR:   word_reset = BVR_RESET_SHED_THR;
        R_ERR_BAND:   word_reset = BVR_RESET_ERR_BAND;
        R_BAND_THR01: word_reset = BVR_RESET_BAND_THR01;
        R_BAND_THR2H: word_reset = BVR_RESET_BAND_THR2H;
        R_COEF01:     word_reset = RESET_BANK[0+:32];
        R_COEF23:     word_reset = RESET_BANK[32+:32];
        R_COEF45:     word_reset = RESET_BANK[64+:32];
        R_SHIFT:      word_reset = {27'd0, RESET_BANK[96+:BVR_SHIFT_W]};
        default:      word_reset = BVR_RESET_DT_PAIR;
      endcase
    end
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================
  wire [WORDS*32-1:0] shadow;
  wire [WORDS*32-1:0] live;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      reg  [31:0] shadow_q;
      wire [31:0] write_mask = strobe_mask_i & word_mask(w);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= word_reset(w);
        end else if (write_i && wsel_i[w]) begin
          shadow_q <= (shadow_q & ~write_mask) | (pwdata_i & write_mask);
        end
      end

      assign shadow[w*32+:32] = shadow_q;

      // The compensator holds the live coefficient bank, so none is kept here
      if (w >= COEF_BASE && w < TABLE_BASE) begin : g_shadow_only
        assign live[w*32+:32] = shadow_q;
      end else begin : g_live
        reg [31:0] live_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            live_q <= word_reset(w);
          end else if (period_i) begin
            live_q <= shadow_q;
          end
        end

        assign live[w*32+:32] = live_q;
      end
    end
  endgenerate

  // ===========================================================================
  // Decode and read
  // ===========================================================================
  integer i;

  always @* begin
    hit_o           = {WORDS{1'b0}};
    read_only_hit_o = 1'b0;
    read_word_o     = 32'd0;

    for (i = 0; i < WORDS; i = i + 1) begin
      if (paddr_i == word_addr(i)) begin
        hit_o[i]    = 1'b1;
        read_word_o = read_word_o | shadow[i*32+:32];
      end
    end

    if (paddr_i == RAIL_BASE + BVR_RREG_DUTY) begin
      read_only_hit_o = 1'b1;
      read_word_o = ({18'd0, duty_i} << BVR_DUTY_CMD_LSB) | ({30'd0, band_i} << BVR_DUTY_BAND_LSB);
    end

    if (paddr_i == RAIL_BASE + BVR_RREG_IRAIL) begin
      read_only_hit_o = 1'b1;
      read_word_o     = {19'd0, irail_i} << BVR_IRAIL_LSB;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign boundary_write_o = write_i & (|wsel_i[R_COEF01-1:0] | (|wsel_i[WORDS-1:TABLE_BASE]));

  assign vset_o = live[R_VSET*32+BVR_VSET_TARGET_LSB+:BVR_VSET_W];
  assign slew_o = live[R_VSET*32+BVR_VSET_SLEW_LSB+:BVR_BYTE_FIELD_W];
  assign force_n_o = live[R_SHED*32+BVR_SHED_FORCE_N_LSB+:BVR_NACT_W];
  assign auto_shed_o = live[R_SHED*32+BVR_SHED_AUTO_LSB];
  assign dwell_o = live[R_SHED*32+BVR_SHED_DWELL_LSB+:BVR_BYTE_FIELD_W];
  assign add_thr_o = live[R_SHED_THR*32+BVR_SHED_ADD_THR_LSB+:BVR_SHED_THR_W];
  assign shed_thr_o = live[R_SHED_THR*32+BVR_SHED_SHED_THR_LSB+:BVR_SHED_THR_W];
  assign err_band_o = live[R_ERR_BAND*32+BVR_ERR_BAND_LSB+:BVR_BYTE_FIELD_W];

  // Band thresholds, THR1 lowest
  assign band_thr_o = {
    live[R_BAND_THR2H*32+BVR_BAND_THR3_LSB+:BVR_IRAIL_W],
    live[R_BAND_THR01*32+BVR_BAND_THR2_LSB+:BVR_IRAIL_W],
    live[R_BAND_THR01*32+BVR_BAND_THR1_LSB+:BVR_IRAIL_W]
  };
  assign band_hyst_o = live[R_BAND_THR2H*32+BVR_BAND_HYST_LSB+:BVR_IRAIL_W];

  // Coefficients B0, B1, B2, A1, A2, A3 from bit 0 upward
  assign coef_o = {
    shadow[R_COEF45*32+BVR_COEF_HI_LSB+:BVR_COEF_W],
    shadow[R_COEF45*32+BVR_COEF_LO_LSB+:BVR_COEF_W],
    shadow[R_COEF23*32+BVR_COEF_HI_LSB+:BVR_COEF_W],
    shadow[R_COEF23*32+BVR_COEF_LO_LSB+:BVR_COEF_W],
    shadow[R_COEF01*32+BVR_COEF_HI_LSB+:BVR_COEF_W],
    shadow[R_COEF01*32+BVR_COEF_LO_LSB+:BVR_COEF_W]
  };
  assign shift_o = shadow[R_SHIFT*32+BVR_COEF_SHIFT_LSB+:BVR_SHIFT_W];

  genvar b;
  generate
    for (b = 0; b < BVR_BANDS; b = b + 1) begin : g_band
      assign table_o[b*16+:16] = live[(TABLE_BASE+b)*32+BVR_DT_LH_LSB+:16];
    end
  endgenerate

  // Reserved bits of the stored words are read nowhere
  wire unused_bits = ^{shadow, live};

endmodule
