// Round-robin arbiter

`include "nhn_assert.svh"

module nhn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    input  logic                               advance_i,
    output logic [                      N-1:0] gnt_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] gnt_idx_o,
    output logic                               valid_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  typedef logic [N-1:0] vec_t;

  // Bits that lie above the lowest set bit of the input. A doubling prefix OR
  // keeps the depth logarithmic in N for the 64-input arbiters.
  function automatic vec_t above_lowest(vec_t bits);
    vec_t below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  function automatic vec_t lowest_one(vec_t bits);
    return bits & ~above_lowest(bits);
  endfunction

  vec_t            mask_q;
  vec_t            masked_req;
  logic [IdxW-1:0] idx;

  // Let requests at or after the pointer win first
  assign masked_req = req_i & mask_q;
  assign gnt_o      = (masked_req != '0) ? lowest_one(masked_req) : lowest_one(req_i);
  assign valid_o    = req_i != '0;

  // Encode the grant
  always_comb begin
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        idx = idx | IdxW'(i);
      end
    end
  end

  assign gnt_idx_o = idx;

  // Move the pointer past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && valid_o) begin
      mask_q <= above_lowest(gnt_o);
    end
  end

  `NHN_ASSERT_INIT(inputs_nonzero, N > 0)
  `NHN_ASSERT_ONEHOT0(grant_onehot, gnt_o, clk_i, rst_ni)
  `NHN_ASSERT(grant_requested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(valid_means_grant, valid_o == (gnt_o != '0), clk_i, rst_ni)
  `NHN_ASSERT(index_matches_grant, valid_o |-> gnt_o[gnt_idx_o], clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(request_known, req_i, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(advance_known, advance_i, clk_i, rst_ni)

endmodule
