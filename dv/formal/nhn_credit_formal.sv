// Link credit proof harness

module nhn_credit_formal
  import nhn_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       init_done_i,
    input logic       agent_send_i,
    input logic [1:0] agent_data_i,
    input logic       pop_ready_i,
    input logic       load_i,
    input logic [1:0] load_data_i,
    input logic       agent_take_i,
    input logic       agent_credit_i
);

  localparam int unsigned CountW = LinkCreditW + 2;

  typedef logic [CountW-1:0] count_t;

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;
  always_comb if (first) assume (!rst_ni);

  // Input side: the agent sends only with a credit, after initialization
  logic         credit_out;
  logic         pop_valid;
  logic   [1:0] pop_data;
  count_t       agent_credits_q;
  logic         init_q;
  logic         send;

  assign send = agent_send_i && agent_credits_q != '0;

  nhn_link_in #(
      .Width(2),
      .Depth(Depth)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_q),
      .valid_i    (send),
      .data_i     (agent_data_i),
      .credit_o   (credit_out),
      .pop_valid_o(pop_valid),
      .pop_data_o (pop_data),
      .pop_ready_i(pop_ready_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q          <= 1'b0;
      agent_credits_q <= '0;
    end else begin
      init_q          <= init_q || init_done_i;
      agent_credits_q <= agent_credits_q + count_t'(credit_out) - count_t'(send);
    end
  end

  // Every slot of the buffer is free and owed, a credit on its way, a
  // credit the agent holds, or a message in the buffer
  in_slots_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_in.init_seen_q || count_t'(u_in.owed_q) + count_t'(u_in.credit_q) + agent_credits_q +
      count_t'(u_in.fill) == count_t'(Depth));
  lemma_in_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_in.init_seen_q || u_in.owed_q == '0 && !u_in.credit_q && agent_credits_q == '0 &&
      u_in.fill == '0);
  lemma_in_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_t'(u_in.fill) <= count_t'(Depth) && agent_credits_q <= count_t'(Depth) &&
      count_t'(u_in.owed_q) <= count_t'(Depth));
  in_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !send || u_in.push_ready);

  // Output side: the agent has Depth slots, frees them when it takes a
  // message, and returns one credit a cycle for each freed slot
  logic         free_out;
  logic         valid_out;
  logic   [1:0] data_out;
  logic         load;
  count_t       agent_fill_q;
  count_t       agent_owed_q;
  logic         agent_take;
  logic         agent_credit;

  assign load = load_i && free_out;
  assign agent_take = agent_take_i && agent_fill_q != '0;
  assign agent_credit = agent_credit_i && agent_owed_q != '0;

  nhn_link_out #(
      .Width(2)
  ) u_out (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (load),
      .data_i  (load_data_i),
      .free_o  (free_out),
      .valid_o (valid_out),
      .data_o  (data_out),
      .credit_i(agent_credit)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_fill_q <= '0;
      agent_owed_q <= count_t'(Depth);
    end else begin
      agent_fill_q <= agent_fill_q + count_t'(valid_out) - count_t'(agent_take);
      agent_owed_q <= agent_owed_q + count_t'(agent_take) - count_t'(agent_credit);
    end
  end

  out_slots_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_t'(u_out.credits_q) + agent_fill_q + agent_owed_q == count_t'(Depth));
  lemma_out_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      agent_fill_q <= count_t'(Depth) && agent_owed_q <= count_t'(Depth));
  out_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_out || agent_fill_q < count_t'(Depth));

  // Keep the unused outputs in the model
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] unused;
  assign unused = {pop_valid, pop_data[0], data_out[0], pop_data[1] ^ data_out[1]};
  /* verilator lint_on UNUSEDSIGNAL */

  cover_in_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_t'(u_in.fill) == count_t'(Depth));
  cover_out_empty_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      agent_fill_q == count_t'(Depth) && u_out.full_q);

endmodule
