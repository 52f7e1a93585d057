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
  localparam int unsigned MaxGroups = 8;
  localparam int unsigned LinesPerGroup = LinesPerPage / MaxGroups;

  typedef logic [HotCountW-1:0] hot_count_t;

  logic          [        HotPages-1:0] valid_q;
  page_addr_t    [        HotPages-1:0] page_q;
  hot_count_t                           count_q       [HotPages];
  ser_tag_mask_t                        counted_q;

  // Answer registered before the entries are matched
  logic                                 seen_valid_q;
  page_addr_t                           seen_page_q;
  logic          [       MaxGroups-1:0] max_group;
  logic          [       MaxGroups-1:0] max_group_q;
  logic                                 answer_q;
  md_tag_t                              answer_tag_q;
  page_addr_t                           answer_page_q;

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

  // Find lines at the last minor in the answered leaf, a flag per group of
  // lines
  always_comb begin
    max_group = '0;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (leaf_minor(seen_leaf_i, page_line_t'(i)) == MinorMax) begin
        max_group[i/LinesPerGroup] = 1'b1;
      end
    end
  end

  // Register the answer and update the entries a cycle later, so that the
  // leaf scan and the tag's counted flag end in flops instead of running on
  // into the page compare and the entry update. Only increments that wait on
  // a hot page see the extra cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= 1'b0;
      answer_q     <= 1'b0;
    end else begin
      seen_valid_q <= seen_valid_i;
      answer_q     <= answer_i && counted_q[answer_tag_i];
    end
  end

  always_ff @(posedge clk_i) begin
    seen_page_q   <= seen_page_i;
    max_group_q   <= max_group;
    answer_tag_q  <= answer_tag_i;
    answer_page_q <= answer_page_i;
  end

  assign any_max = max_group_q != '0;

  // Match the three pages against the entries
  always_comb begin
    for (int e = 0; e < HotPages; e++) begin
      seen_hit[e]   = valid_q[e] && page_q[e] == seen_page_q;
      incr_hit[e]   = valid_q[e] && page_q[e] == incr_page_i;
      answer_hit[e] = valid_q[e] && page_q[e] == answer_page_q;
    end
  end

  assign issue  = incr_issue_i;
  assign answer = answer_q;

  // Take the lowest entry that is free or has nothing in flight. An
  // increment sent to an entry that is taken in the same cycle is not
  // counted, so that the choice starts from flops alone.
  always_comb begin
    for (int e = 0; e < HotPages; e++) begin
      reusable[e] = !valid_q[e] || count_q[e] == '0;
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

  assign alloc = (seen_valid_q && any_max && seen_hit == '0 && reusable_any) ? reusable_pick : '0;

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
      if (answer) counted_q[answer_tag_q] <= 1'b0;
      if (issue) counted_q[incr_tag_i] <= (incr_hit & ~alloc) != '0;
      for (int e = 0; e < HotPages; e++) begin
        hot_count_t count;
        count = count_q[e];
        if (issue && incr_hit[e]) count = count + hot_count_t'(1);
        if (answer && answer_hit[e]) count = count - hot_count_t'(1);
        if (alloc[e]) begin
          valid_q[e] <= 1'b1;
          count = '0;
        end else if (seen_valid_q && seen_hit[e]) begin
          valid_q[e] <= any_max || count != '0;
        end
        count_q[e] <= count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < HotPages; e++) begin
      if (alloc[e]) page_q[e] <= seen_page_q;
    end
  end

  `NHN_ASSERT(pages_unique, $countones(seen_hit) <= 1 && $countones(incr_hit) <= 1, clk_i, rst_ni)
  `NHN_ASSERT(counted_has_entry, answer |-> answer_hit != '0, clk_i, rst_ni)
  `NHN_ASSERT_INIT(groups_fit, LinesPerGroup * MaxGroups == LinesPerPage)

  // A tag answered last cycle can be issued again before its flag clears
  `NHN_ASSERT(counted_tag_free,
              issue |-> !counted_q[incr_tag_i] || answer && answer_tag_q == incr_tag_i, clk_i,
              rst_ni)

endmodule
