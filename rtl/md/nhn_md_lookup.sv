// Metadata cache MSHR and pin lookups

`include "nhn_assert.svh"

module nhn_md_lookup
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    // Operation and the tag row of its set
    // The lookups use the kind, line and MSHR of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  md_op_t                        op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  md_tag_row_t                   row_i,
    // MSHRs and pins
    input  mshr_mask_t                    mshr_valid_i,
    input  md_line_t     [NumMdMshrs-1:0] mshr_line_i,
    input  logic         [   NumPins-1:0] pin_valid_i,
    input  md_line_t     [   NumPins-1:0] pin_line_i,
    // Results
    output logic                          mshr_hit_o,
    output md_mshr_t                      mshr_o,
    output md_way_mask_t                  pin_way_o,
    output logic                          self_pinned_o
);

  // The MSHR that holds the line; an install names its own
  mshr_mask_t match;
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t match_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  md_mshr_t   match_idx;
  logic       match_any;

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      match[m] = mshr_valid_i[m] && mshr_line_i[m] == op_i.line;
    end
  end

  nhn_prio_enc #(
      .N(NumMdMshrs)
  ) u_match (
      .req_i   (match),
      .onehot_o(match_onehot),
      .idx_o   (match_idx),
      .valid_o (match_any)
  );

  assign mshr_hit_o = op_i.pop != PopInstall && match_any;
  assign mshr_o     = (op_i.pop == PopInstall) ? op_i.mshr : match_idx;

  // Ways and the line held by a pin
  always_comb begin
    pin_way_o     = '0;
    self_pinned_o = 1'b0;
    for (int p = 0; p < NumPins; p++) begin
      for (int w = 0; w < MdWays; w++) begin
        if (pin_valid_i[p] && pin_line_i[p] == md_way_line(
                row_i[w].tag, md_line_set(op_i.line)
            )) begin
          pin_way_o[w] = 1'b1;
        end
      end
      if (pin_valid_i[p] && pin_line_i[p] == op_i.line) self_pinned_o = 1'b1;
    end
  end

  `NHN_ASSERT_COMB(line_in_one_mshr, $onehot0(match) || $isunknown(match))

endmodule
