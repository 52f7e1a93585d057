// Lowest-set-bit priority encoder

`include "nhn_assert.svh"

module nhn_prio_enc #(
    parameter int unsigned N = 4
) (
    input  logic [                      N-1:0] req_i,
    output logic [                      N-1:0] onehot_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] idx_o,
    output logic                               valid_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned GroupW = 8;
  localparam int unsigned LowW = $clog2(GroupW);
  localparam int unsigned Groups = (N + GroupW - 1) / GroupW;
  localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned PadN = Groups * GroupW;

  typedef logic [N-1:0] vec_t;
  typedef logic [PadN-1:0] pad_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [Groups-1:0] group_mask_t;
  typedef logic [LowW-1:0] low_t;
  typedef logic [GroupIdxW-1:0] group_idx_t;

  pad_t                     req_pad;
  pad_t                     onehot_pad;
  group_mask_t              group_any;
  group_mask_t              group_below;
  group_mask_t              group_first;
  group_t      [Groups-1:0] first_in_group;
  low_t        [Groups-1:0] low_in_group;
  group_idx_t               group_idx;
  low_t                     low_idx;

  assign req_pad = pad_t'(req_i);

  // Find the lowest request of each group of eight. Synthesis keeps the two
  // levels apart, where one flat search over a wide vector became a ripple
  // chain of about 40 gates.
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_t bits;
      group_t below;
      bits  = req_pad[g*GroupW+:GroupW];
      below = '0;
      for (int i = 1; i < GroupW; i++) begin
        below[i] = below[i-1] | bits[i-1];
      end
      group_any[g] = bits != '0;
      first_in_group[g] = bits & ~below;
      low_in_group[g] = '0;
      for (int i = 0; i < GroupW; i++) begin
        if (first_in_group[g][i]) low_in_group[g] = low_in_group[g] | low_t'(i);
      end
    end
  end

  // Pick the lowest group with a request
  always_comb begin
    group_below = '0;
    for (int g = 1; g < Groups; g++) begin
      group_below[g] = group_below[g-1] | group_any[g-1];
    end
    group_first = group_any & ~group_below;
  end

  // Combine the two levels
  always_comb begin
    group_idx = '0;
    low_idx   = '0;
    for (int g = 0; g < Groups; g++) begin
      onehot_pad[g*GroupW+:GroupW] = group_first[g] ? first_in_group[g] : '0;
      if (group_first[g]) begin
        group_idx = group_idx | group_idx_t'(g);
        low_idx   = low_idx | low_in_group[g];
      end
    end
  end

  assign onehot_o = onehot_pad[N-1:0];
  assign idx_o    = IdxW'({group_idx, low_idx});
  assign valid_o  = group_any != '0;

  `NHN_ASSERT_INIT(inputs_nonzero, N > 0)
  // Check only settled inputs, because the asserts run from time zero
  `NHN_ASSERT_COMB(result_onehot, $isunknown(req_i) || $onehot0(onehot_o))
  `NHN_ASSERT_COMB(result_requested, $isunknown(req_i) || (onehot_o & ~req_i) == '0)
  `NHN_ASSERT_COMB(result_lowest, $isunknown(req_i) || (req_i & (onehot_o - vec_t'(1))) == '0)
  `NHN_ASSERT_COMB(valid_means_result, $isunknown(req_i) || valid_o == (onehot_o != '0))
  `NHN_ASSERT_COMB(index_matches_result, $isunknown(req_i) || !valid_o || onehot_o[idx_o])

endmodule
