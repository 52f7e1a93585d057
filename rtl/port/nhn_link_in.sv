// Credited link input buffer

`include "nhn_assert.svh"

module nhn_link_in #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             init_done_i,
    // Agent link
    input  logic             valid_i,
    input  logic [Width-1:0] data_i,
    output logic             credit_o,
    // Buffered messages
    output logic             pop_valid_o,
    output logic [Width-1:0] pop_data_o,
    input  logic             pop_ready_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              init_seen_q;
  logic              init_start;
  logic              push_ready;
  logic              pop;
  logic [CountW-1:0] fill;
  logic [CountW-1:0] owed_q;
  logic [CountW-1:0] owed_sum;
  logic              credit_q;

  // Buffer
  nhn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(valid_i),
      .push_data_i (data_i),
      .push_ready_o(push_ready),
      .pop_valid_o (pop_valid_o),
      .pop_data_o  (pop_data_o),
      .pop_ready_i (pop_ready_i),
      .count_o     (fill)
  );

  assign pop        = pop_valid_o && pop_ready_i;
  assign init_start = init_done_i && !init_seen_q;

  // Count freed slots not yet credited
  always_comb begin
    owed_sum = owed_q + CountW'(pop);
    if (init_start) begin
      owed_sum = owed_sum + CountW'(Depth);
    end
  end

  // Return one credit per cycle from a register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
      owed_q      <= '0;
      credit_q    <= 1'b0;
    end else begin
      init_seen_q <= init_seen_q || init_done_i;
      credit_q    <= owed_sum != '0;
      owed_q      <= owed_sum - CountW'(owed_sum != '0);
    end
  end

  assign credit_o = credit_q;

`ifndef SYNTHESIS
  // Track the credits the agent holds
  logic [CountW-1:0] agent_credits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_credits_q <= '0;
    end else begin
      agent_credits_q <= agent_credits_q + CountW'(credit_q) - CountW'(valid_i);
    end
  end

  `NHN_ASSERT(send_needs_credit, valid_i |-> agent_credits_q != '0, clk_i, rst_ni)
  `NHN_ASSERT(no_overflow, valid_i |-> push_ready, clk_i, rst_ni)
  `NHN_ASSERT(no_credit_before_init, credit_o |-> init_seen_q, clk_i, rst_ni)
  `NHN_ASSERT(no_input_before_init, valid_i |-> init_seen_q, clk_i, rst_ni)
  `NHN_ASSERT(
      slots_conserved,
      init_seen_q |-> 32'(owed_q) + 32'(credit_q) + 32'(agent_credits_q) + 32'(fill) == Depth,
      clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(pop, pop_valid_o, pop_ready_i, pop_data_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(credit_known, credit_o, clk_i, rst_ni)
`endif

endmodule
