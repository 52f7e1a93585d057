// Reset synchronizer

`include "nhn_assert.svh"

module nhn_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  // The last stage drives asynchronous resets while the stages shift
  // synchronously, which is the purpose of this module
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two rising edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  `NHN_ASSERT(assert_follows_input, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `NHN_ASSERT(release_after_two_edges, $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2), clk_i,
              1'b1)

endmodule
