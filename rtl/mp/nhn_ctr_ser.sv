// Counter serializer

`include "nhn_assert.svh"

module nhn_ctr_ser
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Counter and data MAC requests from the data path
    input  logic                      ctr_req_valid_i,
    input  ctr_req_t                  ctr_req_i,
    output logic                      ctr_req_ready_o,
    output logic                      ctr_rsp_valid_o,
    output ctr_rsp_t                  ctr_rsp_o,
    input  logic                      mac_req_valid_i,
    input  mac_req_t                  mac_req_i,
    output logic                      mac_req_ready_o,
    output logic                      mac_rsp_valid_o,
    output mac_rsp_t                  mac_rsp_o,
    // Region epochs
    input  epoch_t   [NumRegions-1:0] epoch_i,
    // Metadata client port
    output logic                      md_req_valid_o,
    output md_req_t                   md_req_o,
    input  logic                      md_req_ready_i,
    input  logic                      md_rsp_valid_i,
    input  md_rsp_t                   md_rsp_i,
    // Status
    output logic                      idle_o
);

  import nhn_mp_data_pkg::*;

  localparam int unsigned MdCountW = $clog2(MdQueueDepth + 1);
  localparam int unsigned SrcIdxW = (NumSerSources > 1) ? $clog2(NumSerSources) : 1;

  logic                              enable_q;

  // Operations in flight by metadata tag
  ser_tag_mask_t                     busy_q;
  ser_tag_mask_t                     alloc_mask;
  ser_tag_mask_t                     free_mask;
  ser_kind_e                         kind_q              [NumSerTags];
  mp_tag_t                           up_tag_q            [NumSerTags];
  line_addr_t                        line_q              [NumSerTags];
  logic                              free_any;
  md_tag_t                           free_tag;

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
  logic                              need_kid;
  ser_op_t                           kid_op;

  // Metadata requests
  logic                              issue_kid;
  logic                              issue_new;
  logic                              mdq_push;
  logic                              mdq_push_ready;
  md_req_t                           mdq_data;
  logic          [     MdCountW-1:0] mdq_count;

  // Metadata responses
  md_tag_t                           rsp_tag;
  ser_kind_e                         rsp_kind;
  line_addr_t                        rsp_line;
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

  // Take nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Gather the requests of each source
  assign src_valid[SerSrcCtr] = ctr_req_valid_i;
  assign src_op[SerSrcCtr] = '{
          kind: (ctr_req_i.op == CtrIncr) ? SerCtrIncr : SerCtrRead,
          up_tag: ctr_req_i.tag,
          line: ctr_req_i.line,
          keyid: ctr_req_i.keyid,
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

  assign free_any = busy_q != '1;

  // Send the key ID update of an increment ahead of the increment. The key ID
  // line is checked against its leaf's version, so it must be read before the
  // increment raises that version. Each goes out with its own tag, and
  // requests of one source keep their order.
  assign pick_src = kid_sent_q ? SrcIdxW'(SerSrcCtr) : src_idx;
  assign pick_valid = kid_sent_q ? ctr_req_valid_i : src_any;
  assign pick_op = src_op[pick_src];
  assign need_kid = pick_valid && (pick_op.kind == SerCtrIncr) && !kid_sent_q;
  assign kid_op = '{
          kind: SerSetKeyId,
          up_tag: pick_op.up_tag,
          line: pick_op.line,
          keyid: pick_op.keyid,
          value: '0
      };
  assign issue_kid = enable_q && need_kid && free_any && mdq_push_ready;
  assign issue_new = enable_q && pick_valid && !need_kid && free_any && mdq_push_ready;
  assign mdq_push = issue_kid || issue_new;
  assign mdq_data = issue_kid ? ser_md_req(kid_op, free_tag) : ser_md_req(pick_op, free_tag);

  assign ctr_req_ready_o = issue_new && (pick_src == SrcIdxW'(SerSrcCtr));
  assign mac_req_ready_o = issue_new && (pick_src == SrcIdxW'(SerSrcMac));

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
  assign rsp_ctr = md_rsp_valid_i && (rsp_kind == SerCtrRead || rsp_kind == SerCtrIncr);
  assign rsp_kid = md_rsp_valid_i && (rsp_kind == SerSetKeyId);
  assign rsp_incr = md_rsp_valid_i && (rsp_kind == SerCtrIncr);
  assign rsp_mac = md_rsp_valid_i && (rsp_kind == SerMacRead || rsp_kind == SerMacWrite);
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
      kid_sent_q <= 1'b0;
      for (int t = 0; t < NumSerTags; t++) begin
        kind_q[t] <= SerCtrRead;
      end
    end else begin
      busy_q <= (busy_q | alloc_mask) & ~free_mask;
      if (issue_kid) begin
        kid_sent_q <= 1'b1;
      end else if (issue_new) begin
        kid_sent_q <= 1'b0;
      end
      if (mdq_push) begin
        kind_q[free_tag] <= issue_kid ? SerSetKeyId : pick_op.kind;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mdq_push) begin
      up_tag_q[free_tag] <= pick_op.up_tag;
      line_q[free_tag]   <= pick_op.line;
    end
  end

  // Answer the data path a cycle after the metadata response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_rsp_valid_q <= 1'b0;
      ctr_rsp_q       <= '0;
      mac_rsp_valid_q <= 1'b0;
      mac_rsp_q       <= '0;
    end else begin
      ctr_rsp_valid_q <= ctr_answer;
      mac_rsp_valid_q <= rsp_mac;
      if (ctr_answer) begin
        ctr_rsp_q <= '{
            tag: up_tag_q[ctr_answer_tag],
            ctr:
            data_ctr
            (
                epoch_i[line_region(line_q[ctr_answer_tag])], ctr_answer_major, ctr_answer_minor
            ),
            zero: (rsp_kind == SerCtrRead) && !md_rsp_i.fail && (rsp_minor == '0),
            fail: ctr_answer_fail,
            overflow: ctr_answer_overflow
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
      !mac_rsp_valid_q;

  // Handshakes
  `NHN_ASSERT_HANDSHAKE(ctr_req_hold, ctr_req_valid_i, ctr_req_ready_o, ctr_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mac_req_hold, mac_req_valid_i, mac_req_ready_o, mac_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(md_req_hold, md_req_valid_o, md_req_ready_i, md_req_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(valid_known, {ctr_req_ready_o, mac_req_ready_o, ctr_rsp_valid_o,
                                  mac_rsp_valid_o, md_req_valid_o}, clk_i, rst_ni)

  // Tags
  `NHN_ASSERT_INIT(tags_fit, NumSerTags == (1 << MdTagW))
  `NHN_ASSERT(rsp_for_busy_tag, md_rsp_valid_i |-> busy_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(kid_before_increment, kid_sent_q |-> ctr_req_valid_i && ctr_req_i.op == CtrIncr,
              clk_i, rst_ni)
  `NHN_ASSERT(overflow_only_on_increment,
              md_rsp_valid_i && md_rsp_i.overflow |-> rsp_kind == SerCtrIncr, clk_i, rst_ni)
  `NHN_ASSERT(new_tag_free, issue_new |-> !busy_q[free_tag], clk_i, rst_ni)
  `NHN_ASSERT(kid_answered_once, rsp_kid |-> !kid_done_q[rsp_tag], clk_i, rst_ni)
  `NHN_ASSERT(held_once, rsp_incr |-> !held_q[rsp_tag], clk_i, rst_ni)

endmodule
