// Transaction unit: trackers, snoop engine and data buffer

`include "nhn_assert.svh"

module nhn_txn
  import nhn_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Stage D
    input  logic                                         alloc_valid_i,
    input  trk_alloc_t                                   alloc_i,
    // Line CAM and busy ways
    output trk_mask_t                                    cam_valid_o,
    output line_addr_t                 [NumTrackers-1:0] cam_addr_o,
    output trk_mask_t                                    cam_mark_o,
    output trk_mask_t                                    way_valid_o,
    output sf_set_t                    [NumTrackers-1:0] trk_set_o,
    output sf_way_t                    [NumTrackers-1:0] trk_way_o,
    output trk_mask_t                                    retire_o,
    output trk_mask_t                                    handover_valid_o,
    output trk_idx_t                   [NumTrackers-1:0] handover_idx_o,
    // Re-entry at stage A
    output logic                                         wake_valid_o,
    output trk_idx_t                                     wake_trk_o,
    output req_info_t                                    wake_req_o,
    input  logic                                         wake_ready_i,
    output logic                                         repair_valid_o,
    output trk_idx_t                                     repair_trk_o,
    output line_addr_t                                   repair_addr_o,
    output repair_info_t                                 repair_o,
    output nhn_pipe_pkg::repair_kind_e                   repair_kind_o,
    input  logic                                         repair_ready_i,
    input  logic                                         repair_done_i,
    input  trk_idx_t                                     repair_done_trk_i,
    // Tracker supply
    output trk_mask_t                                    trk_release_o,
    // Page lock and recovery sequence
    input  logic                                         page_lock_valid_i,
    input  logic                                         rcv_active_i,
    output logic                                         drain_busy_o,
    input  core_mask_t                                   flush_snp_req_i,
    output core_mask_t                                   flush_snp_sent_o,
    output core_mask_t                                   flush_done_o,
    input  core_mask_t                                   fenced_i,
    output core_mask_t                                   fence_req_o,
    input  logic                                         rcv_err_valid_i,
    input  err_report_t                                  rcv_err_i,
    // Poison marks and MAC mismatch checks of the re-encryption sequencer,
    // passed on with the marks of late dirty answers
    input  logic                                         seq_mark_valid_i,
    input  line_mark_t                                   seq_mark_i,
    output logic                                         seq_mark_ready_o,
    output logic                                         seq_mark_done_o,
    output logic                                         mark_valid_o,
    output line_mark_t                                   mark_o,
    input  logic                                         mark_ready_i,
    input  logic                                         mark_done_i,
    // Ports
    input  port_mask_t                                   arsp_in_valid_i,
    input  arsp_msg_t                  [   NumPorts-1:0] arsp_in_i,
    output port_mask_t                                   arsp_in_ready_o,
    input  port_mask_t                                   adat_in_valid_i,
    input  adat_msg_t                  [   NumPorts-1:0] adat_in_i,
    output port_mask_t                                   adat_in_ready_o,
    output core_mask_t                                   snp_out_valid_o,
    output snp_msg_t                   [   NumCores-1:0] snp_out_o,
    input  core_mask_t                                   snp_out_ready_i,
    input  core_mask_t                                   snp_credit_i,
    input  core_mask_t                                   snp_link_valid_i,
    input  trk_idx_t                   [   NumCores-1:0] snp_link_trk_i,
    output port_mask_t                                   hrsp_out_valid_o,
    output hrsp_msg_t                  [   NumPorts-1:0] hrsp_out_o,
    input  port_mask_t                                   hrsp_out_ready_i,
    output port_mask_t                                   hdat_out_valid_o,
    output hdat_msg_t                  [   NumPorts-1:0] hdat_out_o,
    input  port_mask_t                                   hdat_out_ready_i,
    // Memory port
    output logic                                         mrd_req_valid_o,
    output trk_rd_req_t                                  mrd_req_o,
    input  logic                                         mrd_req_ready_i,
    input  logic                                         mrd_beat_valid_i,
    input  mem_rd_beat_t                                 mrd_beat_i,
    output logic                                         mrd_beat_ready_o,
    input  logic                                         mrd_done_valid_i,
    input  mem_done_t                                    mrd_done_i,
    output logic                                         mwr_req_valid_o,
    output mem_req_t                                     mwr_req_o,
    input  logic                                         mwr_req_ready_i,
    input  logic                                         buf_rd_valid_i,
    input  buf_rd_req_t                                  buf_rd_i,
    output logic                                         buf_rd_ready_o,
    output beat_t                                        buf_rd_data_o,
    input  logic                                         mwr_done_valid_i,
    input  mem_done_t                                    mwr_done_i,
    // Configuration
    input  logic                       [SnpTimeoutW-1:0] snp_timeout_i,
    // Errors and status
    output logic                                         err_valid_o,
    output err_report_t                                  err_o,
    output logic                                         idle_o
);

  import nhn_txn_pkg::*;

  // Marks that can be between the pick and stage D at once
  localparam int unsigned MarkSources = 8;

  // Tracker state
  req_info_t     [          NumTrackers-1:0] req;
  trk_dat_view_t [          NumTrackers-1:0] dat_view;
  cd_view_t      [          NumTrackers-1:0] cd_view;
  trk_mask_t                                 fin;
  trk_mask_t                                 run;
  trk_mask_t                                 held;
  trk_mask_t                                 retire;
  trk_mask_t                                 yield;
  trk_mask_t                                 free;
  trk_mask_t                                 wait_busy;
  logic                                      hold_pop;
  logic                                      drain_busy_q;
  trk_mask_t                                 way_valid;
  sf_way_t       [          NumTrackers-1:0] trk_way;
  line_addr_t    [          NumTrackers-1:0] trk_addr;
  byte_mask_t    [          NumTrackers-1:0] trk_mask;

  // Snoop engine
  trk_gen_t      [          NumTrackers-1:0] gen;
  snp_view_t     [          NumTrackers-1:0] snp_view;
  logic                                      late_mark_valid;
  line_addr_t                                late_mark_addr;
  line_mark_t                                late_mark;
  logic                                      late_mark_ready;
  logic                                      late_mark_done;
  trk_mask_t                                 mark_hit;
  logic                                      seq_mark_valid_q;
  line_addr_t                                seq_mark_addr_q;
  trk_mask_t                                 seq_hit;
  trk_mask_t                                 trk_mark_hit;
  logic                                      mark_hold;
  line_addr_t                                rd_line;
  trk_mask_t                                 rd_hit;
  logic                                      rd_mark;
  core_mask_t                                rd_cores;
  logic                                      mark_busy_q;
  logic                                      mark_late_q;
  logic                                      mark_use_late;
  logic                                      mark_head_late;
  logic                                      mark_src_room;
  logic                                      mark_src_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(MarkSources+1)-1:0] mark_src_count;
  /* verilator lint_on UNUSEDSIGNAL */
  core_mask_t                                snp_take;
  snp_beat_tag_t [             NumCores-1:0] snp_take_tag;
  logic                                      snp_idle;

  // Data buffer and outputs
  logic          [         NumSnpStarts-1:0] start_valid;
  trk_idx_t      [         NumSnpStarts-1:0] start_trk;
  dat_event_t    [          NumTrackers-1:0] dat_ev;
  dat_event_t    [          NumTrackers-1:0] dat_ev_q;
  trk_mask_t                                 merge_busy;
  logic                                      buf_busy;
  port_mask_t                                byp_ok;
  port_mask_t                                lock_valid;
  trk_idx_t      [             NumPorts-1:0] lock_trk;
  port_mask_t                                byp_valid;
  hdat_msg_t     [             NumPorts-1:0] byp_msg;
  trk_mask_t     [             NumPorts-1:0] byp_trk_mask;
  port_mask_t                                rd_req;
  buf_addr_t     [             NumPorts-1:0] rd_addr;
  port_mask_t                                rd_gnt;
  beat_t         [         BeatsPerLine-1:0] rd_data;
  trk_mask_t     [             NumPorts-1:0] cd_issue_mask;
  port_mask_t                                cd_issue_beat;
  port_mask_t                                out_idle;

  // Output picks
  trk_mask_t                                 mrd_want;
  trk_rd_req_t   [          NumTrackers-1:0] mrd_data;
  trk_mask_t                                 mrd_take;
  trk_mask_t                                 mwr_want;
  mem_req_t      [          NumTrackers-1:0] mwr_data;
  trk_mask_t                                 mwr_take;
  trk_mask_t                                 err_want;
  err_report_t   [          NumTrackers-1:0] err_data;
  trk_mask_t                                 err_take;
  trk_mask_t                                 rep_want;
  repair_msg_t   [          NumTrackers-1:0] rep_data;
  trk_mask_t                                 rep_take;
  repair_msg_t                               rep_msg;
  trk_mask_t     [             NumPorts-1:0] hrsp_want;
  hrsp_msg_t     [          NumTrackers-1:0] hrsp_data;
  trk_mask_t     [             NumPorts-1:0] hrsp_port_take;
  trk_mask_t                                 hrsp_take;
  logic                                      err_out_valid;
  err_report_t                               err_out;

  // Index outputs of the picks are not needed, the payloads carry the tracker
  /* verilator lint_off UNUSEDSIGNAL */
  trk_idx_t                                  mrd_idx;
  trk_idx_t                                  mwr_idx;
  trk_idx_t                                  err_idx;
  trk_idx_t                                  rep_idx;
  trk_idx_t      [             NumPorts-1:0] hrsp_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      trk_addr[t] = req[t].addr;
      trk_mask[t] = req[t].mask;
    end
  end

  // Requests and flows
  nhn_trk_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_i          (alloc_i),
      .retire_i         (free),
      .way_valid_i      (way_valid),
      .trk_way_i        (trk_way),
      .snp_i            (snp_view),
      .ev_i             (dat_ev),
      .merge_busy_i     (merge_busy),
      .arsp_in_valid_i  (arsp_in_valid_i),
      .arsp_in_i        (arsp_in_i),
      .cd_issue_mask_i  (cd_issue_mask),
      .cd_issue_beat_i  (cd_issue_beat),
      .mrd_done_valid_i (mrd_done_valid_i),
      .mrd_done_i       (mrd_done_i),
      .mwr_done_valid_i (mwr_done_valid_i),
      .mwr_done_i       (mwr_done_i),
      .repair_done_i    (repair_done_i),
      .repair_done_trk_i(repair_done_trk_i),
      .mark_hit_i       (trk_mark_hit),
      .mark_hold_i      (mark_hold),
      .rd_hit_i         (rd_hit),
      .rd_mark_i        (rd_mark),
      .rd_cores_i       (rd_cores),
      .mrd_want_o       (mrd_want),
      .mrd_data_o       (mrd_data),
      .mrd_take_i       (mrd_take),
      .mwr_want_o       (mwr_want),
      .mwr_data_o       (mwr_data),
      .mwr_take_i       (mwr_take),
      .err_want_o       (err_want),
      .err_data_o       (err_data),
      .err_take_i       (err_take),
      .rep_want_o       (rep_want),
      .rep_data_o       (rep_data),
      .rep_take_i       (rep_take),
      .hrsp_want_o      (hrsp_want),
      .hrsp_data_o      (hrsp_data),
      .hrsp_take_i      (hrsp_take),
      .req_o            (req),
      .view_o           (dat_view),
      .cd_o             (cd_view),
      .fin_o            (fin),
      .run_o            (run),
      .marked_o         (cam_mark_o),
      .ev_q_o           (dat_ev_q)
  );

  // Line CAM, wait lists and wake-up
  nhn_trk_wait u_wait (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_i          (alloc_i),
      .fin_i            (fin),
      .req_i            (req),
      .cam_valid_o      (cam_valid_o),
      .way_valid_o      (way_valid),
      .trk_set_o        (trk_set_o),
      .trk_way_o        (trk_way),
      .retire_o         (retire),
      .handover_valid_o (handover_valid_o),
      .handover_idx_o   (handover_idx_o),
      .wake_valid_o     (wake_valid_o),
      .wake_trk_o       (wake_trk_o),
      .wake_req_o       (wake_req_o),
      .wake_ready_i     (wake_ready_i),
      .page_lock_valid_i(page_lock_valid_i),
      .rcv_active_i     (rcv_active_i),
      .held_o           (held),
      .yield_o          (yield),
      .busy_o           (wait_busy),
      .hold_pop_o       (hold_pop)
  );

  assign cam_addr_o    = trk_addr;
  assign way_valid_o   = way_valid;
  assign trk_way_o     = trk_way;
  assign retire_o      = retire;

  // A held tracker that gives up its line leaves the CAM but keeps its request
  assign free          = retire & ~yield;

  // A tracker goes back to the supply when its transaction is done, also with
  // late answers on their way, which the snoop engine drops by generation
  assign trk_release_o = free;

  // Drain status, registered. This cycle's allocation, victim and wake of a held
  // tracker are added in, so the output is low only when no tracker was busy in
  // the cycle before or is busy in the current one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_busy_q <= 1'b0;
    end else begin
      drain_busy_q <= ((run | wait_busy) != '0) || alloc_valid_i || alloc_i.victim.valid ||
          hold_pop;
    end
  end

  assign drain_busy_o = drain_busy_q;

  // Snoops
  assign rd_line = mrd_req_o.req.addr[PhysAddrW-1:LineOffsetW];

  nhn_snoop_eng u_snoop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_i         (alloc_i),
      .addr_i          (trk_addr),
      .snp_timeout_i   (snp_timeout_i),
      .arsp_in_valid_i (arsp_in_valid_i),
      .arsp_in_i       (arsp_in_i),
      .ev_q_i          (dat_ev_q),
      .snp_take_i      (snp_take),
      .snp_take_tag_i  (snp_take_tag),
      .snp_out_valid_o (snp_out_valid_o),
      .snp_out_o       (snp_out_o),
      .snp_out_ready_i (snp_out_ready_i),
      .snp_credit_i    (snp_credit_i),
      .snp_link_valid_i(snp_link_valid_i),
      .snp_link_trk_i  (snp_link_trk_i),
      .flush_snp_req_i (flush_snp_req_i),
      .flush_snp_sent_o(flush_snp_sent_o),
      .flush_done_o    (flush_done_o),
      .fenced_i        (fenced_i),
      .mark_valid_o    (late_mark_valid),
      .mark_addr_o     (late_mark_addr),
      .mark_ready_i    (late_mark_ready),
      .mark_done_i     (late_mark_done),
      .mark_hit_o      (mark_hit),
      .mark_hold_o     (mark_hold),
      .rd_valid_i      (mrd_req_valid_o),
      .rd_trk_i        (mrd_req_o.req.slot),
      .rd_line_i       (rd_line),
      .rd_hit_o        (rd_hit),
      .rd_mark_o       (rd_mark),
      .rd_cores_o      (rd_cores),
      .fence_req_o     (fence_req_o),
      .gen_o           (gen),
      .view_o          (snp_view),
      .idle_o          (snp_idle)
  );

  // Share the pipeline's mark input with the sequencer. A request keeps its
  // source until taken, and marks reach stage D in order, so a FIFO of
  // sources routes each done.
  assign late_mark        = '{addr: late_mark_addr, check: 1'b0, keyid: '0, port: '0};
  assign mark_use_late    = mark_busy_q ? mark_late_q : !seq_mark_valid_i;
  assign mark_valid_o     = mark_use_late ? late_mark_valid : seq_mark_valid_i;
  assign mark_o           = mark_use_late ? late_mark : seq_mark_i;
  assign seq_mark_ready_o = mark_ready_i && !mark_use_late;
  assign late_mark_ready  = mark_ready_i && mark_use_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_busy_q <= 1'b0;
      mark_late_q <= 1'b0;
    end else begin
      mark_busy_q <= mark_valid_o && !mark_ready_i;
      mark_late_q <= mark_use_late;
    end
  end

  nhn_fifo #(
      .Width(1),
      .Depth(MarkSources)
  ) u_mark_src (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(mark_valid_o && mark_ready_i),
      .push_data_i (mark_use_late),
      .push_ready_o(mark_src_room),
      .pop_valid_o (mark_src_valid),
      .pop_data_o  (mark_head_late),
      .pop_ready_i (mark_done_i),
      .count_o     (mark_src_count)
  );

  assign seq_mark_done_o = mark_done_i && !mark_head_late;
  assign late_mark_done  = mark_done_i && mark_head_late;

  // Poison the trackers on the line of a sequencer mark, as a late answer's
  // mark does. The mark is registered first and compared with the trackers'
  // lines of the next cycle, so that a tracker that starts on another line
  // meanwhile is not hit. The hit is still in time because the line is on the
  // locked page: its trackers were decided before the lock, and a memory read
  // of theirs that has not completed waits for the unlock, which waits for
  // this mark's done. A check marks nothing, so it hits nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_mark_valid_q <= 1'b0;
      seq_mark_addr_q  <= '0;
    end else begin
      seq_mark_valid_q <= seq_mark_valid_i && !seq_mark_i.check;
      seq_mark_addr_q  <= seq_mark_i.addr;
    end
  end

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      seq_hit[t] = seq_mark_valid_q && (trk_addr[t] == seq_mark_addr_q);
    end
  end

  assign trk_mark_hit = mark_hit | seq_hit;

  // Responses and CompAcks are always taken
  assign arsp_in_ready_o = '1;

  // Trackers that start this cycle
  assign start_valid = {alloc_i.victim.valid, alloc_valid_i};
  assign start_trk = {alloc_i.victim.trk, alloc_i.trk};

  // Data buffer
  nhn_data_buf u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .view_i          (dat_view),
      .snp_i           (snp_view),
      .gen_i           (gen),
      .mask_i          (trk_mask),
      .start_valid_i   (start_valid),
      .start_trk_i     (start_trk),
      .free_i          (free),
      .cd_issue_mask_i (cd_issue_mask),
      .cd_issue_beat_i (cd_issue_beat),
      .adat_in_valid_i (adat_in_valid_i),
      .adat_in_i       (adat_in_i),
      .adat_in_ready_o (adat_in_ready_o),
      .mrd_beat_valid_i(mrd_beat_valid_i),
      .mrd_beat_i      (mrd_beat_i),
      .mrd_beat_ready_o(mrd_beat_ready_o),
      .buf_rd_valid_i  (buf_rd_valid_i),
      .buf_rd_i        (buf_rd_i),
      .buf_rd_ready_o  (buf_rd_ready_o),
      .buf_rd_data_o   (buf_rd_data_o),
      .byp_ok_i        (byp_ok),
      .lock_valid_i    (lock_valid),
      .lock_trk_i      (lock_trk),
      .byp_valid_o     (byp_valid),
      .byp_msg_o       (byp_msg),
      .byp_trk_mask_o  (byp_trk_mask),
      .rd_req_i        (rd_req),
      .rd_addr_i       (rd_addr),
      .rd_gnt_o        (rd_gnt),
      .rd_data_o       (rd_data),
      .ev_o            (dat_ev),
      .merge_busy_o    (merge_busy),
      .snp_take_o      (snp_take),
      .snp_take_tag_o  (snp_take_tag),
      .busy_o          (buf_busy)
  );

  // Per-port outputs
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    nhn_txn_out #(
        .PortIdx(port_idx_t'(p))
    ) u_out (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cd_i            (cd_view),
        .byp_valid_i     (byp_valid[p]),
        .byp_msg_i       (byp_msg[p]),
        .byp_trk_mask_i  (byp_trk_mask[p]),
        .byp_ok_o        (byp_ok[p]),
        .lock_valid_o    (lock_valid[p]),
        .lock_trk_o      (lock_trk[p]),
        .rd_req_o        (rd_req[p]),
        .rd_addr_o       (rd_addr[p]),
        .rd_gnt_i        (rd_gnt[p]),
        .rd_data_i       (rd_data),
        .issue_mask_o    (cd_issue_mask[p]),
        .issue_beat_o    (cd_issue_beat[p]),
        .hdat_out_valid_o(hdat_out_valid_o[p]),
        .hdat_out_o      (hdat_out_o[p]),
        .hdat_out_ready_i(hdat_out_ready_i[p]),
        .idle_o          (out_idle[p])
    );

    nhn_txn_pick #(
        .N    (NumTrackers),
        .Width($bits(hrsp_msg_t)),
        .Lag  (1'b1)
    ) u_hrsp_pick (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (hrsp_want[p]),
        .data_i (hrsp_data),
        .hold_i (1'b0),
        .take_o (hrsp_port_take[p]),
        .valid_o(hrsp_out_valid_o[p]),
        .data_o (hrsp_out_o[p]),
        .idx_o  (hrsp_idx[p]),
        .ready_i(hrsp_out_ready_i[p])
    );
  end

  always_comb begin
    hrsp_take = '0;
    for (int p = 0; p < NumPorts; p++) begin
      hrsp_take = hrsp_take | hrsp_port_take[p];
    end
  end

  // Memory requests
  nhn_txn_pick #(
      .N    (NumTrackers),
      .Width($bits(trk_rd_req_t))
  ) u_mrd_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mrd_want),
      .data_i (mrd_data),
      .hold_i (1'b0),
      .take_o (mrd_take),
      .valid_o(mrd_req_valid_o),
      .data_o (mrd_req_o),
      .idx_o  (mrd_idx),
      .ready_i(mrd_req_ready_i)
  );

  nhn_txn_pick #(
      .N    (NumTrackers),
      .Width($bits(mem_req_t))
  ) u_mwr_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mwr_want),
      .data_i (mwr_data),
      .hold_i (1'b0),
      .take_o (mwr_take),
      .valid_o(mwr_req_valid_o),
      .data_o (mwr_req_o),
      .idx_o  (mwr_idx),
      .ready_i(mwr_req_ready_i)
  );

  // Filter repairs
  nhn_txn_pick #(
      .N    (NumTrackers),
      .Width($bits(repair_msg_t))
  ) u_rep_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rep_want),
      .data_i (rep_data),
      .hold_i (1'b0),
      .take_o (rep_take),
      .valid_o(repair_valid_o),
      .data_o (rep_msg),
      .idx_o  (rep_idx),
      .ready_i(repair_ready_i)
  );

  assign repair_trk_o  = rep_msg.trk;
  assign repair_addr_o = rep_msg.addr;
  assign repair_o      = rep_msg.info;
  assign repair_kind_o = rep_msg.kind;

  // Error reports, one per cycle
  nhn_txn_pick #(
      .N    (NumTrackers),
      .Width($bits(err_report_t))
  ) u_err_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (err_want),
      .data_i (err_data),
      .hold_i (1'b0),
      .take_o (err_take),
      .valid_o(err_out_valid),
      .data_o (err_out),
      .idx_o  (err_idx),
      .ready_i(!rcv_err_valid_i)
  );

  // A fence record of the recovery sequence goes first, the pick holds its own
  assign err_valid_o = err_out_valid || rcv_err_valid_i;
  assign err_o = rcv_err_valid_i ? rcv_err_i : err_out;

  assign idle_o = (run == '0) && (held == '0) && (cam_valid_o == '0) && snp_idle && !buf_busy &&
      (out_idle == '1) && !mrd_req_valid_o && !mwr_req_valid_o && !repair_valid_o &&
      !wake_valid_o && !err_out_valid && (hrsp_out_valid_o == '0);

  `NHN_ASSERT(yield_not_running, (yield & run) == '0, clk_i, rst_ni)
  // A marked tracker holds its line's CAM entry until it is released
  `NHN_ASSERT(marked_in_cam, (cam_mark_o & ~cam_valid_o) == '0, clk_i, rst_ni)
  `NHN_ASSERT(mark_source_known, mark_done_i |-> mark_src_valid, clk_i, rst_ni)
  `NHN_ASSERT(mark_source_room, mark_valid_o && mark_ready_i |-> mark_src_room, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mark_out_stable, mark_valid_o, mark_ready_i, mark_o, clk_i, rst_ni)
  // A sequencer mark comes only under the page lock, and no memory read of its
  // line completes with data while it waits, so the registered hit is in time
  `NHN_ASSERT(seq_mark_under_lock, seq_mark_valid_i |-> page_lock_valid_i, clk_i, rst_ni)
  `NHN_ASSERT(
      seq_mark_before_read_done,
      seq_mark_valid_i && !seq_mark_i.check && mrd_done_valid_i && !mrd_done_i.err |-> trk_addr[mrd_done_i.slot] != seq_mark_i.addr,
      clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(alloc_valid_known, {alloc_valid_i, alloc_i.victim.valid}, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(retire_known, retire_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mrd_req_stable, mrd_req_valid_o, mrd_req_ready_i, mrd_req_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mwr_req_stable, mwr_req_valid_o, mwr_req_ready_i, mwr_req_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(repair_stable, repair_valid_o, repair_ready_i, {
                        repair_trk_o, repair_addr_o, repair_o, repair_kind_o}, clk_i, rst_ni)
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    `NHN_ASSERT_HANDSHAKE(hrsp_out_stable, hrsp_out_valid_o[p], hrsp_out_ready_i[p], hrsp_out_o[p],
                          clk_i, rst_ni)
  end

endmodule
