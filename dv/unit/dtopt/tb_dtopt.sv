// =============================================================================
// tb_dtopt.sv : unit testbench for the dead-time optimizer
// =============================================================================

`include "bvr_dtopt_chk.sv"

module tb_dtopt;

  localparam int PERIOD = 24;
  localparam int WATCHDOG = 3_000_000;

  logic clk;
  // Reset is asynchronous in the unit and a plain stimulus here
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic start = 1'b0;
  logic done_1r, done_2r;
  logic failed_1r, failed_2r;
  string test_name;
  int seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // One harness per build
  // ---------------------------------------------------------------------------
  dtopt_harness #(
      .RAILS (1),
      .PERIOD(PERIOD)
  ) u_one_rail (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (done_1r),
      .failed(failed_1r)
  );

  dtopt_harness #(
      .RAILS (2),
      .PERIOD(PERIOD)
  ) u_two_rail (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (done_2r),
      .failed(failed_2r)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    start = 1'b1;
    wait (done_1r && done_2r);
    if (failed_1r || failed_2r) $display("TEST %s FAILED: mismatches reported above", test_name);
    else $display("TEST %s PASSED", test_name);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST %s FAILED: watchdog after %0d cycles", test_name, WATCHDOG);
    $finish;
  end

endmodule
