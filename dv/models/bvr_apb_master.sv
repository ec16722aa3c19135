// =============================================================================
// bvr_apb_master.sv : APB4 master with setup and access phases
// =============================================================================

module bvr_apb_master (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0]  pstrb,
    output logic [2:0]  pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int READY_TIMEOUT = 2000;

  bit     busy;
  longint transfers;

  initial begin
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    busy      = 1'b0;
    transfers = 0;
  end

  // Signals change on the falling edge. PREADY, PRDATA and PSLVERR are read
  // at the rising edge that completes the access.
  task automatic xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                      output bit timeout);
    int waits;

    while (busy) @(negedge clk);
    busy    = 1'b1;
    timeout = 1'b0;

    // Setup
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'b000;

    // Access
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits == READY_TIMEOUT) begin
        timeout = 1'b1;
        break;
      end
    end
    rdata  = prdata;
    slverr = (pslverr === 1'b1);

    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

endmodule
