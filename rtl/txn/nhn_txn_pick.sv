// Tracker pick into an output register

`include "nhn_assert.svh"

module nhn_txn_pick
  import nhn_pkg::*;
#(
    parameter int unsigned N     = NumTrackers,
    parameter int unsigned Width = 8,
    // Arbitrate on last cycle's requests, for requests that come from deep logic.
    // A request must then stay up until taken.
    parameter bit          Lag   = 1'b0
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic [                      N-1:0]            req_i,
    input  logic [                      N-1:0][Width-1:0] data_i,
    input  logic                                          hold_i,
    output logic [                      N-1:0]            take_o,
    output logic                                          valid_o,
    output logic [                  Width-1:0]            data_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0]            idx_o,
    input  logic                                          ready_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned GroupSize = nhn_txn_pkg::TrkGroupSize;
  localparam int unsigned Groups = N / GroupSize;

  logic [     N-1:0]                req;
  logic [     N-1:0]                gnt;
  logic [Groups-1:0]                group_gnt;
  logic [Groups-1:0][GroupSize-1:0] inner_gnt;
  logic [  IdxW-1:0]                gnt_idx;
  logic                             any;
  logic                             load;
  logic [ Width-1:0]                pick_data;
  logic                             valid_q;
  logic [ Width-1:0]                data_q;
  logic [  IdxW-1:0]                idx_q;

  // Leave out the one taken last cycle, whose request is stale
  if (Lag) begin : g_lag
    logic [N-1:0] req_q;
    logic [N-1:0] take_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q  <= '0;
        take_q <= '0;
      end else begin
        req_q  <= req_i;
        take_q <= take_o;
      end
    end

    assign req = req_q & ~take_q;
  end else begin : g_now
    assign req = req_i;
  end

  nhn_txn_arb #(
      .N        (N),
      .GroupSize(GroupSize)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .advance_i  (load),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .valid_o    (any),
      .group_gnt_o(group_gnt),
      .inner_gnt_o(inner_gnt)
  );

  // Load when the register empties and no hold is asserted
  assign load   = any && (!valid_q || ready_i) && !hold_i;
  assign take_o = load ? gnt : '0;

  // Select the payload within every group, then between the groups
  always_comb begin
    pick_data = '0;
    for (int g = 0; g < Groups; g++) begin
      logic [Width-1:0] group_data;
      group_data = '0;
      for (int i = 0; i < GroupSize; i++) begin
        group_data = group_data | (inner_gnt[g][i] ? data_i[g*GroupSize+i] : '0);
      end
      pick_data = pick_data | (group_gnt[g] ? group_data : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
      idx_q   <= '0;
    end else begin
      if (load) begin
        valid_q <= 1'b1;
        data_q  <= pick_data;
        idx_q   <= gnt_idx;
      end else if (ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;
  assign idx_o   = idx_q;

  `NHN_ASSERT_HANDSHAKE(out_stable, valid_o, ready_i, {data_o, idx_o}, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(take_onehot, take_o, clk_i, rst_ni)
  `NHN_ASSERT(take_requested, (take_o & ~req_i) == '0, clk_i, rst_ni)

endmodule
