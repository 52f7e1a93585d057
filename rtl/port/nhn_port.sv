// Agent port

`include "nhn_assert.svh"

module nhn_port
  import nhn_pkg::*;
#(
    parameter port_idx_t PortIdx = '0,
    parameter bit IsCore = 1'b1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      init_done_i,
    // Agent link
    input  logic      req_valid_i,
    input  req_msg_t  req_i,
    output logic      req_credit_o,
    input  logic      arsp_valid_i,
    input  arsp_msg_t arsp_i,
    output logic      arsp_credit_o,
    input  logic      adat_valid_i,
    input  adat_msg_t adat_i,
    output logic      adat_credit_o,
    output logic      snp_valid_o,
    output snp_msg_t  snp_o,
    input  logic      snp_credit_i,
    output logic      hrsp_valid_o,
    output hrsp_msg_t hrsp_o,
    input  logic      hrsp_credit_i,
    output logic      hdat_valid_o,
    output hdat_msg_t hdat_o,
    input  logic      hdat_credit_i,
    // Request pipeline
    output logic      pipe_req_valid_o,
    output req_info_t pipe_req_o,
    output logic      pipe_req_granted_o,
    input  logic      pipe_req_ready_i,
    // Tracker supply
    input  logic      new_ok_i,
    input  logic      grant_ok_i,
    output logic      retry_o,
    output logic      wb_wait_o,
    input  logic      credit_grant_i,
    // Transaction unit
    output logic      arsp_in_valid_o,
    output arsp_msg_t arsp_in_o,
    input  logic      arsp_in_ready_i,
    output logic      adat_in_valid_o,
    output adat_msg_t adat_in_o,
    input  logic      adat_in_ready_i,
    input  logic      snp_out_valid_i,
    input  snp_msg_t  snp_out_i,
    output logic      snp_out_ready_o,
    input  logic      hrsp_out_valid_i,
    input  hrsp_msg_t hrsp_out_i,
    output logic      hrsp_out_ready_o,
    input  logic      hdat_out_valid_i,
    input  hdat_msg_t hdat_out_i,
    output logic      hdat_out_ready_o
);

  localparam int unsigned ReqW = $bits(req_msg_t);
  localparam int unsigned ArspW = $bits(arsp_msg_t);
  localparam int unsigned AdatW = $bits(adat_msg_t);
  localparam int unsigned SnpW = $bits(snp_msg_t);
  localparam int unsigned HrspW = $bits(hrsp_msg_t);
  localparam int unsigned HdatW = $bits(hdat_msg_t);
  localparam int unsigned RetryDepth = 2;
  localparam int unsigned RetryCountW = $clog2(RetryDepth + 1);
  localparam int unsigned MaxRetried = 16;
  localparam int unsigned GrantCountW = $clog2(MaxRetried + 1);

  // Request input
  logic                        req_head_valid;
  logic      [       ReqW-1:0] req_head_bits;
  req_msg_t                    req_head;
  logic                        req_pop;
  logic                        head_granted;
  logic                        head_may_take;
  logic                        head_retry;
  logic                        head_wb;

  // Port-made responses
  logic                        retry_push_ready;
  logic                        retry_valid;
  txn_id_t                     retry_txn_id;
  logic                        retry_load;
  logic      [RetryCountW-1:0] retry_count;
  logic      [GrantCountW-1:0] grants_owed_q;
  logic                        grant_load;
  logic                        local_pending;
  logic                        local_load;
  logic                        local_turn_q;
  logic                        grant_turn_q;
  logic                        grant_pick;

  // Home response output
  logic                        hrsp_free;
  logic                        hrsp_load;
  logic                        txn_load;
  hrsp_msg_t                   hrsp_load_msg;
  logic      [      HrspW-1:0] hrsp_bits;

  // Home data output
  logic                        hdat_free;
  logic      [      HdatW-1:0] hdat_bits;

  // Request buffer
  nhn_link_in #(
      .Width(ReqW),
      .Depth(ReqCredits)
  ) u_req_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .valid_i    (req_valid_i),
      .data_i     (req_i),
      .credit_o   (req_credit_o),
      .pop_valid_o(req_head_valid),
      .pop_data_o (req_head_bits),
      .pop_ready_i(req_pop)
  );

  assign req_head           = req_msg_t'(req_head_bits);

  // Offer the head or answer it Retry. A WriteBack or Evict waits at the head for a tracker.
  assign head_granted       = req_head_valid && req_head.granted && grant_ok_i;
  assign head_wb            = (req_head.op == ReqWriteBack) || (req_head.op == ReqEvict);
  assign head_may_take      = head_granted || new_ok_i;
  assign head_retry         = req_head_valid && !head_may_take && !head_wb && retry_push_ready;
  assign wb_wait_o          = req_head_valid && head_wb && !head_granted;
  assign pipe_req_valid_o   = req_head_valid && head_may_take;
  assign pipe_req_granted_o = head_granted;
  assign req_pop            = (pipe_req_valid_o && pipe_req_ready_i) || head_retry;
  assign retry_o            = head_retry;

  always_comb begin
    pipe_req_o        = '0;
    pipe_req_o.op     = req_head.op;
    pipe_req_o.addr   = req_head.addr;
    pipe_req_o.keyid  = req_head.keyid;
    pipe_req_o.txn_id = req_head.txn_id;
    pipe_req_o.port   = PortIdx;
    pipe_req_o.mask   = req_head.mask;
  end

  // Retries waiting for the response output
  nhn_fifo #(
      .Width(TxnIdW),
      .Depth(RetryDepth)
  ) u_retry_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(head_retry),
      .push_data_i (req_head.txn_id),
      .push_ready_o(retry_push_ready),
      .pop_valid_o (retry_valid),
      .pop_data_o  (retry_txn_id),
      .pop_ready_i (retry_load),
      .count_o     (retry_count)
  );

  // Count grants not yet sent. They carry no fields, so a count holds them all
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_owed_q <= '0;
    end else begin
      grants_owed_q <= grants_owed_q + GrantCountW'(credit_grant_i) - GrantCountW'(grant_load);
    end
  end

  // Share the response output between the transaction unit and the port.
  // The ready must not look at hrsp_out_valid_i, so the turn is decided
  // from registers only and the port fills the slot the unit leaves unused.
  assign local_pending    = retry_valid || (grants_owed_q != '0);
  assign hrsp_out_ready_o = hrsp_free && !(local_pending && local_turn_q);
  assign txn_load         = hrsp_out_ready_o && hrsp_out_valid_i;
  assign local_load       = hrsp_free && local_pending && !txn_load;
  assign grant_pick       = (grants_owed_q != '0) && (!retry_valid || grant_turn_q);
  assign grant_load       = local_load && grant_pick;
  assign retry_load       = local_load && !grant_pick;
  assign hrsp_load        = txn_load || local_load;

  always_comb begin
    hrsp_load_msg = hrsp_out_i;
    if (!txn_load) begin
      hrsp_load_msg       = '0;
      hrsp_load_msg.state = StateI;
      if (grant_pick) begin
        hrsp_load_msg.op = HrspCreditGrant;
      end else begin
        hrsp_load_msg.op     = HrspRetry;
        hrsp_load_msg.txn_id = retry_txn_id;
      end
    end
  end

  // Retry and CreditGrant alternate, starting with Retry after reset. That
  // also keeps every CreditGrant behind a Retry that it answers, because a
  // grant can pass a queued Retry only right after a Retry went out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_turn_q <= 1'b0;
      grant_turn_q <= 1'b0;
    end else begin
      if (txn_load) begin
        local_turn_q <= 1'b1;
      end else if (local_load) begin
        local_turn_q <= 1'b0;
      end
      if (grant_load) begin
        grant_turn_q <= 1'b0;
      end else if (retry_load) begin
        grant_turn_q <= 1'b1;
      end
    end
  end

  nhn_link_out #(
      .Width(HrspW)
  ) u_hrsp_out (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (hrsp_load),
      .data_i  (hrsp_load_msg),
      .free_o  (hrsp_free),
      .valid_o (hrsp_valid_o),
      .data_o  (hrsp_bits),
      .credit_i(hrsp_credit_i)
  );

  assign hrsp_o = hrsp_msg_t'(hrsp_bits);

  // Home data output
  nhn_link_out #(
      .Width(HdatW)
  ) u_hdat_out (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (hdat_out_valid_i && hdat_free),
      .data_i  (hdat_out_i),
      .free_o  (hdat_free),
      .valid_o (hdat_valid_o),
      .data_o  (hdat_bits),
      .credit_i(hdat_credit_i)
  );

  assign hdat_out_ready_o = hdat_free;
  assign hdat_o           = hdat_msg_t'(hdat_bits);

  // Agent response buffer
  nhn_link_in #(
      .Width(ArspW),
      .Depth(ArspCredits)
  ) u_arsp_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .valid_i    (arsp_valid_i),
      .data_i     (arsp_i),
      .credit_o   (arsp_credit_o),
      .pop_valid_o(arsp_in_valid_o),
      .pop_data_o (arsp_in_o),
      .pop_ready_i(arsp_in_ready_i)
  );

  // Agent data buffer
  nhn_link_in #(
      .Width(AdatW),
      .Depth(AdatCredits)
  ) u_adat_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .valid_i    (adat_valid_i),
      .data_i     (adat_i),
      .credit_o   (adat_credit_o),
      .pop_valid_o(adat_in_valid_o),
      .pop_data_o (adat_in_o),
      .pop_ready_i(adat_in_ready_i)
  );

  // Snoop output, cores only
  if (IsCore) begin : g_snoop
    logic            snp_free;
    logic [SnpW-1:0] snp_bits;

    nhn_link_out #(
        .Width(SnpW)
    ) u_snp_out (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (snp_out_valid_i && snp_free),
        .data_i  (snp_out_i),
        .free_o  (snp_free),
        .valid_o (snp_valid_o),
        .data_o  (snp_bits),
        .credit_i(snp_credit_i)
    );

    assign snp_out_ready_o = snp_free;
    assign snp_o           = snp_msg_t'(snp_bits);
  end else begin : g_no_snoop
    assign snp_out_ready_o = 1'b0;
    assign snp_valid_o     = 1'b0;
    assign snp_o           = '0;

    `NHN_ASSERT(no_snoop_out, !snp_out_valid_i && (snp_out_i == '0), clk_i, rst_ni)
    `NHN_ASSERT(no_snoop_credit, !snp_credit_i, clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  logic                 init_seen_q;
  logic [GrantCountW:0] retries_unanswered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q          <= 1'b0;
      retries_unanswered_q <= '0;
    end else begin
      init_seen_q <= init_seen_q || init_done_i;
      retries_unanswered_q <= retries_unanswered_q + (GrantCountW + 1)'(retry_load) -
          (GrantCountW + 1)'(grant_load);
    end
  end

  `NHN_ASSERT(grant_behind_retry, grant_load |-> retries_unanswered_q != '0, clk_i, rst_ni)
`endif

  // Requests and pipeline
  `NHN_ASSERT(no_offer_before_init, pipe_req_valid_o |-> init_seen_q, clk_i, rst_ni)
  `NHN_ASSERT(offer_stable, pipe_req_valid_o && !pipe_req_ready_i |=> $stable(pipe_req_o), clk_i,
              rst_ni)
  `NHN_ASSERT(retry_only_without_tracker, retry_o |-> !new_ok_i && !head_granted, clk_i, rst_ni)
  `NHN_ASSERT(writeback_never_retried, retry_o |-> !head_wb, clk_i, rst_ni)

  // Port-made responses
  `NHN_ASSERT(grants_owed_no_overflow,
              credit_grant_i |-> grants_owed_q != GrantCountW'(MaxRetried), clk_i, rst_ni)
  `NHN_ASSERT(retry_queue_bounded, retry_count <= RetryCountW'(RetryDepth), clk_i, rst_ni)
  `NHN_ASSERT(hrsp_single_source, !(txn_load && local_load), clk_i, rst_ni)

  // Transaction unit handshakes
  `NHN_ASSERT_HANDSHAKE(arsp_in, arsp_in_valid_o, arsp_in_ready_i, arsp_in_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(adat_in, adat_in_valid_o, adat_in_ready_i, adat_in_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(hrsp_out_ready_known, hrsp_out_ready_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(pipe_req_valid_known, pipe_req_valid_o, clk_i, rst_ni)

endmodule
