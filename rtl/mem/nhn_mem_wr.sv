// Memory port write path

`include "nhn_assert.svh"

module nhn_mem_wr
  import nhn_pkg::*;
  import nhn_mem_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,
    // Tracker writes, data read from the data buffer
    input  logic        mwr_req_valid_i,
    input  mem_req_t    mwr_req_i,
    output logic        mwr_req_ready_o,
    output logic        buf_rd_valid_o,
    output buf_rd_req_t buf_rd_o,
    input  logic        buf_rd_ready_i,
    input  beat_t       buf_rd_data_i,
    output logic        mwr_done_valid_o,
    output mem_done_t   mwr_done_o,
    // Metadata writes, data read from the MSHR that holds the line
    input  logic        md_wr_req_valid_i,
    input  mem_req_t    md_wr_req_i,
    output logic        md_wr_req_ready_o,
    output logic        md_buf_rd_valid_o,
    output buf_rd_req_t md_buf_rd_o,
    input  beat_t       md_buf_rd_data_i,
    output logic        md_wr_done_valid_o,
    output mem_done_t   md_wr_done_o,
    // Address, write data and response channels
    output logic        aw_valid_o,
    output mem_ax_t     aw_o,
    input  logic        aw_ready_i,
    output logic        w_valid_o,
    output mem_w_t      w_o,
    input  logic        w_ready_i,
    input  logic        b_valid_i,
    input  mem_b_t      b_i,
    output logic        b_ready_o,
    // Status
    output logic        idle_o
);

  localparam int unsigned NumRequesters = 2;
  localparam int unsigned ReqTrk = 0;
  localparam int unsigned ReqMd = 1;
  localparam int unsigned CmdCountW = $clog2(CmdQueueDepth + 1);
  localparam int unsigned AxCountW = $clog2(AddrQueueDepth + 1);
  localparam int unsigned WCountW = $clog2(WQueueDepth + 1);
  localparam int unsigned BCountW = $clog2(RespQueueDepth + 1);

  // Request arbitration
  logic         [NumRequesters-1:0] req_valid;
  logic         [NumRequesters-1:0] req_gnt;
  logic                             req_gnt_idx;
  logic                             req_any;
  logic                             req_take;
  mem_owner_e                       req_owner;
  trk_idx_t                         req_slot;
  axi_line_t                        req_line;

  // ID pool and per-ID table
  axi_id_mask_t                     free_q;
  axi_id_mask_t                     retry_q;
  axi_id_mask_t                     retried_q;
  axi_id_mask_t                     free_d;
  axi_id_mask_t                     retry_d;
  logic                             take_ok_q;
  mem_owner_t                       owner_q          [NumAxiIds];
  axi_line_t                        line_q           [NumAxiIds];
  axi_id_t                          alloc_id;
  axi_id_t                          retry_id;
  axi_id_mask_t                     alloc_onehot;
  axi_id_mask_t                     retry_onehot;
  logic                             id_avail;
  logic                             retry_valid;
  axi_id_mask_t                     alloc_mask;
  axi_id_mask_t                     retry_issue_mask;
  axi_id_mask_t                     b_mask;

  // Command queue
  logic                             cmd_push_valid;
  logic                             cmd_push_ready;
  logic                             cmd_push;
  mem_wcmd_t                        cmd_push_data;
  logic                             cmd_valid;
  mem_wcmd_t                        cmd;
  logic                             cmd_pop;
  logic         [    CmdCountW-1:0] cmd_count;

  // Beat sequencer on the command at the queue head
  logic                             cur_beat_q;
  logic                             w_room;
  logic                             beat_go;
  logic                             beat_fire;
  logic                             cur_end;

  // Beat data one cycle after its read
  logic                             pend_valid_q;
  mem_owner_e                       pend_owner_q;
  logic                             pend_last_q;
  mem_w_t                           w_push_data;
  logic                             w_push_ready;
  logic         [      WCountW-1:0] w_count;

  // Address queue
  logic                             aw_push;
  logic                             aw_push_ready;
  mem_ax_t                          aw_push_data;
  logic         [     AxCountW-1:0] aw_count;

  // Write responses
  logic                             b_head_valid;
  mem_b_owned_t                     b_push_data;
  mem_b_owned_t                     b_head;
  logic                             b_push_ready;
  logic         [      BCountW-1:0] b_count;
  logic                             b_retry;
  logic                             b_done;

  // Pick tracker or metadata in turn
  assign req_valid = {md_wr_req_valid_i, mwr_req_valid_i};

  nhn_rr_arb #(
      .N(NumRequesters)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid),
      .advance_i(req_take),
      .gnt_o    (req_gnt),
      .gnt_idx_o(req_gnt_idx),
      .valid_o  (req_any)
  );

  // Choose IDs
  nhn_prio_enc #(
      .N(NumAxiIds)
  ) u_free_pick (
      .req_i   (free_q),
      .onehot_o(alloc_onehot),
      .idx_o   (alloc_id),
      .valid_o (id_avail)
  );

  nhn_prio_enc #(
      .N(NumAxiIds)
  ) u_retry_pick (
      .req_i   (retry_q),
      .onehot_o(retry_onehot),
      .idx_o   (retry_id),
      .valid_o (retry_valid)
  );

  // A new request needs an ID and waits while a retry is queued. Both are
  // known a cycle ahead, so the ready outputs come almost straight from flops.
  assign req_take = enable_i && req_any && take_ok_q && cmd_push_ready;
  assign mwr_req_ready_o = enable_i && req_gnt[ReqTrk] && take_ok_q && cmd_push_ready;
  assign md_wr_req_ready_o = enable_i && req_gnt[ReqMd] && take_ok_q && cmd_push_ready;

  always_comb begin
    if (req_gnt_idx == 1'(ReqMd)) begin
      req_owner = OwnerMd;
      req_slot  = md_wr_req_i.slot;
      req_line  = md_wr_req_i.addr[AxiAddrW-1:LineOffsetW];
    end else begin
      req_owner = OwnerTrk;
      req_slot  = mwr_req_i.slot;
      req_line  = mwr_req_i.addr[AxiAddrW-1:LineOffsetW];
    end
  end

  // Queue new writes and retries
  assign cmd_push_valid = retry_valid || (enable_i && req_any && id_avail);
  assign cmd_push       = cmd_push_valid && cmd_push_ready;

  always_comb begin
    if (retry_valid) begin
      cmd_push_data = '{
          id: retry_id,
          owner: owner_q[retry_id].owner,
          slot: owner_q[retry_id].slot,
          line: line_q[retry_id]
      };
    end else begin
      cmd_push_data = '{id: alloc_id, owner: req_owner, slot: req_slot, line: req_line};
    end
  end

  nhn_fifo #(
      .Width($bits(mem_wcmd_t)),
      .Depth(CmdQueueDepth)
  ) u_cmd_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_push_valid),
      .push_data_i (cmd_push_data),
      .push_ready_o(cmd_push_ready),
      .pop_valid_o (cmd_valid),
      .pop_data_o  (cmd),
      .pop_ready_i (cmd_pop),
      .count_o     (cmd_count)
  );

  // Read the beats of the command at the queue head, one per cycle while the
  // W queue has room for their data
  assign w_room = (32'(w_count) + 32'(pend_valid_q)) < WQueueDepth;
  assign beat_go = cmd_valid && w_room && (cur_beat_q || aw_push_ready);
  assign buf_rd_valid_o = beat_go && (cmd.owner == OwnerTrk);
  assign buf_rd_o = '{slot: cmd.slot, beat: cur_beat_q};

  // The MSHR keeps a metadata line until its write response, so a retry
  // reads it again from there
  assign md_buf_rd_valid_o = beat_fire && (cmd.owner == OwnerMd);
  assign md_buf_rd_o = '{slot: cmd.slot, beat: cur_beat_q};
  assign beat_fire = beat_go && ((cmd.owner == OwnerMd) || buf_rd_ready_i);
  assign cur_end = beat_fire && cur_beat_q;
  assign cmd_pop = cur_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_beat_q <= 1'b0;
    end else if (beat_fire) begin
      cur_beat_q <= !cur_beat_q;
    end
  end

  // Send the address with the first beat
  assign aw_push      = beat_fire && !cur_beat_q;
  assign aw_push_data = '{id: cmd.id, line: cmd.line};

  nhn_fifo #(
      .Width($bits(mem_ax_t)),
      .Depth(AddrQueueDepth)
  ) u_aw_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_push),
      .push_data_i (aw_push_data),
      .push_ready_o(aw_push_ready),
      .pop_valid_o (aw_valid_o),
      .pop_data_o  (aw_o),
      .pop_ready_i (aw_ready_i),
      .count_o     (aw_count)
  );

  // Capture the beat a cycle after its read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_owner_q <= OwnerTrk;
      pend_last_q  <= 1'b0;
    end else begin
      pend_valid_q <= beat_fire;
      if (beat_fire) begin
        pend_owner_q <= cmd.owner;
        pend_last_q  <= cur_beat_q;
      end
    end
  end

  always_comb begin
    w_push_data.last = pend_last_q;
    if (pend_owner_q == OwnerTrk) begin
      w_push_data.data = buf_rd_data_i;
    end else begin
      w_push_data.data = md_buf_rd_data_i;
    end
  end

  nhn_fifo #(
      .Width($bits(mem_w_t)),
      .Depth(WQueueDepth)
  ) u_w_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pend_valid_q),
      .push_data_i (w_push_data),
      .push_ready_o(w_push_ready),
      .pop_valid_o (w_valid_o),
      .pop_data_o  (w_o),
      .pop_ready_i (w_ready_i),
      .count_o     (w_count)
  );

  // Register write responses with their owner and whether they retry. The
  // owner and retry flag of an ID hold while its write is outstanding, so
  // they are looked up as the response enters and the done events leave
  // from the queue head.
  assign b_ready_o = enable_i && b_push_ready;
  assign b_push_data = '{
          id: b_i.id,
          owner: owner_q[b_i.id],
          err: b_i.resp[AxiRespErrBit],
          retry: b_i.resp[AxiRespErrBit] && !retried_q[b_i.id]
      };

  nhn_fifo #(
      .Width($bits(mem_b_owned_t)),
      .Depth(RespQueueDepth)
  ) u_b_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(b_valid_i && enable_i),
      .push_data_i (b_push_data),
      .push_ready_o(b_push_ready),
      .pop_valid_o (b_head_valid),
      .pop_data_o  (b_head),
      .pop_ready_i (1'b1),
      .count_o     (b_count)
  );

  // Finish or retry on the response
  assign b_retry          = b_head_valid && b_head.retry;
  assign b_done           = b_head_valid && !b_head.retry;

  assign alloc_mask       = req_take ? alloc_onehot : '0;
  assign retry_issue_mask = (cmd_push && retry_valid) ? retry_onehot : '0;
  assign b_mask           = b_head_valid ? axi_id_mask_t'(1) << b_head.id : '0;

  // Update the ID pool
  assign free_d           = (free_q & ~alloc_mask) | (b_done ? b_mask : '0);
  assign retry_d          = (retry_q & ~retry_issue_mask) | (b_retry ? b_mask : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= '1;
      retry_q   <= '0;
      retried_q <= '0;
      take_ok_q <= 1'b0;
    end else begin
      free_q    <= free_d;
      retry_q   <= retry_d;
      retried_q <= (retried_q & ~alloc_mask) | (b_retry ? b_mask : '0);
      take_ok_q <= (free_d != '0) && (retry_d == '0);
    end
  end

  // Record the owner of a new ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumAxiIds; i++) begin
        owner_q[i] <= '{owner: OwnerTrk, slot: '0};
      end
    end else if (req_take) begin
      owner_q[alloc_id] <= '{owner: req_owner, slot: req_slot};
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      line_q[alloc_id] <= req_line;
    end
  end

  // Signal completions from the response queue head
  assign mwr_done_valid_o = b_done && (b_head.owner.owner == OwnerTrk);
  assign mwr_done_o = '{slot: b_head.owner.slot, err: b_head.err, wfail: 1'b0, mp_fail: 1'b0};
  assign md_wr_done_valid_o = b_done && (b_head.owner.owner == OwnerMd);
  assign md_wr_done_o = '{slot: b_head.owner.slot, err: b_head.err, wfail: 1'b0, mp_fail: 1'b0};

  assign idle_o = (&free_q) && (cmd_count == '0) && (aw_count == '0) && (w_count == '0) &&
                  (b_count == '0) && !pend_valid_q;

  // Requester handshakes and addresses
  `NHN_ASSERT_HANDSHAKE(mwr_req_stable, mwr_req_valid_i, mwr_req_ready_o, mwr_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(md_wr_req_stable, md_wr_req_valid_i, md_wr_req_ready_o, md_wr_req_i, clk_i,
                        rst_ni)
  `NHN_ASSERT(mwr_req_line_aligned, mwr_req_valid_i |-> mwr_req_i.addr[LineOffsetW-1:0] == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(mwr_req_data_space, mwr_req_valid_i |-> mwr_req_i.addr[AxiAddrW-1:PhysAddrW] == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(md_wr_req_line_aligned,
              md_wr_req_valid_i |-> md_wr_req_i.addr[LineOffsetW-1:0] == '0, clk_i, rst_ni)
  `NHN_ASSERT(md_wr_slot_is_mshr, md_wr_req_valid_i |-> 32'(md_wr_req_i.slot) < NumMdMshrs, clk_i,
              rst_ni)

  // Data buffer reads hold until taken
  `NHN_ASSERT_HANDSHAKE(buf_rd_stable, buf_rd_valid_o, buf_rd_ready_i, buf_rd_o, clk_i, rst_ni)

  // Pool and queue consistency
  `NHN_ASSERT(b_has_owner, b_head_valid |-> !free_q[b_head.id] && !retry_q[b_head.id], clk_i,
              rst_ni)
  `NHN_ASSERT(retry_not_free, (retry_q & free_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(take_ok_current, enable_i |-> take_ok_q == (id_avail && !retry_valid), clk_i, rst_ni)
  `NHN_ASSERT(w_queue_has_room, pend_valid_q |-> w_push_ready, clk_i, rst_ni)
  `NHN_ASSERT(b_owner_current, b_head_valid |-> b_head.owner == owner_q[b_head.id], clk_i, rst_ni)
  `NHN_ASSERT(b_beats_done, b_head_valid |-> !cmd_valid || cmd.id != b_head.id, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(done_known, {mwr_done_valid_o, md_wr_done_valid_o}, clk_i, rst_ni)

endmodule
