// =============================================================================
// tb_top.sv : top-level testbench with plant and converter models
// =============================================================================

`timescale 1ps / 1ps

`ifndef BVR_RAILS
`define BVR_RAILS 1
`endif

// A gate-level run (BVR_GLS) takes the synthesized netlist named by
// BVR_GLS_TOP. Its internal nets are gone, so the checkers and every test
// that reads them are left out.
`ifdef BVR_GLS
`define BVR_NO_CHECKERS
`define BVR_NO_PROT_TESTS
`endif

`include "bvr_load.sv"
`include "bvr_plant.sv"
`include "bvr_adc.sv"
`include "bvr_apb_master.sv"

// Bound checkers and reference models, left out with BVR_NO_CHECKERS
`ifndef BVR_NO_CHECKERS
`include "bvr_gate_chk.sv"
`include "bvr_offset_chk.sv"
`include "bvr_apb_chk.sv"
`include "bvr_edge_model.sv"
`include "bvr_comp_ref.sv"
`include "bvr_dpwm_chk.sv"
`include "bvr_comp_chk.sv"
`include "bvr_pwrest_chk.sv"
`include "bvr_frontend_chk.sv"
`include "bvr_protect_chk.sv"
`include "bvr_seq_chk.sv"
`include "bvr_dtopt_chk.sv"
`include "bvr_opt_chk.sv"
`include "bvr_dtopt_move_chk.sv"
`include "bvr_opt_ref.sv"
`include "bvr_cover_chk.sv"
`include "bvr_binds.sv"
`endif

module tb_top;

  localparam int RAILS = `BVR_RAILS;

`include "bvr_defs.vh"
`include "bvr_regmap.vh"

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  localparam int  CLK_HIGH_PS      = 1563;
  localparam int  CLK_LOW_PS       = 1562;
  localparam real CLK_PERIOD_S     = 3.125e-9;
  localparam int  WATCHDOG_DEFAULT = 4_000_000;

  logic           clk;
  logic           rst_n;
  longint         cycle_count;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_LOW_PS) clk = 1'b1;
      #(CLK_HIGH_PS) clk = 1'b0;
    end
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------
  logic [5:0]       inj_stage_fault;
  logic [5:0]       inj_shoot;
  logic [RAILS-1:0] rail_en_pin;

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------
  logic [RAILS-1:0]    bvr_err_req_o;
  logic [RAILS-1:0]    bvr_err_vld_i;
  logic [RAILS*8-1:0]  bvr_err_data_i;
  logic [RAILS*10-1:0] bvr_vset_code_o;
  logic [RAILS-1:0]    bvr_rail_en_i;
  logic [5:0]          bvr_iph_req_o;
  logic [5:0]          bvr_iph_vld_i;
  logic [59:0]         bvr_iph_data_i;
  logic                bvr_vin_req_o;
  logic                bvr_vin_vld_i;
  logic [11:0]         bvr_vin_data_i;
  logic                bvr_iin_req_o;
  logic                bvr_iin_vld_i;
  logic [11:0]         bvr_iin_data_i;
  logic [5:0]          bvr_stage_fault_i;
  logic [5:0]          bvr_shoot_i;
  logic [5:0]          bvr_gate_hs_o;
  logic [5:0]          bvr_gate_ls_o;
  logic [29:0]         bvr_fine_hs_o;
  logic [29:0]         bvr_fine_ls_o;
  logic                bvr_psel_i;
  logic                bvr_penable_i;
  logic                bvr_pwrite_i;
  logic [11:0]         bvr_paddr_i;
  logic [31:0]         bvr_pwdata_i;
  logic [3:0]          bvr_pstrb_i;
  logic [2:0]          bvr_pprot_i;
  logic [31:0]         bvr_prdata_o;
  logic                bvr_pready_o;
  logic                bvr_pslverr_o;
  logic                bvr_irq_o;

`ifdef BVR_GLS
  `BVR_GLS_TOP u_dut (
`else
  bvr_top #(
      .RAILS(RAILS)
  ) u_dut (
`endif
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
  // Models
  // ---------------------------------------------------------------------------
  // Tests may drive the plant gates directly to check the models alone.
  logic        gate_override;
  logic [5:0]  tb_gate_hs;
  logic [5:0]  tb_gate_ls;
  logic [29:0] tb_fine_hs;
  logic [29:0] tb_fine_ls;
  logic [5:0]  plant_shoot;

  bvr_load #(
      .RAILS(RAILS)
  ) u_load ();

  bvr_plant #(
      .RAILS(RAILS)
  ) u_plant (
      .gate_hs (gate_override ? tb_gate_hs : bvr_gate_hs_o),
      .gate_ls (gate_override ? tb_gate_ls : bvr_gate_ls_o),
      .fine_hs (gate_override ? tb_fine_hs : bvr_fine_hs_o),
      .fine_ls (gate_override ? tb_fine_ls : bvr_fine_ls_o),
      .shoot_o (plant_shoot)
  );

  bvr_adc #(
      .CHANNELS   (RAILS),
      .WIDTH      (8),
      .SIGNED_CODE(1),
      .LATENCY    (16)
  ) u_err_adc (
      .req (bvr_err_req_o),
      .vld (bvr_err_vld_i),
      .data(bvr_err_data_i)
  );

  bvr_adc #(
      .CHANNELS   (6),
      .WIDTH      (10),
      .SIGNED_CODE(1),
      .LATENCY    (12)
  ) u_iph_adc (
      .req (bvr_iph_req_o),
      .vld (bvr_iph_vld_i),
      .data(bvr_iph_data_i)
  );

  // Channel 0 is input voltage, channel 1 input current.
  logic [1:0]  vi_vld;
  logic [23:0] vi_data;

  bvr_adc #(
      .CHANNELS   (2),
      .WIDTH      (12),
      .SIGNED_CODE(0),
      .LATENCY    (16)
  ) u_vi_adc (
      .req ({bvr_iin_req_o, bvr_vin_req_o}),
      .vld (vi_vld),
      .data(vi_data)
  );

  assign bvr_vin_vld_i  = vi_vld[0];
  assign bvr_iin_vld_i  = vi_vld[1];
  assign bvr_vin_data_i = vi_data[11:0];
  assign bvr_iin_data_i = vi_data[23:12];

  bvr_apb_master u_apb (
      .clk    (clk),
      .psel   (bvr_psel_i),
      .penable(bvr_penable_i),
      .pwrite (bvr_pwrite_i),
      .paddr  (bvr_paddr_i),
      .pwdata (bvr_pwdata_i),
      .pstrb  (bvr_pstrb_i),
      .pprot  (bvr_pprot_i),
      .prdata (bvr_prdata_o),
      .pready (bvr_pready_o),
      .pslverr(bvr_pslverr_o)
  );

  assign bvr_shoot_i       = plant_shoot | inj_shoot;
  assign bvr_stage_fault_i = inj_stage_fault;
  assign bvr_rail_en_i     = rail_en_pin;

  // ---------------------------------------------------------------------------
  // Model evaluation
  // ---------------------------------------------------------------------------
  // Every model steps once per cycle at the falling edge, in this order, so
  // the DUT samples settled inputs and reads of DUT outputs never race.
  real err_lsb[RAILS];
  real iph_lsb[6];
  real vi_lsb [2];
  real load_now[RAILS];

  always @(negedge clk) begin
    u_load.step();
    for (int r = 0; r < RAILS; r++) begin
      err_lsb[r] = (u_plant.vout[r] - 1.0e-3 * real'(bvr_vset_code_o[r*10+:10])) / 2.0e-3;
    end
    for (int p = 0; p < 6; p++) iph_lsb[p] = u_plant.il[p] / 0.1;
    vi_lsb[0] = u_plant.vin_sense / 2.0e-3;
    vi_lsb[1] = u_plant.iin_sense / 5.0e-3;
    u_err_adc.step(cycle_count, err_lsb);
    u_iph_adc.step(cycle_count, iph_lsb);
    u_vi_adc.step(cycle_count, vi_lsb);
    for (int r = 0; r < RAILS; r++) load_now[r] = u_load.drawn(r, u_plant.vout[r]);
    u_plant.step(cycle_count, load_now);
  end

  // Output window, cleared by tests
  real vout_low [RAILS];
  real vout_high[RAILS];

  task automatic vout_window_clear();
    for (int r = 0; r < RAILS; r++) begin
      vout_low[r]  = 1.0e9;
      vout_high[r] = -1.0e9;
    end
  endtask

  always @(posedge clk) begin
    for (int r = 0; r < RAILS; r++) begin
      if (u_plant.vout[r] < vout_low[r]) vout_low[r] = u_plant.vout[r];
      if (u_plant.vout[r] > vout_high[r]) vout_high[r] = u_plant.vout[r];
    end
  end

  // ---------------------------------------------------------------------------
  // Result reporting
  // ---------------------------------------------------------------------------
  string  test_name;
  string  first_reason;
  bit     test_failed;
  bit     test_over;
  int     check_count;

  function automatic void tb_check(bit cond, string msg);
    check_count++;
    if (!cond) begin
      $display("[%0d] CHECK FAILED: %s", cycle_count, msg);
      if (!test_failed) first_reason = msg;
      test_failed = 1'b1;
    end
  endfunction

  task automatic tb_done();
    if (test_over) return;
    test_over = 1'b1;
    if (test_failed) $display("TEST %s FAILED: %s", test_name, first_reason);
    else $display("TEST %s PASSED", test_name);
    $finish;
  endtask

  // A failure ends the test at once. Later checks of a failed test still run
  // through tb_check and only print.
  task automatic tb_fail(string msg);
    tb_check(1'b0, msg);
    tb_done();
  endtask

  // Assertion errors of the bound checkers are counted by the simulator. The
  // error limit is raised so that $error does not stop the run before the
  // result line is printed.
  int assert_errors;

`ifdef VERILATOR
  initial $c("Verilated::threadContextp()->errorLimit(1000000);");

  always @(posedge clk) begin
    assert_errors = $c32("Verilated::threadContextp()->errorCount()");
    if (assert_errors != 0 && !test_over) tb_fail("assertion");
  end
`endif

  // Watchdog
  longint watchdog_cycles;

  always @(posedge clk) begin
    if (cycle_count >= watchdog_cycles && !test_over) tb_fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Timing helpers
  // ---------------------------------------------------------------------------
  // The waiting, APB and rail-start tasks are kept out of line (no_inline_task)
  // so that each test does not carry its own copy of them. IMPURE is waived
  // because they run only from test processes, which resume on the same
  // triggers as the DUT's combinational logic.
  // verilator lint_off IMPURE
  task automatic wait_cycles(int n);
    /*verilator no_inline_task*/
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_periods(int n);
    /*verilator no_inline_task*/
    repeat (n * BVR_PERIOD_CYCLES) @(posedge clk);
  endtask

  task automatic reset_dut(int cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  task automatic apb_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata,
                          output logic slverr);
    /*verilator no_inline_task*/
    bit timeout;
    u_apb.xfer(write, addr, wdata, strb, rdata, slverr, timeout);
    if (timeout) tb_fail($sformatf("APB timeout at 0x%03h", addr));
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    logic        slverr;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, slverr);
    tb_check(!slverr, $sformatf("PSLVERR on write to 0x%03h", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic slverr;
    apb_xfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    tb_check(!slverr, $sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  function automatic logic [11:0] rail_reg(int rail, logic [11:0] offset);
    return BVR_REG_RAIL_BASE + BVR_REG_RAIL_STRIDE * 12'(rail) + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Load control
  // ---------------------------------------------------------------------------
  task automatic set_load(int rail, real amps);
    u_load.set(rail, amps);
  endtask

  task automatic load_ramp(int rail, real amps_to, real us);
    u_load.ramp(rail, amps_to, us);
  endtask

  task automatic load_toggle(int rail, real amps_low, real amps_high, real half_period_us);
    u_load.toggle(rail, amps_low, amps_high, half_period_us);
  endtask

  // ---------------------------------------------------------------------------
  // Compensator bank
  // ---------------------------------------------------------------------------
  // Reference banks, designed for 150 nH per phase and 1.5 mF per rail with
  // 0.35 us from sample to trailing edge. The regulation bank crosses over at
  // 150 kHz for six phases, 100 kHz for four and 60 kHz for two, with a pole
  // at 660 kHz, zeros at 15 kHz (10 kHz for two phases) and about 50 degrees
  // of margin. Soft start runs a 40 kHz bank because the UMIN clamp
  // rectifies the large derivative steps of the regulation bank while the
  // duty sits near its floor, which pumps the output up into OV.
  localparam int TB_A1    = 3;
  localparam int TB_A2    = -1;
  localparam int TB_A3    = 0;
  localparam int TB_SHIFT = 1;

  function automatic void reference_bank(int rail, bit soft_start, output int b0, output int b1,
                                         output int b2);
    int bank[2][3][3] = '{
        '{'{-13765, 27102, -13340}, '{-9044, 17667, -8628}, '{-5414, 10493, -5084}},
        '{'{-1754, 3434, -1682}, '{-2207, 4277, -2072}, '{-2755, 5174, -2429}}
    };
    int select;
    select = (RAILS == 1) ? 0 : rail + 1;
    b0     = bank[soft_start][select][0];
    b1     = bank[soft_start][select][1];
    b2     = bank[soft_start][select][2];
  endfunction

  task automatic program_comp(int rail, logic [15:0] b0, logic [15:0] b1, logic [15:0] b2,
                              logic [15:0] a1, logic [15:0] a2, logic [15:0] a3,
                              logic [4:0] shift);
    /*verilator no_inline_task*/
    logic [31:0] data;
    apb_write(rail_reg(rail, BVR_RREG_COEF01), {b1, b0});
    apb_write(rail_reg(rail, BVR_RREG_COEF23), {a1, b2});
    apb_write(rail_reg(rail, BVR_RREG_COEF45), {a3, a2});
    apb_write(rail_reg(rail, BVR_RREG_COEF_SHIFT), {27'd0, shift});
    apb_write(BVR_REG_COMMIT, 32'd1 << rail);
    for (int i = 0; i < 64; i++) begin
      apb_read(BVR_REG_COMMIT, data);
      if (data[rail] == 1'b0) return;
      wait_periods(1);
    end
    tb_fail($sformatf("coefficient commit of rail %0d never completed", rail));
  endtask

  task automatic program_comp_default(int rail, bit soft_start = 1'b0);
    /*verilator no_inline_task*/
    int b0;
    int b1;
    int b2;
    reference_bank(rail, soft_start, b0, b1, b2);
    program_comp(rail, 16'(b0), 16'(b1), 16'(b2), 16'(TB_A1), 16'(TB_A2), 16'(TB_A3),
                 5'(TB_SHIFT));
  endtask

  // ---------------------------------------------------------------------------
  // Rail start
  // ---------------------------------------------------------------------------
`ifdef BVR_GLS
  // Rail states as last read from STATUS over APB
  logic [1:0] status_state[RAILS];

  function automatic logic [1:0] rail_state(int rail);
    return status_state[rail];
  endfunction

  task automatic read_rail_states();
    /*verilator no_inline_task*/
    logic [31:0] data;
    apb_read(BVR_REG_STATUS, data);
    for (int r = 0; r < RAILS; r++) status_state[r] = data[r*2+:2];
  endtask
`else
  function automatic logic [1:0] rail_state(int rail);
    return u_dut.bvr_seq_state[rail*2+:2];
  endfunction

  task automatic read_rail_states();
  endtask
`endif

  task automatic start_rail(int rail, int mv);
    /*verilator no_inline_task*/
    logic [31:0] data;
    int          slew;
    longint      limit;

    if ($test$plusargs("COEF_TB")) program_comp_default(rail, 1'b1);

    apb_read(rail_reg(rail, BVR_RREG_VSET), data);
    slew = (data[23:16] == 0) ? 1 : int'(data[23:16]);
    data[9:0] = 10'(mv);
    apb_write(rail_reg(rail, BVR_RREG_VSET), data);

    apb_read(BVR_REG_CTRL, data);
    data[rail] = 1'b1;
    apb_write(BVR_REG_CTRL, data);
    rail_en_pin[rail] = 1'b1;

    limit = cycle_count + (longint'(mv) + 64'sd200) * longint'(slew) * longint'(BVR_PERIOD_CYCLES);
    read_rail_states();
    while (rail_state(rail) != BVR_RAIL_REGULATE) begin
      if (rail_state(rail) == BVR_RAIL_FAULT) begin
        apb_read((rail != 0) ? BVR_REG_FAULT1 : BVR_REG_FAULT0, data);
        tb_fail($sformatf("rail %0d fault 0x%02h in soft start", rail, data));
      end
      if (cycle_count > limit) tb_fail($sformatf("rail %0d never reached REGULATE", rail));
      wait_cycles(BVR_PERIOD_CYCLES);
      read_rail_states();
    end
    if ($test$plusargs("COEF_TB")) program_comp_default(rail, 1'b0);
  endtask

  // verilator lint_on IMPURE

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_smoke();
    logic [31:0] data;
    reset_dut(8);
    wait_cycles(4);
    apb_read(BVR_REG_ID, data);
    tb_check(data == BVR_ID_VALUE, $sformatf("ID reads 0x%08h", data));
    wait_periods(4);
    tb_check(bvr_gate_hs_o == 6'd0, "high-side gate on with no rail enabled");
    tb_check(u_plant.vout[0] < 0.01, "output rises with no rail enabled");
  endtask

`ifdef BVR_GLS
`include "tests_gls.svh"
`else
`include "tests_loop.svh"
`include "tests_opt.svh"
`include "tests_4p2.svh"
`include "tests_dist.svh"
`endif

  // Protection and register tests, left out with BVR_NO_PROT_TESTS
`ifndef BVR_NO_PROT_TESTS
`include "tests_prot.svh"
`include "tests_restart.svh"
`include "tests_start_4p2.svh"
`include "tests_regs.svh"
`include "tests_race.svh"
`include "tests_cover.svh"
`endif

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  // Every test runs from its own initial block. Verilator inlines the tasks a
  // block calls into one coroutine, and one dispatcher over all tests made a
  // single function that took minutes to compile.
  int seed;
  bit tb_ready;
  bit test_claimed;

`define BVR_TEST(name) \
  initial begin \
    wait (tb_ready); \
    if (test_name == `"name`") begin \
      test_claimed = 1'b1; \
      test_``name(); \
      tb_done(); \
    end \
  end

  // Reset gets a real falling edge at time 1, because from a random initial
  // state rst_n may already read 0 and the asynchronous reset would not fire.
  initial begin
    rst_n           = 1'b1;
    #1 rst_n        = 1'b0;
    cycle_count     = 0;
    inj_stage_fault = '0;
    inj_shoot       = '0;
    rail_en_pin     = '0;
    gate_override   = 1'b0;
    tb_gate_hs      = '0;
    tb_gate_ls      = '0;
    tb_fine_hs      = '0;
    tb_fine_ls      = '0;
    test_failed     = 1'b0;
    test_over       = 1'b0;
    check_count     = 0;
    first_reason    = "";
    test_claimed    = 1'b0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = longint'(WATCHDOG_DEFAULT);
    void'($urandom(seed));
    u_plant.init(seed);
    u_err_adc.init(seed + 101);
    u_iph_adc.init(seed + 202);
    u_vi_adc.init(seed + 303);
    vout_window_clear();

    // Converter noise, overridden by tests
    for (int p = 0; p < 6; p++) u_iph_adc.noise_lsb[p] = 1.0;
    u_vi_adc.noise_lsb[1] = 3.0;

    tb_ready = 1'b1;
    @(posedge clk);
    if (!test_claimed) begin
      tb_fail("unknown test");
      tb_done();
    end
  end

  `BVR_TEST(smoke)
`ifdef BVR_GLS
  `BVR_GLS_TESTS
`else
  `BVR_LOOP_TESTS
  `BVR_OPT_TESTS

  // Two-rail tests exist only in the 4+2 build
  if (RAILS == 2) begin : g_4p2_tests
    `BVR_4P2_TESTS
  end
  `BVR_DIST_TESTS
`include "tests_pool.svh"
`endif
`ifndef BVR_NO_PROT_TESTS
  `BVR_PROT_TESTS
  `BVR_RESTART_TESTS
  if (RAILS == 2) begin : g_4p2_start_tests
    `BVR_START_4P2_TESTS
  end
  `BVR_REGS_TESTS
  `BVR_RACE_TESTS
  `BVR_COVER_TESTS
`include "tests_cover_regs.svh"
`include "tests_edge.svh"
`include "tests_preset.svh"
`include "tests_abort_hold.svh"
`include "tests_err_adv.svh"
`include "tests_rej_begin.svh"
`include "tests_oc_shed.svh"
`include "tests_iph_lead.svh"
`include "tests_share_add.svh"
`endif

endmodule
