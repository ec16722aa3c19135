// =============================================================================
// tb_feprot.sv : front end and protection unit testbench
// =============================================================================

`include "bvr_frontend_chk.sv"
`include "bvr_protect_chk.sv"

module tb_feprot;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic  clk = 1'b0;
  logic  done_six;
  logic  done_split;
  int    errors_six;
  int    errors_split;
  string test;

  always #5 clk = ~clk;

  feprot_env #(
      .RAILS(1)
  ) u_env_six (
      .clk   (clk),
      .done  (done_six),
      .errors(errors_six)
  );

  feprot_env #(
      .RAILS(2)
  ) u_env_split (
      .clk   (clk),
      .done  (done_split),
      .errors(errors_split)
  );

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "feprot_smoke";
    if (test != "feprot_smoke" && test != "feprot_boundary") begin
      $display("TEST %s FAILED: unknown test", test);
      $finish;
    end
    @(posedge clk);
    wait (done_six === 1'b1 && done_split === 1'b1);
    if (errors_six + errors_split == 0) $display("TEST %s PASSED", test);
    else $display("TEST %s FAILED: %0d mismatches", test, errors_six + errors_split);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST %s FAILED: watchdog", test);
    $finish;
  end

endmodule
