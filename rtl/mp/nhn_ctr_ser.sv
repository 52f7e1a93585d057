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
    // Poison marks into the pipeline
    output logic                         mark_valid_o,
    output line_addr_t                   mark_addr_o,
    input  logic                         mark_ready_i,
    input  logic                         mark_done_i,
    output logic                         reenc_event_o,
    // Status
    output logic                         idle_o
);

  import nhn_mp_data_pkg::*;

  localparam int unsigned MdCountW = $clog2(MdQueueDepth + 1);
  localparam int unsigned SrcIdxW = (NumSerSources > 1) ? $clog2(NumSerSources) : 1;

  // Every data path operation holds one tracker, so neither queue of the
  // page lock can hold more than the trackers
  localparam int unsigned ParkDepth = NumTrackers;
  localparam int unsigned DeferDepth = NumTrackers;
  localparam int unsigned ParkCountW = $clog2(ParkDepth + 1);
  localparam int unsigned DeferIdxW = $clog2(DeferDepth);

  // Pages known to hold a line at the last minor take one increment at a
  // time, so that an overflow rarely finds a later increment of its page
  // already in the metadata
  localparam int unsigned HotPages = 8;
  localparam int unsigned HotCountW = $clog2(NumSerTags + 1);

  // Counter operation on the locked page, kept until the rekey. It is sent
  // to the metadata after the rekey, or, when the metadata had already
  // answered it before the lock (done), answered from the rekeyed values: a
  // read, or an increment that found its minor at zero. zero and fail belong
  // to a done operation.
  typedef struct packed {
    ctr_op_e    op;
    page_line_t idx;
    keyid_t     keyid;
    port_idx_t  port;
    mp_tag_t    up_tag;
    logic       done;
    logic       zero;
    logic       fail;
  } park_op_t;

  // Overflowing increment of another page, sent again after the unlock. Its
  // key ID update has changed the key ID line already.
  typedef struct packed {
    line_addr_t line;
    keyid_t     keyid;
    port_idx_t  port;
    mp_tag_t    up_tag;
  } defer_op_t;

  typedef enum logic [2:0] {
    LockIdle    = 3'd0,
    LockRead    = 3'd1,
    LockRun     = 3'd2,
    LockRekey   = 3'd3,
    LockRelease = 3'd4
  } lock_state_e;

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
  ser_kind_e                         kind_q              [NumSerTags];
  mp_tag_t                           up_tag_q            [NumSerTags];
  line_addr_t                        line_q              [NumSerTags];
  keyid_t                            keyid_q             [NumSerTags];
  port_idx_t                         port_q              [NumSerTags];
  ser_tag_mask_t                     intern_q;
  logic                              free_any;
  md_tag_t                           free_tag;

  // Counter requests: the data path, parked requests and deferred increments
  ctr_src_e                          ctr_sel;
  ctr_src_e                          ctr_sel_q;
  logic                              ctr_valid;
  ctr_req_t                          ctr_op;
  logic                              port_locked;
  logic                              port_park;
  logic                              port_go;
  logic                              park_go;
  logic                              defer_go;
  logic                              ctr_issue;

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
  logic                              issue_kid;
  logic                              issue_new;
  logic                              issue_int;
  md_req_t                           int_req;
  logic                              mdq_push;
  logic                              mdq_push_ready;
  md_req_t                           mdq_data;
  logic          [     MdCountW-1:0] mdq_count;

  // Metadata responses
  md_tag_t                           rsp_tag;
  ser_kind_e                         rsp_kind;
  line_addr_t                        rsp_line;
  logic                              rsp_intern;
  logic                              rsp_ctr;
  logic                              rsp_mac;
  minor_t                            rsp_minor;
  logic                              ctr_rsp_valid_q;
  logic                              ctr_answer;
  md_tag_t                           ctr_answer_tag;
  major_t                            ctr_answer_major;
  minor_t                            ctr_answer_minor;
  logic                              ctr_answer_fail;
  logic                              ctr_answer_overflow;
  logic                              ctr_answer_zero;

  // Pairs of a key ID update and its increment. The key ID tag stays busy
  // until the increment is answered, so the pair can be found by tag.
  md_tag_t                           kid_tag_q;
  md_tag_t                           kid_of_q            [NumSerTags];
  md_tag_t                           incr_of_q           [NumSerTags];
  ser_tag_mask_t                     kid_linked_q;
  ser_tag_mask_t                     kid_done_q;
  ser_tag_mask_t                     kid_fail_q;
  ser_tag_mask_t                     held_q;
  major_t                            held_major_q        [NumSerTags];
  minor_t                            held_minor_q        [NumSerTags];
  ser_tag_mask_t                     held_fail_q;
  ser_tag_mask_t                     held_overflow_q;
  logic                              rsp_kid;
  logic                              rsp_incr;
  md_tag_t                           rsp_pair;
  logic                              rsp_pair_done;
  logic                              release_held;
  md_tag_t                           release_tag;
  ctr_rsp_t                          ctr_rsp_q;
  logic                              mac_rsp_valid_q;
  mac_rsp_t                          mac_rsp_q;

  // Answers sorted for the page lock
  line_addr_t                        ans_line;
  logic                              ans_locked;
  logic                              ans_overflow;
  logic                              ans_retry;
  logic                              answer_plain;
  logic                              lock_free;
  logic                              lock_start;

  // Page lock
  lock_state_e                       lock_state_q;
  logic                              lock_q;
  page_addr_t                        lock_page_q;
  mp_tag_t                           lock_tag_q;
  port_idx_t                         lock_port_q;
  major_t                            lock_major_q;
  logic                              lock_fail_q;
  logic          [ LinesPerPage-1:0] skip_q;
  epoch_t                            lock_epoch;
  logic                              leaf_todo_q;
  logic                              kid_todo_q;
  logic                              rekey_todo_q;
  logic                              leaf_back_q;
  logic                              kid_back_q;
  md_tag_t                           leaf_tag_q;
  logic                              rsp_leaf;
  logic                              rsp_kid_line;
  logic                              rsp_rekey;
  logic                              go;
  logic                              seq_finish;
  logic                              held_answer;
  logic                              held_answer_fail;
  logic                              drain_ok;

  // Queues of the page lock
  logic                              early_push;
  logic                              early_redo;
  logic                              park_push;
  logic                              park_push_ready;
  park_op_t                          park_push_data;
  logic                              park_any;
  park_op_t                          park_head;
  logic                              park_pop;
  logic                              park_answer;
  logic          [   ParkCountW-1:0] park_count;
  logic                              defer_push;
  defer_op_t                         defer_push_data;
  logic                              defer_any;
  defer_op_t                         defer_head;
  logic                              defer_pop;
  defer_op_t                         defer_q             [DeferDepth];
  logic          [   DeferDepth-1:0] defer_valid_q;
  logic          [    DeferIdxW-1:0] defer_wr_q;
  logic          [    DeferIdxW-1:0] defer_rd_q;
  logic          [ LinesPerPage-1:0] defer_skip;

  // Pages with a line at the last minor, and their increments in flight
  logic          [     HotPages-1:0] hot_valid_q;
  page_addr_t    [     HotPages-1:0] hot_page_q;
  logic          [    HotCountW-1:0] hot_count_q         [  HotPages];
  logic                              ctr_hot_wait;
  logic                              rsp_any_max;
  logic                              hot_seen;
  page_addr_t                        hot_seen_page;
  logic          [     HotPages-1:0] hot_seen_hit;
  logic          [     HotPages-1:0] hot_issue_hit;
  logic          [     HotPages-1:0] hot_answer_hit;
  logic          [     HotPages-1:0] hot_alloc;
  logic                              hot_answer;
  logic                              hot_issue;
  ser_tag_mask_t                     hot_counted_q;
  logic                              retry_busy_q;
  md_tag_t                           retry_tag_q;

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
  // request of the data path on the locked page is parked instead. Until the
  // operations sent before the lock have been answered and parked, it waits,
  // so that the park queue keeps the order of arrival.
  assign port_locked = ctr_req_valid_i && (lock_q || park_any) && line_page(
      ctr_req_i.line
  ) == lock_page_q && !(kid_sent_q && ctr_sel_q == CtrFromPort);
  assign port_park = port_locked && lock_state_q != LockRead;
  assign port_go = ctr_req_valid_i && !port_locked;
  assign park_go = park_any && !lock_q && !park_head.done;
  assign defer_go = defer_any && !lock_q && !park_any && !retry_busy_q;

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
        ctr_op = '{
            op: park_head.op,
            line: {lock_page_q, park_head.idx},
            keyid: park_head.keyid,
            port: park_head.port,
            tag: park_head.up_tag
        };
      end
      CtrFromDefer: begin
        ctr_valid = 1'b1;
        ctr_op = '{
            op: CtrIncr,
            line: defer_head.line,
            keyid: defer_head.keyid,
            port: defer_head.port,
            tag: defer_head.up_tag
        };
      end
      default: begin
        ctr_valid = kid_sent_q ? ctr_req_valid_i : port_go;
        ctr_op = ctr_req_i;
      end
    endcase
  end

  // Gather the requests of each source. An increment that must wait for an
  // increment of its page leaves the arbiter to the MAC requests.
  assign src_valid[SerSrcCtr] = ctr_valid && !ctr_hot_wait;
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
  always_comb begin
    free_tag = '0;
    for (int t = NumSerTags - 1; t >= 0; t--) begin
      if (!busy_q[t]) free_tag = md_tag_t'(t);
    end
  end

  assign free_any   = busy_q != '1;

  // Send the lock's own metadata operations ahead of every other request:
  // the leaf and key ID line reads, then the rekey of the leaf.
  assign lock_epoch = epoch_i[line_region({lock_page_q, page_line_t'(0)})];

  always_comb begin
    int_req = '0;
    int_req.tag = free_tag;
    int_req.region = line_region({lock_page_q, page_line_t'(0)});
    int_req.line = md_leaf_line(lock_page_q);
    if (lock_state_q == LockRekey) begin
      int_req.op = MdOpRekeyLeaf;
    end else begin
      int_req.op = MdOpRead;
      if (!leaf_todo_q) int_req.line = md_kid_line(lock_page_q);
    end
  end

  assign issue_int = enable_q && !kid_sent_q && free_any && mdq_push_ready &&
      (lock_state_q == LockRead && (leaf_todo_q || kid_todo_q) ||
       lock_state_q == LockRekey && rekey_todo_q);

  // Send the key ID update of an increment ahead of the increment. The key ID
  // line is checked against its leaf's version, so it must be read before the
  // increment raises that version. Each goes out with its own tag, and
  // requests of one source keep their order.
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

  assign ctr_issue = issue_new && (pick_src == SrcIdxW'(SerSrcCtr));
  assign ctr_req_ready_o = port_park || ctr_issue && ctr_sel == CtrFromPort;
  assign mac_req_ready_o = issue_new && (pick_src == SrcIdxW'(SerSrcMac));
  assign defer_pop = ctr_issue && ctr_sel == CtrFromDefer;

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

  // Look up the operation of a response
  assign rsp_tag = md_rsp_i.tag;
  assign rsp_kind = kind_q[rsp_tag];
  assign rsp_line = line_q[rsp_tag];
  assign rsp_intern = md_rsp_valid_i && intern_q[rsp_tag];
  assign rsp_ctr = md_rsp_valid_i && !intern_q[rsp_tag] &&
      (rsp_kind == SerCtrRead || rsp_kind == SerCtrIncr);
  assign rsp_kid = md_rsp_valid_i && !intern_q[rsp_tag] && (rsp_kind == SerSetKeyId);
  assign rsp_incr = md_rsp_valid_i && !intern_q[rsp_tag] && (rsp_kind == SerCtrIncr);
  assign rsp_mac = md_rsp_valid_i && !intern_q[rsp_tag] &&
      (rsp_kind == SerMacRead || rsp_kind == SerMacWrite);
  assign rsp_minor = leaf_minor(md_rsp_i.data, line_in_page(rsp_line));

  // Answer an increment only once its key ID update has completed, and fail
  // it when the update failed. A key ID line that fails its check must fail
  // the write that needed it.
  assign rsp_pair = rsp_incr ? kid_of_q[rsp_tag] : incr_of_q[rsp_tag];
  assign rsp_pair_done = kid_done_q[rsp_pair];
  assign release_held = rsp_kid && kid_linked_q[rsp_tag] && held_q[rsp_pair];
  assign release_tag = rsp_pair;

  always_comb begin
    ctr_answer = 1'b0;
    ctr_answer_tag = rsp_tag;
    ctr_answer_major = leaf_major(md_rsp_i.data);
    ctr_answer_minor = rsp_minor;
    ctr_answer_fail = md_rsp_i.fail;
    ctr_answer_overflow = (rsp_kind == SerCtrIncr) && !md_rsp_i.fail && md_rsp_i.overflow;
    ctr_answer_zero = (rsp_kind == SerCtrRead) && !md_rsp_i.fail && (rsp_minor == '0);
    if (release_held) begin
      ctr_answer = 1'b1;
      ctr_answer_tag = release_tag;
      ctr_answer_major = held_major_q[release_tag];
      ctr_answer_minor = held_minor_q[release_tag];
      ctr_answer_fail = held_fail_q[release_tag] || md_rsp_i.fail;
      ctr_answer_overflow = held_overflow_q[release_tag] && !ctr_answer_fail;
    end else if (rsp_incr) begin
      ctr_answer = rsp_pair_done;
      ctr_answer_fail = md_rsp_i.fail || kid_fail_q[rsp_pair];
      ctr_answer_overflow = !ctr_answer_fail && md_rsp_i.overflow;
    end else if (rsp_ctr) begin
      ctr_answer = 1'b1;
    end
  end

  // Sort each counter answer. An answer on the locked page was sent before
  // the lock and is parked, an overflow locks its page or, while another
  // page is locked or earlier overflows wait, is deferred, and every other
  // answer goes out.
  assign ans_line = line_q[ctr_answer_tag];
  assign ans_locked = lock_q && line_page(ans_line) == lock_page_q;
  assign ans_overflow = ctr_answer_overflow && !ans_locked;
  assign ans_retry = retry_busy_q && ctr_answer_tag == retry_tag_q;
  assign answer_plain = ctr_answer && !ans_locked && !ans_overflow;
  assign lock_free = !lock_q && !park_any;
  assign lock_start = ctr_answer && ans_overflow && lock_free &&
      (ans_retry || !defer_any && !retry_busy_q);
  assign defer_push = ctr_answer && ans_overflow && !lock_start;

  // An increment sent before the lock has changed the leaf and the key ID
  // line already, so its line is not re-encrypted. One whose minor was not
  // zero is sent again after the rekey, which sets that minor to one, so that
  // it ends at two as if it had waited behind the overflow.
  assign early_push = ctr_answer && ans_locked;
  assign early_redo = kind_q[ctr_answer_tag] == SerCtrIncr && !ctr_answer_fail &&
      (ctr_answer_overflow || ctr_answer_minor != minor_t'(1));
  assign park_push = early_push || port_park;

  always_comb begin
    if (early_push) begin
      park_push_data = '{
          op: (kind_q[ctr_answer_tag] == SerCtrIncr) ? CtrIncr : CtrRead,
          idx: line_in_page(ans_line),
          keyid: keyid_q[ctr_answer_tag],
          port: port_q[ctr_answer_tag],
          up_tag: up_tag_q[ctr_answer_tag],
          done: !early_redo,
          zero: ctr_answer_zero,
          fail: ctr_answer_fail
      };
    end else begin
      park_push_data = '{
          op: ctr_req_i.op,
          idx: line_in_page(ctr_req_i.line),
          keyid: ctr_req_i.keyid,
          port: ctr_req_i.port,
          up_tag: ctr_req_i.tag,
          done: 1'b0,
          zero: 1'b0,
          fail: 1'b0
      };
    end
  end

  assign defer_push_data = '{
          line: ans_line,
          keyid: keyid_q[ctr_answer_tag],
          port: port_q[ctr_answer_tag],
          up_tag: up_tag_q[ctr_answer_tag]
      };

  nhn_fifo #(
      .Width($bits(park_op_t)),
      .Depth(ParkDepth)
  ) u_park_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(park_push),
      .push_data_i (park_push_data),
      .push_ready_o(park_push_ready),
      .pop_valid_o (park_any),
      .pop_data_o  (park_head),
      .pop_ready_i (park_pop),
      .count_o     (park_count)
  );

  // Deferred increments in arrival order. They are compared with the locked
  // page, because their key ID updates have changed its key ID line, so
  // their lines must not be re-encrypted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_valid_q <= '0;
      defer_wr_q    <= '0;
      defer_rd_q    <= '0;
    end else begin
      if (defer_push) begin
        defer_valid_q[defer_wr_q] <= 1'b1;
        defer_wr_q <= defer_wr_q + DeferIdxW'(1);
      end
      if (defer_pop) begin
        defer_valid_q[defer_rd_q] <= 1'b0;
        defer_rd_q <= defer_rd_q + DeferIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (defer_push) defer_q[defer_wr_q] <= defer_push_data;
  end

  assign defer_any  = defer_valid_q[defer_rd_q];
  assign defer_head = defer_q[defer_rd_q];

  always_comb begin
    defer_skip = '0;
    for (int e = 0; e < DeferDepth; e++) begin
      if (defer_valid_q[e] && line_page(defer_q[e].line) == lock_page_q) begin
        defer_skip[line_in_page(defer_q[e].line)] = 1'b1;
      end
    end
  end

  // Keep the pages whose leaf, as answered, holds a line at the last minor.
  // An entry stays while increments of its page are counted in flight, and a
  // new page takes an entry with none, or is not kept.
  always_comb begin
    rsp_any_max = 1'b0;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (leaf_minor(md_rsp_i.data, page_line_t'(i)) == MinorMax) rsp_any_max = 1'b1;
    end
  end

  assign hot_seen = (rsp_ctr || rsp_rekey) && !md_rsp_i.fail;
  assign hot_seen_page = rsp_rekey ? lock_page_q : line_page(rsp_line);
  assign hot_issue = issue_new && pick_src == SrcIdxW'(SerSrcCtr) && pick_op.kind == SerCtrIncr;
  assign hot_answer = ctr_answer && hot_counted_q[ctr_answer_tag];

  always_comb begin
    for (int e = 0; e < HotPages; e++) begin
      hot_seen_hit[e]   = hot_valid_q[e] && hot_page_q[e] == hot_seen_page;
      hot_issue_hit[e]  = hot_valid_q[e] && hot_page_q[e] == line_page(ctr_op.line);
      hot_answer_hit[e] = hot_valid_q[e] && hot_page_q[e] == line_page(ans_line);
    end
    hot_alloc = '0;
    if (hot_seen && rsp_any_max && hot_seen_hit == '0) begin
      for (int e = HotPages - 1; e >= 0; e--) begin
        if (!hot_valid_q[e] || hot_count_q[e] == '0 && !(hot_issue && hot_issue_hit[e])) begin
          hot_alloc = HotPages'(1) << e;
        end
      end
    end
  end

  always_comb begin
    ctr_hot_wait = 1'b0;
    for (int e = 0; e < HotPages; e++) begin
      if (hot_issue_hit[e] && hot_count_q[e] != '0) ctr_hot_wait = 1'b1;
    end
    if (kid_sent_q || ctr_op.op != CtrIncr) ctr_hot_wait = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_valid_q   <= '0;
      hot_counted_q <= '0;
      for (int e = 0; e < HotPages; e++) begin
        hot_count_q[e] <= '0;
      end
    end else begin
      if (hot_answer) hot_counted_q[ctr_answer_tag] <= 1'b0;
      if (hot_issue) hot_counted_q[free_tag] <= hot_issue_hit != '0;
      for (int e = 0; e < HotPages; e++) begin
        logic [HotCountW-1:0] count;
        count = hot_count_q[e];
        if (hot_issue && hot_issue_hit[e]) count = count + HotCountW'(1);
        if (hot_answer && hot_answer_hit[e]) count = count - HotCountW'(1);
        if (hot_alloc[e]) begin
          hot_valid_q[e] <= 1'b1;
          count = '0;
        end else if (hot_seen && hot_seen_hit[e]) begin
          hot_valid_q[e] <= rsp_any_max || count != '0;
        end
        hot_count_q[e] <= count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < HotPages; e++) begin
      if (hot_alloc[e]) hot_page_q[e] <= hot_seen_page;
    end
  end

  // Sort the lock's own metadata answers
  assign rsp_leaf = rsp_intern && lock_state_q == LockRead && !leaf_back_q && rsp_tag == leaf_tag_q;
  assign rsp_kid_line = rsp_intern && lock_state_q == LockRead && !rsp_leaf;
  assign rsp_rekey = rsp_intern && lock_state_q == LockRekey;

  // Start the sequencer once both reads are back. Every operation on the
  // leaf that was sent before the lock has been answered by then, because
  // the metadata answers one line's operations in order, so skip_q lists
  // every line of the page whose increment reached the metadata before the
  // lock, or is deferred.
  assign go = lock_state_q == LockRead && leaf_back_q && kid_back_q;

  // Answer the held increment after the rekey, or fail it when the page
  // could not be read
  assign held_answer = rsp_rekey || lock_state_q == LockRekey && lock_fail_q && !answer_plain;
  assign held_answer_fail = lock_fail_q || rsp_rekey && md_rsp_i.fail;

  // Release the parked operations in order after the held answer. A done
  // one is answered in a cycle without a metadata answer.
  assign drain_ok = lock_state_q == LockRelease || !lock_q;
  assign park_answer = park_any && park_head.done && drain_ok && !answer_plain && !held_answer;
  assign park_pop = park_answer || ctr_issue && ctr_sel == CtrFromPark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_state_q <= LockIdle;
      lock_q       <= 1'b0;
      lock_page_q  <= '0;
      lock_fail_q  <= 1'b0;
      skip_q       <= '0;
      leaf_todo_q  <= 1'b0;
      kid_todo_q   <= 1'b0;
      rekey_todo_q <= 1'b0;
      leaf_back_q  <= 1'b0;
      kid_back_q   <= 1'b0;
      leaf_tag_q   <= '0;
      retry_busy_q <= 1'b0;
      retry_tag_q  <= '0;
    end else begin
      case (lock_state_q)
        LockIdle: begin
          if (lock_start) begin
            lock_state_q <= LockRead;
            lock_q       <= 1'b1;
            lock_page_q  <= line_page(ans_line);
            lock_fail_q  <= 1'b0;
            skip_q       <= LinesPerPage'(1) << line_in_page(ans_line);
            leaf_todo_q  <= 1'b1;
            kid_todo_q   <= 1'b1;
            leaf_back_q  <= 1'b0;
            kid_back_q   <= 1'b0;
          end
        end
        LockRead: begin
          if (issue_int) begin
            if (leaf_todo_q) begin
              leaf_todo_q <= 1'b0;
              leaf_tag_q  <= free_tag;
            end else begin
              kid_todo_q <= 1'b0;
            end
          end
          if (rsp_leaf) leaf_back_q <= 1'b1;
          if (rsp_kid_line) kid_back_q <= 1'b1;
          if ((rsp_leaf || rsp_kid_line) && md_rsp_i.fail) lock_fail_q <= 1'b1;
          skip_q <= skip_q | defer_skip;
          if (early_push && kind_q[ctr_answer_tag] == SerCtrIncr) begin
            skip_q[line_in_page(ans_line)] <= 1'b1;
          end
          if (go) lock_state_q <= LockRun;
        end
        LockRun: begin
          if (seq_finish) begin
            lock_state_q <= LockRekey;
            rekey_todo_q <= !lock_fail_q;
          end
        end
        LockRekey: begin
          if (issue_int) rekey_todo_q <= 1'b0;
          if (held_answer) begin
            lock_state_q <= LockRelease;
            lock_fail_q  <= held_answer_fail;
          end
        end
        default: begin
          lock_state_q <= LockIdle;
          lock_q       <= 1'b0;
        end
      endcase

      if (defer_pop) begin
        retry_busy_q <= 1'b1;
        retry_tag_q  <= free_tag;
      end else if (ctr_answer && ans_retry) begin
        retry_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lock_start) begin
      lock_tag_q   <= up_tag_q[ctr_answer_tag];
      lock_port_q  <= port_q[ctr_answer_tag];
      lock_major_q <= ctr_answer_major;
    end
  end

  nhn_reenc_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (lock_start),
      .leaf_valid_i      (rsp_leaf),
      .kid_valid_i       (rsp_kid_line),
      .line_i            (md_rsp_i.data),
      .go_i              (go),
      .go_page_i         (lock_page_q),
      .go_skip_i         (lock_fail_q ? '1 : skip_q),
      .go_epoch_i        (lock_epoch),
      .go_port_i         (lock_port_q),
      .finish_o          (seq_finish),
      .end_i             (lock_state_q == LockRelease),
      .seq_avail_i       (seq_avail_i),
      .seq_idx_i         (seq_idx_i),
      .seq_take_o        (seq_take_o),
      .seq_release_o     (seq_release_o),
      .seq_active_o      (seq_active_o),
      .lock_page_busy_i  (lock_page_busy_i),
      .reenc_req_valid_o (reenc_req_valid_o),
      .reenc_req_o       (reenc_req_o),
      .reenc_req_ready_i (reenc_req_ready_i),
      .reenc_done_valid_i(reenc_done_valid_i),
      .reenc_done_i      (reenc_done_i),
      .mark_valid_o      (mark_valid_o),
      .mark_addr_o       (mark_addr_o),
      .mark_ready_i      (mark_ready_i),
      .mark_done_i       (mark_done_i),
      .reenc_event_o     (reenc_event_o)
  );

  assign page_lock_valid_o = lock_q;
  assign page_lock_page_o = lock_page_q;

  // Allocate and free tags
  assign alloc_mask = mdq_push ? ser_tag_mask_t'(1) << free_tag : '0;

  always_comb begin
    free_mask = '0;
    if (rsp_kid) begin
      if (release_held) begin
        free_mask[rsp_tag] = 1'b1;
        free_mask[release_tag] = 1'b1;
      end
    end else if (rsp_incr) begin
      if (rsp_pair_done) begin
        free_mask[rsp_tag]  = 1'b1;
        free_mask[rsp_pair] = 1'b1;
      end
    end else if (md_rsp_valid_i) begin
      free_mask[rsp_tag] = 1'b1;
    end
  end

  // Track the pairs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kid_tag_q       <= '0;
      kid_linked_q    <= '0;
      kid_done_q      <= '0;
      kid_fail_q      <= '0;
      held_q          <= '0;
      held_fail_q     <= '0;
      held_overflow_q <= '0;
    end else begin
      if (issue_kid) begin
        kid_tag_q              <= free_tag;
        kid_done_q[free_tag]   <= 1'b0;
        kid_fail_q[free_tag]   <= 1'b0;
        kid_linked_q[free_tag] <= 1'b0;
      end
      if (issue_new && pick_op.kind == SerCtrIncr) begin
        kid_linked_q[kid_tag_q] <= 1'b1;
      end
      if (rsp_kid) begin
        kid_done_q[rsp_tag] <= 1'b1;
        kid_fail_q[rsp_tag] <= md_rsp_i.fail;
      end
      if (rsp_incr && !rsp_pair_done) begin
        held_q[rsp_tag]          <= 1'b1;
        held_fail_q[rsp_tag]     <= md_rsp_i.fail;
        held_overflow_q[rsp_tag] <= md_rsp_i.overflow;
      end
      if (release_held) begin
        held_q[release_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_new && pick_op.kind == SerCtrIncr) begin
      kid_of_q[free_tag]   <= kid_tag_q;
      incr_of_q[kid_tag_q] <= free_tag;
    end
    if (rsp_incr && !rsp_pair_done) begin
      held_major_q[rsp_tag] <= leaf_major(md_rsp_i.data);
      held_minor_q[rsp_tag] <= rsp_minor;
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
      if (mdq_push) begin
        kind_q[free_tag]   <= issue_kid ? SerSetKeyId : pick_op.kind;
        intern_q[free_tag] <= issue_int;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mdq_push) begin
      up_tag_q[free_tag] <= pick_op.up_tag;
      line_q[free_tag]   <= pick_op.line;
      keyid_q[free_tag]  <= pick_op.keyid;
      port_q[free_tag]   <= pick_port;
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
      ctr_rsp_valid_q <= answer_plain || held_answer || park_answer;
      mac_rsp_valid_q <= rsp_mac;
      if (answer_plain) begin
        ctr_rsp_q <= '{
            tag: up_tag_q[ctr_answer_tag],
            ctr: data_ctr(epoch_i[line_region(ans_line)], ctr_answer_major, ctr_answer_minor),
            zero: ctr_answer_zero,
            fail: ctr_answer_fail,
            overflow: 1'b0
        };
      end else if (held_answer) begin
        ctr_rsp_q <= '{
            tag: lock_tag_q,
            ctr: data_ctr(lock_epoch, lock_major_q + major_t'(1), minor_t'(1)),
            zero: 1'b0,
            fail: held_answer_fail,
            overflow: 1'b0
        };
      end else if (park_answer) begin
        ctr_rsp_q <= '{
            tag: park_head.up_tag,
            ctr:
            data_ctr
            (
                lock_epoch, lock_major_q + major_t'(1), park_head.zero ? minor_t'(0) : minor_t'(1)
            ),
            zero: park_head.zero,
            fail: park_head.fail || lock_fail_q,
            overflow: 1'b0
        };
      end
      if (rsp_mac) begin
        mac_rsp_q <= '{
            tag: up_tag_q[rsp_tag],
            mac: mac_word(md_rsp_i.data, rsp_line[MdWordW-1:0]),
            fail: md_rsp_i.fail
        };
      end
    end
  end

  assign ctr_rsp_valid_o = ctr_rsp_valid_q;
  assign ctr_rsp_o = ctr_rsp_q;
  assign mac_rsp_valid_o = mac_rsp_valid_q;
  assign mac_rsp_o = mac_rsp_q;

  assign idle_o = (busy_q == '0) && (mdq_count == '0) && !kid_sent_q && !ctr_rsp_valid_q &&
      !mac_rsp_valid_q && lock_state_q == LockIdle && !park_any && !defer_any && !retry_busy_q;

  // Handshakes
  `NHN_ASSERT_HANDSHAKE(ctr_req_hold, ctr_req_valid_i, ctr_req_ready_o, ctr_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mac_req_hold, mac_req_valid_i, mac_req_ready_o, mac_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(md_req_hold, md_req_valid_o, md_req_ready_i, md_req_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(valid_known, {ctr_req_ready_o, mac_req_ready_o, ctr_rsp_valid_o,
                                  mac_rsp_valid_o, md_req_valid_o, page_lock_valid_o}, clk_i,
                    rst_ni)

  // Tags
  `NHN_ASSERT_INIT(tags_fit, NumSerTags == (1 << MdTagW))
  `NHN_ASSERT(rsp_for_busy_tag, md_rsp_valid_i |-> busy_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(kid_before_increment, kid_sent_q |-> ctr_valid && ctr_op.op == CtrIncr, clk_i, rst_ni)
  `NHN_ASSERT(overflow_only_on_increment,
              md_rsp_valid_i && md_rsp_i.overflow |-> rsp_kind == SerCtrIncr && !rsp_intern, clk_i,
              rst_ni)
  `NHN_ASSERT(new_tag_free, issue_new |-> !busy_q[free_tag], clk_i, rst_ni)
  `NHN_ASSERT(kid_answered_once, rsp_kid |-> !kid_done_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(held_once, rsp_incr |-> !held_q[rsp_tag], clk_i, rst_ni)

  // Page lock
  `NHN_ASSERT(no_overflow_answer, ctr_rsp_valid_o |-> !ctr_rsp_o.overflow, clk_i, rst_ni)
  `NHN_ASSERT(plain_answer_not_overflow, answer_plain |-> !ctr_answer_overflow, clk_i, rst_ni)
  `NHN_ASSERT(lock_with_state, lock_q == (lock_state_q != LockIdle), clk_i, rst_ni)
  `NHN_ASSERT(lock_ops_while_locked, rsp_intern |-> lock_q, clk_i, rst_ni)
  `NHN_ASSERT(park_push_fits, park_push |-> park_push_ready, clk_i, rst_ni)
  `NHN_ASSERT(park_one_source, !(early_push && port_park), clk_i, rst_ni)
  `NHN_ASSERT(defer_push_fits, defer_push |-> !defer_valid_q[defer_wr_q], clk_i, rst_ni)
  `NHN_ASSERT(hot_pages_unique, $countones(hot_seen_hit) <= 1 && $countones(hot_issue_hit) <= 1,
              clk_i, rst_ni)
  `NHN_ASSERT(hot_counted_has_entry, hot_answer |-> hot_answer_hit != '0, clk_i, rst_ni)
  `NHN_ASSERT(page_queue_fits, park_count < ParkCountW'(LinesPerPage), clk_i, rst_ni)
  `NHN_ASSERT(early_only_before_go, early_push |-> lock_state_q == LockRead, clk_i, rst_ni)
  `NHN_ASSERT(finish_while_running, seq_finish |-> lock_state_q == LockRun, clk_i, rst_ni)
  `NHN_ASSERT(active_with_lock, seq_active_o == lock_q, clk_i, rst_ni)

endmodule
