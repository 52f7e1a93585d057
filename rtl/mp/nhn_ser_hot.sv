// Serializer hot pages

`include "nhn_assert.svh"

module nhn_ser_hot
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_data_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Leaf contents answered by the metadata
    input  logic       seen_valid_i,
    input  page_addr_t seen_page_i,
    input  line_data_t seen_leaf_i,
    // Increment of the data path: asking to start, and sent to the metadata
    input  page_addr_t incr_page_i,
    input  logic       incr_check_i,
    output logic       incr_wait_o,
    input  logic       incr_issue_i,
    input  md_tag_t    incr_tag_i,
    // Counter answers
    input  logic       answer_i,
    input  md_tag_t    answer_tag_i,
    input  page_addr_t answer_page_i
);

  localparam int unsigned HotPages = 8;
  localparam int unsigned HotCountW = $clog2(NumSerTags + 1);

  typedef logic [HotCountW-1:0] hot_count_t;

  logic          [        HotPages-1:0] valid_q;
  page_addr_t    [        HotPages-1:0] page_q;
  hot_count_t                           count_q       [HotPages];
  ser_tag_mask_t                        counted_q;

  logic                                 any_max;
  logic          [        HotPages-1:0] seen_hit;
  logic          [        HotPages-1:0] incr_hit;
  logic          [        HotPages-1:0] answer_hit;
  logic          [        HotPages-1:0] reusable;
  logic          [        HotPages-1:0] reusable_pick;
  logic                                 reusable_any;

  // The one-hot pick is used, its index is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(HotPages)-1:0] reusable_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [        HotPages-1:0] alloc;
  logic                                 issue;
  logic                                 answer;

  // Find a line at the last minor in the answered leaf
  always_comb begin
    any_max = 1'b0;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (leaf_minor(seen_leaf_i, page_line_t'(i)) == MinorMax) any_max = 1'b1;
    end
  end

  // Match the three pages against the entries
  always_comb begin
    for (int e = 0; e < HotPages; e++) begin
      seen_hit[e]   = valid_q[e] && page_q[e] == seen_page_i;
      incr_hit[e]   = valid_q[e] && page_q[e] == incr_page_i;
      answer_hit[e] = valid_q[e] && page_q[e] == answer_page_i;
    end
  end

  assign issue  = incr_issue_i;
  assign answer = answer_i && counted_q[answer_tag_i];

  // Take the lowest entry that is free or has nothing in flight
  always_comb begin
    for (int e = 0; e < HotPages; e++) begin
      reusable[e] = !valid_q[e] || count_q[e] == '0 && !(issue && incr_hit[e]);
    end
  end

  nhn_prio_enc #(
      .N(HotPages)
  ) u_alloc_pick (
      .req_i   (reusable),
      .onehot_o(reusable_pick),
      .idx_o   (reusable_idx),
      .valid_o (reusable_any)
  );

  assign alloc = (seen_valid_i && any_max && seen_hit == '0 && reusable_any) ? reusable_pick : '0;

  // Hold an increment while another of its hot page is in flight
  always_comb begin
    incr_wait_o = 1'b0;
    for (int e = 0; e < HotPages; e++) begin
      if (incr_hit[e] && count_q[e] != '0) incr_wait_o = 1'b1;
    end
    if (!incr_check_i) incr_wait_o = 1'b0;
  end

  // Count the increments in flight per entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      counted_q <= '0;
      for (int e = 0; e < HotPages; e++) begin
        count_q[e] <= '0;
      end
    end else begin
      if (answer) counted_q[answer_tag_i] <= 1'b0;
      if (issue) counted_q[incr_tag_i] <= incr_hit != '0;
      for (int e = 0; e < HotPages; e++) begin
        hot_count_t count;
        count = count_q[e];
        if (issue && incr_hit[e]) count = count + hot_count_t'(1);
        if (answer && answer_hit[e]) count = count - hot_count_t'(1);
        if (alloc[e]) begin
          valid_q[e] <= 1'b1;
          count = '0;
        end else if (seen_valid_i && seen_hit[e]) begin
          valid_q[e] <= any_max || count != '0;
        end
        count_q[e] <= count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < HotPages; e++) begin
      if (alloc[e]) page_q[e] <= seen_page_i;
    end
  end

  `NHN_ASSERT(pages_unique, $countones(seen_hit) <= 1 && $countones(incr_hit) <= 1, clk_i, rst_ni)
  `NHN_ASSERT(counted_has_entry, answer |-> answer_hit != '0, clk_i, rst_ni)
  `NHN_ASSERT(counted_tag_free, issue |-> !counted_q[incr_tag_i], clk_i, rst_ni)

endmodule
