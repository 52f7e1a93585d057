// Key ID line pins

`include "nhn_assert.svh"

module nhn_md_pin
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Key ID update issued
    input  logic                     set_i,
    input  md_line_t                 set_line_i,
    // Key ID update answered
    input  logic                     done_i,
    input  md_line_t                 done_line_i,
    // Increment of the leaf answered
    input  logic                     clear_i,
    input  page_addr_t               clear_page_i,
    // State
    output logic       [NumPins-1:0] valid_o,
    output logic       [NumPins-1:0] done_o,
    output md_line_t   [NumPins-1:0] line_o,
    output page_addr_t [NumPins-1:0] page_o,
    output logic                     full_o
);

  logic       [                            NumPins-1:0] valid_q;
  logic       [                            NumPins-1:0] done_q;
  md_line_t   [                            NumPins-1:0] line_q;
  page_addr_t [                            NumPins-1:0] page_q;

  logic       [                            NumPins-1:0] free_mask;
  logic       [                            NumPins-1:0] set_mask;
  logic       [                            NumPins-1:0] done_mask;
  logic       [                            NumPins-1:0] clear_mask;

  // Take the lowest free entry
  logic       [                            NumPins-1:0] open_match;
  logic       [                            NumPins-1:0] done_match;
  logic       [                            NumPins-1:0] done_first;
  logic       [                            NumPins-1:0] clear_first;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [(NumPins > 1 ? $clog2(NumPins) : 1)-1:0] free_idx;
  logic       [(NumPins > 1 ? $clog2(NumPins) : 1)-1:0] done_idx;
  logic       [(NumPins > 1 ? $clog2(NumPins) : 1)-1:0] clear_idx;
  logic                                                 free_any;
  logic                                                 done_any;
  logic                                                 clear_any;
  /* verilator lint_on UNUSEDSIGNAL */

  nhn_prio_enc #(
      .N(NumPins)
  ) u_free (
      .req_i   (~valid_q),
      .onehot_o(free_mask),
      .idx_o   (free_idx),
      .valid_o (free_any)
  );

  assign set_mask = set_i ? free_mask : '0;

  // Mark the one open pin of the line, and drop one answered pin of the page
  always_comb begin
    for (int p = 0; p < NumPins; p++) begin
      open_match[p] = valid_q[p] && !done_q[p] && line_q[p] == done_line_i;
      done_match[p] = valid_q[p] && done_q[p] && page_q[p] == clear_page_i;
    end
  end

  nhn_prio_enc #(
      .N(NumPins)
  ) u_done (
      .req_i   (open_match),
      .onehot_o(done_first),
      .idx_o   (done_idx),
      .valid_o (done_any)
  );

  nhn_prio_enc #(
      .N(NumPins)
  ) u_clear (
      .req_i   (done_match),
      .onehot_o(clear_first),
      .idx_o   (clear_idx),
      .valid_o (clear_any)
  );

  assign done_mask  = done_i ? done_first : '0;
  assign clear_mask = clear_i ? clear_first : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      done_q  <= '0;
    end else begin
      valid_q <= (valid_q | set_mask) & ~clear_mask;
      done_q  <= (done_q | done_mask) & ~set_mask;
    end
  end

  // Load the line into the lowest free entry on every cycle, so the late issue
  // grant reaches only the valid and done flags. A free entry's line is unused.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPins; p++) begin
      if (free_mask[p]) begin
        line_q[p] <= set_line_i;
        page_q[p] <= md_line_page(set_line_i);
      end
    end
  end

  assign valid_o = valid_q;
  assign done_o  = done_q;
  assign line_o  = line_q;
  assign page_o  = page_q;
  assign full_o  = valid_q == '1;

  `NHN_ASSERT(set_has_room, set_i |-> !full_o, clk_i, rst_ni)
  `NHN_ASSERT(set_key_id_line, set_i |-> md_line_kind(set_line_i) == MdKindKeyId, clk_i, rst_ni)
  `NHN_ASSERT(done_has_pin, done_i |-> done_mask != '0, clk_i, rst_ni)

  // One open pin per line, because its increment waits for the update
  for (genvar a = 0; a < NumPins; a++) begin : g_open
    for (genvar b = a + 1; b < NumPins; b++) begin : g_pair
      `NHN_ASSERT(open_once,
                  !(valid_q[a] && !done_q[a] && valid_q[b] && !done_q[b] && line_q[a] == line_q[b]),
                  clk_i, rst_ni)
    end
  end

endmodule
