// Coherence subsystem

`include "nhn_assert.svh"

module nhn_coh_sub
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_evt_pkg::*;
#(
    parameter int unsigned FlushTimeoutW = 24
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    output port_mask_t                        port_req_valid_o,
    output logic                              lock_refused_o,
    output port_mask_t                        port_req_ready_o,
    output port_mask_t                        port_retry_o,
    output port_mask_t                        credit_grant_o,
    output trk_mask_t                         cam_valid_o,
    output line_addr_t   [   NumTrackers-1:0] cam_addr_o,
    input  logic                              purge_req_i,
    input  sf_set_t                           purge_set_i,
    input  region_t                           purge_region_i,
    output logic                              purge_ack_o,
    output logic                              purge_done_o,
    output logic                              purge_more_o,
    input  region_mask_t                      region_init_i,
    output logic                              mrd_req_valid_o,
    output trk_rd_req_t                       mrd_req_o,
    input  logic                              mrd_req_ready_i,
    input  logic                              mrd_beat_valid_i,
    input  mem_rd_beat_t                      mrd_beat_i,
    output logic                              mrd_beat_ready_o,
    input  logic                              mrd_done_valid_i,
    input  mem_done_t                         mrd_done_i,
    output logic                              mwr_req_valid_o,
    output mem_req_t                          mwr_req_o,
    input  logic                              mwr_req_ready_i,
    input  logic                              buf_rd_valid_i,
    input  buf_rd_req_t                       buf_rd_i,
    output logic                              buf_rd_ready_o,
    output beat_t                             buf_rd_data_o,
    input  logic                              mwr_done_valid_i,
    input  mem_done_t                         mwr_done_i,
    output logic         [    NumRegions-1:0] poison_lock_o,
    output logic         [          SfWayW:0] correctable_extra_o,
    input  logic         [     NumKeyIds-1:0] keyid_locked_i,
    input  logic         [    NumRegions-1:0] region_locked_i,
    input  logic         [   SnpTimeoutW-1:0] snp_timeout_i,
    input  logic         [ScrubIntervalW-1:0] scrub_interval_i,
    input  region_mode_e [    NumRegions-1:0] region_mode_i,
    output logic                              init_done_o,
    output logic                              pipe_idle_o,
    output logic                              txn_idle_o,
    input  logic                              page_lock_valid_i,
    input  page_addr_t                        page_lock_page_i,
    output logic                              seq_avail_o,
    output trk_idx_t                          seq_idx_o,
    input  logic                              seq_take_i,
    input  trk_mask_t                         seq_release_i,
    input  logic                              seq_active_i,
    input  logic                              seq_mark_valid_i,
    input  line_mark_t                        seq_mark_i,
    output logic                              seq_mark_ready_o,
    output logic                              seq_mark_done_o,
    output logic                              rcv_event_o,
    input  logic         [ FlushTimeoutW-1:0] flush_timeout_i,
    output core_mask_t                        fenced_o,
    output logic                              lock_all_o,
    input  logic                              purge_busy_i,
    output logic                              purge_restart_o,
    output logic                              pipe_err_valid_o,
    output err_report_t                       pipe_err_o,
    output logic                              pipe_set_err_valid_o,
    output err_report_t                       pipe_set_err_o,
    output logic                              txn_err_valid_o,
    output err_report_t                       txn_err_o,
    input  port_mask_t                        req_valid_i,
    input  req_msg_t     [      NumPorts-1:0] req_i,
    output port_mask_t                        req_credit_o,
    input  port_mask_t                        arsp_valid_i,
    input  arsp_msg_t    [      NumPorts-1:0] arsp_i,
    output port_mask_t                        arsp_credit_o,
    input  port_mask_t                        adat_valid_i,
    input  adat_msg_t    [      NumPorts-1:0] adat_i,
    output port_mask_t                        adat_credit_o,
    output core_mask_t                        snp_valid_o,
    output snp_msg_t     [      NumCores-1:0] snp_o,
    input  core_mask_t                        snp_credit_i,
    output port_mask_t                        hrsp_valid_o,
    output hrsp_msg_t    [      NumPorts-1:0] hrsp_o,
    input  port_mask_t                        hrsp_credit_i,
    output port_mask_t                        hdat_valid_o,
    output hdat_msg_t    [      NumPorts-1:0] hdat_o,
    input  port_mask_t                        hdat_credit_i
);

  req_info_t                    [   NumPorts-1:0] port_req;
  port_mask_t                                     port_req_granted;
  port_mask_t                                     new_ok;
  port_mask_t                                     grant_ok;
  port_mask_t                                     port_wb_wait;
  port_mask_t                                     arsp_in_valid;
  arsp_msg_t                    [   NumPorts-1:0] arsp_in;
  port_mask_t                                     arsp_in_ready;
  port_mask_t                                     adat_in_valid;
  adat_msg_t                    [   NumPorts-1:0] adat_in;
  port_mask_t                                     adat_in_ready;
  core_mask_t                                     snp_out_valid;
  snp_msg_t                     [   NumCores-1:0] snp_out;
  core_mask_t                                     snp_out_ready;
  trk_idx_t                     [   NumCores-1:0] snp_link_trk;
  port_mask_t                                     hrsp_out_valid;
  hrsp_msg_t                    [   NumPorts-1:0] hrsp_out;
  port_mask_t                                     hrsp_out_ready;
  port_mask_t                                     hdat_out_valid;
  hdat_msg_t                    [   NumPorts-1:0] hdat_out;
  port_mask_t                                     hdat_out_ready;
  trk_mask_t                                      trk_release;
  logic                                           a_new_avail;
  trk_idx_t                                       a_trk_idx;
  logic                                           a_take;
  logic                                           a_take_granted;
  port_idx_t                                      a_take_port;
  logic                                           d_rsv_avail;
  trk_idx_t                                       d_rsv_idx;
  logic                                           d_take_rsv;
  logic                         [      TrkIdxW:0] free_count;
  logic                                           wake_valid;
  trk_idx_t                                       wake_trk;
  req_info_t                                      wake_req;
  logic                                           wake_ready;
  logic                                           repair_valid;
  trk_idx_t                                       repair_trk;
  line_addr_t                                     repair_addr;
  repair_info_t                                   repair;
  nhn_pipe_pkg::repair_kind_e                     repair_kind;
  logic                                           repair_ready;
  logic                                           repair_done;
  trk_idx_t                                       repair_done_trk;
  trk_mask_t                                      cam_mark;
  trk_mask_t                                      way_valid;
  sf_set_t                      [NumTrackers-1:0] trk_set;
  sf_way_t                      [NumTrackers-1:0] trk_way;
  trk_mask_t                                      retire;
  trk_mask_t                                      handover_valid;
  trk_idx_t                     [NumTrackers-1:0] handover_idx;
  logic                                           alloc_valid;
  trk_alloc_t                                     alloc;
  logic                                           sf_busy;
  logic                                           sf_rd_en;
  sf_set_t                                        sf_rd_set;
  sf_set_entries_t                                sf_rd_entries;
  sf_way_mask_t                                   sf_rd_ce;
  sf_way_mask_t                                   sf_rd_ue;
  logic                                           sf_wr_en;
  sf_set_t                                        sf_wr_set;
  sf_set_entries_t                                sf_wr_entries;
  logic                                           scrub_req;
  sf_set_t                                        scrub_set;
  logic                                           scrub_ack;
  nhn_pipe_pkg::sf_set_checks_t                   sf_wr_check;
  logic                                           mark_valid;
  line_mark_t                                     mark;
  logic                                           mark_ready;
  logic                                           mark_done;
  logic                                           rcv_start;
  logic                                           rcv_active;
  logic                                           pipe_idle;
  logic                                           pipe_empty;
  logic                                           drain_busy;
  core_mask_t                                     flush_snp_req;
  core_mask_t                                     flush_snp_sent;
  core_mask_t                                     flush_done;
  logic                                           rcv_err_valid;
  err_report_t                                    rcv_err;
  core_mask_t                                     pipe_fence_req;
  core_mask_t                                     txn_fence_req;
  logic                                           sf_clear_req;
  logic                                           sf_lost_valid;
  sf_set_t                                        sf_lost_set;
  logic                                           set_err_valid;
  err_report_t                                    set_err;
  err_report_t                                    lost_report;

  logic                                           init_done_q;

  // Mark the end of the post-reset clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (!sf_busy) begin
      init_done_q <= 1'b1;
    end
  end

  // Agent ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    localparam bit IsCore = p < NumCores;

    logic     snp_valid;
    snp_msg_t snp;
    logic     snp_credit;
    logic     snp_out_valid_p;
    snp_msg_t snp_out_p;
    logic     snp_out_ready_p;

    if (IsCore) begin : g_core
      assign snp_valid_o[p]   = snp_valid;
      assign snp_o[p]         = snp;
      assign snp_link_trk[p]  = snp.trk;
      assign snp_credit       = snp_credit_i[p];
      assign snp_out_valid_p  = snp_out_valid[p];
      assign snp_out_p        = snp_out[p];
      assign snp_out_ready[p] = snp_out_ready_p;
    end else begin : g_io
      assign snp_credit      = 1'b0;
      assign snp_out_valid_p = 1'b0;
      assign snp_out_p       = '0;
    end

    nhn_port #(
        .PortIdx(port_idx_t'(p)),
        .IsCore (IsCore)
    ) u_port (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .init_done_i       (init_done_q),
        .req_valid_i       (req_valid_i[p]),
        .req_i             (req_i[p]),
        .req_credit_o      (req_credit_o[p]),
        .arsp_valid_i      (arsp_valid_i[p]),
        .arsp_i            (arsp_i[p]),
        .arsp_credit_o     (arsp_credit_o[p]),
        .adat_valid_i      (adat_valid_i[p]),
        .adat_i            (adat_i[p]),
        .adat_credit_o     (adat_credit_o[p]),
        .snp_valid_o       (snp_valid),
        .snp_o             (snp),
        .snp_credit_i      (snp_credit),
        .hrsp_valid_o      (hrsp_valid_o[p]),
        .hrsp_o            (hrsp_o[p]),
        .hrsp_credit_i     (hrsp_credit_i[p]),
        .hdat_valid_o      (hdat_valid_o[p]),
        .hdat_o            (hdat_o[p]),
        .hdat_credit_i     (hdat_credit_i[p]),
        .pipe_req_valid_o  (port_req_valid_o[p]),
        .pipe_req_o        (port_req[p]),
        .pipe_req_granted_o(port_req_granted[p]),
        .pipe_req_ready_i  (port_req_ready_o[p]),
        .new_ok_i          (new_ok[p]),
        .grant_ok_i        (grant_ok[p]),
        .retry_o           (port_retry_o[p]),
        .wb_wait_o         (port_wb_wait[p]),
        .credit_grant_i    (credit_grant_o[p]),
        .arsp_in_valid_o   (arsp_in_valid[p]),
        .arsp_in_o         (arsp_in[p]),
        .arsp_in_ready_i   (arsp_in_ready[p]),
        .adat_in_valid_o   (adat_in_valid[p]),
        .adat_in_o         (adat_in[p]),
        .adat_in_ready_i   (adat_in_ready[p]),
        .snp_out_valid_i   (snp_out_valid_p),
        .snp_out_i         (snp_out_p),
        .snp_out_ready_o   (snp_out_ready_p),
        .hrsp_out_valid_i  (hrsp_out_valid[p]),
        .hrsp_out_i        (hrsp_out[p]),
        .hrsp_out_ready_o  (hrsp_out_ready[p]),
        .hdat_out_valid_i  (hdat_out_valid[p]),
        .hdat_out_i        (hdat_out[p]),
        .hdat_out_ready_o  (hdat_out_ready[p])
    );
  end

  // Tracker supply and retry queue
  nhn_trk_supply u_trk_supply (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .trk_release_i   (trk_release),
      .a_new_avail_o   (a_new_avail),
      .a_trk_idx_o     (a_trk_idx),
      .a_take_i        (a_take),
      .a_take_granted_i(a_take_granted),
      .a_take_port_i   (a_take_port),
      .d_rsv_avail_o   (d_rsv_avail),
      .d_rsv_idx_o     (d_rsv_idx),
      .d_take_rsv_i    (d_take_rsv),
      .new_ok_o        (new_ok),
      .grant_ok_o      (grant_ok),
      .retry_i         (port_retry_o),
      .wb_wait_i       (port_wb_wait),
      .credit_grant_o  (credit_grant_o),
      .seq_avail_o     (seq_avail_o),
      .seq_idx_o       (seq_idx_o),
      .seq_take_i      (seq_take_i),
      .seq_release_i   (seq_release_i),
      .seq_active_i    (seq_active_i),
      .flush_mode_i    (rcv_active),
      .free_count_o    (free_count)
  );

  // Request pipeline
  nhn_req_pipe u_req_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .port_req_valid_i  (port_req_valid_o),
      .port_req_i        (port_req),
      .port_req_granted_i(port_req_granted),
      .port_req_ready_o  (port_req_ready_o),
      .a_new_avail_i     (a_new_avail),
      .a_trk_idx_i       (a_trk_idx),
      .a_take_o          (a_take),
      .a_take_granted_o  (a_take_granted),
      .a_take_port_o     (a_take_port),
      .d_rsv_avail_i     (d_rsv_avail),
      .d_rsv_idx_i       (d_rsv_idx),
      .d_take_rsv_o      (d_take_rsv),
      .wake_valid_i      (wake_valid),
      .wake_trk_i        (wake_trk),
      .wake_req_i        (wake_req),
      .wake_ready_o      (wake_ready),
      .repair_valid_i    (repair_valid),
      .repair_trk_i      (repair_trk),
      .repair_addr_i     (repair_addr),
      .repair_i          (repair),
      .repair_kind_i     (repair_kind),
      .repair_ready_o    (repair_ready),
      .repair_done_o     (repair_done),
      .repair_done_trk_o (repair_done_trk),
      .cam_valid_i       (cam_valid_o),
      .cam_addr_i        (cam_addr_o),
      .cam_mark_i        (cam_mark),
      .way_valid_i       (way_valid),
      .trk_set_i         (trk_set),
      .trk_way_i         (trk_way),
      .retire_i          (retire),
      .handover_valid_i  (handover_valid),
      .handover_idx_i    (handover_idx),
      .alloc_valid_o     (alloc_valid),
      .alloc_o           (alloc),
      .sf_rd_en_o        (sf_rd_en),
      .sf_rd_set_o       (sf_rd_set),
      .sf_rd_entries_i   (sf_rd_entries),
      .sf_rd_ce_i        (sf_rd_ce),
      .sf_rd_ue_i        (sf_rd_ue),
      .sf_wr_en_o        (sf_wr_en),
      .sf_wr_set_o       (sf_wr_set),
      .sf_wr_entries_o   (sf_wr_entries),
      .sf_wr_check_o     (sf_wr_check),
      .sf_busy_i         (sf_busy),
      .scrub_req_i       (scrub_req),
      .scrub_set_i       (scrub_set),
      .scrub_ack_o       (scrub_ack),
      .purge_req_i       (purge_req_i),
      .purge_set_i       (purge_set_i),
      .purge_region_i    (purge_region_i),
      .purge_ack_o       (purge_ack_o),
      .purge_done_o      (purge_done_o),
      .purge_more_o      (purge_more_o),
      .page_lock_valid_i (page_lock_valid_i),
      .page_lock_page_i  (page_lock_page_i),
      .mark_valid_i      (mark_valid),
      .mark_i            (mark),
      .mark_ready_o      (mark_ready),
      .mark_done_o       (mark_done),
      .rcv_start_o       (rcv_start),
      .rcv_active_i      (rcv_active),
      .fenced_i          (fenced_o),
      .fence_req_o       (pipe_fence_req),
      .region_mode_i     (region_mode_i),
      .region_locked_i   (region_locked_i | region_init_i),
      .region_init_i     (region_init_i),
      .keyid_locked_i    (keyid_locked_i),
      .err_valid_o       (pipe_err_valid_o),
      .err_o             (pipe_err_o),
      .set_err_valid_o   (set_err_valid),
      .set_err_o         (set_err),
      .ce_extra_o        (correctable_extra_o),
      .lock_refused_o    (lock_refused_o),
      .poison_lock_o     (poison_lock_o),
      .idle_o            (pipe_idle),
      .empty_o           (pipe_empty)
  );

  // Count the recovery sequence as work in flight for STATUS.IDLE, because its snoops and
  // filter clear are not seen by the units' own idle flags
  assign pipe_idle_o = pipe_idle && !rcv_active;

  // Snoop filter
  nhn_sf u_sf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_req_i     (sf_clear_req),
      .clear_keep_i    (sf_clear_req),
      .fenced_i        (fenced_o),
      .busy_o          (sf_busy),
      .lost_valid_o    (sf_lost_valid),
      .lost_set_o      (sf_lost_set),
      .rd_en_i         (sf_rd_en),
      .rd_set_i        (sf_rd_set),
      .rd_entries_o    (sf_rd_entries),
      .rd_ce_o         (sf_rd_ce),
      .rd_ue_o         (sf_rd_ue),
      .wr_en_i         (sf_wr_en),
      .wr_set_i        (sf_wr_set),
      .wr_entries_i    (sf_wr_entries),
      .wr_check_valid_i(1'b1),
      .wr_check_i      (sf_wr_check),
      .scrub_interval_i(scrub_interval_i),
      .scrub_req_o     (scrub_req),
      .scrub_set_o     (scrub_set),
      .scrub_ack_i     (scrub_ack)
  );

  // Trackers, snoop engine and data buffer
  nhn_txn u_txn (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_i          (alloc),
      .cam_valid_o      (cam_valid_o),
      .cam_addr_o       (cam_addr_o),
      .cam_mark_o       (cam_mark),
      .way_valid_o      (way_valid),
      .trk_set_o        (trk_set),
      .trk_way_o        (trk_way),
      .retire_o         (retire),
      .handover_valid_o (handover_valid),
      .handover_idx_o   (handover_idx),
      .wake_valid_o     (wake_valid),
      .wake_trk_o       (wake_trk),
      .wake_req_o       (wake_req),
      .wake_ready_i     (wake_ready),
      .repair_valid_o   (repair_valid),
      .repair_trk_o     (repair_trk),
      .repair_addr_o    (repair_addr),
      .repair_o         (repair),
      .repair_kind_o    (repair_kind),
      .repair_ready_i   (repair_ready),
      .repair_done_i    (repair_done),
      .repair_done_trk_i(repair_done_trk),
      .trk_release_o    (trk_release),
      .arsp_in_valid_i  (arsp_in_valid),
      .arsp_in_i        (arsp_in),
      .arsp_in_ready_o  (arsp_in_ready),
      .adat_in_valid_i  (adat_in_valid),
      .adat_in_i        (adat_in),
      .adat_in_ready_o  (adat_in_ready),
      .snp_out_valid_o  (snp_out_valid),
      .snp_out_o        (snp_out),
      .snp_out_ready_i  (snp_out_ready),
      .snp_credit_i     (snp_credit_i),
      .snp_link_valid_i (snp_valid_o),
      .snp_link_trk_i   (snp_link_trk),
      .hrsp_out_valid_o (hrsp_out_valid),
      .hrsp_out_o       (hrsp_out),
      .hrsp_out_ready_i (hrsp_out_ready),
      .hdat_out_valid_o (hdat_out_valid),
      .hdat_out_o       (hdat_out),
      .hdat_out_ready_i (hdat_out_ready),
      .mrd_req_valid_o  (mrd_req_valid_o),
      .mrd_req_o        (mrd_req_o),
      .mrd_req_ready_i  (mrd_req_ready_i),
      .mrd_beat_valid_i (mrd_beat_valid_i),
      .mrd_beat_i       (mrd_beat_i),
      .mrd_beat_ready_o (mrd_beat_ready_o),
      .mrd_done_valid_i (mrd_done_valid_i),
      .mrd_done_i       (mrd_done_i),
      .mwr_req_valid_o  (mwr_req_valid_o),
      .mwr_req_o        (mwr_req_o),
      .mwr_req_ready_i  (mwr_req_ready_i),
      .buf_rd_valid_i   (buf_rd_valid_i),
      .buf_rd_i         (buf_rd_i),
      .buf_rd_ready_o   (buf_rd_ready_o),
      .buf_rd_data_o    (buf_rd_data_o),
      .mwr_done_valid_i (mwr_done_valid_i),
      .mwr_done_i       (mwr_done_i),
      .snp_timeout_i    (snp_timeout_i),
      .page_lock_valid_i(page_lock_valid_i),
      .rcv_active_i     (rcv_active),
      .drain_busy_o     (drain_busy),
      .flush_snp_req_i  (flush_snp_req),
      .flush_snp_sent_o (flush_snp_sent),
      .flush_done_o     (flush_done),
      .fenced_i         (fenced_o),
      .fence_req_o      (txn_fence_req),
      .rcv_err_valid_i  (rcv_err_valid),
      .rcv_err_i        (rcv_err),
      .seq_mark_valid_i (seq_mark_valid_i),
      .seq_mark_i       (seq_mark_i),
      .seq_mark_ready_o (seq_mark_ready_o),
      .seq_mark_done_o  (seq_mark_done_o),
      .mark_valid_o     (mark_valid),
      .mark_o           (mark),
      .mark_ready_i     (mark_ready),
      .mark_done_i      (mark_done),
      .err_valid_o      (txn_err_valid_o),
      .err_o            (txn_err_o),
      .idle_o           (txn_idle_o)
  );

  // Recovery sequence for an uncorrectable filter entry
  nhn_recovery #(
      .FlushTimeoutW(FlushTimeoutW)
  ) u_recovery (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rcv_start_i     (rcv_start),
      .rcv_active_o    (rcv_active),
      .rcv_event_o     (rcv_event_o),
      .drain_busy_i    (drain_busy),
      .pipe_idle_i     (pipe_empty),
      .flush_snp_req_o (flush_snp_req),
      .flush_snp_sent_i(flush_snp_sent),
      .flush_done_i    (flush_done),
      .flush_timeout_i (flush_timeout_i),
      .fence_req_i     (pipe_fence_req | txn_fence_req),
      .fenced_o        (fenced_o),
      .err_valid_o     (rcv_err_valid),
      .err_o           (rcv_err),
      .clear_req_o     (sf_clear_req),
      .sf_busy_i       (sf_busy),
      .purge_busy_i    (purge_busy_i),
      .purge_restart_o (purge_restart_o)
  );

  assign init_done_o = init_done_q;

  // Report a set that the recovery clear found lost, with a core fenced or with the set's poison
  // flag set, on the pipeline's set error port, which stays idle while the clear holds stage A,
  // and lock every region
  always_comb begin
    lost_report      = '0;
    lost_report.cls  = ErrSfUncorrectable;
    lost_report.addr = {sf_tag_t'('0), sf_lost_set};
  end

  assign pipe_set_err_valid_o = set_err_valid || sf_lost_valid;
  assign pipe_set_err_o       = sf_lost_valid ? lost_report : set_err;
  assign lock_all_o           = sf_lost_valid;

  // Lost sets during the clear: the set error port is free, and the lock reaches the error
  // unit while the sequence still holds the suspended requests
  `NHN_ASSERT(lost_port_free, sf_lost_valid |-> !set_err_valid, clk_i, rst_ni)
  `NHN_ASSERT(lost_in_clear, sf_lost_valid |-> rcv_active && sf_busy, clk_i, rst_ni)
  `NHN_ASSERT(lost_locks_before_replay, sf_lost_valid |=> rcv_active, clk_i, rst_ni)

  // Outputs
  `NHN_ASSERT_KNOWN(control_known, {port_req_valid_o, port_req_ready_o, cam_valid_o, purge_ack_o,
                                    purge_done_o, req_credit_o, arsp_credit_o, adat_credit_o,
                                    snp_valid_o, hrsp_valid_o, hdat_valid_o}, clk_i, rst_ni)

endmodule
