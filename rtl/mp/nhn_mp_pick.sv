// Round-robin pick held until taken

`include "nhn_assert.svh"

module nhn_mp_pick #(
    parameter int unsigned N = 32
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    output logic                               valid_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] idx_o,
    input  logic                               take_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic            any;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   N-1:0] gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IdxW-1:0] gnt_idx;
  logic            hold_q;
  logic [IdxW-1:0] idx_q;

  // Pick among the requests and move past each fresh pick, or keep the pick
  // that was not taken
  nhn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(!hold_q),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (any)
  );

  assign valid_o = hold_q || any;
  assign idx_o   = hold_q ? idx_q : gnt_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      idx_q  <= '0;
    end else begin
      hold_q <= valid_o && !take_i;
      idx_q  <= idx_o;
    end
  end

  `NHN_ASSERT(take_when_valid, take_i |-> valid_o, clk_i, rst_ni)
  `NHN_ASSERT(held_still_requested, hold_q |-> req_i[idx_q], clk_i, rst_ni)

endmodule
