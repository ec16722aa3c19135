// =============================================================================
// fv_apb.sv : APB slave writes, reset and error responses
// =============================================================================

module fv_apb #(
    parameter integer RAILS = 1
) (
    input wire         clk,
    input wire         rst_n,
    input wire         bvr_psel_i,
    input wire         bvr_penable_i,
    input wire         bvr_pwrite_i,
    input wire [ 11:0] bvr_paddr_i,
    input wire [  3:0] bvr_pstrb_i,
    input wire         bvr_pready_o,
    input wire         bvr_pslverr_o,
    input wire         apb_write,
    input wire [255:0] wsel
);

  // Wide enough for every write select of the register block, which the port
  // zero-extends
  localparam integer WSEL_W = 256;

  // ---------------------------------------------------------------------------
  // Register map of the Interface Specification, section 12.3
  // ---------------------------------------------------------------------------
  // Each function takes a word address and answers for one build.
  function automatic channel_mapped(input [11:0] base, input [11:0] addr);
    channel_mapped = (addr >= base) && (addr < base + 12'd40) &&
        !(RAILS == 1 && addr == base + 12'd4);
  endfunction

  function automatic map_read_only(input [11:0] addr);
    reg [11:0] rail_offset;
    begin
      rail_offset   = addr & 12'h03F;
      map_read_only = 1'b0;
      case (addr)
        12'h000, 12'h004, 12'h00C: map_read_only = 1'b1;
        default: ;
      endcase
      if (addr >= 12'h098 && addr <= 12'h0B8) map_read_only = 1'b1;
      if (addr == 12'h0C4 || addr == 12'h0C8 || addr == 12'h0D0) map_read_only = 1'b1;
      if (addr == 12'h0D4 && RAILS == 2) map_read_only = 1'b1;
      if (addr >= 12'h0D8 && addr <= 12'h0E8) map_read_only = 1'b1;
      if (addr >= 12'h100 && addr < 12'h100 + 12'h040 * RAILS &&
          (rail_offset == 12'h028 || rail_offset == 12'h02C))
        map_read_only = 1'b1;
      if (addr >= 12'h200 && addr < 12'h218) map_read_only = 1'b1;
      if (channel_mapped(12'h300, addr)) map_read_only = 1'b1;
      if (addr >= 12'h330 && addr < 12'h34C) map_read_only = 1'b1;
    end
  endfunction

  function automatic map_writable(input [11:0] addr);
    reg [11:0] rail_offset;
    begin
      rail_offset  = addr & 12'h03F;
      map_writable = 1'b0;
      case (addr)
        12'h008, 12'h010, 12'h014, 12'h018, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030,
        12'h034, 12'h038, 12'h03C, 12'h044, 12'h048, 12'h080, 12'h084, 12'h088, 12'h08C,
        12'h090, 12'h094, 12'h0BC, 12'h0C0, 12'h0CC:
        map_writable = 1'b1;
        12'h01C: map_writable = (RAILS == 2);
        default: ;
      endcase
      if (addr >= 12'h100 && addr < 12'h100 + 12'h040 * RAILS && rail_offset <= 12'h024)
        map_writable = 1'b1;
      if (channel_mapped(12'h180, addr) || channel_mapped(12'h1C0, addr)) map_writable = 1'b1;
      if (addr >= 12'h220 && addr < 12'h238) map_writable = 1'b1;
      if (addr >= 12'h240 && addr < 12'h258) map_writable = 1'b1;
      if (addr >= 12'h260 && addr < 12'h260 + 12'h010 * RAILS) map_writable = 1'b1;
    end
  endfunction

  wire aligned = (bvr_paddr_i[1:0] == 2'b00);
  wire read_only = aligned && map_read_only(bvr_paddr_i);
  wire writable = aligned && map_writable(bvr_paddr_i);
  wire expect_error = !(read_only || writable) || (bvr_pwrite_i && read_only);

  // ---------------------------------------------------------------------------
  // Requester
  // ---------------------------------------------------------------------------
  // The requester keeps its own state through the block's reset, so a
  // transfer may be set up or held while the block is still in reset.
  reg        first_q = 1'b1;
  reg        rst_n_q = 1'b0;
  reg        setup_q = 1'b0;
  reg        wait_q = 1'b0;
  reg        done_q = 1'b0;
  reg        write_q;
  reg [11:0] addr_q;
  reg [ 3:0] strobe_q;

  wire setup = bvr_psel_i && !bvr_penable_i;
  wire access = bvr_psel_i && bvr_penable_i;
  wire complete = access && bvr_pready_o;

  always @(posedge clk) begin
    first_q  <= 1'b0;
    rst_n_q  <= rst_n;
    setup_q  <= setup;
    wait_q   <= access && !bvr_pready_o;
    done_q   <= complete;
    write_q  <= bvr_pwrite_i;
    addr_q   <= bvr_paddr_i;
    strobe_q <= bvr_pstrb_i;
  end

  always @* begin
    if (first_q) assume (!rst_n);
    assume (!bvr_penable_i || bvr_psel_i);
    assume (!bvr_penable_i || setup_q || wait_q);
    assume (!bvr_psel_i || bvr_pwrite_i || bvr_pstrb_i == 4'd0);
    if (setup_q || wait_q) begin
      assume (access);
      assume (bvr_pwrite_i == write_q && bvr_paddr_i == addr_q && bvr_pstrb_i == strobe_q);
    end
    if (done_q) assume (!bvr_penable_i);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @* begin
    if (!first_q) begin
      // No transfer completes in reset, and none waits after it
      assert (bvr_pready_o == (rst_n && rst_n_q));
      if (!rst_n) assert (!apb_write && !bvr_pslverr_o && wsel == {WSEL_W{1'b0}});

      // One write, in the completing cycle of a write with a strobe
      assert (apb_write == (complete && bvr_pwrite_i && bvr_pstrb_i != 4'd0));
      if (apb_write) begin
        if (expect_error) assert (wsel == {WSEL_W{1'b0}});
        else assert (wsel != {WSEL_W{1'b0}} && (wsel & (wsel - 1'b1)) == {WSEL_W{1'b0}});
      end

      // Error response for unmapped addresses and read-only writes only
      assert (bvr_pslverr_o == (complete && expect_error));
    end
  end

endmodule

bind bvr_regs fv_apb #(
    .RAILS(RAILS)
) u_fv_apb (
    .clk          (clk),
    .rst_n        (rst_n),
    .bvr_psel_i   (bvr_psel_i),
    .bvr_penable_i(bvr_penable_i),
    .bvr_pwrite_i (bvr_pwrite_i),
    .bvr_paddr_i  (bvr_paddr_i),
    .bvr_pstrb_i  (bvr_pstrb_i),
    .bvr_pready_o (bvr_pready_o),
    .bvr_pslverr_o(bvr_pslverr_o),
    .apb_write    (apb_write),
    .wsel         (u_apb.wsel_q)
);
