// Memory protection subsystem

`include "nhn_assert.svh"

module nhn_mp_sub
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_evt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Trackers
    input  logic                           mrd_req_valid_i,
    input  trk_rd_req_t                    mrd_req_i,
    output logic                           mrd_req_ready_o,
    output logic                           mrd_beat_valid_o,
    output mem_rd_beat_t                   mrd_beat_o,
    input  logic                           mrd_beat_ready_i,
    output logic                           mrd_done_valid_o,
    output mem_done_t                      mrd_done_o,
    input  logic                           mwr_req_valid_i,
    input  mem_req_t                       mwr_req_i,
    output logic                           mwr_req_ready_o,
    output logic                           mwr_done_valid_o,
    output mem_done_t                      mwr_done_o,
    output logic                           buf_rd_valid_o,
    output buf_rd_req_t                    buf_rd_o,
    input  logic                           buf_rd_ready_i,
    input  beat_t                          buf_rd_data_i,
    input  trk_mask_t                      cam_valid_i,
    input  line_addr_t   [NumTrackers-1:0] cam_addr_i,
    // Memory port, data
    output logic                           mem_mrd_req_valid_o,
    output mem_req_t                       mem_mrd_req_o,
    input  logic                           mem_mrd_req_ready_i,
    input  logic                           mem_mrd_beat_valid_i,
    input  mem_rd_beat_t                   mem_mrd_beat_i,
    output logic                           mem_mrd_beat_ready_o,
    input  logic                           mem_mrd_done_valid_i,
    input  mem_done_t                      mem_mrd_done_i,
    output logic                           mem_mwr_req_valid_o,
    output mem_req_t                       mem_mwr_req_o,
    input  logic                           mem_mwr_req_ready_i,
    input  logic                           mem_buf_rd_valid_i,
    input  buf_rd_req_t                    mem_buf_rd_i,
    output logic                           mem_buf_rd_ready_o,
    output beat_t                          mem_buf_rd_data_o,
    input  logic                           mem_mwr_done_valid_i,
    input  mem_done_t                      mem_mwr_done_i,
    // Memory port, metadata
    output logic                           md_rd_req_valid_o,
    output mem_req_t                       md_rd_req_o,
    input  logic                           md_rd_req_ready_i,
    input  logic                           md_rd_beat_valid_i,
    input  mem_rd_beat_t                   md_rd_beat_i,
    input  logic                           md_rd_done_valid_i,
    input  mem_done_t                      md_rd_done_i,
    output logic                           md_wr_req_valid_o,
    output mem_req_t                       md_wr_req_o,
    input  logic                           md_wr_req_ready_i,
    input  logic                           md_wr_done_valid_i,
    input  mem_done_t                      md_wr_done_i,
    input  logic                           md_buf_rd_valid_i,
    input  buf_rd_req_t                    md_buf_rd_i,
    output beat_t                          md_buf_rd_data_o,
    // Pipeline and trackers: page lock, poison marks and region purge
    output logic                           page_lock_valid_o,
    output page_addr_t                     page_lock_page_o,
    output logic                           mark_valid_o,
    output line_mark_t                     mark_o,
    input  logic                           mark_ready_i,
    input  logic                           mark_done_i,
    output logic                           purge_req_o,
    output sf_set_t                        purge_set_o,
    output region_t                        purge_region_o,
    input  logic                           purge_ack_i,
    input  logic                           purge_done_i,
    input  logic                           purge_more_i,
    // Recovery sequence
    output logic                           purge_busy_o,
    input  logic                           purge_restart_i,
    // Tracker supply, the sequencer's trackers
    input  logic                           seq_avail_i,
    input  trk_idx_t                       seq_idx_i,
    output logic                           seq_take_o,
    output trk_mask_t                      seq_release_o,
    output logic                           seq_active_o,
    // Crypto engine
    output logic                           cry_req_valid_o,
    output cry_req_t                       cry_req_o,
    input  logic                           cry_rsp_valid_i,
    input  cry_rsp_t                       cry_rsp_i,
    // Registers
    input  axi_addr_t                      md_base_i,
    input  keyid_t                         tree_keyid_i,
    input  logic                           init_cmd_i,
    input  region_t                        init_cmd_region_i,
    input  region_mode_e                   init_cmd_mode_i,
    output logic                           init_busy_o,
    input  logic                           clean_cmd_i,
    output logic                           clean_busy_o,
    output region_mode_e [ NumRegions-1:0] region_mode_o,
    output region_mask_t                   region_init_o,
    output epoch_t       [ NumRegions-1:0] epoch_o,
    output node_ctr_t    [   NumRoots-1:0] root_o,
    output logic                           idle_o,
    // Error unit
    output logic                           data_err_valid_o,
    output err_report_t                    data_err_o,
    output logic                           md_err_valid_o,
    output err_report_t                    md_err_o,
    output logic                           init_err_valid_o,
    output err_report_t                    init_err_o,
    output region_mask_t                   region_lock_o,
    output region_mask_t                   region_unlock_o,
    input  region_mask_t                   region_locked_i,
    // Event counters
    output logic         [NumMdEvents-1:0] md_evt_o,
    output logic                           ctr_incr_o,
    output logic                           reenc_event_o
);

  // Region state and initialization
  logic                                init_start;
  logic                                init_raise;
  logic                                init_finish;
  region_t                             init_region;
  region_mode_e                        init_mode;
  logic                                init_raise_ready;
  logic                                state_err_valid;
  err_report_t                         state_err;
  region_mask_t                        state_lock;
  region_mask_t                        region_trk_busy_q;
  logic                                cry_idle;

  // Metadata subsystem clients
  logic            [ NumMdClients-1:0] md_req_valid;
  md_req_t         [ NumMdClients-1:0] md_req;
  logic            [ NumMdClients-1:0] md_req_ready;
  logic            [ NumMdClients-1:0] md_rsp_valid;
  md_rsp_t         [ NumMdClients-1:0] md_rsp;
  logic                                root_incr_valid;
  root_idx_t                           root_incr_idx;
  region_mask_t                        md_region_busy;
  region_mask_t                        md_lock;
  logic                                md_idle;

  // Crypto clients
  logic            [NumCryClients-1:0] cry_client_valid;
  cry_client_req_t [NumCryClients-1:0] cry_client_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [NumCryClients-1:0] cry_client_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [NumCryClients-1:0] cry_client_rsp_valid;
  cry_client_rsp_t [NumCryClients-1:0] cry_client_rsp;

  // Data path and counter serializer
  logic                                ctr_req_valid;
  ctr_req_t                            ctr_req;
  logic                                ctr_req_ready;
  logic                                ctr_rsp_valid;
  ctr_rsp_t                            ctr_rsp;
  logic                                mac_req_valid;
  mac_req_t                            mac_req;
  logic                                mac_req_ready;
  logic                                mac_rsp_valid;
  mac_rsp_t                            mac_rsp;
  region_mask_t                        data_region_busy;
  logic                                data_idle;
  logic                                ser_idle;

  // Page re-encryption
  logic                                lock_page_busy;
  logic                                reenc_req_valid;
  reenc_req_t                          reenc_req;
  logic                                reenc_req_ready;
  logic                                reenc_done_valid;
  reenc_done_t                         reenc_done;
  logic                                wr_op_done_valid;
  mp_tag_t                             wr_op_done_tag;

  // Data path between the trackers and the memory port
  nhn_mp_data u_mp_data (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .mrd_req_valid_i     (mrd_req_valid_i),
      .mrd_req_i           (mrd_req_i),
      .mrd_req_ready_o     (mrd_req_ready_o),
      .mrd_beat_valid_o    (mrd_beat_valid_o),
      .mrd_beat_o          (mrd_beat_o),
      .mrd_beat_ready_i    (mrd_beat_ready_i),
      .mrd_done_valid_o    (mrd_done_valid_o),
      .mrd_done_o          (mrd_done_o),
      .mwr_req_valid_i     (mwr_req_valid_i),
      .mwr_req_i           (mwr_req_i),
      .mwr_req_ready_o     (mwr_req_ready_o),
      .mwr_done_valid_o    (mwr_done_valid_o),
      .mwr_done_o          (mwr_done_o),
      .wr_op_done_valid_o  (wr_op_done_valid),
      .wr_op_done_tag_o    (wr_op_done_tag),
      .buf_rd_valid_o      (buf_rd_valid_o),
      .buf_rd_o            (buf_rd_o),
      .buf_rd_ready_i      (buf_rd_ready_i),
      .buf_rd_data_i       (buf_rd_data_i),
      .mem_mrd_req_valid_o (mem_mrd_req_valid_o),
      .mem_mrd_req_o       (mem_mrd_req_o),
      .mem_mrd_req_ready_i (mem_mrd_req_ready_i),
      .mem_mrd_beat_valid_i(mem_mrd_beat_valid_i),
      .mem_mrd_beat_i      (mem_mrd_beat_i),
      .mem_mrd_beat_ready_o(mem_mrd_beat_ready_o),
      .mem_mrd_done_valid_i(mem_mrd_done_valid_i),
      .mem_mrd_done_i      (mem_mrd_done_i),
      .mem_mwr_req_valid_o (mem_mwr_req_valid_o),
      .mem_mwr_req_o       (mem_mwr_req_o),
      .mem_mwr_req_ready_i (mem_mwr_req_ready_i),
      .mem_buf_rd_valid_i  (mem_buf_rd_valid_i),
      .mem_buf_rd_i        (mem_buf_rd_i),
      .mem_buf_rd_ready_o  (mem_buf_rd_ready_o),
      .mem_buf_rd_data_o   (mem_buf_rd_data_o),
      .mem_mwr_done_valid_i(mem_mwr_done_valid_i),
      .mem_mwr_done_i      (mem_mwr_done_i),
      .ctr_req_valid_o     (ctr_req_valid),
      .ctr_req_o           (ctr_req),
      .ctr_req_ready_i     (ctr_req_ready),
      .ctr_rsp_valid_i     (ctr_rsp_valid),
      .ctr_rsp_i           (ctr_rsp),
      .mac_req_valid_o     (mac_req_valid),
      .mac_req_o           (mac_req),
      .mac_req_ready_i     (mac_req_ready),
      .mac_rsp_valid_i     (mac_rsp_valid),
      .mac_rsp_i           (mac_rsp),
      .cry_valid_o         (cry_client_valid[CryClientData]),
      .cry_o               (cry_client_req[CryClientData]),
      .cry_ready_i         (cry_client_ready[CryClientData]),
      .cry_rsp_valid_i     (cry_client_rsp_valid[CryClientData]),
      .cry_rsp_i           (cry_client_rsp[CryClientData]),
      .region_mode_i       (region_mode_o),
      .region_init_i       (region_init_o),
      .region_locked_i     (region_locked_i),
      .reenc_req_valid_i   (reenc_req_valid),
      .reenc_req_i         (reenc_req),
      .reenc_req_ready_o   (reenc_req_ready),
      .reenc_done_valid_o  (reenc_done_valid),
      .reenc_done_o        (reenc_done),
      .lock_page_valid_i   (page_lock_valid_o),
      .lock_page_i         (page_lock_page_o),
      .lock_page_busy_o    (lock_page_busy),
      .mark_valid_i        (mark_valid_o),
      .mark_i              (mark_o),
      .err_valid_o         (data_err_valid_o),
      .err_o               (data_err_o),
      .region_busy_o       (data_region_busy),
      .idle_o              (data_idle)
  );

  // Counter serializer
  nhn_ctr_ser u_ctr_ser (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctr_req_valid_i   (ctr_req_valid),
      .ctr_req_i         (ctr_req),
      .ctr_req_ready_o   (ctr_req_ready),
      .ctr_rsp_valid_o   (ctr_rsp_valid),
      .ctr_rsp_o         (ctr_rsp),
      .mac_req_valid_i   (mac_req_valid),
      .mac_req_i         (mac_req),
      .mac_req_ready_o   (mac_req_ready),
      .mac_rsp_valid_o   (mac_rsp_valid),
      .mac_rsp_o         (mac_rsp),
      .epoch_i           (epoch_o),
      .md_req_valid_o    (md_req_valid[MdClientSer]),
      .md_req_o          (md_req[MdClientSer]),
      .md_req_ready_i    (md_req_ready[MdClientSer]),
      .md_rsp_valid_i    (md_rsp_valid[MdClientSer]),
      .md_rsp_i          (md_rsp[MdClientSer]),
      .page_lock_valid_o (page_lock_valid_o),
      .page_lock_page_o  (page_lock_page_o),
      .seq_avail_i       (seq_avail_i),
      .seq_idx_i         (seq_idx_i),
      .seq_take_o        (seq_take_o),
      .seq_release_o     (seq_release_o),
      .seq_active_o      (seq_active_o),
      .lock_page_busy_i  (lock_page_busy),
      .reenc_req_valid_o (reenc_req_valid),
      .reenc_req_o       (reenc_req),
      .reenc_req_ready_i (reenc_req_ready),
      .reenc_done_valid_i(reenc_done_valid),
      .reenc_done_i      (reenc_done),
      .write_done_valid_i(wr_op_done_valid),
      .write_done_tag_i  (wr_op_done_tag),
      .mark_valid_o      (mark_valid_o),
      .mark_o            (mark_o),
      .mark_ready_i      (mark_ready_i),
      .mark_done_i       (mark_done_i),
      .reenc_event_o     (reenc_event_o),
      .idle_o            (ser_idle)
  );

  // Metadata cache and tree walker
  nhn_md u_md (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (md_req_valid),
      .req_i             (md_req),
      .req_ready_o       (md_req_ready),
      .rsp_valid_o       (md_rsp_valid),
      .rsp_o             (md_rsp),
      .cry_valid_o       (cry_client_valid[CryClientMd]),
      .cry_o             (cry_client_req[CryClientMd]),
      .cry_ready_i       (cry_client_ready[CryClientMd]),
      .cry_rsp_valid_i   (cry_client_rsp_valid[CryClientMd]),
      .cry_rsp_i         (cry_client_rsp[CryClientMd]),
      .md_rd_req_valid_o (md_rd_req_valid_o),
      .md_rd_req_o       (md_rd_req_o),
      .md_rd_req_ready_i (md_rd_req_ready_i),
      .md_rd_beat_valid_i(md_rd_beat_valid_i),
      .md_rd_beat_i      (md_rd_beat_i),
      .md_rd_done_valid_i(md_rd_done_valid_i),
      .md_rd_done_i      (md_rd_done_i),
      .md_wr_req_valid_o (md_wr_req_valid_o),
      .md_wr_req_o       (md_wr_req_o),
      .md_wr_req_ready_i (md_wr_req_ready_i),
      .md_wr_done_valid_i(md_wr_done_valid_i),
      .md_wr_done_i      (md_wr_done_i),
      .md_buf_rd_valid_i (md_buf_rd_valid_i),
      .md_buf_rd_i       (md_buf_rd_i),
      .md_buf_rd_data_o  (md_buf_rd_data_o),
      .md_base_i         (md_base_i),
      .tree_keyid_i      (tree_keyid_i),
      .epoch_i           (epoch_o),
      .region_locked_i   (region_locked_i),
      .region_mode_i     (region_mode_o),
      .root_i            (root_o),
      .root_incr_valid_o (root_incr_valid),
      .root_incr_idx_o   (root_incr_idx),
      .region_busy_o     (md_region_busy),
      .idle_o            (md_idle),
      .err_valid_o       (md_err_valid_o),
      .err_o             (md_err_o),
      .region_lock_o     (md_lock),
      .evt_o             (md_evt_o)
  );

  // Regions with an active tracker, from the line CAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_trk_busy_q <= '0;
    end else begin
      region_trk_busy_q <= '0;
      for (int t = 0; t < NumTrackers; t++) begin
        if (cam_valid_i[t]) begin
          region_trk_busy_q[line_region(cam_addr_i[t])] <= 1'b1;
        end
      end
    end
  end

  // Region modes, states, epochs and root counters
  nhn_mp_state u_mp_state (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_start_i      (init_start),
      .init_raise_i      (init_raise),
      .init_finish_i     (init_finish),
      .init_region_i     (init_region),
      .init_mode_i       (init_mode),
      .init_raise_ready_o(init_raise_ready),
      .root_incr_valid_i (root_incr_valid),
      .root_incr_idx_i   (root_incr_idx),
      .region_mode_o     (region_mode_o),
      .region_init_o     (region_init_o),
      .epoch_o           (epoch_o),
      .root_o            (root_o),
      .err_valid_o       (state_err_valid),
      .err_o             (state_err),
      .region_lock_o     (state_lock)
  );

  // Region initialization and the metadata clean-and-invalidate command
  nhn_region_init u_region_init (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_cmd_i        (init_cmd_i),
      .init_cmd_region_i (init_cmd_region_i),
      .init_cmd_mode_i   (init_cmd_mode_i),
      .init_busy_o       (init_busy_o),
      .clean_cmd_i       (clean_cmd_i),
      .clean_busy_o      (clean_busy_o),
      .epoch_i           (epoch_o),
      .init_start_o      (init_start),
      .init_raise_o      (init_raise),
      .init_finish_o     (init_finish),
      .init_region_o     (init_region),
      .init_mode_o       (init_mode),
      .init_raise_ready_i(init_raise_ready),
      .region_unlock_o   (region_unlock_o),
      .region_trk_busy_i (region_trk_busy_q),
      .md_region_busy_i  (md_region_busy),
      .data_region_busy_i(data_region_busy),
      .purge_req_o       (purge_req_o),
      .purge_set_o       (purge_set_o),
      .purge_region_o    (purge_region_o),
      .purge_ack_i       (purge_ack_i),
      .purge_done_i      (purge_done_i),
      .purge_more_i      (purge_more_i),
      .purge_busy_o      (purge_busy_o),
      .purge_restart_i   (purge_restart_i),
      .md_req_valid_o    (md_req_valid[MdClientInit]),
      .md_req_o          (md_req[MdClientInit]),
      .md_req_ready_i    (md_req_ready[MdClientInit]),
      .md_rsp_valid_i    (md_rsp_valid[MdClientInit]),
      .md_rsp_i          (md_rsp[MdClientInit]),
      .state_err_valid_i (state_err_valid),
      .state_err_i       (state_err),
      .err_valid_o       (init_err_valid_o),
      .err_o             (init_err_o)
  );

  // Crypto engine interface
  nhn_cry_if u_cry_if (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (cry_client_valid),
      .req_i          (cry_client_req),
      .req_ready_o    (cry_client_ready),
      .rsp_valid_o    (cry_client_rsp_valid),
      .rsp_o          (cry_client_rsp),
      .cry_req_valid_o(cry_req_valid_o),
      .cry_req_o      (cry_req_o),
      .cry_rsp_valid_i(cry_rsp_valid_i),
      .cry_rsp_i      (cry_rsp_i),
      .idle_o         (cry_idle)
  );

  // Combine the units' region locks and idle flags
  assign region_lock_o = state_lock | md_lock;
  assign idle_o        = data_idle && ser_idle && md_idle && cry_idle;

  // Count counter increments taken by the serializer
  assign ctr_incr_o    = ctr_req_valid && ctr_req_ready && (ctr_req.op == CtrIncr);

  // Invariants
  `NHN_ASSERT_KNOWN(control_known, {page_lock_valid_o, mark_valid_o, purge_req_o, seq_take_o,
                                    cry_req_valid_o, init_busy_o, clean_busy_o, idle_o}, clk_i,
                    rst_ni)

endmodule
