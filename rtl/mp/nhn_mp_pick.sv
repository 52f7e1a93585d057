// Registered round-robin pick held until taken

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

  typedef logic [N-1:0] vec_t;

  vec_t            req_left;
  vec_t            gnt;
  logic [IdxW-1:0] gnt_idx;
  logic            any;
  logic            load;
  logic            valid_q;
  logic [IdxW-1:0] idx_q;
  vec_t            onehot_q;

  // Pick again when nothing is held or the held pick is taken. The held
  // request is always left out, because a taken one drops only in the next
  // cycle, so that the take only enables the load.
  assign req_left = req_i & ~onehot_q;
  assign load     = !valid_q || take_i;

  nhn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_left),
      .advance_i(load),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      idx_q    <= '0;
      onehot_q <= '0;
    end else if (load) begin
      valid_q  <= any;
      idx_q    <= gnt_idx;
      onehot_q <= gnt;
    end
  end

  assign valid_o = valid_q;
  assign idx_o   = idx_q;

  `NHN_ASSERT(take_when_valid, take_i |-> valid_o, clk_i, rst_ni)
  `NHN_ASSERT(held_still_requested, valid_q |-> req_i[idx_q], clk_i, rst_ni)
  `NHN_ASSERT(held_onehot_matches, onehot_q == (valid_q ? vec_t'(1) << idx_q : '0), clk_i, rst_ni)

endmodule
