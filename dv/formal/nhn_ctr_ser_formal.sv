// Counter serializer order proof harness

module nhn_ctr_ser_formal
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
#(
    parameter int unsigned MdDepth = 16
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         ctr_req_valid_i,
    input ctr_req_t                     ctr_req_i,
    input epoch_t      [NumRegions-1:0] epoch_i,
    input logic                         md_req_ready_i,
    input logic                         md_rsp_valid_i,
    input md_rsp_t                      md_rsp_i,
    input logic                         seq_avail_i,
    input trk_idx_t                     seq_idx_i,
    input logic                         lock_page_busy_i,
    input logic                         reenc_req_ready_i,
    input logic                         reenc_done_valid_i,
    input reenc_done_t                  reenc_done_i,
    input logic                         mark_ready_i,
    input logic                         mark_done_i,
    input logic                         write_done_valid_i,
    input mp_tag_t                      write_done_tag_i,
    input minor_t      [           3:0] minor_init_i,
    input logic                         watch_a_i,
    input logic                         watch_b_i
);

  localparam int unsigned MdIdxW = $clog2(MdDepth);

  typedef logic [MdIdxW:0] md_count_t;

  /* verilator lint_off UNUSEDSIGNAL */
  logic       ctr_req_ready_o;
  logic       ctr_rsp_valid_o;
  ctr_rsp_t   ctr_rsp_o;
  logic       mac_req_ready_o;
  logic       mac_rsp_valid_o;
  mac_rsp_t   mac_rsp_o;
  logic       md_req_valid_o;
  md_req_t    md_req_o;
  logic       page_lock_valid_o;
  page_addr_t page_lock_page_o;
  logic       seq_take_o;
  trk_mask_t  seq_release_o;
  logic       seq_active_o;
  logic       reenc_req_valid_o;
  reenc_req_t reenc_req_o;
  logic       mark_valid_o;
  line_mark_t mark_o;
  logic       reenc_event_o;
  logic       idle_o;
  /* verilator lint_on UNUSEDSIGNAL */

  nhn_ctr_ser u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctr_req_valid_i   (ctr_req_valid_i),
      .ctr_req_i         (ctr_req_i),
      .ctr_req_ready_o   (ctr_req_ready_o),
      .ctr_rsp_valid_o   (ctr_rsp_valid_o),
      .ctr_rsp_o         (ctr_rsp_o),
      .mac_req_valid_i   (1'b0),
      .mac_req_i         ('0),
      .mac_req_ready_o   (mac_req_ready_o),
      .mac_rsp_valid_o   (mac_rsp_valid_o),
      .mac_rsp_o         (mac_rsp_o),
      .epoch_i           (epoch_i),
      .md_req_valid_o    (md_req_valid_o),
      .md_req_o          (md_req_o),
      .md_req_ready_i    (md_req_ready_i),
      .md_rsp_valid_i    (md_rsp_valid_i),
      .md_rsp_i          (md_rsp_i),
      .page_lock_valid_o (page_lock_valid_o),
      .page_lock_page_o  (page_lock_page_o),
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
      .mark_o            (mark_o),
      .mark_ready_i      (mark_ready_i),
      .mark_done_i       (mark_done_i),
      .write_done_valid_i(write_done_valid_i),
      .write_done_tag_i  (write_done_tag_i),
      .reenc_event_o     (reenc_event_o),
      .idle_o            (idle_o)
  );

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;
  always_comb if (first) assume (!rst_ni);

  // Requests use two lines on each of two pages of region 0
  function automatic logic [1:0] line_code(line_addr_t line);
    return {line[PageLineW], line[0]};
  endfunction

  function automatic line_addr_t code_line(logic [1:0] code);
    line_addr_t line;
    line = '0;
    line[PageLineW] = code[1];
    line[0] = code[0];
    return line;
  endfunction

  logic ctr_take;
  assign ctr_take = ctr_req_valid_i && ctr_req_ready_o;

  env_lines :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !ctr_req_valid_i || ctr_req_i.line == code_line(
      line_code(ctr_req_i.line)
  ));

  // A request stays until it is taken, and its tag is not in use
  logic     [(1 << MpTagW)-1:0] tag_busy_q;
  logic                         req_wait_q;
  ctr_req_t                     req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
      req_wait_q <= 1'b0;
      req_q      <= '0;
    end else begin
      if (ctr_take) tag_busy_q[ctr_req_i.tag] <= 1'b1;
      if (ctr_rsp_valid_o) tag_busy_q[ctr_rsp_o.tag] <= 1'b0;
      req_wait_q <= ctr_req_valid_i && !ctr_req_ready_o;
      req_q      <= ctr_req_i;
    end
  end

  env_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !req_wait_q || ctr_req_valid_i && ctr_req_i == req_q);
  env_tag_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !ctr_req_valid_i || req_wait_q || !tag_busy_q[ctr_req_i.tag]);

  // Metadata model: answers in issue order, applying increments, reads and
  // rekeys to the minors of the four lines. An increment that finds 127
  // leaves the line unchanged and reports an overflow.
  typedef struct packed {
    md_tag_t    tag;
    md_op_e     op;
    logic       leaf;
    logic       page;
    page_line_t idx;
  } md_op_t;

  md_op_t    [MdDepth-1:0] md_q;
  md_count_t               md_count_q;
  minor_t    [        3:0] minor_q;
  md_op_t                  md_head;
  md_op_t                  md_new;
  logic                    md_push;
  logic                    md_pop;
  logic      [        1:0] head_code;
  minor_t                  head_minor;
  minor_t                  head_next;

  assign md_push = md_req_valid_o && md_req_ready_i;
  assign md_pop  = md_rsp_valid_i;
  assign md_head = md_q[0];

  always_comb begin
    md_new = '{tag: md_req_o.tag, op: md_req_o.op, leaf: 1'b0, page: 1'b0, idx: md_req_o.idx};
    for (int p = 0; p < 2; p++) begin
      if (md_req_o.line == md_leaf_line(line_page(code_line({p[0], 1'b0})))) begin
        md_new.leaf = 1'b1;
        md_new.page = p[0];
      end
    end
  end

  assign head_code  = {md_head.page, md_head.idx[0]};
  assign head_minor = minor_q[head_code];
  assign head_next  = (head_minor == MinorMax) ? head_minor : head_minor + minor_t'(1);

  env_md_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !md_push || md_count_q < md_count_t'(MdDepth) || md_pop);
  env_md_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !md_rsp_valid_i || md_count_q != '0 && md_rsp_i.tag == md_head.tag);
  env_md_overflow :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !md_rsp_valid_i || md_rsp_i.overflow == (md_head.leaf && md_head.op == MdOpIncrMinor &&
                                               !md_rsp_i.fail && head_minor == MinorMax));
  for (genvar c = 0; c < 4; c++) begin : g_minor
    minor_t after;
    always_comb begin
      after = minor_q[c];
      if (md_head.op == MdOpIncrMinor && head_code == c[1:0] && !md_rsp_i.fail) after = head_next;
      if (md_head.op == MdOpRekeyLeaf && md_head.page == c[1] && !md_rsp_i.fail &&
          after != '0) begin
        after = minor_t'(1);
      end
    end
    env_md_data :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !(md_rsp_valid_i && md_head.leaf && md_head.page == c[1]) ||
        leaf_minor(
        md_rsp_i.data, page_line_t'(c[0])
    ) == after);
  end
  env_md_idx :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(md_push && md_new.leaf && md_new.op == MdOpIncrMinor) || md_req_o.idx[PageLineW-1:1] == '0);

  // The minors start from any value
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      minor_q <= minor_init_i;
    end else if (md_pop && md_head.leaf && !md_rsp_i.fail) begin
      if (md_head.op == MdOpIncrMinor) minor_q[head_code] <= head_next;
      if (md_head.op == MdOpRekeyLeaf) begin
        for (int c = 0; c < 4; c++) begin
          if (c[1] == md_head.page && minor_q[c] != '0) minor_q[c] <= minor_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_q       <= '0;
      md_count_q <= '0;
    end else begin
      md_op_t    [MdDepth-1:0] next;
      md_count_t               count;
      next  = md_q;
      count = md_count_q;
      if (md_pop) begin
        for (int i = 0; i < MdDepth - 1; i++) next[i] = next[i+1];
        count = count - md_count_t'(1);
      end
      if (md_push) begin
        next[count[MdIdxW-1:0]] = md_new;
        count = count + md_count_t'(1);
      end
      md_q       <= next;
      md_count_q <= count;
    end
  end

  // Follow two increments of one line, A taken before B
  logic       a_armed_q;
  logic       a_done_q;
  logic       b_armed_q;
  mp_tag_t    a_tag_q;
  mp_tag_t    b_tag_q;
  line_addr_t a_line_q;
  logic       a_answer;
  logic       b_answer;

  assign a_answer = a_armed_q && ctr_rsp_valid_o && ctr_rsp_o.tag == a_tag_q;
  assign b_answer = b_armed_q && ctr_rsp_valid_o && ctr_rsp_o.tag == b_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_armed_q <= 1'b0;
      a_done_q  <= 1'b0;
      b_armed_q <= 1'b0;
      a_tag_q   <= '0;
      b_tag_q   <= '0;
      a_line_q  <= '0;
    end else begin
      if (!a_armed_q && watch_a_i && ctr_take && ctr_req_i.op == CtrIncr) begin
        a_armed_q <= 1'b1;
        a_tag_q   <= ctr_req_i.tag;
        a_line_q  <= ctr_req_i.line;
      end
      if (a_armed_q && !b_armed_q && watch_b_i && ctr_take && ctr_req_i.op == CtrIncr &&
          ctr_req_i.line == a_line_q) begin
        b_armed_q <= 1'b1;
        b_tag_q   <= ctr_req_i.tag;
      end
      if (a_answer) a_done_q <= 1'b1;
    end
  end

  // The later increment of a line never gets its counter first. A failed
  // answer carries no counter, and the write that gets it is dropped.
  increments_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_answer || ctr_rsp_o.fail || a_done_q);

  cover_both_answered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_answer && a_done_q);
  cover_b_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      b_armed_q && u_dut.u_lock.park_any && u_dut.u_lock.state_q == 3'd2);
  cover_a_deferred :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      a_armed_q && !a_done_q && u_dut.u_lock.defer_any);

endmodule
