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
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = (N + GroupW - 1) / GroupW;

  typedef logic [N-1:0] vec_t;

  vec_t            mask_q;
  vec_t            mask_d;
  vec_t            masked_above;
  vec_t            plain_above;
  vec_t            masked_req;
  vec_t            masked_gnt;
  vec_t            plain_gnt;
  logic            masked_valid;
  logic [IdxW-1:0] masked_idx;
  logic [IdxW-1:0] plain_idx;

  // Let requests at or after the pointer win first
  assign masked_req = req_i & mask_q;

  nhn_prio_enc #(
      .N(N)
  ) u_masked_pick (
      .req_i   (masked_req),
      .onehot_o(masked_gnt),
      .idx_o   (masked_idx),
      .valid_o (masked_valid)
  );

  nhn_prio_enc #(
      .N(N)
  ) u_plain_pick (
      .req_i   (req_i),
      .onehot_o(plain_gnt),
      .idx_o   (plain_idx),
      .valid_o (valid_o)
  );

  assign gnt_o     = masked_valid ? masked_gnt : plain_gnt;
  assign gnt_idx_o = masked_valid ? masked_idx : plain_idx;

  // Mark the bits above each encoder's lowest request, in groups of eight as
  // the encoders search. The next pointer is taken from these marks, beside
  // the encoders, so that it does not wait for the grant.
  function automatic vec_t above_lowest(vec_t bits);
    logic [Groups*GroupW-1:0] padded;
    logic [Groups*GroupW-1:0] above;
    logic                     lower;
    padded = (Groups * GroupW)'(bits);
    lower  = 1'b0;
    for (int g = 0; g < Groups; g++) begin
      logic [GroupW-1:0] group_bits;
      logic [GroupW-1:0] inner;
      group_bits = padded[g*GroupW+:GroupW];
      inner = '0;
      for (int i = 1; i < GroupW; i++) begin
        inner[i] = inner[i-1] | group_bits[i-1];
      end
      above[g*GroupW+:GroupW] = inner | {GroupW{lower}};
      lower = lower | (group_bits != '0);
    end
    return vec_t'(above);
  endfunction

  assign masked_above = above_lowest(masked_req);
  assign plain_above = above_lowest(req_i);

  assign mask_d = masked_valid ? masked_above : plain_above;

  // Move the pointer past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && valid_o) begin
      mask_q <= mask_d;
    end
  end

  `NHN_ASSERT_INIT(inputs_nonzero, N > 0)
  `NHN_ASSERT_ONEHOT0(grant_onehot, gnt_o, clk_i, rst_ni)
  `NHN_ASSERT(grant_requested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(valid_means_grant, valid_o == (gnt_o != '0), clk_i, rst_ni)
  `NHN_ASSERT(index_matches_grant, valid_o |-> gnt_o[gnt_idx_o], clk_i, rst_ni)
  `NHN_ASSERT(pointer_past_grant, valid_o |-> mask_d == ~(gnt_o | (gnt_o - vec_t'(1))), clk_i,
              rst_ni)
  `NHN_ASSERT_KNOWN(request_known, req_i, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(advance_known, advance_i, clk_i, rst_ni)

endmodule
