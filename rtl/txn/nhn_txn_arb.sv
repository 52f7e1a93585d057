// Two-level round-robin arbiter over the trackers

`include "nhn_assert.svh"

module nhn_txn_arb #(
    parameter int unsigned N         = 64,
    parameter int unsigned GroupSize = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [          N-1:0]                req_i,
    input  logic                                  advance_i,
    output logic [          N-1:0]                gnt_o,
    output logic [  $clog2(N)-1:0]                gnt_idx_o,
    output logic                                  valid_o,
    // Grant split by group, for two-level payload selection
    output logic [N/GroupSize-1:0]                group_gnt_o,
    output logic [N/GroupSize-1:0][GroupSize-1:0] inner_gnt_o
);

  localparam int unsigned Groups = N / GroupSize;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned InnerW = $clog2(GroupSize);

  logic [Groups-1:0]             group_req;
  logic [Groups-1:0]             group_gnt;
  logic [GroupW-1:0]             group_idx;
  logic [Groups-1:0][InnerW-1:0] inner_idx;
  logic [Groups-1:0]             inner_valid;
  logic [InnerW-1:0]             inner_pick;

  // Arbitrate within every group at once, and between the groups that request. An
  // inner pointer moves only when its group wins, so every request is served.
  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign group_req[g] = req_i[g*GroupSize+:GroupSize] != '0;

    nhn_rr_arb #(
        .N(GroupSize)
    ) u_inner (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_i[g*GroupSize+:GroupSize]),
        .advance_i(advance_i && group_gnt[g]),
        .gnt_o    (inner_gnt_o[g]),
        .gnt_idx_o(inner_idx[g]),
        .valid_o  (inner_valid[g])
    );

    assign gnt_o[g*GroupSize+:GroupSize] = group_gnt[g] ? inner_gnt_o[g] : '0;
  end

  nhn_rr_arb #(
      .N(Groups)
  ) u_outer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (group_req),
      .advance_i(advance_i),
      .gnt_o    (group_gnt),
      .gnt_idx_o(group_idx),
      .valid_o  (valid_o)
  );

  // Build the index from the winning group
  always_comb begin
    inner_pick = '0;
    for (int g = 0; g < Groups; g++) begin
      if (group_gnt[g]) begin
        inner_pick = inner_pick | inner_idx[g];
      end
    end
  end

  assign gnt_idx_o   = {group_idx, inner_pick};
  assign group_gnt_o = group_gnt;

  `NHN_ASSERT_INIT(groups_divide, (N % GroupSize == 0) && (Groups > 1) && (GroupSize > 1))
  `NHN_ASSERT_INIT(powers_of_two, (1 << GroupW) == Groups && (1 << InnerW) == GroupSize)
  `NHN_ASSERT(group_has_request, (group_gnt & ~inner_valid) == '0, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(grant_onehot, gnt_o, clk_i, rst_ni)
  `NHN_ASSERT(index_matches_grant, valid_o |-> gnt_o[gnt_idx_o], clk_i, rst_ni)

endmodule
