// =============================================================================
// gls_flops.v : ASAP7 flop models for Verilator netlist runs
// =============================================================================

// The PDK's sequential UDP tables are evaluated by Verilator in the same step
// as the logic they drive, so a flop behind another flop takes the new value
// at the same clock edge. These models replace the PDK's flops in Verilator
// runs only, and Icarus keeps the PDK's own models.

`timescale 1ns / 10ps

// Set wins over reset, as in the PDK's table.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule
