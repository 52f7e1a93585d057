// Naturalist-HN home node

`include "nhn_assert.svh"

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

  // FLUSH_TIMEOUT register width
  localparam int unsigned FlushTimeoutW = 24;

  logic                              rst_n;

  // Port and pipeline
  port_mask_t                        port_req_valid;
  port_mask_t                        port_req_ready;
  port_mask_t                        port_retry;
  port_mask_t                        credit_grant;

  // Line CAM of the trackers
  trk_mask_t                         cam_valid;
  line_addr_t   [   NumTrackers-1:0] cam_addr;

  // Region purge
  logic                              purge_req;
  sf_set_t                           purge_set;
  region_t                           purge_region;
  logic                              purge_ack;
  logic                              purge_done;
  logic                              purge_more;

  // Region initialization commands and region state
  logic                              init_cmd;
  region_t                           init_cmd_region;
  region_mode_e                      init_cmd_mode;
  logic                              init_busy;
  logic                              clean_cmd;
  logic                              clean_busy;
  region_mask_t                      init_unlock;
  region_mask_t                      region_init;
  epoch_t       [    NumRegions-1:0] epoch;
  node_ctr_t    [      NumRoots-1:0] root;

  // Memory protection subsystem
  region_mask_t                      mp_lock;
  logic                              mp_idle;
  logic                              ctr_incr;

  // Data path to the memory port
  logic                              mem_mrd_req_valid;
  mem_req_t                          mem_mrd_req;
  logic                              mem_mrd_req_ready;
  logic                              mem_mrd_beat_valid;
  mem_rd_beat_t                      mem_mrd_beat;
  logic                              mem_mrd_beat_ready;
  logic                              mem_mrd_done_valid;
  mem_done_t                         mem_mrd_done;
  logic                              mem_mwr_req_valid;
  mem_req_t                          mem_mwr_req;
  logic                              mem_mwr_req_ready;
  logic                              mem_buf_rd_valid;
  buf_rd_req_t                       mem_buf_rd;
  logic                              mem_buf_rd_ready;
  beat_t                             mem_buf_rd_data;
  logic                              mem_mwr_done_valid;
  mem_done_t                         mem_mwr_done;

  // Memory port
  logic                              mrd_req_valid;
  trk_rd_req_t                       mrd_req;
  logic                              mrd_req_ready;
  logic                              mrd_beat_valid;
  mem_rd_beat_t                      mrd_beat;
  logic                              mrd_beat_ready;
  logic                              mrd_done_valid;
  mem_done_t                         mrd_done;
  logic                              mwr_req_valid;
  mem_req_t                          mwr_req;
  logic                              mwr_req_ready;
  logic                              buf_rd_valid;
  buf_rd_req_t                       buf_rd;
  logic                              buf_rd_ready;
  beat_t                             buf_rd_data;
  logic                              mwr_done_valid;
  mem_done_t                         mwr_done;
  logic         [    NumRegions-1:0] poison_lock;

  // Metadata reads and writes
  logic                              md_rd_req_valid;
  mem_req_t                          md_rd_req;
  logic                              md_wr_req_valid;
  mem_req_t                          md_wr_req;
  logic                              md_buf_rd_valid;
  buf_rd_req_t                       md_buf_rd;
  beat_t                             md_buf_rd_data;
  logic                              md_rd_req_ready;
  logic                              md_rd_beat_valid;
  mem_rd_beat_t                      md_rd_beat;
  logic                              md_rd_done_valid;
  mem_done_t                         md_rd_done;
  logic                              md_wr_req_ready;
  logic                              md_wr_done_valid;
  mem_done_t                         md_wr_done;

  // Errors
  logic         [ NumErrSources-1:0] err_valid;
  err_report_t  [ NumErrSources-1:0] err;
  err_record_t  [ NumErrRecords-1:0] records;
  logic         [     ErrCountW-1:0] overflow_count;
  logic         [     ErrCountW-1:0] correctable_count;
  logic         [ NumErrRecords-1:0] record_clear;
  logic                              overflow_clear;
  logic                              correctable_clear;
  logic         [          SfWayW:0] correctable_extra;
  logic         [ NumErrClasses-1:0] irq_enable;
  logic                              irq;
  logic         [     NumKeyIds-1:0] keyid_policy;
  logic         [     NumKeyIds-1:0] keyid_unlock;
  logic         [     NumKeyIds-1:0] keyid_locked;
  logic         [    NumRegions-1:0] region_unlock;
  logic         [    NumRegions-1:0] region_locked;

  // Configuration
  logic         [   SnpTimeoutW-1:0] snp_timeout;
  logic         [ScrubIntervalW-1:0] scrub_interval;
  axi_addr_t                         md_base;
  keyid_t                            tree_keyid;
  region_mode_e [    NumRegions-1:0] region_mode;

  // Status
  logic                              init_done;
  logic                              pipe_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              lock_refused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              txn_idle;
  logic                              mem_idle;

  // Page re-encryption
  logic                              page_lock_valid;
  page_addr_t                        page_lock_page;
  logic                              seq_avail;
  trk_idx_t                          seq_idx;
  logic                              seq_take;
  trk_mask_t                         seq_release;
  logic                              seq_active;
  logic                              seq_mark_valid;
  line_mark_t                        seq_mark;
  logic                              seq_mark_ready;
  logic                              seq_mark_done;
  logic                              reenc_event;

  // Recovery sequence
  logic                              rcv_event;
  logic         [ FlushTimeoutW-1:0] flush_timeout;
  core_mask_t                        fenced;
  logic                              lock_all;
  logic                              purge_busy;
  logic                              purge_restart;

  // Event counters
  evt_inc_t     [     NumEvents-1:0] evt_inc;
  logic         [   NumMdEvents-1:0] md_evt;
  logic         [      MaxFlags-1:0] forward_flags;
  logic         [      MaxFlags-1:0] poison_flags;
  logic         [      NumPorts-1:0] first_beat_poisoned_q;
  logic                              ar_taken;
  logic                              aw_taken;
  logic                              ar_metadata;
  logic                              aw_metadata;
  evt_idx_t                          evt_rd_idx;
  evt_ctr_t                          evt_rd_data;
  logic                              evt_clear_valid;
  evt_idx_t                          evt_clear_idx;
  logic                              evt_clear_all;

  // Reset release
  nhn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );


  // Coherence subsystem: ports, tracker supply, pipeline, filter, trackers and recovery
  nhn_coh_sub #(
      .FlushTimeoutW(FlushTimeoutW)
  ) u_coh_sub (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .lock_refused_o(lock_refused),
      .port_req_valid_o(port_req_valid),
      .port_req_ready_o(port_req_ready),
      .port_retry_o(port_retry),
      .credit_grant_o(credit_grant),
      .cam_valid_o(cam_valid),
      .cam_addr_o(cam_addr),
      .purge_req_i(purge_req),
      .purge_set_i(purge_set),
      .purge_region_i(purge_region),
      .purge_ack_o(purge_ack),
      .purge_done_o(purge_done),
      .purge_more_o(purge_more),
      .region_init_i(region_init),
      .mrd_req_valid_o(mrd_req_valid),
      .mrd_req_o(mrd_req),
      .mrd_req_ready_i(mrd_req_ready),
      .mrd_beat_valid_i(mrd_beat_valid),
      .mrd_beat_i(mrd_beat),
      .mrd_beat_ready_o(mrd_beat_ready),
      .mrd_done_valid_i(mrd_done_valid),
      .mrd_done_i(mrd_done),
      .mwr_req_valid_o(mwr_req_valid),
      .mwr_req_o(mwr_req),
      .mwr_req_ready_i(mwr_req_ready),
      .buf_rd_valid_i(buf_rd_valid),
      .buf_rd_i(buf_rd),
      .buf_rd_ready_o(buf_rd_ready),
      .buf_rd_data_o(buf_rd_data),
      .mwr_done_valid_i(mwr_done_valid),
      .mwr_done_i(mwr_done),
      .poison_lock_o(poison_lock),
      .correctable_extra_o(correctable_extra),
      .keyid_locked_i(keyid_locked),
      .region_locked_i(region_locked),
      .snp_timeout_i(snp_timeout),
      .scrub_interval_i(scrub_interval),
      .region_mode_i(region_mode),
      .init_done_o(init_done),
      .pipe_idle_o(pipe_idle),
      .txn_idle_o(txn_idle),
      .page_lock_valid_i(page_lock_valid),
      .page_lock_page_i(page_lock_page),
      .seq_avail_o(seq_avail),
      .seq_idx_o(seq_idx),
      .seq_take_i(seq_take),
      .seq_release_i(seq_release),
      .seq_active_i(seq_active),
      .seq_mark_valid_i(seq_mark_valid),
      .seq_mark_i(seq_mark),
      .seq_mark_ready_o(seq_mark_ready),
      .seq_mark_done_o(seq_mark_done),
      .rcv_event_o(rcv_event),
      .flush_timeout_i(flush_timeout),
      .fenced_o(fenced),
      .lock_all_o(lock_all),
      .purge_busy_i(purge_busy),
      .purge_restart_o(purge_restart),
      .pipe_err_valid_o(err_valid[ErrSrcPipe]),
      .pipe_err_o(err[ErrSrcPipe]),
      .pipe_set_err_valid_o(err_valid[ErrSrcPipeSet]),
      .pipe_set_err_o(err[ErrSrcPipeSet]),
      .txn_err_valid_o(err_valid[ErrSrcTxn]),
      .txn_err_o(err[ErrSrcTxn]),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .req_credit_o(req_credit_o),
      .arsp_valid_i(arsp_valid_i),
      .arsp_i(arsp_i),
      .arsp_credit_o(arsp_credit_o),
      .adat_valid_i(adat_valid_i),
      .adat_i(adat_i),
      .adat_credit_o(adat_credit_o),
      .snp_valid_o(snp_valid_o),
      .snp_o(snp_o),
      .snp_credit_i(snp_credit_i),
      .hrsp_valid_o(hrsp_valid_o),
      .hrsp_o(hrsp_o),
      .hrsp_credit_i(hrsp_credit_i),
      .hdat_valid_o(hdat_valid_o),
      .hdat_o(hdat_o),
      .hdat_credit_i(hdat_credit_i)
  );

  // Memory protection subsystem between the trackers and the memory port
  nhn_mp_sub u_mp_sub (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .mrd_req_valid_i     (mrd_req_valid),
      .mrd_req_i           (mrd_req),
      .mrd_req_ready_o     (mrd_req_ready),
      .mrd_beat_valid_o    (mrd_beat_valid),
      .mrd_beat_o          (mrd_beat),
      .mrd_beat_ready_i    (mrd_beat_ready),
      .mrd_done_valid_o    (mrd_done_valid),
      .mrd_done_o          (mrd_done),
      .mwr_req_valid_i     (mwr_req_valid),
      .mwr_req_i           (mwr_req),
      .mwr_req_ready_o     (mwr_req_ready),
      .mwr_done_valid_o    (mwr_done_valid),
      .mwr_done_o          (mwr_done),
      .buf_rd_valid_o      (buf_rd_valid),
      .buf_rd_o            (buf_rd),
      .buf_rd_ready_i      (buf_rd_ready),
      .buf_rd_data_i       (buf_rd_data),
      .cam_valid_i         (cam_valid),
      .cam_addr_i          (cam_addr),
      .mem_mrd_req_valid_o (mem_mrd_req_valid),
      .mem_mrd_req_o       (mem_mrd_req),
      .mem_mrd_req_ready_i (mem_mrd_req_ready),
      .mem_mrd_beat_valid_i(mem_mrd_beat_valid),
      .mem_mrd_beat_i      (mem_mrd_beat),
      .mem_mrd_beat_ready_o(mem_mrd_beat_ready),
      .mem_mrd_done_valid_i(mem_mrd_done_valid),
      .mem_mrd_done_i      (mem_mrd_done),
      .mem_mwr_req_valid_o (mem_mwr_req_valid),
      .mem_mwr_req_o       (mem_mwr_req),
      .mem_mwr_req_ready_i (mem_mwr_req_ready),
      .mem_buf_rd_valid_i  (mem_buf_rd_valid),
      .mem_buf_rd_i        (mem_buf_rd),
      .mem_buf_rd_ready_o  (mem_buf_rd_ready),
      .mem_buf_rd_data_o   (mem_buf_rd_data),
      .mem_mwr_done_valid_i(mem_mwr_done_valid),
      .mem_mwr_done_i      (mem_mwr_done),
      .md_rd_req_valid_o   (md_rd_req_valid),
      .md_rd_req_o         (md_rd_req),
      .md_rd_req_ready_i   (md_rd_req_ready),
      .md_rd_beat_valid_i  (md_rd_beat_valid),
      .md_rd_beat_i        (md_rd_beat),
      .md_rd_done_valid_i  (md_rd_done_valid),
      .md_rd_done_i        (md_rd_done),
      .md_wr_req_valid_o   (md_wr_req_valid),
      .md_wr_req_o         (md_wr_req),
      .md_wr_req_ready_i   (md_wr_req_ready),
      .md_wr_done_valid_i  (md_wr_done_valid),
      .md_wr_done_i        (md_wr_done),
      .md_buf_rd_valid_i   (md_buf_rd_valid),
      .md_buf_rd_i         (md_buf_rd),
      .md_buf_rd_data_o    (md_buf_rd_data),
      .page_lock_valid_o   (page_lock_valid),
      .page_lock_page_o    (page_lock_page),
      .mark_valid_o        (seq_mark_valid),
      .mark_o              (seq_mark),
      .mark_ready_i        (seq_mark_ready),
      .mark_done_i         (seq_mark_done),
      .purge_req_o         (purge_req),
      .purge_set_o         (purge_set),
      .purge_region_o      (purge_region),
      .purge_ack_i         (purge_ack),
      .purge_done_i        (purge_done),
      .purge_more_i        (purge_more),
      .purge_busy_o        (purge_busy),
      .purge_restart_i     (purge_restart),
      .seq_avail_i         (seq_avail),
      .seq_idx_i           (seq_idx),
      .seq_take_o          (seq_take),
      .seq_release_o       (seq_release),
      .seq_active_o        (seq_active),
      .cry_req_valid_o     (cry_req_valid_o),
      .cry_req_o           (cry_req_o),
      .cry_rsp_valid_i     (cry_rsp_valid_i),
      .cry_rsp_i           (cry_rsp_i),
      .md_base_i           (md_base),
      .tree_keyid_i        (tree_keyid),
      .init_cmd_i          (init_cmd),
      .init_cmd_region_i   (init_cmd_region),
      .init_cmd_mode_i     (init_cmd_mode),
      .init_busy_o         (init_busy),
      .clean_cmd_i         (clean_cmd),
      .clean_busy_o        (clean_busy),
      .region_mode_o       (region_mode),
      .region_init_o       (region_init),
      .epoch_o             (epoch),
      .root_o              (root),
      .idle_o              (mp_idle),
      .data_err_valid_o    (err_valid[ErrSrcData]),
      .data_err_o          (err[ErrSrcData]),
      .md_err_valid_o      (err_valid[ErrSrcMd]),
      .md_err_o            (err[ErrSrcMd]),
      .init_err_valid_o    (err_valid[ErrSrcInit]),
      .init_err_o          (err[ErrSrcInit]),
      .region_lock_o       (mp_lock),
      .region_unlock_o     (init_unlock),
      .region_locked_i     (region_locked),
      .md_evt_o            (md_evt),
      .ctr_incr_o          (ctr_incr),
      .reenc_event_o       (reenc_event)
  );

  // Memory port
  nhn_mem_port u_mem_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .mrd_req_valid_i   (mem_mrd_req_valid),
      .mrd_req_i         (mem_mrd_req),
      .mrd_req_ready_o   (mem_mrd_req_ready),
      .mrd_beat_valid_o  (mem_mrd_beat_valid),
      .mrd_beat_o        (mem_mrd_beat),
      .mrd_beat_ready_i  (mem_mrd_beat_ready),
      .mrd_done_valid_o  (mem_mrd_done_valid),
      .mrd_done_o        (mem_mrd_done),
      .mwr_req_valid_i   (mem_mwr_req_valid),
      .mwr_req_i         (mem_mwr_req),
      .mwr_req_ready_o   (mem_mwr_req_ready),
      .buf_rd_valid_o    (mem_buf_rd_valid),
      .buf_rd_o          (mem_buf_rd),
      .buf_rd_ready_i    (mem_buf_rd_ready),
      .buf_rd_data_i     (mem_buf_rd_data),
      .mwr_done_valid_o  (mem_mwr_done_valid),
      .mwr_done_o        (mem_mwr_done),
      .md_rd_req_valid_i (md_rd_req_valid),
      .md_rd_req_i       (md_rd_req),
      .md_rd_req_ready_o (md_rd_req_ready),
      .md_rd_beat_valid_o(md_rd_beat_valid),
      .md_rd_beat_o      (md_rd_beat),
      .md_rd_done_valid_o(md_rd_done_valid),
      .md_rd_done_o      (md_rd_done),
      .md_wr_req_valid_i (md_wr_req_valid),
      .md_wr_req_i       (md_wr_req),
      .md_buf_rd_valid_o (md_buf_rd_valid),
      .md_buf_rd_o       (md_buf_rd),
      .md_buf_rd_data_i  (md_buf_rd_data),
      .md_wr_req_ready_o (md_wr_req_ready),
      .md_wr_done_valid_o(md_wr_done_valid),
      .md_wr_done_o      (md_wr_done),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o),
      .m_axi_rid_i       (m_axi_rid_i),
      .m_axi_rdata_i     (m_axi_rdata_i),
      .m_axi_rresp_i     (m_axi_rresp_i),
      .m_axi_rlast_i     (m_axi_rlast_i),
      .idle_o            (mem_idle)
  );

  // The memory port reports its errors through the trackers and the
  // metadata subsystem
  assign err_valid[ErrSrcMem] = 1'b0;
  assign err[ErrSrcMem]       = '0;

  // Error unit
  nhn_err_unit u_err_unit (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .err_valid_i        (err_valid),
      .err_i              (err),
      .records_o          (records),
      .overflow_count_o   (overflow_count),
      .correctable_count_o(correctable_count),
      .record_clear_i     (record_clear),
      .overflow_clear_i   (overflow_clear),
      .correctable_clear_i(correctable_clear),
      .correctable_extra_i(correctable_extra),
      .irq_enable_i       (irq_enable),
      .irq_o              (irq),
      .keyid_policy_i     (keyid_policy),
      .keyid_unlock_i     (keyid_unlock),
      .keyid_locked_o     (keyid_locked),
      .region_lock_i      (mp_lock | poison_lock | {NumRegions{lock_all}}),
      .region_unlock_i    (region_unlock | init_unlock),
      .region_locked_o    (region_locked)
  );

  assign irq_o = irq;

  // Registers
  nhn_regs #(
      .FlushTimeoutW(FlushTimeoutW)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .init_done_i(init_done),
      .idle_i(pipe_idle && txn_idle && mem_idle && mp_idle && !init_busy && !clean_busy),
      .snp_timeout_o(snp_timeout),
      .flush_timeout_o(flush_timeout),
      .fenced_i(fenced),
      .scrub_interval_o(scrub_interval),
      .md_base_o(md_base),
      .tree_keyid_o(tree_keyid),
      .keyid_policy_o(keyid_policy),
      .init_cmd_o(init_cmd),
      .init_cmd_region_o(init_cmd_region),
      .init_cmd_mode_o(init_cmd_mode),
      .init_busy_i(init_busy),
      .clean_cmd_o(clean_cmd),
      .clean_busy_i(clean_busy),
      .region_mode_i(region_mode),
      .region_init_i(region_init),
      .epoch_i(epoch),
      .root_i(root),
      .records_i(records),
      .overflow_count_i(overflow_count),
      .correctable_count_i(correctable_count),
      .record_clear_o(record_clear),
      .overflow_clear_o(overflow_clear),
      .correctable_clear_o(correctable_clear),
      .irq_enable_o(irq_enable),
      .irq_i(irq),
      .keyid_locked_i(keyid_locked),
      .keyid_unlock_o(keyid_unlock),
      .region_locked_i(region_locked),
      .region_unlock_o(region_unlock),
      .evt_rd_idx_o(evt_rd_idx),
      .evt_rd_data_i(evt_rd_data),
      .evt_clear_valid_o(evt_clear_valid),
      .evt_clear_idx_o(evt_clear_idx),
      .evt_clear_all_o(evt_clear_all)
  );


  // AXI bursts, data or metadata by their address against MD_BASE
  assign ar_taken    = m_axi_arvalid_o && m_axi_arready_i;
  assign aw_taken    = m_axi_awvalid_o && m_axi_awready_i;
  assign ar_metadata = m_axi_araddr_o >= md_base;
  assign aw_metadata = m_axi_awaddr_o >= md_base;

  // Note whether the first beat of each port's current line was poisoned
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_poisoned_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (hdat_valid_o[p] && !hdat_o[p].beat) begin
          first_beat_poisoned_q[p] <= hdat_o[p].poison;
        end
      end
    end
  end

  // Forwarding snoop responses and poisoned lines. A line counts at its first
  // poisoned beat. The two beats of a line are adjacent on a port, so a poisoned
  // second beat counts only when its first beat was clean.
  always_comb begin
    forward_flags = '0;
    poison_flags  = '0;
    for (int c = 0; c < NumCores; c++) begin
      forward_flags[c] = arsp_valid_i[c] && (arsp_i[c].op == ArspSnpResp) && arsp_i[c].fwd;
    end
    for (int p = 0; p < NumPorts; p++) begin
      poison_flags[p] = hdat_valid_o[p] && hdat_o[p].poison &&
          (!hdat_o[p].beat || !first_beat_poisoned_q[p]);
    end
  end

  // Event counts of this cycle
  always_comb begin
    evt_inc = '0;
    for (int p = 0; p < NumPorts; p++) begin
      evt_inc[EvtReqAccepted+p] = evt_inc_t'(port_req_valid[p] && port_req_ready[p]);
      evt_inc[EvtRetry+p]       = evt_inc_t'(port_retry[p]);
    end
    evt_inc[EvtCreditGrant] = count_ones(MaxFlags'(credit_grant));
    evt_inc[EvtSnoop] = count_ones(MaxFlags'(snp_valid_o));
    evt_inc[EvtForward] = count_ones(forward_flags);
    evt_inc[EvtMemRead] = evt_inc_t'(ar_taken && !ar_metadata);
    evt_inc[EvtMemWrite] = evt_inc_t'(aw_taken && !aw_metadata);
    evt_inc[EvtMdRead] = evt_inc_t'(ar_taken && ar_metadata);
    evt_inc[EvtMdWrite] = evt_inc_t'(aw_taken && aw_metadata);
    evt_inc[EvtMdHit] = evt_inc_t'(md_evt[0]);
    evt_inc[EvtMdMiss] = evt_inc_t'(md_evt[1]);
    evt_inc[EvtMdWriteback] = evt_inc_t'(md_evt[2]);
    evt_inc[EvtWalk] = evt_inc_t'(md_evt[3]);
    evt_inc[EvtCtrIncr] = evt_inc_t'(ctr_incr);
    // Count the re-encryption checks that the pipeline reports beside the data path's reads
    evt_inc[EvtDataMacFail] =
        evt_inc_t'(err_valid[ErrSrcData] && (err[ErrSrcData].cls == ErrDataMac)) +
        evt_inc_t'(err_valid[ErrSrcPipe] && (err[ErrSrcPipe].cls == ErrDataMac));
    evt_inc[EvtTreeMacFail] = evt_inc_t'(err_valid[ErrSrcMd] && (err[ErrSrcMd].cls == ErrTreeMac));
    evt_inc[EvtPoison] = count_ones(poison_flags);
    evt_inc[EvtReencrypt] = evt_inc_t'(reenc_event);
    evt_inc[EvtRecovery] = evt_inc_t'(rcv_event);
  end

  nhn_evt_ctr u_evt_ctr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .inc_i        (evt_inc),
      .rd_idx_i     (evt_rd_idx),
      .rd_data_o    (evt_rd_data),
      .clear_valid_i(evt_clear_valid),
      .clear_idx_i  (evt_clear_idx),
      .clear_all_i  (evt_clear_all)
  );

  // Invariants
  `NHN_ASSERT(no_credit_before_init, !init_done |-> req_credit_o == '0, clk_i, rst_n)
  `NHN_ASSERT(lost_entry_locks_all, lock_all |=> region_locked == '1, clk_i, rst_n)

  // Beats of each port's lines alternate, which the POISON count relies on
`ifndef SYNTHESIS
  logic [NumPorts-1:0] second_beat_due_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      second_beat_due_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (hdat_valid_o[p]) begin
          second_beat_due_q[p] <= !hdat_o[p].beat;
        end
      end
    end
  end
`endif

  for (genvar p = 0; p < NumPorts; p++) begin : g_beat_check
    `NHN_ASSERT(beats_alternate, hdat_valid_o[p] |-> hdat_o[p].beat == second_beat_due_q[p], clk_i,
                rst_n)
  end

endmodule
