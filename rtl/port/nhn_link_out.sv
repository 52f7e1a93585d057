// Credited link output register

`include "nhn_assert.svh"

module nhn_link_out
  import nhn_pkg::*;
#(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Load side
    input  logic             load_i,
    input  logic [Width-1:0] data_i,
    output logic             free_o,
    // Agent link
    output logic             valid_o,
    output logic [Width-1:0] data_o,
    input  logic             credit_i
);

  localparam logic [LinkCreditW-1:0] MaxCredits = '1;

  logic                   full_q;
  logic [      Width-1:0] data_q;
  logic [LinkCreditW-1:0] credits_q;
  logic                   send;

  // Send when a message waits and the agent has room
  assign send    = full_q && (credits_q != '0);
  assign free_o  = !full_q || send;
  assign valid_o = send;
  assign data_o  = data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q    <= 1'b0;
      data_q    <= '0;
      credits_q <= '0;
    end else begin
      full_q    <= load_i || (full_q && !send);
      credits_q <= credits_q + LinkCreditW'(credit_i) - LinkCreditW'(send);
      if (load_i) begin
        data_q <= data_i;
      end
    end
  end

  `NHN_ASSERT(load_when_free, load_i |-> free_o, clk_i, rst_ni)
  `NHN_ASSERT(credit_no_overflow, credit_i && !send |-> credits_q != MaxCredits, clk_i, rst_ni)
  `NHN_ASSERT(send_with_credit, valid_o |-> credits_q != '0, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)

endmodule
