// Counter serializer properties

`include "nhn_assert.svh"

module nhn_ctr_ser_props
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     ctr_req_valid_i,
    input ctr_req_t ctr_req_i,
    input logic     ctr_req_ready_o,
    input logic     ctr_rsp_valid_o,
    input ctr_rsp_t ctr_rsp_o
);

  logic             ctr_take;
  logic             a_armed_q;
  logic             a_done_q;
  logic             b_armed_q;
  mp_tag_t          a_tag_q;
  mp_tag_t          b_tag_q;
  line_addr_t       a_line_q;
  logic             a_answer;
  logic             b_answer;
  logic             watch_a;
  logic             watch_b;
  logic       [7:0] roll_q;

  assign ctr_take = ctr_req_valid_i && ctr_req_ready_o;

  // Pick the increments to follow at random
  always_ff @(posedge clk_i) begin
    roll_q <= 8'($urandom);
  end

  assign watch_a  = roll_q[7:5] == '0;
  assign watch_b  = roll_q[4] == 1'b0;
  assign a_answer = a_armed_q && ctr_rsp_valid_o && ctr_rsp_o.tag == a_tag_q;
  assign b_answer = b_armed_q && ctr_rsp_valid_o && ctr_rsp_o.tag == b_tag_q;

  // Follow two increments of one line, A taken before B, until B's answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_armed_q <= 1'b0;
      a_done_q  <= 1'b0;
      b_armed_q <= 1'b0;
      a_tag_q   <= '0;
      b_tag_q   <= '0;
      a_line_q  <= '0;
    end else if (b_answer) begin
      a_armed_q <= 1'b0;
      a_done_q  <= 1'b0;
      b_armed_q <= 1'b0;
    end else begin
      if (!a_armed_q && watch_a && ctr_take && ctr_req_i.op == CtrIncr) begin
        a_armed_q <= 1'b1;
        a_done_q  <= 1'b0;
        a_tag_q   <= ctr_req_i.tag;
        a_line_q  <= ctr_req_i.line;
      end
      if (a_armed_q && !b_armed_q && watch_b && ctr_take && ctr_req_i.op == CtrIncr &&
          ctr_req_i.line == a_line_q) begin
        b_armed_q <= 1'b1;
        b_tag_q   <= ctr_req_i.tag;
      end
      if (a_answer) a_done_q <= 1'b1;
      // Follow another increment once A is answered and no B was seen
      if (a_armed_q && !b_armed_q && a_done_q) a_armed_q <= 1'b0;
    end
  end

  // The later increment of a line never gets its counter first
  `NHN_ASSERT(increments_in_order, b_answer && !ctr_rsp_o.fail |-> a_done_q, clk_i, rst_ni)

endmodule
