// =============================================================================
// tb_gls_reset.sv : netlist outputs known after reset from X
// =============================================================================

`timescale 1ps / 1ps

`ifndef BVR_RAILS
`define BVR_RAILS 1
`endif

module tb_gls_reset;

  localparam integer RAILS        = `BVR_RAILS;
  localparam integer CLK_HALF_PS  = 1563;
  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES  = 700;
  localparam integer READY_LIMIT  = 64;

  // Every word of the register space is read, mapped or not.
  localparam integer LAST_ADDRESS = 12'h3FC;

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------
  reg                  clk;
  reg                  rst_n;
  wire [RAILS-1:0]     bvr_err_req_o;
  reg  [RAILS-1:0]     bvr_err_vld_i;
  reg  [RAILS*8-1:0]   bvr_err_data_i;
  wire [RAILS*10-1:0]  bvr_vset_code_o;
  reg  [RAILS-1:0]     bvr_rail_en_i;
  wire [5:0]           bvr_iph_req_o;
  reg  [5:0]           bvr_iph_vld_i;
  reg  [59:0]          bvr_iph_data_i;
  wire                 bvr_vin_req_o;
  reg                  bvr_vin_vld_i;
  reg  [11:0]          bvr_vin_data_i;
  wire                 bvr_iin_req_o;
  reg                  bvr_iin_vld_i;
  reg  [11:0]          bvr_iin_data_i;
  reg  [5:0]           bvr_stage_fault_i;
  reg  [5:0]           bvr_shoot_i;
  wire [5:0]           bvr_gate_hs_o;
  wire [5:0]           bvr_gate_ls_o;
  wire [29:0]          bvr_fine_hs_o;
  wire [29:0]          bvr_fine_ls_o;
  reg                  bvr_psel_i;
  reg                  bvr_penable_i;
  reg                  bvr_pwrite_i;
  reg  [11:0]          bvr_paddr_i;
  reg  [31:0]          bvr_pwdata_i;
  reg  [3:0]           bvr_pstrb_i;
  reg  [2:0]           bvr_pprot_i;
  wire [31:0]          bvr_prdata_o;
  wire                 bvr_pready_o;
  wire                 bvr_pslverr_o;
  wire                 bvr_irq_o;

  `BVR_GLS_TOP u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bvr_err_req_o    (bvr_err_req_o),
      .bvr_err_vld_i    (bvr_err_vld_i),
      .bvr_err_data_i   (bvr_err_data_i),
      .bvr_vset_code_o  (bvr_vset_code_o),
      .bvr_rail_en_i    (bvr_rail_en_i),
      .bvr_iph_req_o    (bvr_iph_req_o),
      .bvr_iph_vld_i    (bvr_iph_vld_i),
      .bvr_iph_data_i   (bvr_iph_data_i),
      .bvr_vin_req_o    (bvr_vin_req_o),
      .bvr_vin_vld_i    (bvr_vin_vld_i),
      .bvr_vin_data_i   (bvr_vin_data_i),
      .bvr_iin_req_o    (bvr_iin_req_o),
      .bvr_iin_vld_i    (bvr_iin_vld_i),
      .bvr_iin_data_i   (bvr_iin_data_i),
      .bvr_stage_fault_i(bvr_stage_fault_i),
      .bvr_shoot_i      (bvr_shoot_i),
      .bvr_gate_hs_o    (bvr_gate_hs_o),
      .bvr_gate_ls_o    (bvr_gate_ls_o),
      .bvr_fine_hs_o    (bvr_fine_hs_o),
      .bvr_fine_ls_o    (bvr_fine_ls_o),
      .bvr_psel_i       (bvr_psel_i),
      .bvr_penable_i    (bvr_penable_i),
      .bvr_pwrite_i     (bvr_pwrite_i),
      .bvr_paddr_i      (bvr_paddr_i),
      .bvr_pwdata_i     (bvr_pwdata_i),
      .bvr_pstrb_i      (bvr_pstrb_i),
      .bvr_pprot_i      (bvr_pprot_i),
      .bvr_prdata_o     (bvr_prdata_o),
      .bvr_pready_o     (bvr_pready_o),
      .bvr_pslverr_o    (bvr_pslverr_o),
      .bvr_irq_o        (bvr_irq_o)
  );

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  integer failures;
  integer cycles_checked;
  integer reads_checked;

  wire [RAILS*11+6+2+12+60+3-1:0] control_outputs = {
    bvr_err_req_o,
    bvr_vset_code_o,
    bvr_iph_req_o,
    bvr_vin_req_o,
    bvr_iin_req_o,
    bvr_gate_hs_o,
    bvr_gate_ls_o,
    bvr_fine_hs_o,
    bvr_fine_ls_o,
    bvr_pready_o,
    bvr_pslverr_o,
    bvr_irq_o
  };

  task report_unknown(input [8*24-1:0] where);
    begin
      if (failures < 20) begin
        $display("[%0t] X after reset (%0s): err_req %b vset %b iph_req %b vin_req %b iin_req %b",
                 $time, where, bvr_err_req_o, bvr_vset_code_o, bvr_iph_req_o, bvr_vin_req_o,
                 bvr_iin_req_o);
        $display("  gate_hs %b gate_ls %b fine_hs %b fine_ls %b pready %b pslverr %b irq %b",
                 bvr_gate_hs_o, bvr_gate_ls_o, bvr_fine_hs_o, bvr_fine_ls_o, bvr_pready_o,
                 bvr_pslverr_o, bvr_irq_o);
      end
      failures = failures + 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB read
  // ---------------------------------------------------------------------------
  task apb_read_check(input [11:0] address);
    integer waits;
    begin
      @(negedge clk);
      bvr_psel_i    = 1'b1;
      bvr_penable_i = 1'b0;
      bvr_pwrite_i  = 1'b0;
      bvr_paddr_i   = address;

      @(negedge clk);
      bvr_penable_i = 1'b1;
      waits = 0;
      @(posedge clk);
      while (bvr_pready_o !== 1'b1 && waits < READY_LIMIT) begin
        if (bvr_pready_o === 1'bx || bvr_pready_o === 1'bz) report_unknown("PREADY in access");
        waits = waits + 1;
        @(posedge clk);
      end
      if (bvr_pready_o !== 1'b1) begin
        $display("[%0t] no PREADY at 0x%03h", $time, address);
        failures = failures + 1;
      end else if (^bvr_prdata_o === 1'bx || ^bvr_pslverr_o === 1'bx) begin
        if (failures < 20)
          $display("[%0t] read of 0x%03h: PRDATA %h PSLVERR %b", $time, address, bvr_prdata_o,
                   bvr_pslverr_o);
        failures = failures + 1;
      end
      reads_checked = reads_checked + 1;

      @(negedge clk);
      bvr_psel_i    = 1'b0;
      bvr_penable_i = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  integer address;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    failures          = 0;
    cycles_checked    = 0;
    reads_checked     = 0;
    rst_n             = 1'b0;
    bvr_err_vld_i     = {RAILS{1'b0}};
    bvr_err_data_i    = {RAILS * 8{1'b0}};
    bvr_rail_en_i     = {RAILS{1'b0}};
    bvr_iph_vld_i     = 6'd0;
    bvr_iph_data_i    = 60'd0;
    bvr_vin_vld_i     = 1'b0;
    bvr_vin_data_i    = 12'd0;
    bvr_iin_vld_i     = 1'b0;
    bvr_iin_data_i    = 12'd0;
    bvr_stage_fault_i = 6'd0;
    bvr_shoot_i       = 6'd0;
    bvr_psel_i        = 1'b0;
    bvr_penable_i     = 1'b0;
    bvr_pwrite_i      = 1'b0;
    bvr_paddr_i       = 12'd0;
    bvr_pwdata_i      = 32'd0;
    bvr_pstrb_i       = 4'd0;
    bvr_pprot_i       = 3'd0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Idle outputs over two PWM periods
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #1;
      if (^control_outputs === 1'bx) report_unknown("idle");
      cycles_checked = cycles_checked + 1;
    end

    for (address = 0; address <= LAST_ADDRESS; address = address + 4) begin
      apb_read_check(address[11:0]);
    end

    $display("gls_reset: %0d idle cycles, %0d reads, %0d outputs with X", cycles_checked,
             reads_checked, failures);
    if (failures == 0) $display("TEST gls_reset PASSED");
    else $display("TEST gls_reset FAILED");
    $finish;
  end

endmodule
