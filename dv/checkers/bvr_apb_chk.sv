// =============================================================================
// bvr_apb_chk.sv : APB4 protocol checks on the register port
// =============================================================================

`timescale 1ps / 1ps

module bvr_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        bvr_psel_i,
    input logic        bvr_penable_i,
    input logic        bvr_pwrite_i,
    input logic [11:0] bvr_paddr_i,
    input logic [31:0] bvr_pwdata_i,
    input logic [ 3:0] bvr_pstrb_i,
    input logic [ 2:0] bvr_pprot_i,
    input logic [31:0] bvr_prdata_o,
    input logic        bvr_pready_o,
    input logic        bvr_pslverr_o,
    input logic        bvr_irq_o
);

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------
  bit armed;
  initial begin
    armed = 1'b0;
    wait (rst_n === 1'b0);
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  wire setup    = bvr_psel_i && !bvr_penable_i;
  wire access   = bvr_psel_i && bvr_penable_i;
  wire complete = access && bvr_pready_o;

  // ---------------------------------------------------------------------------
  // Requester rules
  // ---------------------------------------------------------------------------
  select_known :
  assert property (@(posedge clk) disable iff (!armed)
      !$isunknown({bvr_psel_i, bvr_penable_i}))
  else $error("bvr_apb_chk: PSEL or PENABLE unknown");

  enable_needs_select :
  assert property (@(posedge clk) disable iff (!armed) bvr_penable_i |-> bvr_psel_i)
  else $error("bvr_apb_chk: PENABLE without PSEL");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) setup |=> access)
  else $error("bvr_apb_chk: setup phase not followed by access phase");

  control_known :
  assert property (@(posedge clk) disable iff (!armed)
      bvr_psel_i |-> !$isunknown({bvr_pwrite_i, bvr_paddr_i, bvr_pstrb_i, bvr_pprot_i}))
  else $error("bvr_apb_chk: control unknown while selected");

  wdata_known :
  assert property (@(posedge clk) disable iff (!armed)
      bvr_psel_i && bvr_pwrite_i |-> !$isunknown(bvr_pwdata_i))
  else $error("bvr_apb_chk: PWDATA unknown in a write");

  no_read_strobes :
  assert property (@(posedge clk) disable iff (!armed)
      bvr_psel_i && !bvr_pwrite_i |-> bvr_pstrb_i == 4'b0000)
  else $error("bvr_apb_chk: PSTRB active in a read");

  setup_stable :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      setup |=> $stable({bvr_pwrite_i, bvr_paddr_i, bvr_pwdata_i, bvr_pstrb_i, bvr_pprot_i}))
  else $error("bvr_apb_chk: control changed between setup and access");

  wait_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      access && !bvr_pready_o |=> access &&
      $stable({bvr_pwrite_i, bvr_paddr_i, bvr_pwdata_i, bvr_pstrb_i, bvr_pprot_i}))
  else $error("bvr_apb_chk: transfer abandoned or changed while PREADY low");

  complete_then_release :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) complete |=> !bvr_penable_i)
  else $error("bvr_apb_chk: PENABLE held after completion");

  // ---------------------------------------------------------------------------
  // Completer rules
  // ---------------------------------------------------------------------------
  ready_known :
  assert property (@(posedge clk) disable iff (!armed) access |-> !$isunknown(bvr_pready_o))
  else $error("bvr_apb_chk: PREADY unknown in access phase");

  not_ready_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> !bvr_pready_o)
  else $error("bvr_apb_chk: PREADY high while rst_n is low");

  rdata_known :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      complete && !bvr_pwrite_i |-> !$isunknown({bvr_prdata_o, bvr_pslverr_o}))
  else $error("bvr_apb_chk: read completed with unknown PRDATA or PSLVERR");

  wresp_known :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      complete && bvr_pwrite_i |-> !$isunknown(bvr_pslverr_o))
  else $error("bvr_apb_chk: write completed with unknown PSLVERR");

  irq_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(bvr_irq_o))
  else $error("bvr_apb_chk: IRQ unknown");

endmodule
