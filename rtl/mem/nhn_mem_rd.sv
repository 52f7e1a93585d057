// Memory port read path

`include "nhn_assert.svh"

module nhn_mem_rd
  import nhn_pkg::*;
  import nhn_mem_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         enable_i,
    // Tracker reads
    input  logic         mrd_req_valid_i,
    input  mem_req_t     mrd_req_i,
    output logic         mrd_req_ready_o,
    output logic         mrd_beat_valid_o,
    output mem_rd_beat_t mrd_beat_o,
    input  logic         mrd_beat_ready_i,
    output logic         mrd_done_valid_o,
    output mem_done_t    mrd_done_o,
    // Metadata reads
    input  logic         md_rd_req_valid_i,
    input  mem_req_t     md_rd_req_i,
    output logic         md_rd_req_ready_o,
    output logic         md_rd_beat_valid_o,
    output mem_rd_beat_t md_rd_beat_o,
    output logic         md_rd_done_valid_o,
    output mem_done_t    md_rd_done_o,
    // Address and read data channels
    output logic         ar_valid_o,
    output mem_ax_t      ar_o,
    input  logic         ar_ready_i,
    input  logic         r_valid_i,
    input  mem_r_t       r_i,
    output logic         r_ready_o,
    // Status
    output logic         idle_o
);

  localparam int unsigned NumRequesters = 2;
  localparam int unsigned ReqTrk = 0;
  localparam int unsigned ReqMd = 1;
  localparam int unsigned AxCountW = $clog2(AddrQueueDepth + 1);
  localparam int unsigned RCountW = $clog2(RespQueueDepth + 1);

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
  axi_id_mask_t                     err_q;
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

  // Address queue
  logic                             ar_push_valid;
  logic                             ar_push_ready;
  mem_ax_t                          ar_push_data;
  logic                             issue_retry;
  logic         [     AxCountW-1:0] ar_count;

  // Read data
  logic                             r_head_valid;
  mem_r_owned_t                     r_push_data;
  mem_r_owned_t                     r_head;
  logic                             r_push_ready;
  logic         [      RCountW-1:0] r_count;
  mem_owner_t                       r_owner;
  logic                             r_beat;
  logic                             r_err;
  logic                             r_line_err;
  logic                             r_pop;
  logic                             r_last;
  logic                             r_retry;
  logic                             r_done;
  axi_id_mask_t                     r_mask;

  // Completions
  logic                             trk_done_valid_q;
  mem_done_t                        trk_done_q;
  logic                             md_done_valid_q;
  mem_done_t                        md_done_q;

  // Pick tracker or metadata in turn
  assign req_valid = {md_rd_req_valid_i, mrd_req_valid_i};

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

  // A new request takes an ID and goes straight into the address queue. It
  // waits while a retry is queued. Both are known a cycle ahead, so the
  // ready outputs come almost straight from flops.
  assign req_take = enable_i && req_any && take_ok_q && ar_push_ready;
  assign mrd_req_ready_o = enable_i && req_gnt[ReqTrk] && take_ok_q && ar_push_ready;
  assign md_rd_req_ready_o = enable_i && req_gnt[ReqMd] && take_ok_q && ar_push_ready;

  always_comb begin
    if (req_gnt_idx == 1'(ReqMd)) begin
      req_owner = OwnerMd;
      req_slot  = md_rd_req_i.slot;
      req_line  = md_rd_req_i.addr[AxiAddrW-1:LineOffsetW];
    end else begin
      req_owner = OwnerTrk;
      req_slot  = mrd_req_i.slot;
      req_line  = mrd_req_i.addr[AxiAddrW-1:LineOffsetW];
    end
  end

  // Retries go first
  assign issue_retry   = retry_valid && ar_push_ready;
  assign ar_push_valid = retry_valid || req_take;

  always_comb begin
    if (retry_valid) begin
      ar_push_data = '{id: retry_id, line: line_q[retry_id]};
    end else begin
      ar_push_data = '{id: alloc_id, line: req_line};
    end
  end

  nhn_fifo #(
      .Width($bits(mem_ax_t)),
      .Depth(AddrQueueDepth)
  ) u_ar_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_push_valid),
      .push_data_i (ar_push_data),
      .push_ready_o(ar_push_ready),
      .pop_valid_o (ar_valid_o),
      .pop_data_o  (ar_o),
      .pop_ready_i (ar_ready_i),
      .count_o     (ar_count)
  );

  // Register read beats with their owner. The owner of an ID is written
  // before its AR is issued, so it is settled when a beat arrives.
  assign r_ready_o = enable_i && r_push_ready;
  assign r_push_data = '{
          id: r_i.id,
          owner: owner_q[r_i.id],
          resp: r_i.resp,
          last: r_i.last,
          data: r_i.data
      };

  nhn_fifo #(
      .Width($bits(mem_r_owned_t)),
      .Depth(RespQueueDepth)
  ) u_r_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_valid_i && enable_i),
      .push_data_i (r_push_data),
      .push_ready_o(r_push_ready),
      .pop_valid_o (r_head_valid),
      .pop_data_o  (r_head),
      .pop_ready_i (r_pop),
      .count_o     (r_count)
  );

  // Steer each beat by its ID
  assign r_owner            = r_head.owner;
  assign r_beat             = r_head.last;
  assign r_err              = r_head.resp[AxiRespErrBit];

  assign mrd_beat_valid_o   = r_head_valid && (r_owner.owner == OwnerTrk);
  assign mrd_beat_o         = '{slot: r_owner.slot, beat: r_beat, data: r_head.data};
  assign md_rd_beat_valid_o = r_head_valid && (r_owner.owner == OwnerMd);
  assign md_rd_beat_o       = '{slot: r_owner.slot, beat: r_beat, data: r_head.data};

  assign r_pop              = r_head_valid && ((r_owner.owner == OwnerMd) || mrd_beat_ready_i);

  // Finish or retry after the second beat
  assign r_line_err         = err_q[r_head.id] || r_err;
  assign r_last             = r_pop && r_beat;
  assign r_retry            = r_last && r_line_err && !retried_q[r_head.id];
  assign r_done             = r_last && !r_retry;

  assign alloc_mask         = req_take ? alloc_onehot : '0;
  assign retry_issue_mask   = issue_retry ? retry_onehot : '0;
  assign r_mask             = r_pop ? axi_id_mask_t'(1) << r_head.id : '0;

  // Update the ID pool
  assign free_d             = (free_q & ~alloc_mask) | (r_done ? r_mask : '0);
  assign retry_d            = (retry_q & ~retry_issue_mask) | (r_retry ? r_mask : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= '1;
      retry_q   <= '0;
      retried_q <= '0;
      err_q     <= '0;
      take_ok_q <= 1'b0;
    end else begin
      free_q    <= free_d;
      retry_q   <= retry_d;
      take_ok_q <= (free_d != '0) && (retry_d == '0);
      retried_q <= (retried_q & ~alloc_mask) | (r_retry ? r_mask : '0);
      if (r_last) begin
        err_q <= err_q & ~r_mask;
      end else if (r_pop && r_err) begin
        err_q <= err_q | r_mask;
      end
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

  // Signal completions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_done_valid_q <= 1'b0;
      trk_done_q       <= '0;
      md_done_valid_q  <= 1'b0;
      md_done_q        <= '0;
    end else begin
      trk_done_valid_q <= r_done && (r_owner.owner == OwnerTrk);
      md_done_valid_q  <= r_done && (r_owner.owner == OwnerMd);
      if (r_done && (r_owner.owner == OwnerTrk)) begin
        trk_done_q <= '{slot: r_owner.slot, err: r_line_err, wfail: 1'b0, mp_fail: 1'b0};
      end
      if (r_done && (r_owner.owner == OwnerMd)) begin
        md_done_q <= '{slot: r_owner.slot, err: r_line_err, wfail: 1'b0, mp_fail: 1'b0};
      end
    end
  end

  assign mrd_done_valid_o = trk_done_valid_q;
  assign mrd_done_o = trk_done_q;
  assign md_rd_done_valid_o = md_done_valid_q;
  assign md_rd_done_o = md_done_q;

  assign idle_o = (&free_q) && (r_count == '0) && (ar_count == '0) &&
                  !trk_done_valid_q && !md_done_valid_q;

  // Requester handshakes and addresses
  `NHN_ASSERT_HANDSHAKE(mrd_req_stable, mrd_req_valid_i, mrd_req_ready_o, mrd_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(md_rd_req_stable, md_rd_req_valid_i, md_rd_req_ready_o, md_rd_req_i, clk_i,
                        rst_ni)
  `NHN_ASSERT(mrd_req_line_aligned, mrd_req_valid_i |-> mrd_req_i.addr[LineOffsetW-1:0] == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(mrd_req_data_space, mrd_req_valid_i |-> mrd_req_i.addr[AxiAddrW-1:PhysAddrW] == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(md_rd_req_line_aligned,
              md_rd_req_valid_i |-> md_rd_req_i.addr[LineOffsetW-1:0] == '0, clk_i, rst_ni)

  // Beats to the trackers hold until taken
  `NHN_ASSERT_HANDSHAKE(mrd_beat_stable, mrd_beat_valid_o, mrd_beat_ready_i, mrd_beat_o, clk_i,
                        rst_ni)

  // Pool consistency
  `NHN_ASSERT(r_beat_has_owner, r_head_valid |-> !free_q[r_head.id] && !retry_q[r_head.id], clk_i,
              rst_ni)
  `NHN_ASSERT(alloc_id_clean, req_take |-> !err_q[alloc_id], clk_i, rst_ni)
  `NHN_ASSERT(take_ok_current, enable_i |-> take_ok_q == (id_avail && !retry_valid), clk_i, rst_ni)
  `NHN_ASSERT(r_owner_current, r_head_valid |-> r_head.owner == owner_q[r_head.id], clk_i, rst_ni)
  `NHN_ASSERT(retry_not_free, (retry_q & free_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(done_known, {trk_done_valid_q, md_done_valid_q}, clk_i, rst_ni)

endmodule
