// =============================================================================
// bvr_apb_chk.sv : APB4 protocol checks on the register port
// =============================================================================

`timescale 1ps / 1ps

module bvr_apb_chk #(
    parameter int RAILS = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         rst_block_n,
    input logic         bvr_psel_i,
    input logic         bvr_penable_i,
    input logic         bvr_pwrite_i,
    input logic [ 11:0] bvr_paddr_i,
    input logic [ 31:0] bvr_pwdata_i,
    input logic [  3:0] bvr_pstrb_i,
    input logic [  2:0] bvr_pprot_i,
    input logic [ 31:0] bvr_prdata_o,
    input logic         bvr_pready_o,
    input logic         bvr_pslverr_o,
    input logic         bvr_irq_o,
    input logic         apb_write,
    input logic [255:0] wsel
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

  // ---------------------------------------------------------------------------
  // Writes and error responses
  // ---------------------------------------------------------------------------
  // The register map of the Interface Specification, section 12.3, kept apart
  // from the design's decode. wsel holds every write select of the register
  // block, zero-extended, and rst_block_n is the synchronized reset of the
  // block.
  function automatic bit channel_mapped(input logic [11:0] base, input logic [11:0] addr);
    return addr >= base && addr < base + 12'd40 && !(RAILS == 1 && addr == base + 12'd4);
  endfunction

  function automatic bit map_read_only(input logic [11:0] addr);
    logic [11:0] offset;
    offset = addr & 12'h03F;
    return addr inside {12'h000, 12'h004, 12'h00C, 12'h0C4, 12'h0C8, 12'h0D0} ||
        (RAILS == 2 && addr == 12'h0D4) || (addr >= 12'h0D8 && addr <= 12'h0E8) ||
        (addr >= 12'h098 && addr <= 12'h0B8) ||
        (addr >= 12'h100 && addr < 12'h100 + 12'(64 * RAILS) &&
         offset inside {12'h028, 12'h02C}) ||
        (addr >= 12'h200 && addr < 12'h218) || channel_mapped(12'h300, addr) ||
        (addr >= 12'h330 && addr < 12'h34C);
  endfunction

  function automatic bit map_writable(input logic [11:0] addr);
    logic [11:0] offset;
    offset = addr & 12'h03F;
    return addr inside {12'h008, 12'h010, 12'h014, 12'h018, 12'h020, 12'h024, 12'h028,
                        12'h02C, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h044, 12'h048,
                        12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094, 12'h0BC,
                        12'h0C0, 12'h0CC} ||
        (RAILS == 2 && addr == 12'h01C) ||
        (addr >= 12'h100 && addr < 12'h100 + 12'(64 * RAILS) && offset <= 12'h024) ||
        channel_mapped(12'h180, addr) || channel_mapped(12'h1C0, addr) ||
        (addr >= 12'h220 && addr < 12'h238) || (addr >= 12'h240 && addr < 12'h258) ||
        (addr >= 12'h260 && addr < 12'h260 + 12'(16 * RAILS));
  endfunction

  wire aligned = bvr_paddr_i[1:0] == 2'b00;
  wire read_only = aligned && map_read_only(bvr_paddr_i);
  wire writable = aligned && map_writable(bvr_paddr_i);
  wire expect_error = !(read_only || writable) || (bvr_pwrite_i && read_only);

  logic block_n_q;

  always_ff @(posedge clk) block_n_q <= rst_block_n;

  ready_after_reset :
  assert property (@(posedge clk) disable iff (!armed) bvr_pready_o == (rst_block_n && block_n_q))
  else $error("bvr_apb_chk: PREADY %b with reset %b, %b the cycle before", bvr_pready_o,
              rst_block_n, block_n_q);

  no_write_in_reset :
  assert property (@(posedge clk) disable iff (!armed)
      !rst_block_n |-> !apb_write && !bvr_pslverr_o && wsel == '0)
  else $error("bvr_apb_chk: write select or error response in reset");

  write_on_completion :
  assert property (@(posedge clk) disable iff (!armed)
      apb_write == (complete && bvr_pwrite_i && bvr_pstrb_i != 4'b0000))
  else $error("bvr_apb_chk: register write outside a completing write with strobes");

  write_one_register :
  assert property (@(posedge clk) disable iff (!armed)
      apb_write |-> (expect_error ? wsel == '0 : $onehot(wsel)))
  else $error("bvr_apb_chk: write to 0x%03h selects %0d registers", bvr_paddr_i,
              $countones(wsel));

  error_response :
  assert property (@(posedge clk) disable iff (!armed)
      bvr_pslverr_o == (complete && expect_error))
  else $error("bvr_apb_chk: PSLVERR %b for %s 0x%03h", bvr_pslverr_o,
              bvr_pwrite_i ? "write" : "read", bvr_paddr_i);

endmodule
