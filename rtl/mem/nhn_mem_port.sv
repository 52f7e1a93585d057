// AXI4 memory port

`include "nhn_assert.svh"

module nhn_mem_port
  import nhn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Tracker reads
    input  logic                        mrd_req_valid_i,
    input  mem_req_t                    mrd_req_i,
    output logic                        mrd_req_ready_o,
    output logic                        mrd_beat_valid_o,
    output mem_rd_beat_t                mrd_beat_o,
    input  logic                        mrd_beat_ready_i,
    output logic                        mrd_done_valid_o,
    output mem_done_t                   mrd_done_o,
    // Tracker writes, data read from the data buffer
    input  logic                        mwr_req_valid_i,
    input  mem_req_t                    mwr_req_i,
    output logic                        mwr_req_ready_o,
    output logic                        buf_rd_valid_o,
    output buf_rd_req_t                 buf_rd_o,
    input  logic                        buf_rd_ready_i,
    input  beat_t                       buf_rd_data_i,
    output logic                        mwr_done_valid_o,
    output mem_done_t                   mwr_done_o,
    // Metadata cache reads and writes
    input  logic                        md_rd_req_valid_i,
    input  mem_req_t                    md_rd_req_i,
    output logic                        md_rd_req_ready_o,
    output logic                        md_rd_beat_valid_o,
    output mem_rd_beat_t                md_rd_beat_o,
    output logic                        md_rd_done_valid_o,
    output mem_done_t                   md_rd_done_o,
    input  logic                        md_wr_req_valid_i,
    input  mem_req_t                    md_wr_req_i,
    output logic                        md_wr_req_ready_o,
    output logic                        md_buf_rd_valid_o,
    output buf_rd_req_t                 md_buf_rd_o,
    input  beat_t                       md_buf_rd_data_i,
    output logic                        md_wr_done_valid_o,
    output mem_done_t                   md_wr_done_o,
    // AXI4 master
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output axi_id_t                     m_axi_awid_o,
    output axi_addr_t                   m_axi_awaddr_o,
    output logic         [         7:0] m_axi_awlen_o,
    output logic         [         2:0] m_axi_awsize_o,
    output logic         [         1:0] m_axi_awburst_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    output logic         [AxiDataW-1:0] m_axi_wdata_o,
    output logic         [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  axi_id_t                     m_axi_bid_i,
    input  logic         [         1:0] m_axi_bresp_i,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    output axi_id_t                     m_axi_arid_o,
    output axi_addr_t                   m_axi_araddr_o,
    output logic         [         7:0] m_axi_arlen_o,
    output logic         [         2:0] m_axi_arsize_o,
    output logic         [         1:0] m_axi_arburst_o,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  axi_id_t                     m_axi_rid_i,
    input  logic         [AxiDataW-1:0] m_axi_rdata_i,
    input  logic         [         1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    // Status
    output logic                        idle_o
);

  import nhn_mem_pkg::*;

  logic    enable_q;
  logic    rd_idle;
  logic    wr_idle;
  logic    ar_valid;
  mem_ax_t ar;
  logic    aw_valid;
  mem_ax_t aw;
  mem_w_t  w;
  logic    w_valid;
  logic    r_ready;
  logic    b_ready;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Reads
  nhn_mem_rd u_rd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_q),
      .mrd_req_valid_i(mrd_req_valid_i),
      .mrd_req_i(mrd_req_i),
      .mrd_req_ready_o(mrd_req_ready_o),
      .mrd_beat_valid_o(mrd_beat_valid_o),
      .mrd_beat_o(mrd_beat_o),
      .mrd_beat_ready_i(mrd_beat_ready_i),
      .mrd_done_valid_o(mrd_done_valid_o),
      .mrd_done_o(mrd_done_o),
      .md_rd_req_valid_i(md_rd_req_valid_i),
      .md_rd_req_i(md_rd_req_i),
      .md_rd_req_ready_o(md_rd_req_ready_o),
      .md_rd_beat_valid_o(md_rd_beat_valid_o),
      .md_rd_beat_o(md_rd_beat_o),
      .md_rd_done_valid_o(md_rd_done_valid_o),
      .md_rd_done_o(md_rd_done_o),
      .ar_valid_o(ar_valid),
      .ar_o(ar),
      .ar_ready_i(m_axi_arready_i),
      .r_valid_i(m_axi_rvalid_i),
      .r_i('{id: m_axi_rid_i, resp: m_axi_rresp_i, last: m_axi_rlast_i, data: m_axi_rdata_i}),
      .r_ready_o(r_ready),
      .idle_o(rd_idle)
  );

  // Writes
  nhn_mem_wr u_wr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_q),
      .mwr_req_valid_i   (mwr_req_valid_i),
      .mwr_req_i         (mwr_req_i),
      .mwr_req_ready_o   (mwr_req_ready_o),
      .buf_rd_valid_o    (buf_rd_valid_o),
      .buf_rd_o          (buf_rd_o),
      .buf_rd_ready_i    (buf_rd_ready_i),
      .buf_rd_data_i     (buf_rd_data_i),
      .mwr_done_valid_o  (mwr_done_valid_o),
      .mwr_done_o        (mwr_done_o),
      .md_wr_req_valid_i (md_wr_req_valid_i),
      .md_wr_req_i       (md_wr_req_i),
      .md_wr_req_ready_o (md_wr_req_ready_o),
      .md_buf_rd_valid_o (md_buf_rd_valid_o),
      .md_buf_rd_o       (md_buf_rd_o),
      .md_buf_rd_data_i  (md_buf_rd_data_i),
      .md_wr_done_valid_o(md_wr_done_valid_o),
      .md_wr_done_o      (md_wr_done_o),
      .aw_valid_o        (aw_valid),
      .aw_o              (aw),
      .aw_ready_i        (m_axi_awready_i),
      .w_valid_o         (w_valid),
      .w_o               (w),
      .w_ready_i         (m_axi_wready_i),
      .b_valid_i         (m_axi_bvalid_i),
      .b_i               ('{id: m_axi_bid_i, resp: m_axi_bresp_i}),
      .b_ready_o         (b_ready),
      .idle_o            (wr_idle)
  );

  // AXI read address and data
  assign m_axi_arvalid_o = ar_valid;
  assign m_axi_arid_o    = ar.id;
  assign m_axi_araddr_o  = {ar.line, LineOffsetW'(0)};
  assign m_axi_arlen_o   = AxiLenLine;
  assign m_axi_arsize_o  = AxiSizeBeat;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_rready_o  = r_ready;

  // AXI write address, data and response
  assign m_axi_awvalid_o = aw_valid;
  assign m_axi_awid_o    = aw.id;
  assign m_axi_awaddr_o  = {aw.line, LineOffsetW'(0)};
  assign m_axi_awlen_o   = AxiLenLine;
  assign m_axi_awsize_o  = AxiSizeBeat;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_wvalid_o  = w_valid;
  assign m_axi_wdata_o   = w.data;
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = w.last;
  assign m_axi_bready_o  = b_ready;

  assign idle_o          = rd_idle && wr_idle;

`ifndef SYNTHESIS
  // Channel contents held stable while stalled
  logic [AxiIdW+AxiAddrW-1:0] ar_payload;
  logic [AxiIdW+AxiAddrW-1:0] aw_payload;
  logic [AxiDataW:0] w_payload;
  logic [AxiIdW+AxiDataW+2:0] r_payload;
  logic [AxiIdW+1:0] b_payload;
  logic any_req_ready;

  assign ar_payload = {m_axi_arid_o, m_axi_araddr_o};
  assign aw_payload = {m_axi_awid_o, m_axi_awaddr_o};
  assign w_payload = {m_axi_wlast_o, m_axi_wdata_o};
  assign r_payload = {m_axi_rid_i, m_axi_rresp_i, m_axi_rlast_i, m_axi_rdata_i};
  assign b_payload = {m_axi_bid_i, m_axi_bresp_i};
  assign any_req_ready = mrd_req_ready_o || mwr_req_ready_o || md_rd_req_ready_o ||
      md_wr_req_ready_o;

  // AXI handshakes
  `NHN_ASSERT_HANDSHAKE(ar_stable, m_axi_arvalid_o, m_axi_arready_i, ar_payload, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(aw_stable, m_axi_awvalid_o, m_axi_awready_i, aw_payload, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(w_stable, m_axi_wvalid_o, m_axi_wready_i, w_payload, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(r_stable, m_axi_rvalid_i, m_axi_rready_o, r_payload, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(b_stable, m_axi_bvalid_i, m_axi_bready_o, b_payload, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(ar_valid_known, m_axi_arvalid_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(aw_valid_known, m_axi_awvalid_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(w_valid_known, m_axi_wvalid_o, clk_i, rst_ni)
  `NHN_ASSERT(ready_low_until_enabled,
              !enable_q |-> !m_axi_rready_o && !m_axi_bready_o && !any_req_ready, clk_i, rst_ni)

  // Shadow of the transactions on the bus, for the checks below only
  axi_id_mask_t rd_busy_q;
  axi_id_mask_t rd_beat_q;
  axi_id_mask_t wr_busy_q;
  logic         w_beat_q;
  logic         ar_fire;
  logic         r_fire;
  logic         aw_fire;
  logic         w_fire;
  logic         b_fire;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && m_axi_rready_o;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      rd_beat_q <= '0;
      wr_busy_q <= '0;
      w_beat_q  <= 1'b0;
    end else begin
      if (ar_fire) rd_busy_q[m_axi_arid_o] <= 1'b1;
      if (r_fire) begin
        rd_beat_q[m_axi_rid_i] <= !rd_beat_q[m_axi_rid_i];
        if (m_axi_rlast_i) rd_busy_q[m_axi_rid_i] <= 1'b0;
      end
      if (aw_fire) wr_busy_q[m_axi_awid_o] <= 1'b1;
      if (b_fire) wr_busy_q[m_axi_bid_i] <= 1'b0;
      if (w_fire) w_beat_q <= !w_beat_q;
    end
  end

  // One transaction per ID and direction, responses only for outstanding IDs
  `NHN_ASSERT(ar_id_free, ar_fire |-> !rd_busy_q[m_axi_arid_o], clk_i, rst_ni)
  `NHN_ASSERT(aw_id_free, aw_fire |-> !wr_busy_q[m_axi_awid_o], clk_i, rst_ni)
  `NHN_ASSERT(r_id_outstanding, r_fire |-> rd_busy_q[m_axi_rid_i], clk_i, rst_ni)
  `NHN_ASSERT(b_id_outstanding, b_fire |-> wr_busy_q[m_axi_bid_i], clk_i, rst_ni)

  // Two beats per transfer
  `NHN_ASSERT(r_two_beats, r_fire |-> m_axi_rlast_i == rd_beat_q[m_axi_rid_i], clk_i, rst_ni)
  `NHN_ASSERT(w_two_beats, w_fire |-> m_axi_wlast_o == w_beat_q, clk_i, rst_ni)
`endif

endmodule
