// Gate-level stand-in for the home node

module nhn_top
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_evt_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Request channel, agent to home
    input  port_mask_t                  req_valid_i,
    input  req_msg_t   [  NumPorts-1:0] req_i,
    output port_mask_t                  req_credit_o,
    // Response channel, agent to home
    input  port_mask_t                  arsp_valid_i,
    input  arsp_msg_t  [  NumPorts-1:0] arsp_i,
    output port_mask_t                  arsp_credit_o,
    // Data channel, agent to home
    input  port_mask_t                  adat_valid_i,
    input  adat_msg_t  [  NumPorts-1:0] adat_i,
    output port_mask_t                  adat_credit_o,
    // Snoop channel, home to core
    output core_mask_t                  snp_valid_o,
    output snp_msg_t   [  NumCores-1:0] snp_o,
    input  core_mask_t                  snp_credit_i,
    // Response channel, home to agent
    output port_mask_t                  hrsp_valid_o,
    output hrsp_msg_t  [  NumPorts-1:0] hrsp_o,
    input  port_mask_t                  hrsp_credit_i,
    // Data channel, home to agent
    output port_mask_t                  hdat_valid_o,
    output hdat_msg_t  [  NumPorts-1:0] hdat_o,
    input  port_mask_t                  hdat_credit_i,
    // AXI4 master
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output axi_id_t                     m_axi_awid_o,
    output axi_addr_t                   m_axi_awaddr_o,
    output logic       [           7:0] m_axi_awlen_o,
    output logic       [           2:0] m_axi_awsize_o,
    output logic       [           1:0] m_axi_awburst_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    output logic       [  AxiDataW-1:0] m_axi_wdata_o,
    output logic       [  AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  axi_id_t                     m_axi_bid_i,
    input  logic       [           1:0] m_axi_bresp_i,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    output axi_id_t                     m_axi_arid_o,
    output axi_addr_t                   m_axi_araddr_o,
    output logic       [           7:0] m_axi_arlen_o,
    output logic       [           2:0] m_axi_arsize_o,
    output logic       [           1:0] m_axi_arburst_o,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  axi_id_t                     m_axi_rid_i,
    input  logic       [  AxiDataW-1:0] m_axi_rdata_i,
    input  logic       [           1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    // Crypto engine
    output logic                        cry_req_valid_o,
    output cry_req_t                    cry_req_o,
    input  logic                        cry_rsp_valid_i,
    input  cry_rsp_t                    cry_rsp_i,
    // APB4 slave
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic       [  ApbAddrW-1:0] paddr_i,
    input  logic       [  ApbDataW-1:0] pwdata_i,
    input  logic       [ApbDataW/8-1:0] pstrb_i,
    input  logic       [           2:0] pprot_i,
    output logic       [  ApbDataW-1:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    // Interrupt
    output logic                        irq_o
);

  logic        reset_seen;
  logic        released;
  logic        control_known;
  int unsigned checked_cycles;

  // Netlist of the home node
  nhn_top_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .req_credit_o   (req_credit_o),
      .arsp_valid_i   (arsp_valid_i),
      .arsp_i         (arsp_i),
      .arsp_credit_o  (arsp_credit_o),
      .adat_valid_i   (adat_valid_i),
      .adat_i         (adat_i),
      .adat_credit_o  (adat_credit_o),
      .snp_valid_o    (snp_valid_o),
      .snp_o          (snp_o),
      .snp_credit_i   (snp_credit_i),
      .hrsp_valid_o   (hrsp_valid_o),
      .hrsp_o         (hrsp_o),
      .hrsp_credit_i  (hrsp_credit_i),
      .hdat_valid_o   (hdat_valid_o),
      .hdat_o         (hdat_o),
      .hdat_credit_i  (hdat_credit_i),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .cry_req_valid_o(cry_req_valid_o),
      .cry_req_o      (cry_req_o),
      .cry_rsp_valid_i(cry_rsp_valid_i),
      .cry_rsp_i      (cry_rsp_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o)
  );

  // Check that every control output is known from the first reset release on
  assign control_known = !$isunknown(
      {
        req_credit_o,
        arsp_credit_o,
        adat_credit_o,
        snp_valid_o,
        hrsp_valid_o,
        hdat_valid_o,
        m_axi_awvalid_o,
        m_axi_wvalid_o,
        m_axi_bready_o,
        m_axi_arvalid_o,
        m_axi_rready_o,
        cry_req_valid_o,
        pready_o,
        pslverr_o,
        irq_o
      }
  );

  initial begin
    reset_seen     = 1'b0;
    released       = 1'b0;
    checked_cycles = 0;
  end

  // Note a release only after the reset was seen low, because the input
  // rises from x at the start
  always @(rst_ni) begin
    if (rst_ni === 1'b0) begin
      reset_seen = 1'b1;
    end else if (rst_ni === 1'b1 && reset_seen) begin
      released = 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (released && rst_ni) begin
      checked_cycles <= checked_cycles + 1;
      if (!control_known) begin
        $error("%m: a control output is unknown %0d cycles after reset release", checked_cycles);
      end
    end
  end

  final begin
    $display("gate: control outputs known in %0d cycles after reset release", checked_cycles);
    if (checked_cycles == 0) $error("%m: no cycle after reset release was checked");
  end

  // Stand in for the filter RAM that fault injection reaches. The netlist has
  // no such scope, so a test that calls it fails.
  if (1) begin : u_coh_sub
    if (1) begin : u_sf
      for (genvar bank = 0; bank < 1; bank++) begin : g_bank
        nhn_gate_absent u_ram ();
      end
    end
  end

endmodule
