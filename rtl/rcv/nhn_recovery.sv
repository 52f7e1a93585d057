// Recovery controller

`include "nhn_assert.svh"

module nhn_recovery
  import nhn_pkg::*;
#(
    parameter int unsigned FlushTimeoutW = 24
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Stage D found an uncorrectable filter entry
    input  logic                            rcv_start_i,
    output logic                            rcv_active_o,
    output logic                            rcv_event_o,
    // Trackers and pipeline
    input  logic                            drain_busy_i,
    input  logic                            pipe_idle_i,
    // Snoop engine
    output core_mask_t                      flush_snp_req_o,
    input  core_mask_t                      flush_snp_sent_i,
    input  core_mask_t                      flush_done_i,
    // FlushDone timeout, fence requests of other units and fenced cores
    input  logic        [FlushTimeoutW-1:0] flush_timeout_i,
    input  core_mask_t                      fence_req_i,
    output core_mask_t                      fenced_o,
    output logic                            err_valid_o,
    output err_report_t                     err_o,
    // Snoop filter clear
    output logic                            clear_req_o,
    input  logic                            sf_busy_i,
    // Region initialization
    input  logic                            purge_busy_i,
    output logic                            purge_restart_o
);

  typedef enum logic [2:0] {
    RcvIdle,
    RcvDrain,
    RcvFlush,
    RcvSettle,
    RcvClear
  } rcv_state_e;

  rcv_state_e                      rcv_state_q;
  rcv_state_e                      rcv_state_d;
  logic                            start;
  logic                            flush_start;
  logic                            flush_finished;
  logic                            clear_ready;
  logic                            clear_finished;
  core_mask_t                      flush_snp_req_q;
  core_mask_t                      done_q;
  logic        [FlushTimeoutW-1:0] elapsed_q;
  logic                            expire;
  core_mask_t                      expired;
  core_mask_t                      fence_new;
  core_mask_t                      fenced_next;
  core_mask_t                      fenced_q;
  core_mask_t                      report_q;
  core_mask_t                      report_pick;
  core_idx_t                       report_core;
  logic                            report_any;
  logic                            err_valid_q;
  err_report_t                     err_q;
  err_report_t                     report;
  logic                            purge_seen_q;
  logic                            event_q;
  logic                            purge_restart_q;

  assign start          = (rcv_state_q == RcvIdle) && rcv_start_i;
  assign flush_start    = (rcv_state_q == RcvDrain) && !drain_busy_i;
  assign flush_finished = done_q == '1;

  // Clear only with nothing in stages R to D, so that no filter access meets
  // the clear. The clear request holds stage A in its own cycle.
  assign clear_ready    = (rcv_state_q == RcvSettle) && !drain_busy_i && pipe_idle_i;
  assign clear_finished = (rcv_state_q == RcvClear) && !sf_busy_i;

  // Step through the sequence
  always_comb begin
    rcv_state_d = rcv_state_q;
    unique case (rcv_state_q)
      RcvIdle: begin
        if (rcv_start_i) begin
          rcv_state_d = RcvDrain;
        end
      end
      RcvDrain: begin
        if (flush_start) begin
          rcv_state_d = RcvFlush;
        end
      end
      RcvFlush: begin
        if (flush_finished) begin
          rcv_state_d = RcvSettle;
        end
      end
      RcvSettle: begin
        if (clear_ready) begin
          rcv_state_d = RcvClear;
        end
      end
      RcvClear: begin
        if (clear_finished) begin
          rcv_state_d = RcvIdle;
        end
      end
      default: rcv_state_d = RcvIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcv_state_q <= RcvIdle;
    end else begin
      rcv_state_q <= rcv_state_d;
    end
  end

  // Time the FlushDones from the cycle the SnpFlushAlls are queued, so that a
  // core without a snoop credit is timed out too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
    end else if (flush_start) begin
      elapsed_q <= '0;
    end else if (rcv_state_q == RcvFlush && !expire) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  assign expire = (rcv_state_q == RcvFlush) && (flush_timeout_i != '0) &&
      (elapsed_q == flush_timeout_i);
  assign expired = expire ? ~(done_q | flush_done_i) : '0;
  assign fence_new = (expired | fence_req_i) & ~fenced_q;
  assign fenced_next = fenced_q | fence_new;

  // Ask for SnpFlushAll to every core not fenced, and collect one FlushDone
  // from each. A core that misses its time, or is fenced for another reason,
  // counts as done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_snp_req_q <= '0;
      done_q          <= '0;
    end else if (flush_start) begin
      flush_snp_req_q <= ~fenced_next;
      done_q          <= fenced_next;
    end else begin
      flush_snp_req_q <= flush_snp_req_q & ~flush_snp_sent_i & ~fence_new;
      if (rcv_state_q == RcvFlush) begin
        done_q <= done_q | (flush_done_i & ~flush_snp_req_q) | fence_new;
      end
    end
  end

  // Fence until reset, and record each fence as a snoop timeout of the core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q <= '0;
      report_q <= '0;
    end else begin
      fenced_q <= fenced_next;
      report_q <= (report_q & ~report_pick) | fence_new;
    end
  end

  nhn_prio_enc #(
      .N(NumCores)
  ) u_report_pick (
      .req_i   (report_q),
      .onehot_o(report_pick),
      .idx_o   (report_core),
      .valid_o (report_any)
  );

  always_comb begin
    report      = '0;
    report.cls  = ErrSnpTimeout;
    report.port = port_idx_t'(report_core);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= report_any;
      err_q       <= report;
    end
  end

  assign fenced_o    = fenced_q;
  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // Note a region purge that the sequence holds up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_seen_q <= 1'b0;
    end else if (rcv_state_q == RcvIdle) begin
      purge_seen_q <= start && purge_busy_i;
    end else begin
      purge_seen_q <= purge_seen_q || purge_busy_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q         <= 1'b0;
      purge_restart_q <= 1'b0;
    end else begin
      event_q         <= start;
      purge_restart_q <= clear_finished && purge_seen_q;
    end
  end

  assign rcv_active_o    = rcv_state_q != RcvIdle;
  assign rcv_event_o     = event_q;
  assign flush_snp_req_o = flush_snp_req_q;
  assign clear_req_o     = clear_ready;
  assign purge_restart_o = purge_restart_q;

  // Sequence
  `NHN_ASSERT(start_only_idle, rcv_start_i |-> !rcv_active_o, clk_i, rst_ni)
  `NHN_ASSERT(active_after_start, start |=> rcv_active_o && rcv_state_q == RcvDrain, clk_i, rst_ni)
  `NHN_ASSERT(event_with_start, rcv_event_o |-> rcv_state_q == RcvDrain, clk_i, rst_ni)
  `NHN_ASSERT(flush_request_in_flush, flush_snp_req_o != '0 |-> rcv_state_q == RcvFlush, clk_i,
              rst_ni)
  `NHN_ASSERT(flush_only_drained,
              rcv_state_q == RcvDrain && rcv_state_d == RcvFlush |-> !drain_busy_i, clk_i, rst_ni)
  `NHN_ASSERT(settle_after_every_done,
              rcv_state_q == RcvSettle |-> done_q == '1 && flush_snp_req_q == '0, clk_i, rst_ni)
  `NHN_ASSERT(restart_at_end, purge_restart_o |-> !rcv_active_o, clk_i, rst_ni)

  // Snoop engine
  `NHN_ASSERT(sent_only_requested, (flush_snp_sent_i & ~flush_snp_req_o) == '0, clk_i, rst_ni)
  `NHN_ASSERT(done_only_after_sent, (flush_done_i & flush_snp_req_o) == '0, clk_i, rst_ni)
  `NHN_ASSERT(done_once, (flush_done_i & done_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(done_only_in_flush, flush_done_i != '0 |-> rcv_state_q == RcvFlush, clk_i, rst_ni)

  // Filter clear
  `NHN_ASSERT(clear_only_quiet, clear_req_o |-> pipe_idle_i && !drain_busy_i, clk_i, rst_ni)
  `NHN_ASSERT(clear_runs, clear_req_o |=> sf_busy_i, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(control_known, {rcv_start_i, drain_busy_i, pipe_idle_i, flush_snp_sent_i,
                                    flush_done_i, fence_req_i, sf_busy_i, purge_busy_i}, clk_i,
                    rst_ni)
  `NHN_ASSERT_KNOWN(outputs_known, {rcv_active_o, rcv_event_o, flush_snp_req_o, clear_req_o,
                                    purge_restart_o, fenced_o, err_valid_o}, clk_i, rst_ni)

  // Fences
  `NHN_ASSERT(timeout_only_in_flush, expired != '0 |-> rcv_state_q == RcvFlush, clk_i, rst_ni)
  `NHN_ASSERT(fenced_never_asked, (flush_snp_req_o & fenced_o) == '0, clk_i, rst_ni)
  for (genvar c = 0; c < NumCores; c++) begin : g_fence_check
    // A fence request always ends in a record of its core
    `NHN_ASSERT(fence_request_recorded,
                fence_new[c] |-> ##[2:NumCores+1] (err_valid_o && err_o.port == port_idx_t'(c)),
                clk_i, rst_ni)
    `NHN_ASSERT(fence_in_next_cycle, fence_req_i[c] |=> fenced_o[c], clk_i, rst_ni)
    `NHN_ASSERT(fenced_until_reset, fenced_o[c] |=> fenced_o[c], clk_i, rst_ni)
  end

endmodule
