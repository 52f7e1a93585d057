// Crypto engine interface

`include "nhn_assert.svh"

module nhn_cry_if
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Clients
    input  logic            [NumCryClients-1:0] req_valid_i,
    input  cry_client_req_t [NumCryClients-1:0] req_i,
    output logic            [NumCryClients-1:0] req_ready_o,
    output logic            [NumCryClients-1:0] rsp_valid_o,
    output cry_client_rsp_t [NumCryClients-1:0] rsp_o,
    // Engine
    output logic                                cry_req_valid_o,
    output cry_req_t                            cry_req_o,
    input  logic                                cry_rsp_valid_i,
    input  cry_rsp_t                            cry_rsp_i,
    // Status
    output logic                                idle_o
);

  localparam int unsigned ClientIdxW = $clog2(NumCryClients);

  // The engine answers CryptoLatency cycles after the request register, and
  // the tag is popped in the cycle the answer arrives. One more slot covers
  // the request register, and another the FIFO, which refuses a push when
  // full even in a cycle that pops.
  localparam int unsigned TagDepth = CryptoLatency + 2;
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);

  typedef logic [ClientIdxW-1:0] client_idx_t;

  typedef struct packed {
    client_idx_t client;
    cry_tag_t    tag;
    logic        check;
    mac_t        expect_mac;
  } issue_tag_t;

  localparam int unsigned IssueTagW = $bits(issue_tag_t);

  // Arbitration
  logic                                run_q;
  logic            [NumCryClients-1:0] grant;
  client_idx_t                         grant_idx;
  logic                                grant_valid;
  logic                                tag_space;
  logic                                take;
  cry_client_req_t                     taken;

  // Engine request register
  logic                                cry_req_valid_q;
  cry_req_t                            cry_req_q;

  // Issue tags
  issue_tag_t                          push_tag;
  logic            [    IssueTagW-1:0] head_bits;
  issue_tag_t                          head_tag;
  logic                                tag_valid;
  logic            [    TagCountW-1:0] tag_count;

  // Result register
  logic                                answer;
  logic            [NumCryClients-1:0] rsp_valid_q;
  cry_client_rsp_t                     rsp_q;

  // Take no request until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Grant one client per cycle while a tag slot is free
  nhn_rr_arb #(
      .N(NumCryClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid_i & {NumCryClients{tag_space && run_q}}),
      .advance_i(take),
      .gnt_o    (grant),
      .gnt_idx_o(grant_idx),
      .valid_o  (grant_valid)
  );

  assign take        = grant_valid;
  assign req_ready_o = grant;

  // Select the granted request with an AND-OR mux
  always_comb begin
    taken = '0;
    for (int c = 0; c < NumCryClients; c++) begin
      if (grant[c]) begin
        taken = taken | req_i[c];
      end
    end
  end

  // Register the engine request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cry_req_valid_q <= 1'b0;
    end else begin
      cry_req_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      cry_req_q <= taken.req;
    end
  end

  assign cry_req_valid_o = cry_req_valid_q;
  assign cry_req_o = cry_req_q;

  // Queue the issue tag of every request in engine order
  assign push_tag = '{
          client: grant_idx,
          tag: taken.tag,
          check: taken.check,
          expect_mac: taken.expect_mac
      };

  nhn_fifo #(
      .Width(IssueTagW),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(take),
      .push_data_i (push_tag),
      .push_ready_o(tag_space),
      .pop_valid_o (tag_valid),
      .pop_data_o  (head_bits),
      .pop_ready_i (answer),
      .count_o     (tag_count)
  );

  assign head_tag = issue_tag_t'(head_bits);

  // Drop an answer that finds no tag queued. The engine is not reset with the
  // block, so it can still answer a request that a reset cut off.
  assign answer   = cry_rsp_valid_i && tag_valid;

  // Label the result, compare its MAC and hand it to its client
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      for (int c = 0; c < NumCryClients; c++) begin
        rsp_valid_q[c] <= answer && (head_tag.client == client_idx_t'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer) begin
      rsp_q.tag    <= head_tag.tag;
      rsp_q.data   <= cry_rsp_i.data;
      rsp_q.mac    <= cry_rsp_i.mac;
      rsp_q.mac_ok <= !head_tag.check || (cry_rsp_i.mac == head_tag.expect_mac);
    end
  end

  assign rsp_valid_o = rsp_valid_q;

  for (genvar c = 0; c < NumCryClients; c++) begin : g_rsp
    assign rsp_o[c] = rsp_q;
  end

  assign idle_o = !tag_valid && (rsp_valid_q == '0);

  // Track the requests in the engine. Each is answered exactly CryptoLatency
  // cycles after it is sent, while an answer that finds no tag is left over
  // from before a reset.
`ifndef SYNTHESIS
  logic [CryptoLatency-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[CryptoLatency-2:0], cry_req_valid_q};
    end
  end
`endif

  `NHN_ASSERT_INIT(clients_fit_index, NumCryClients <= (1 << ClientIdxW))
  `NHN_ASSERT_ONEHOT0(one_ready, req_ready_o, clk_i, rst_ni)
  `NHN_ASSERT(ready_only_valid, (req_ready_o & ~req_valid_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(answer_when_due, answer == sent_q[CryptoLatency-1], clk_i, rst_ni)
  `NHN_ASSERT(tags_cover_latency, tag_count <= TagCountW'(CryptoLatency + 1), clk_i, rst_ni)
  `NHN_ASSERT(client_in_range, tag_valid |-> int'(head_tag.client) < NumCryClients, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(request_valid_known, req_valid_i, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(response_valid_known, cry_rsp_valid_i, clk_i, rst_ni)

endmodule
