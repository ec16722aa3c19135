// =============================================================================
// tb_regs.sv : register block smoke testbench, both builds
// =============================================================================

module tb_regs;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic done_1r;
  logic done_2r;
  logic failed_1r;
  logic failed_2r;
  string test_name;
  int seed;

  always #1.5625 clk = ~clk;

  // ---------------------------------------------------------------------------
  // One harness per build
  // ---------------------------------------------------------------------------
  regs_harness #(
      .RAILS (1)
  ) u_one_rail (
      .clk    (clk),
      .start  (start),
      .done   (done_1r),
      .failed (failed_1r)
  );

  regs_harness #(
      .RAILS (2)
  ) u_two_rail (
      .clk    (clk),
      .start  (start),
      .done   (done_2r),
      .failed (failed_2r)
  );

  // ---------------------------------------------------------------------------
  // Sequence and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (2) @(negedge clk);
    start = 1'b1;
    wait (done_1r && done_2r);
    if (failed_1r || failed_2r) $display("TEST %s FAILED: mismatches reported above", test_name);
    else $display("TEST %s PASSED", test_name);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST %s FAILED: watchdog", test_name);
    $finish;
  end

endmodule
