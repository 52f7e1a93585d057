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

  typedef logic [N-1:0] vec_t;

  vec_t            above;
  logic [IdxW-1:0] idx;

  // Mark every bit above the lowest request, with a doubling prefix OR so
  // that the depth grows with log2(N)
  always_comb begin
    above = req_i << 1;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      above = above | (above << shift);
    end
  end

  assign onehot_o = req_i & ~above;
  assign valid_o  = req_i != '0;

  // Encode the one-hot result
  always_comb begin
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot_o[i]) begin
        idx = idx | IdxW'(i);
      end
    end
  end

  assign idx_o = idx;

  `NHN_ASSERT_INIT(inputs_nonzero, N > 0)
  // Check only settled inputs, because the asserts run from time zero
  `NHN_ASSERT_COMB(result_onehot, $isunknown(req_i) || $onehot0(onehot_o))
  `NHN_ASSERT_COMB(result_requested, $isunknown(req_i) || (onehot_o & ~req_i) == '0)
  `NHN_ASSERT_COMB(result_lowest, $isunknown(req_i) || (req_i & (onehot_o - vec_t'(1))) == '0)
  `NHN_ASSERT_COMB(valid_means_result, $isunknown(req_i) || valid_o == (onehot_o != '0))

endmodule
