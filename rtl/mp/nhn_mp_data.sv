// Memory protection data path

`include "nhn_assert.svh"

module nhn_mp_data
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Trackers
    input  logic                             mrd_req_valid_i,
    input  trk_rd_req_t                      mrd_req_i,
    output logic                             mrd_req_ready_o,
    output logic                             mrd_beat_valid_o,
    output mem_rd_beat_t                     mrd_beat_o,
    input  logic                             mrd_beat_ready_i,
    output logic                             mrd_done_valid_o,
    output mem_done_t                        mrd_done_o,
    input  logic                             mwr_req_valid_i,
    input  mem_req_t                         mwr_req_i,
    output logic                             mwr_req_ready_o,
    output logic                             mwr_done_valid_o,
    output mem_done_t                        mwr_done_o,
    output logic                             wr_op_done_valid_o,
    output mp_tag_t                          wr_op_done_tag_o,
    output logic                             buf_rd_valid_o,
    output buf_rd_req_t                      buf_rd_o,
    input  logic                             buf_rd_ready_i,
    input  beat_t                            buf_rd_data_i,
    // Memory port
    output logic                             mem_mrd_req_valid_o,
    output mem_req_t                         mem_mrd_req_o,
    input  logic                             mem_mrd_req_ready_i,
    input  logic                             mem_mrd_beat_valid_i,
    input  mem_rd_beat_t                     mem_mrd_beat_i,
    output logic                             mem_mrd_beat_ready_o,
    input  logic                             mem_mrd_done_valid_i,
    input  mem_done_t                        mem_mrd_done_i,
    output logic                             mem_mwr_req_valid_o,
    output mem_req_t                         mem_mwr_req_o,
    input  logic                             mem_mwr_req_ready_i,
    input  logic                             mem_buf_rd_valid_i,
    input  buf_rd_req_t                      mem_buf_rd_i,
    output logic                             mem_buf_rd_ready_o,
    output beat_t                            mem_buf_rd_data_o,
    input  logic                             mem_mwr_done_valid_i,
    input  mem_done_t                        mem_mwr_done_i,
    // Counter serializer
    output logic                             ctr_req_valid_o,
    output ctr_req_t                         ctr_req_o,
    input  logic                             ctr_req_ready_i,
    input  logic                             ctr_rsp_valid_i,
    input  ctr_rsp_t                         ctr_rsp_i,
    output logic                             mac_req_valid_o,
    output mac_req_t                         mac_req_o,
    input  logic                             mac_req_ready_i,
    input  logic                             mac_rsp_valid_i,
    input  mac_rsp_t                         mac_rsp_i,
    // Crypto client
    output logic                             cry_valid_o,
    output cry_client_req_t                  cry_o,
    input  logic                             cry_ready_i,
    input  logic                             cry_rsp_valid_i,
    input  cry_client_rsp_t                  cry_rsp_i,
    // Page re-encryption line operations
    input  logic                             reenc_req_valid_i,
    input  reenc_req_t                       reenc_req_i,
    output logic                             reenc_req_ready_o,
    output logic                             reenc_done_valid_o,
    output reenc_done_t                      reenc_done_o,
    // Page lock, its drain and the sequencer's poison marks
    input  logic                             lock_page_valid_i,
    input  page_addr_t                       lock_page_i,
    output logic                             lock_page_busy_o,
    input  logic                             mark_valid_i,
    input  line_mark_t                       mark_i,
    // Region state
    input  region_mode_e    [NumRegions-1:0] region_mode_i,
    input  region_mask_t                     region_init_i,
    input  region_mask_t                     region_locked_i,
    // Errors and status
    output logic                             err_valid_o,
    output err_report_t                      err_o,
    output region_mask_t                     region_busy_o,
    output logic                             idle_o
);

  import nhn_mp_data_pkg::*;

  localparam int unsigned CtrCountW = $clog2(CtrQueueDepth + 1);

  logic                          enable_q;
  logic                          rd_valid;
  logic                          wr_valid;

  // Operation table
  op_t         [     NumOps-1:0] op_q;
  cry_ctr_t    [     NumOps-1:0] ctr_q;
  mac_t        [     NumOps-1:0] mac_q;
  op_idx_t     [NumTrackers-1:0] slot_op_q;
  trk_mask_t                     rd_owned_q;
  trk_mask_t                     wr_owned_q;
  trk_mask_t                     slot_busy;
  logic                          free_any;
  op_idx_t                       free_idx;
  logic                          table_empty;

  // Requests from the trackers and the sequencer
  region_t                       rd_region;
  region_t                       wr_region;
  region_t                       reenc_region;
  logic                          rd_blocked;
  logic                          wr_blocked;
  logic                          reenc_blocked;
  logic                          rd_plain;
  logic                          wr_plain;
  logic                          rd_pass;
  logic                          wr_pass;
  logic                          pt_rd_ready;
  logic                          pt_wr_ready;
  logic                          rd_own;
  logic                          wr_own;
  logic                          wr_first;
  logic                          rd_can;
  logic                          wr_can;
  logic                          reenc_first;
  logic                          reenc_can;
  logic                          reenc_favor_q;
  logic                          take_rd;
  logic                          take_wr;
  logic                          take_reenc;
  logic                          take_any;
  mem_req_t                      take_req;
  logic                          take_write;
  logic                          take_blocked;
  logic                          take_unique;
  logic                          take_refused;
  logic                          take_integrity;
  op_t                           take_op;

  // Counter requests
  logic                          ctr_push;
  logic                          ctr_push_ready;
  ctr_req_t                      ctr_push_data;
  logic        [  CtrCountW-1:0] ctr_count;

  // Memory reads and writes of our own
  op_mask_t                      mrd_want;
  op_mask_t                      mwr_want;
  logic                          my_rd_take;
  op_idx_t                       my_rd_idx;
  logic                          my_wr_take;
  op_idx_t                       my_wr_idx;

  // MAC requests
  op_mask_t                      mac_want;
  logic                          mac_pick_valid;
  op_idx_t                       mac_idx;
  logic                          mac_take;

  // Done events
  logic                          own_rd_done;
  logic                          own_wr_done;
  logic                          pt_rd_done;
  logic                          pt_wr_done;
  op_mask_t                      rd_done_want;
  op_mask_t                      wr_done_want;
  op_mask_t                      reenc_done_want;
  logic                          rd_done_any;
  logic                          wr_done_any;
  logic                          reenc_done_any;
  op_idx_t                       rd_done_idx;
  op_idx_t                       wr_done_idx;
  op_idx_t                       reenc_done_idx;
  logic                          rd_done_take;
  logic                          wr_done_take;
  logic                          mrd_done_valid_q;
  mem_done_t                     mrd_done_q;
  logic                          mwr_done_valid_q;
  mem_done_t                     mwr_done_q;
  logic                          mrd_done_ctr_q;
  logic                          mwr_done_ctr_q;
  logic                          mwr_done_own_q;
  op_idx_t                       mwr_done_op_q;
  page_addr_t                    mrd_done_page_q;
  page_addr_t                    mwr_done_page_q;
  logic                          done_page_busy;
  logic                          table_page_busy;
  logic                          reenc_done_valid_q;
  reenc_done_t                   reenc_done_q;

  // Error reports
  op_mask_t                      err_want;
  logic                          err_any;
  op_idx_t                       err_idx;
  logic                          err_valid_q;
  err_report_t                   err_q;

  op_mask_t                      rd_done_gnt;
  op_mask_t                      wr_done_gnt;
  op_mask_t                      reenc_done_gnt;
  op_mask_t                      err_gnt;

  // The flags of the picks and the MAC pick's one-hot are not used
  /* verilator lint_off UNUSEDSIGNAL */
  op_mask_t                      mac_gnt;
  logic                          rd_done_flag;
  logic                          wr_done_flag;
  logic                          reenc_done_flag;
  logic                          err_flag;
  logic                          mac_flag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Line buffer steps
  op_mask_t                      fetch_want;
  op_mask_t                      reenc_enc_want;
  op_mask_t                      dec_want;
  op_mask_t                      dlv_want;
  logic                          fetch_take;
  op_mask_t                      fetch_sel;
  logic                          cry_take;
  op_idx_t                       cry_idx;
  cry_ctr_t                      new_ctr;
  logic                          dlv_take;
  op_idx_t                       dlv_idx;
  logic                          lbuf_idle;

  // Take nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Hold every request until the enable, plaintext ones included
  assign rd_valid = enable_q && mrd_req_valid_i;
  assign wr_valid = enable_q && mwr_req_valid_i;

  // Classify requests by the region of their line
  assign rd_region = line_region(req_line(mrd_req_i.req));
  assign wr_region = line_region(req_line(mwr_req_i));
  assign reenc_region = line_region(reenc_req_i.line);
  assign rd_blocked = region_init_i[rd_region] || region_locked_i[rd_region];
  assign wr_blocked = region_init_i[wr_region] || region_locked_i[wr_region];
  assign reenc_blocked = region_init_i[reenc_region] || region_locked_i[reenc_region];
  assign rd_plain = (region_mode_i[rd_region] == ModePlain) && !rd_blocked;
  assign wr_plain = (region_mode_i[wr_region] == ModePlain) && !wr_blocked;

  // Take one request of our own per cycle, the lower tracker slot first. A
  // line operation goes first when no tracker shows a request or when it
  // waited in the cycle before. Its turn depends on valid flags only, so
  // the region lookups of the trackers' requests stay off the entry select.
  assign rd_own = mrd_req_valid_i && !rd_pass;
  assign wr_own = mwr_req_valid_i && !wr_pass;
  assign wr_first = wr_own && (!rd_own || (mwr_req_i.slot < mrd_req_i.req.slot));
  assign rd_can = enable_q && rd_own && !wr_first && free_any && (rd_blocked || ctr_push_ready);
  assign wr_can = enable_q && wr_own && wr_first && free_any && (wr_blocked || ctr_push_ready);
  assign reenc_first = reenc_req_valid_i && (reenc_favor_q || !(mrd_req_valid_i || mwr_req_valid_i));
  assign reenc_can = enable_q && reenc_req_valid_i && free_any;
  assign take_reenc = reenc_can && reenc_first;
  assign take_rd = rd_can && !reenc_first;
  assign take_wr = wr_can && !reenc_first;
  assign take_any = take_rd || take_wr || take_reenc;
  assign take_write = wr_first;
  assign take_req = wr_first ? mwr_req_i : mrd_req_i.req;
  assign take_blocked = wr_first ? wr_blocked : rd_blocked;
  assign take_unique = !reenc_first && wr_first && mwr_req_i.unique_wr;

  // A WriteUnique may not lose its data silently, so in a locked region its
  // write fails. Only an initialization discards it as a WriteBack's.
  assign take_refused = take_unique && !region_init_i[wr_region];
  assign take_integrity = wr_first ? (region_mode_i[wr_region] == ModeIntegrity) :
      (region_mode_i[rd_region] == ModeIntegrity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_favor_q <= 1'b0;
    end else if (take_reenc) begin
      reenc_favor_q <= 1'b0;
    end else if (reenc_can) begin
      reenc_favor_q <= 1'b1;
    end
  end

  // First step of a new operation. A line operation starts with its read
  // and takes no counter, and in a region that is initializing or locked it
  // does nothing.
  always_comb begin
    take_op = '0;
    take_op.err_cls = ErrNone;
    if (reenc_first) begin
      take_op.reenc = 1'b1;
      take_op.integrity = region_mode_i[reenc_region] == ModeIntegrity;
      take_op.discard = reenc_blocked;
      take_op.slot = reenc_req_i.slot;
      take_op.line = reenc_req_i.line;
      take_op.keyid = reenc_req_i.keyid;
      take_op.port = reenc_req_i.port;
      if (reenc_blocked) begin
        take_op.phase = PhDone;
      end else begin
        take_op.phase    = PhMem;
        take_op.mem_todo = 1'b1;
        take_op.mac_todo = take_op.integrity;
      end
    end else begin
      take_op.write = take_write;
      take_op.integrity = take_integrity;
      take_op.poisoned = !take_write && mrd_req_i.poisoned;
      take_op.discard = take_blocked;
      take_op.slot = take_req.slot;
      take_op.line = req_line(take_req);
      take_op.keyid = take_req.keyid;
      take_op.port = take_req.port;
      if (!take_blocked) begin
        take_op.phase = PhCtr;
      end else if (take_write) begin
        take_op.phase        = PhDone;
        take_op.done_err     = take_refused;
        take_op.done_mp_fail = take_refused;
      end else begin
        take_op.phase        = PhBeat0;
        take_op.zero         = 1'b1;
        take_op.done_err     = 1'b1;
        take_op.done_mp_fail = 1'b1;
      end
    end
  end

  assign mrd_req_ready_o = rd_pass ? (enable_q && pt_rd_ready) : take_rd;
  assign mwr_req_ready_o = wr_pass ? (enable_q && pt_wr_ready) : take_wr;
  assign reenc_req_ready_o = take_reenc;

  // Queue counter requests in arrival order
  assign ctr_push = (take_rd || take_wr) && !take_blocked;
  assign ctr_push_data = '{
          op: take_write ? CtrIncr : CtrRead,
          line: req_line(take_req),
          keyid: take_req.keyid,
          port: take_req.port,
          tag: mp_tag_t'(free_idx)
      };

  nhn_fifo #(
      .Width($bits(ctr_req_t)),
      .Depth(CtrQueueDepth)
  ) u_ctr_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ctr_push),
      .push_data_i (ctr_push_data),
      .push_ready_o(ctr_push_ready),
      .pop_valid_o (ctr_req_valid_o),
      .pop_data_o  (ctr_req_o),
      .pop_ready_i (ctr_req_ready_i),
      .count_o     (ctr_count)
  );

  // Operation table
  nhn_mp_optab u_optab (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .take_i              (take_any),
      .take_op_i           (take_op),
      .take_unique_i       (take_unique),
      .ctr_load_i          (reenc_req_valid_i),
      .take_ctr_i          (reenc_req_i.old_ctr),
      .free_any_o          (free_any),
      .free_idx_o          (free_idx),
      .ctr_rsp_valid_i     (ctr_rsp_valid_i),
      .ctr_rsp_i           (ctr_rsp_i),
      .mac_take_i          (mac_take),
      .mac_idx_i           (mac_idx),
      .mac_rsp_valid_i     (mac_rsp_valid_i),
      .mac_rsp_i           (mac_rsp_i),
      .my_rd_take_i        (my_rd_take),
      .my_rd_idx_i         (my_rd_idx),
      .my_wr_take_i        (my_wr_take),
      .my_wr_idx_i         (my_wr_idx),
      .own_rd_done_i       (own_rd_done),
      .own_wr_done_i       (own_wr_done),
      .mem_mrd_done_valid_i(mem_mrd_done_valid_i),
      .mem_mrd_done_i      (mem_mrd_done_i),
      .mem_mwr_done_valid_i(mem_mwr_done_valid_i),
      .mem_mwr_done_i      (mem_mwr_done_i),
      .fetch_take_i        (fetch_take),
      .fetch_sel_i         (fetch_sel),
      .cry_take_i          (cry_take),
      .cry_idx_i           (cry_idx),
      .new_ctr_i           (new_ctr),
      .dlv_take_i          (dlv_take),
      .dlv_idx_i           (dlv_idx),
      .cry_rsp_valid_i     (cry_rsp_valid_i),
      .cry_rsp_i           (cry_rsp_i),
      .rd_done_take_i      (rd_done_take),
      .rd_done_sel_i       (rd_done_gnt),
      .wr_done_take_i      (wr_done_take),
      .wr_done_sel_i       (wr_done_gnt),
      .reenc_done_take_i   (reenc_done_any),
      .reenc_done_sel_i    (reenc_done_gnt),
      .err_take_i          (err_any),
      .err_sel_i           (err_gnt),
      .op_o                (op_q),
      .ctr_o               (ctr_q),
      .mac_o               (mac_q),
      .slot_op_o           (slot_op_q),
      .slot_busy_o         (slot_busy),
      .rd_owned_o          (rd_owned_q),
      .wr_owned_o          (wr_owned_q),
      .mrd_want_o          (mrd_want),
      .mwr_want_o          (mwr_want),
      .mac_want_o          (mac_want),
      .fetch_want_o        (fetch_want),
      .reenc_enc_want_o    (reenc_enc_want),
      .dec_want_o          (dec_want),
      .dlv_want_o          (dlv_want),
      .rd_done_want_o      (rd_done_want),
      .wr_done_want_o      (wr_done_want),
      .reenc_done_want_o   (reenc_done_want),
      .err_want_o          (err_want),
      .region_init_i       (region_init_i),
      .region_locked_i     (region_locked_i),
      .lock_page_valid_i   (lock_page_valid_i),
      .lock_page_i         (lock_page_i),
      .lock_page_busy_o    (table_page_busy),
      .mark_valid_i        (mark_valid_i),
      .mark_i              (mark_i),
      .region_busy_o       (region_busy_o),
      .empty_o             (table_empty)
  );

  // Memory port requests and done events
  nhn_mp_mreq u_mreq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .mrd_req_valid_i     (rd_valid),
      .mrd_req_i           (mrd_req_i.req),
      .rd_plain_i          (rd_plain),
      .mwr_req_valid_i     (wr_valid),
      .mwr_req_i           (mwr_req_i),
      .wr_plain_i          (wr_plain),
      .rd_pass_o           (rd_pass),
      .wr_pass_o           (wr_pass),
      .pt_rd_ready_o       (pt_rd_ready),
      .pt_wr_ready_o       (pt_wr_ready),
      .op_i                (op_q),
      .mrd_want_i          (mrd_want),
      .mwr_want_i          (mwr_want),
      .my_rd_take_o        (my_rd_take),
      .my_rd_idx_o         (my_rd_idx),
      .my_wr_take_o        (my_wr_take),
      .my_wr_idx_o         (my_wr_idx),
      .mem_mrd_req_valid_o (mem_mrd_req_valid_o),
      .mem_mrd_req_o       (mem_mrd_req_o),
      .mem_mrd_req_ready_i (mem_mrd_req_ready_i),
      .mem_mwr_req_valid_o (mem_mwr_req_valid_o),
      .mem_mwr_req_o       (mem_mwr_req_o),
      .mem_mwr_req_ready_i (mem_mwr_req_ready_i),
      .rd_owned_i          (rd_owned_q),
      .wr_owned_i          (wr_owned_q),
      .mem_mrd_done_valid_i(mem_mrd_done_valid_i),
      .mem_mrd_done_i      (mem_mrd_done_i),
      .mem_mwr_done_valid_i(mem_mwr_done_valid_i),
      .mem_mwr_done_i      (mem_mwr_done_i),
      .own_rd_done_o       (own_rd_done),
      .own_wr_done_o       (own_wr_done),
      .pt_rd_done_o        (pt_rd_done),
      .pt_wr_done_o        (pt_wr_done)
  );

  // Data MAC reads and writes
  nhn_mp_pick #(
      .N(NumOps)
  ) u_mac_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (mac_want),
      .valid_o (mac_pick_valid),
      .idx_o   (mac_idx),
      .onehot_o(mac_gnt),
      .flag_i  ('0),
      .flag_o  (mac_flag),
      .take_i  (mac_take)
  );

  assign mac_req_valid_o = mac_pick_valid;
  assign mac_req_o = '{
          op: op_q[mac_idx].write ? MacWrite : MacRead,
          line: op_q[mac_idx].line,
          mac: mac_q[mac_idx],
          tag: mp_tag_t'(mac_idx)
      };
  assign mac_take = mac_req_valid_o && mac_req_ready_i;

  // Report done events from registers, ours in cycles that the memory port
  // leaves free. A write done of ours also waits behind the memory port's
  // done of one of our own writes, so that the slot lookup of that done
  // stays off the pick of ours.
  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_rd_done_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rd_done_want),
      .valid_o (rd_done_any),
      .idx_o   (rd_done_idx),
      .onehot_o(rd_done_gnt),
      .flag_i  ('0),
      .flag_o  (rd_done_flag),
      .take_i  (rd_done_take)
  );

  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_wr_done_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (wr_done_want),
      .valid_o (wr_done_any),
      .idx_o   (wr_done_idx),
      .onehot_o(wr_done_gnt),
      .flag_i  ('0),
      .flag_o  (wr_done_flag),
      .take_i  (wr_done_take)
  );

  assign rd_done_take = rd_done_any && !pt_rd_done;
  assign wr_done_take = wr_done_any && !mem_mwr_done_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrd_done_valid_q <= 1'b0;
      mrd_done_q       <= '0;
      mwr_done_valid_q <= 1'b0;
      mwr_done_q       <= '0;
      mrd_done_ctr_q   <= 1'b0;
      mwr_done_ctr_q   <= 1'b0;
      mrd_done_page_q  <= '0;
      mwr_done_page_q  <= '0;
      mwr_done_own_q   <= 1'b0;
      mwr_done_op_q    <= '0;
    end else begin
      mrd_done_valid_q <= pt_rd_done || rd_done_take;
      mwr_done_valid_q <= pt_wr_done || wr_done_take;
      mrd_done_ctr_q   <= rd_done_take && !pt_rd_done && !op_q[rd_done_idx].discard;
      mwr_done_ctr_q   <= wr_done_take && !pt_wr_done && !op_q[wr_done_idx].discard;
      mrd_done_page_q  <= line_page(op_q[rd_done_idx].line);
      mwr_done_page_q  <= line_page(op_q[wr_done_idx].line);
      mwr_done_own_q   <= wr_done_take && !pt_wr_done;
      mwr_done_op_q    <= wr_done_idx;
      if (pt_rd_done) begin
        mrd_done_q <= mem_mrd_done_i;
      end else if (rd_done_take) begin
        mrd_done_q <= '{
            slot: op_q[rd_done_idx].slot,
            err: op_q[rd_done_idx].done_err,
            wfail: op_q[rd_done_idx].done_wfail,
            mp_fail: op_q[rd_done_idx].done_mp_fail
        };
      end
      if (pt_wr_done) begin
        mwr_done_q <= mem_mwr_done_i;
      end else if (wr_done_take) begin
        mwr_done_q <= '{
            slot: op_q[wr_done_idx].slot,
            err: op_q[wr_done_idx].done_err,
            wfail: 1'b0,
            mp_fail: op_q[wr_done_idx].done_mp_fail
        };
      end
    end
  end

  // An operation that held a counter keeps its page busy until its done
  // event has left the register
  assign done_page_busy = (mrd_done_valid_q && mrd_done_ctr_q && mrd_done_page_q == lock_page_i) ||
      (mwr_done_valid_q && mwr_done_ctr_q && mwr_done_page_q == lock_page_i);
  assign lock_page_busy_o = table_page_busy || (lock_page_valid_i && done_page_busy);

  assign mrd_done_valid_o = mrd_done_valid_q;
  assign mrd_done_o = mrd_done_q;
  assign mwr_done_valid_o = mwr_done_valid_q;
  assign mwr_done_o = mwr_done_q;

  // Tell the serializer which of our writes is done, for the page lock
  assign wr_op_done_valid_o = mwr_done_own_q;
  assign wr_op_done_tag_o = mp_tag_t'(mwr_done_op_q);

  // Answer the sequencer and report errors from registers, one of each a
  // cycle
  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_reenc_done_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (reenc_done_want),
      .valid_o (reenc_done_any),
      .idx_o   (reenc_done_idx),
      .onehot_o(reenc_done_gnt),
      .flag_i  ('0),
      .flag_o  (reenc_done_flag),
      .take_i  (reenc_done_any)
  );

  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_err_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (err_want),
      .valid_o (err_any),
      .idx_o   (err_idx),
      .onehot_o(err_gnt),
      .flag_i  ('0),
      .flag_o  (err_flag),
      .take_i  (err_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_done_valid_q <= 1'b0;
      reenc_done_q       <= '0;
      err_valid_q        <= 1'b0;
      err_q              <= '0;
    end else begin
      reenc_done_valid_q <= reenc_done_any;
      err_valid_q        <= err_any;
      if (reenc_done_any) begin
        reenc_done_q <= '{
            slot: op_q[reenc_done_idx].slot,
            fail: op_q[reenc_done_idx].done_mp_fail,
            mismatch: op_q[reenc_done_idx].done_mismatch,
            err: op_q[reenc_done_idx].done_err
        };
      end
      if (err_any) begin
        err_q <= '{
            cls: op_q[err_idx].err_cls,
            addr: op_q[err_idx].line,
            keyid: op_q[err_idx].keyid,
            port: op_q[err_idx].port
        };
      end
    end
  end

  assign reenc_done_valid_o = reenc_done_valid_q;
  assign reenc_done_o = reenc_done_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Line buffer, beats, buffer reads and crypto requests
  nhn_mp_lbuf u_lbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .op_i                (op_q),
      .ctr_i               (ctr_q),
      .mac_i               (mac_q),
      .fetch_want_i        (fetch_want),
      .reenc_enc_want_i    (reenc_enc_want),
      .dec_want_i          (dec_want),
      .dlv_want_i          (dlv_want),
      .rd_owned_i          (rd_owned_q),
      .wr_owned_i          (wr_owned_q),
      .slot_op_i           (slot_op_q),
      .new_ctr_we_i        (reenc_req_valid_i && free_any),
      .new_ctr_idx_i       (free_idx),
      .new_ctr_i           (reenc_req_i.new_ctr),
      .new_ctr_o           (new_ctr),
      .fetch_take_o        (fetch_take),
      .fetch_sel_o         (fetch_sel),
      .cry_take_o          (cry_take),
      .cry_idx_o           (cry_idx),
      .dlv_take_o          (dlv_take),
      .dlv_idx_o           (dlv_idx),
      .mem_mrd_beat_valid_i(mem_mrd_beat_valid_i),
      .mem_mrd_beat_i      (mem_mrd_beat_i),
      .mem_mrd_beat_ready_o(mem_mrd_beat_ready_o),
      .mrd_beat_valid_o    (mrd_beat_valid_o),
      .mrd_beat_o          (mrd_beat_o),
      .mrd_beat_ready_i    (mrd_beat_ready_i),
      .mem_buf_rd_valid_i  (mem_buf_rd_valid_i),
      .mem_buf_rd_i        (mem_buf_rd_i),
      .mem_buf_rd_ready_o  (mem_buf_rd_ready_o),
      .mem_buf_rd_data_o   (mem_buf_rd_data_o),
      .buf_rd_valid_o      (buf_rd_valid_o),
      .buf_rd_o            (buf_rd_o),
      .buf_rd_ready_i      (buf_rd_ready_i),
      .buf_rd_data_i       (buf_rd_data_i),
      .cry_valid_o         (cry_valid_o),
      .cry_o               (cry_o),
      .cry_ready_i         (cry_ready_i),
      .cry_rsp_valid_i     (cry_rsp_valid_i),
      .cry_rsp_op_i        (op_idx_t'(cry_rsp_i.tag)),
      .cry_rsp_data_i      (cry_rsp_i.data),
      .idle_o              (lbuf_idle)
  );

  assign idle_o = table_empty && (ctr_count == '0) && lbuf_idle && (rd_owned_q == '0) &&
      (wr_owned_q == '0) && !mrd_done_valid_q && !mwr_done_valid_q && !reenc_done_valid_q &&
      !err_valid_q;

  // Handshakes with the trackers, the sequencer and the serializer
  `NHN_ASSERT_HANDSHAKE(mrd_req_hold, mrd_req_valid_i, mrd_req_ready_o, mrd_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mwr_req_hold, mwr_req_valid_i, mwr_req_ready_o, mwr_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(reenc_req_hold, reenc_req_valid_i, reenc_req_ready_o, reenc_req_i, clk_i,
                        rst_ni)
  `NHN_ASSERT_HANDSHAKE(ctr_req_hold, ctr_req_valid_o, ctr_req_ready_i, ctr_req_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mac_req_hold, mac_req_valid_o, mac_req_ready_i, mac_req_o, clk_i, rst_ni)
  `NHN_ASSERT(mrd_req_data_space,
              mrd_req_valid_i |-> mrd_req_i.req.addr[AxiAddrW-1:PhysAddrW] == '0, clk_i, rst_ni)
  `NHN_ASSERT(mwr_req_data_space, mwr_req_valid_i |-> mwr_req_i.addr[AxiAddrW-1:PhysAddrW] == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(reenc_region_encrypted,
              reenc_req_valid_i |-> region_mode_i[reenc_region] != ModePlain || reenc_blocked,
              clk_i, rst_ni)

  `NHN_ASSERT(nothing_taken_before_enable,
              !enable_q |-> !mrd_req_ready_o && !mwr_req_ready_o && !reenc_req_ready_o, clk_i,
              rst_ni)
  `NHN_ASSERT_ONEHOT0(one_take, {take_rd, take_wr, take_reenc}, clk_i, rst_ni)

  // A plaintext request never uses a slot that an operation of ours holds
  `NHN_ASSERT(plain_slot_not_ours, (mrd_req_valid_i && rd_pass) |-> !slot_busy[mrd_req_i.req.slot],
              clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(done_one_per_op_rd, {rd_done_take, pt_rd_done}, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(done_one_per_op_wr, {wr_done_take, pt_wr_done}, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(valid_known, {mrd_req_ready_o, mwr_req_ready_o, reenc_req_ready_o,
                                  mem_mrd_req_valid_o, mem_mwr_req_valid_o, mrd_done_valid_o,
                                  mwr_done_valid_o, reenc_done_valid_o, ctr_req_valid_o,
                                  mac_req_valid_o, err_valid_o, lock_page_busy_o}, clk_i, rst_ni)

endmodule
