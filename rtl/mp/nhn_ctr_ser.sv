// Counter serializer

`include "nhn_assert.svh"

module nhn_ctr_ser
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Counter and data MAC requests from the data path
    input  logic                         ctr_req_valid_i,
    input  ctr_req_t                     ctr_req_i,
    output logic                         ctr_req_ready_o,
    output logic                         ctr_rsp_valid_o,
    output ctr_rsp_t                     ctr_rsp_o,
    input  logic                         mac_req_valid_i,
    input  mac_req_t                     mac_req_i,
    output logic                         mac_req_ready_o,
    output logic                         mac_rsp_valid_o,
    output mac_rsp_t                     mac_rsp_o,
    // Region epochs
    input  epoch_t      [NumRegions-1:0] epoch_i,
    // Metadata client port
    output logic                         md_req_valid_o,
    output md_req_t                      md_req_o,
    input  logic                         md_req_ready_i,
    input  logic                         md_rsp_valid_i,
    input  md_rsp_t                      md_rsp_i,
    // Page lock
    output logic                         page_lock_valid_o,
    output page_addr_t                   page_lock_page_o,
    // Sequencer trackers from the supply
    input  logic                         seq_avail_i,
    input  trk_idx_t                     seq_idx_i,
    output logic                         seq_take_o,
    output trk_mask_t                    seq_release_o,
    output logic                         seq_active_o,
    // Re-encryption line operations of the data path
    input  logic                         lock_page_busy_i,
    output logic                         reenc_req_valid_o,
    output reenc_req_t                   reenc_req_o,
    input  logic                         reenc_req_ready_i,
    input  logic                         reenc_done_valid_i,
    input  reenc_done_t                  reenc_done_i,
    // Write done events of the data path, by operation
    input  logic                         write_done_valid_i,
    input  mp_tag_t                      write_done_tag_i,
    // Poison marks and MAC mismatch checks into the pipeline
    output logic                         mark_valid_o,
    output line_mark_t                   mark_o,
    input  logic                         mark_ready_i,
    input  logic                         mark_done_i,
    output logic                         reenc_event_o,
    // Status
    output logic                         idle_o
);

  import nhn_mp_data_pkg::*;
  import nhn_ser_pkg::*;

  localparam int unsigned MdCountW = $clog2(MdQueueDepth + 1);
  localparam int unsigned SrcIdxW = (NumSerSources > 1) ? $clog2(NumSerSources) : 1;

  typedef enum logic [1:0] {
    CtrFromPort  = 2'd0,
    CtrFromPark  = 2'd1,
    CtrFromDefer = 2'd2
  } ctr_src_e;

  logic                              enable_q;

  // Operations in flight by metadata tag
  ser_tag_mask_t                     busy_q;
  ser_tag_mask_t                     alloc_mask;
  ser_tag_mask_t                     free_mask;
  ser_kind_e                         kind_q            [NumSerTags];
  mp_tag_t                           up_tag_q          [NumSerTags];
  line_addr_t                        line_q            [NumSerTags];
  keyid_t                            keyid_q           [NumSerTags];
  port_idx_t                         port_q            [NumSerTags];
  ser_tag_mask_t                     intern_q;
  logic                              free_any;
  ser_tag_mask_t                     free_onehot;
  md_tag_t                           free_tag;

  // Counter requests: the data path, parked requests and deferred increments
  ctr_src_e                          ctr_sel;
  ctr_src_e                          ctr_sel_q;
  logic                              ctr_valid;
  ctr_req_t                          ctr_op;
  logic                              port_held;
  logic                              port_park;
  logic                              park_go;
  ctr_req_t                          park_req;
  logic                              defer_go;
  md_tag_t                           defer_tag;
  logic                              defer_load;
  md_tag_t                           defer_look_tag;
  ctr_req_t                          defer_req_q;
  logic                              defer_push;
  logic                              defer_issue;
  logic                              ctr_issue;
  logic                              hot_wait;

  // Requesters
  logic          [NumSerSources-1:0] src_valid;
  ser_op_t       [NumSerSources-1:0] src_op;
  logic          [      SrcIdxW-1:0] src_idx;
  logic                              src_any;

  // The arbiter's index is used, its one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NumSerSources-1:0] src_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request picked this cycle. An increment sends its key ID update first and
  // then holds the arbiter until the increment itself has gone.
  logic                              kid_sent_q;
  logic          [      SrcIdxW-1:0] pick_src;
  logic                              pick_valid;
  ser_op_t                           pick_op;
  port_idx_t                         pick_port;
  logic                              need_kid;
  ser_op_t                           kid_op;

  // Metadata requests
  logic                              int_valid;
  md_req_t                           int_req;
  logic                              issue_kid;
  logic                              issue_new;
  logic                              issue_int;
  logic                              issue_room;
  logic                              mdq_push;
  logic                              mdq_push_ready;
  md_req_t                           mdq_data;
  logic          [     MdCountW-1:0] mdq_count;

  // Metadata responses, registered before their decode
  logic                              rsp_valid_q;
  md_rsp_t                           rsp_q;
  md_tag_t                           rsp_tag;
  ser_kind_e                         rsp_kind;
  ser_kind_e                         rsp_kind_q;
  line_addr_t                        rsp_line_q;
  keyid_t                            rsp_keyid_q;
  port_idx_t                         rsp_port_q;
  mp_tag_t                           rsp_up_tag_q;
  logic                              rsp_intern;
  logic                              rsp_ctr;
  logic                              rsp_mac;
  logic                              rsp_rekey;
  minor_t                            rsp_minor;

  // Issued operation on its way into the tag tables
  logic                              tab_valid_q;
  md_tag_t                           tab_tag_q;
  ser_kind_e                         tab_kind_q;
  logic                              tab_intern_q;
  md_tag_t                           tab_pair_q;
  mp_tag_t                           tab_up_tag_q;
  line_addr_t                        tab_line_q;
  keyid_t                            tab_keyid_q;
  port_idx_t                         tab_port_q;

  // Pairs of a key ID update and its increment. The key ID tag stays busy
  // until the increment is answered, so the pair can be found by tag.
  md_tag_t                           kid_tag_q;
  md_tag_t                           kid_of_q          [NumSerTags];
  ser_tag_mask_t                     kid_fail_q;
  logic                              rsp_kid;
  logic                              rsp_incr;
  md_tag_t                           rsp_pair_q;

  // Counter answers
  logic                              answer_valid;
  ser_answer_t                       answer;
  logic                              answer_plain;
  logic                              lock_answer_valid;
  ctr_rsp_t                          lock_answer;
  logic                              lock_idle;
  logic                              ctr_rsp_valid_q;
  ctr_rsp_t                          ctr_rsp_q;
  logic                              mac_rsp_valid_q;
  mac_rsp_t                          mac_rsp_q;

  // Take nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Choose the counter request: parked requests of the page just unlocked
  // first, then deferred increments one at a time, then the data path. A
  // request of the data path on the locked page is held or parked instead.
  always_comb begin
    if (kid_sent_q) ctr_sel = ctr_sel_q;
    else if (park_go) ctr_sel = CtrFromPark;
    else if (defer_go) ctr_sel = CtrFromDefer;
    else ctr_sel = CtrFromPort;
  end

  always_comb begin
    case (ctr_sel)
      CtrFromPark: begin
        ctr_valid = 1'b1;
        ctr_op    = park_req;
      end
      CtrFromDefer: begin
        ctr_valid = 1'b1;
        ctr_op    = defer_req_q;
      end
      default: begin
        ctr_valid = ctr_req_valid_i && !port_held;
        ctr_op    = ctr_req_i;
      end
    endcase
  end

  // Gather the requests of each source. An increment that must wait for an
  // increment of its page leaves the arbiter to the MAC requests.
  assign src_valid[SerSrcCtr] = ctr_valid && !hot_wait;
  assign src_op[SerSrcCtr] = '{
          kind: (ctr_op.op == CtrIncr) ? SerCtrIncr : SerCtrRead,
          up_tag: ctr_op.tag,
          line: ctr_op.line,
          keyid: ctr_op.keyid,
          value: '0
      };
  assign src_valid[SerSrcMac] = mac_req_valid_i;
  assign src_op[SerSrcMac] = '{
          kind: (mac_req_i.op == MacWrite) ? SerMacWrite : SerMacRead,
          up_tag: mac_req_i.tag,
          line: mac_req_i.line,
          keyid: '0,
          value: mac_req_i.mac
      };

  nhn_rr_arb #(
      .N(NumSerSources)
  ) u_src_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_valid),
      .advance_i(issue_new && (pick_src == src_idx)),
      .gnt_o    (src_gnt),
      .gnt_idx_o(src_idx),
      .valid_o  (src_any)
  );

  // Take the lowest free tag
  nhn_prio_enc #(
      .N(NumSerTags)
  ) u_free_pick (
      .req_i   (~busy_q),
      .onehot_o(free_onehot),
      .idx_o   (free_tag),
      .valid_o (free_any)
  );

  // Send the lock's own metadata operations ahead of every other request.
  // Send the key ID update of an increment ahead of the increment. The key ID
  // line is checked against its leaf's version, so it must be read before the
  // increment raises that version. Each goes out with its own tag, and
  // requests of one source keep their order.
  assign issue_int = enable_q && int_valid && !kid_sent_q && free_any && mdq_push_ready;

  assign pick_src = kid_sent_q ? SrcIdxW'(SerSrcCtr) : src_idx;
  assign pick_valid = kid_sent_q ? ctr_valid : src_any;
  assign pick_op = src_op[pick_src];
  assign pick_port = (pick_src == SrcIdxW'(SerSrcCtr)) ? ctr_op.port : '0;
  assign need_kid = pick_valid && (pick_op.kind == SerCtrIncr) && !kid_sent_q;
  assign kid_op = '{
          kind: SerSetKeyId,
          up_tag: pick_op.up_tag,
          line: pick_op.line,
          keyid: pick_op.keyid,
          value: '0
      };
  assign issue_kid = enable_q && !issue_int && need_kid && free_any && mdq_push_ready;
  assign issue_new = enable_q && !issue_int && pick_valid && !need_kid && free_any &&
      mdq_push_ready;
  assign mdq_push = issue_int || issue_kid || issue_new;

  always_comb begin
    if (issue_int) mdq_data = int_req;
    else if (issue_kid) mdq_data = ser_md_req(kid_op, free_tag);
    else mdq_data = ser_md_req(pick_op, free_tag);
  end

  // Decide each source's issue from the arbiter and its own request, not
  // through the picked operation, to keep the ready outputs short
  assign issue_room = enable_q && !issue_int && free_any && mdq_push_ready;
  assign ctr_issue = issue_room && (kid_sent_q ? ctr_valid :
      src_any && src_idx == SrcIdxW'(SerSrcCtr) && ctr_op.op != CtrIncr);
  assign ctr_req_ready_o = port_park || ctr_issue && ctr_sel == CtrFromPort;
  assign mac_req_ready_o = issue_room && !kid_sent_q && src_any && src_idx == SrcIdxW'(SerSrcMac);

  nhn_fifo #(
      .Width($bits(md_req_t)),
      .Depth(MdQueueDepth)
  ) u_md_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(mdq_push),
      .push_data_i (mdq_data),
      .push_ready_o(mdq_push_ready),
      .pop_valid_o (md_req_valid_o),
      .pop_data_o  (md_req_o),
      .pop_ready_i (md_req_ready_i),
      .count_o     (mdq_count)
  );

  // Register each metadata response. Its decode feeds the page lock and the
  // hot pages, too long a path to start at a port. The kind and the wide
  // fields of its operation are read from the tag tables on arrival, so that
  // the decode starts from flops. A tag's tables do not change while it is
  // busy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= md_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (md_rsp_valid_i) begin
      rsp_q        <= md_rsp_i;
      rsp_kind_q   <= kind_q[md_rsp_i.tag];
      rsp_line_q   <= line_q[md_rsp_i.tag];
      rsp_keyid_q  <= keyid_q[md_rsp_i.tag];
      rsp_port_q   <= port_q[md_rsp_i.tag];
      rsp_up_tag_q <= up_tag_q[md_rsp_i.tag];
      rsp_pair_q   <= kid_of_q[md_rsp_i.tag];
    end
  end

  // Look up the operation of a response
  assign rsp_tag = rsp_q.tag;
  assign rsp_kind = rsp_kind_q;
  assign rsp_intern = rsp_valid_q && intern_q[rsp_tag];
  assign rsp_ctr = rsp_valid_q && !intern_q[rsp_tag] &&
      (rsp_kind == SerCtrRead || rsp_kind == SerCtrIncr);
  assign rsp_kid = rsp_valid_q && !intern_q[rsp_tag] && (rsp_kind == SerSetKeyId);
  assign rsp_incr = rsp_valid_q && !intern_q[rsp_tag] && (rsp_kind == SerCtrIncr);
  assign rsp_mac = rsp_valid_q && !intern_q[rsp_tag] &&
      (rsp_kind == SerMacRead || rsp_kind == SerMacWrite);
  assign rsp_minor = leaf_minor(rsp_q.data, line_in_page(rsp_line_q));

  // The metadata answers an increment only after its key ID update, so the
  // increment's answer carries the outcome of both. Fail it when the update
  // failed, because a key ID line that fails its check must fail the write
  // that needed it.
  always_comb begin
    answer_valid    = rsp_ctr;
    answer.tag      = rsp_tag;
    answer.incr     = rsp_kind == SerCtrIncr;
    answer.line     = rsp_line_q;
    answer.keyid    = rsp_keyid_q;
    answer.port     = rsp_port_q;
    answer.up_tag   = rsp_up_tag_q;
    answer.major    = leaf_major(rsp_q.data);
    answer.minor    = rsp_minor;
    answer.fail     = rsp_q.fail;
    answer.overflow = 1'b0;
    answer.zero     = (rsp_kind == SerCtrRead) && !rsp_q.fail && (rsp_minor == '0);
    if (rsp_incr) begin
      answer.fail     = rsp_q.fail || kid_fail_q[rsp_pair_q];
      answer.overflow = !answer.fail && rsp_q.overflow;
    end
  end

  // Copy the deferred head's operation from the tables of its tag a cycle
  // before it may be sent again
  always_ff @(posedge clk_i) begin
    if (defer_load) begin
      defer_req_q <= '{
          op: CtrIncr,
          line: line_q[defer_look_tag],
          keyid: keyid_q[defer_look_tag],
          port: port_q[defer_look_tag],
          tag: up_tag_q[defer_look_tag]
      };
    end
  end

  assign defer_issue = ctr_issue && ctr_sel == CtrFromDefer;

  // Page lock, its queues and the re-encryption sequencer
  nhn_ser_lock u_lock (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_i            (epoch_i),
      .port_valid_i       (ctr_req_valid_i),
      .port_req_i         (ctr_req_i),
      .port_open_i        (kid_sent_q && ctr_sel_q == CtrFromPort),
      .port_held_o        (port_held),
      .port_park_o        (port_park),
      .mac_valid_i        (mac_req_valid_i),
      .mac_line_i         (mac_req_i.line),
      .park_go_o          (park_go),
      .park_req_o         (park_req),
      .park_issue_i       (ctr_issue && ctr_sel == CtrFromPark),
      .defer_go_o         (defer_go),
      .defer_tag_o        (defer_tag),
      .defer_load_o       (defer_load),
      .defer_look_tag_o   (defer_look_tag),
      .defer_line_i       (line_q[defer_look_tag]),
      .defer_issue_i      (defer_issue),
      .defer_push_o       (defer_push),
      .int_valid_o        (int_valid),
      .int_req_o          (int_req),
      .int_issue_i        (issue_int),
      .issue_tag_i        (free_tag),
      .int_rsp_valid_i    (rsp_intern),
      .int_rsp_tag_i      (rsp_tag),
      .int_rsp_data_i     (rsp_q.data),
      .int_rsp_fail_i     (rsp_q.fail),
      .rekey_rsp_o        (rsp_rekey),
      .answer_valid_i     (answer_valid),
      .answer_i           (answer),
      .answer_plain_o     (answer_plain),
      .lock_answer_valid_o(lock_answer_valid),
      .lock_answer_o      (lock_answer),
      .page_lock_valid_o  (page_lock_valid_o),
      .page_lock_page_o   (page_lock_page_o),
      .seq_avail_i        (seq_avail_i),
      .seq_idx_i          (seq_idx_i),
      .seq_take_o         (seq_take_o),
      .seq_release_o      (seq_release_o),
      .seq_active_o       (seq_active_o),
      .lock_page_busy_i   (lock_page_busy_i),
      .reenc_req_valid_o  (reenc_req_valid_o),
      .reenc_req_o        (reenc_req_o),
      .reenc_req_ready_i  (reenc_req_ready_i),
      .reenc_done_valid_i (reenc_done_valid_i),
      .reenc_done_i       (reenc_done_i),
      .write_done_valid_i (write_done_valid_i),
      .write_done_tag_i   (write_done_tag_i),
      .mark_valid_o       (mark_valid_o),
      .mark_o             (mark_o),
      .mark_ready_i       (mark_ready_i),
      .mark_done_i        (mark_done_i),
      .reenc_event_o      (reenc_event_o),
      .idle_o             (lock_idle)
  );

  // Pages whose leaf holds a line at the last minor take one increment at a
  // time, so that an overflow rarely finds a later increment of its page
  // already in the metadata
  nhn_ser_hot u_hot (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seen_valid_i ((rsp_ctr || rsp_rekey) && !rsp_q.fail),
      .seen_page_i  (rsp_rekey ? page_lock_page_o : line_page(rsp_line_q)),
      .seen_leaf_i  (rsp_q.data),
      .incr_page_i  (line_page(ctr_op.line)),
      .incr_check_i (ctr_op.op == CtrIncr && !kid_sent_q),
      .incr_wait_o  (hot_wait),
      .incr_issue_i (ctr_issue && pick_op.kind == SerCtrIncr),
      .incr_tag_i   (free_tag),
      .answer_i     (answer_valid),
      .answer_tag_i (answer.tag),
      .answer_page_i(line_page(answer.line))
  );

  // Allocate and free tags
  assign alloc_mask = mdq_push ? free_onehot : '0;

  always_comb begin
    free_mask = '0;
    if (rsp_incr) begin
      free_mask[rsp_tag] = 1'b1;
      free_mask[rsp_pair_q] = 1'b1;
    end else if (rsp_valid_q && !rsp_kid) begin
      free_mask[rsp_tag] = 1'b1;
    end
    // Keep a deferred increment's tag until the increment is sent again
    if (defer_push) free_mask[answer.tag] = 1'b0;
    if (defer_issue) free_mask[defer_tag] = 1'b1;
  end

  // Track the pairs. A key ID update's failure flag is written by its own
  // answer, which always comes before its increment's, so it is not cleared
  // when the update is sent. That keeps the flags off the issue decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kid_tag_q  <= '0;
      kid_fail_q <= '0;
    end else begin
      if (issue_kid) kid_tag_q <= free_tag;
      if (rsp_kid) kid_fail_q[rsp_tag] <= rsp_q.fail;
    end
  end

`ifndef SYNTHESIS
  // Note which updates have been answered, for the checks below
  ser_tag_mask_t kid_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kid_done_q <= '0;
    end else begin
      if (issue_kid) kid_done_q[free_tag] <= 1'b0;
      if (rsp_kid) kid_done_q[rsp_tag] <= 1'b1;
    end
  end
`endif

  // Register each issued operation and write it into the tag tables in the
  // next cycle, so that the issue decision drives a few dozen flops instead
  // of every table entry. The tables are read only when an answer arrives,
  // at least two cycles after the issue, or for a deferred tag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_valid_q <= 1'b0;
    end else begin
      tab_valid_q <= mdq_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mdq_push) begin
      tab_tag_q    <= free_tag;
      tab_kind_q   <= issue_kid ? SerSetKeyId : pick_op.kind;
      tab_intern_q <= issue_int;
      tab_pair_q   <= kid_tag_q;
      tab_up_tag_q <= pick_op.up_tag;
      tab_line_q   <= pick_op.line;
      tab_keyid_q  <= pick_op.keyid;
      tab_port_q   <= pick_port;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tab_valid_q && !tab_intern_q && tab_kind_q == SerCtrIncr) begin
      kid_of_q[tab_tag_q] <= tab_pair_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      intern_q   <= '0;
      kid_sent_q <= 1'b0;
      ctr_sel_q  <= CtrFromPort;
      for (int t = 0; t < NumSerTags; t++) begin
        kind_q[t] <= SerCtrRead;
      end
    end else begin
      busy_q <= (busy_q | alloc_mask) & ~free_mask;
      if (issue_kid) begin
        kid_sent_q <= 1'b1;
        ctr_sel_q  <= ctr_sel;
      end else if (issue_new) begin
        kid_sent_q <= 1'b0;
      end
      if (tab_valid_q) begin
        kind_q[tab_tag_q]   <= tab_kind_q;
        intern_q[tab_tag_q] <= tab_intern_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tab_valid_q) begin
      up_tag_q[tab_tag_q] <= tab_up_tag_q;
      line_q[tab_tag_q]   <= tab_line_q;
      keyid_q[tab_tag_q]  <= tab_keyid_q;
      port_q[tab_tag_q]   <= tab_port_q;
    end
  end

  // Answer the data path a cycle after the metadata response. An answer of
  // the lock goes out in a cycle that has no metadata answer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_rsp_valid_q <= 1'b0;
      ctr_rsp_q       <= '0;
      mac_rsp_valid_q <= 1'b0;
      mac_rsp_q       <= '0;
    end else begin
      ctr_rsp_valid_q <= answer_plain || lock_answer_valid;
      mac_rsp_valid_q <= rsp_mac;
      if (answer_plain) begin
        ctr_rsp_q <= '{
            tag: answer.up_tag,
            ctr: data_ctr(epoch_i[line_region(answer.line)], answer.major, answer.minor),
            zero: answer.zero,
            fail: answer.fail,
            overflow: 1'b0
        };
      end else if (lock_answer_valid) begin
        ctr_rsp_q <= lock_answer;
      end
      if (rsp_mac) begin
        mac_rsp_q <= '{
            tag: rsp_up_tag_q,
            mac: mac_word(rsp_q.data, rsp_line_q[MdWordW-1:0]),
            fail: rsp_q.fail
        };
      end
    end
  end

  assign ctr_rsp_valid_o = ctr_rsp_valid_q;
  assign ctr_rsp_o = ctr_rsp_q;
  assign mac_rsp_valid_o = mac_rsp_valid_q;
  assign mac_rsp_o = mac_rsp_q;

  assign idle_o = (busy_q == '0) && (mdq_count == '0) && !kid_sent_q && !ctr_rsp_valid_q &&
      !mac_rsp_valid_q && lock_idle;

  // Handshakes
  `NHN_ASSERT_HANDSHAKE(ctr_req_hold, ctr_req_valid_i, ctr_req_ready_o, ctr_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mac_req_hold, mac_req_valid_i, mac_req_ready_o, mac_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(md_req_hold, md_req_valid_o, md_req_ready_i, md_req_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(valid_known, {ctr_req_ready_o, mac_req_ready_o, ctr_rsp_valid_o,
                                  mac_rsp_valid_o, md_req_valid_o, page_lock_valid_o}, clk_i,
                    rst_ni)

  // Tags
  `NHN_ASSERT_INIT(tags_fit, NumSerTags == (1 << MdTagW))
  `NHN_ASSERT(rsp_for_busy_tag, rsp_valid_q |-> busy_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(rsp_after_table_write,
              md_rsp_valid_i |-> !(tab_valid_q && tab_tag_q == md_rsp_i.tag), clk_i, rst_ni)
  `NHN_ASSERT(rsp_kind_kept, rsp_valid_q |-> rsp_kind_q == kind_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(rsp_line_kept, rsp_valid_q |-> rsp_line_q == line_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(rsp_up_tag_kept, rsp_valid_q |-> rsp_up_tag_q == up_tag_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(rsp_pair_kept, rsp_incr |-> rsp_pair_q == kid_of_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(kid_before_increment, kid_sent_q |-> ctr_valid && ctr_op.op == CtrIncr, clk_i, rst_ni)
  `NHN_ASSERT(overflow_only_on_increment,
              rsp_valid_q && rsp_q.overflow |-> rsp_kind == SerCtrIncr && !rsp_intern, clk_i,
              rst_ni)
  `NHN_ASSERT(ctr_issue_picked, ctr_issue == (issue_new && pick_src == SrcIdxW'(SerSrcCtr)), clk_i,
              rst_ni)
  `NHN_ASSERT(mac_issue_picked, mac_req_ready_o == (issue_new && pick_src == SrcIdxW'(SerSrcMac)),
              clk_i, rst_ni)
  `NHN_ASSERT(new_tag_free, issue_new |-> !busy_q[free_tag], clk_i, rst_ni)
  `NHN_ASSERT(kid_answered_once, rsp_kid |-> !kid_done_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(increment_after_key_id, rsp_incr |-> kid_done_q[rsp_pair_q], clk_i, rst_ni)
  `NHN_ASSERT(deferred_tag_busy, defer_go |-> busy_q[defer_tag], clk_i, rst_ni)
  `NHN_ASSERT(
      deferred_op_kept,
      defer_go |-> defer_req_q.line == line_q[defer_tag] && defer_req_q.tag == up_tag_q[defer_tag],
      clk_i, rst_ni)

  // Answers. The overflow flag of ctr_rsp_t is never set, because an
  // overflowing increment is held until its page has been re-encrypted.
  `NHN_ASSERT(no_overflow_answer, ctr_rsp_valid_o |-> !ctr_rsp_o.overflow, clk_i, rst_ni)
  `NHN_ASSERT(plain_answer_not_overflow, answer_plain |-> !answer.overflow, clk_i, rst_ni)
  `NHN_ASSERT(answer_of_counter_op,
              answer_valid |-> kind_q[answer.tag] inside {SerCtrRead, SerCtrIncr}, clk_i, rst_ni)
  `NHN_ASSERT(held_port_request_not_taken, port_held && !port_park |-> !ctr_req_ready_o, clk_i,
              rst_ni)

endmodule
