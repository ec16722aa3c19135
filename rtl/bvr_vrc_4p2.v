// =============================================================================
// bvr_vrc_4p2.v : 4+2 two-rail build
// =============================================================================

module bvr_vrc_4p2 (
    input  wire        clk,
    input  wire        rst_n,
    output wire [1:0]  bvr_err_req_o,
    input  wire [1:0]  bvr_err_vld_i,
    input  wire [15:0] bvr_err_data_i,
    output wire [19:0] bvr_vset_code_o,
    input  wire [1:0]  bvr_rail_en_i,
    output wire [5:0]  bvr_iph_req_o,
    input  wire [5:0]  bvr_iph_vld_i,
    input  wire [59:0] bvr_iph_data_i,
    output wire        bvr_vin_req_o,
    input  wire        bvr_vin_vld_i,
    input  wire [11:0] bvr_vin_data_i,
    output wire        bvr_iin_req_o,
    input  wire        bvr_iin_vld_i,
    input  wire [11:0] bvr_iin_data_i,
    input  wire [5:0]  bvr_stage_fault_i,
    input  wire [5:0]  bvr_shoot_i,
    output wire [5:0]  bvr_gate_hs_o,
    output wire [5:0]  bvr_gate_ls_o,
    output wire [29:0] bvr_fine_hs_o,
    output wire [29:0] bvr_fine_ls_o,
    input  wire        bvr_psel_i,
    input  wire        bvr_penable_i,
    input  wire        bvr_pwrite_i,
    input  wire [11:0] bvr_paddr_i,
    input  wire [31:0] bvr_pwdata_i,
    input  wire [3:0]  bvr_pstrb_i,
    input  wire [2:0]  bvr_pprot_i,
    output wire [31:0] bvr_prdata_o,
    output wire        bvr_pready_o,
    output wire        bvr_pslverr_o,
    output wire        bvr_irq_o
);

  bvr_top #(
      .RAILS (2)
  ) u_top (
      .clk               (clk),
      .rst_n             (rst_n),
      .bvr_err_req_o     (bvr_err_req_o),
      .bvr_err_vld_i     (bvr_err_vld_i),
      .bvr_err_data_i    (bvr_err_data_i),
      .bvr_vset_code_o   (bvr_vset_code_o),
      .bvr_rail_en_i     (bvr_rail_en_i),
      .bvr_iph_req_o     (bvr_iph_req_o),
      .bvr_iph_vld_i     (bvr_iph_vld_i),
      .bvr_iph_data_i    (bvr_iph_data_i),
      .bvr_vin_req_o     (bvr_vin_req_o),
      .bvr_vin_vld_i     (bvr_vin_vld_i),
      .bvr_vin_data_i    (bvr_vin_data_i),
      .bvr_iin_req_o     (bvr_iin_req_o),
      .bvr_iin_vld_i     (bvr_iin_vld_i),
      .bvr_iin_data_i    (bvr_iin_data_i),
      .bvr_stage_fault_i (bvr_stage_fault_i),
      .bvr_shoot_i       (bvr_shoot_i),
      .bvr_gate_hs_o     (bvr_gate_hs_o),
      .bvr_gate_ls_o     (bvr_gate_ls_o),
      .bvr_fine_hs_o     (bvr_fine_hs_o),
      .bvr_fine_ls_o     (bvr_fine_ls_o),
      .bvr_psel_i        (bvr_psel_i),
      .bvr_penable_i     (bvr_penable_i),
      .bvr_pwrite_i      (bvr_pwrite_i),
      .bvr_paddr_i       (bvr_paddr_i),
      .bvr_pwdata_i      (bvr_pwdata_i),
      .bvr_pstrb_i       (bvr_pstrb_i),
      .bvr_pprot_i       (bvr_pprot_i),
      .bvr_prdata_o      (bvr_prdata_o),
      .bvr_pready_o      (bvr_pready_o),
      .bvr_pslverr_o     (bvr_pslverr_o),
      .bvr_irq_o         (bvr_irq_o)
  );

endmodule
