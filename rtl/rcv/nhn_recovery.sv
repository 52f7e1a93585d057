// Recovery controller

`include "nhn_assert.svh"

module nhn_recovery
  import nhn_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Stage D found an uncorrectable filter entry
    input  logic       rcv_start_i,
    output logic       rcv_active_o,
    output logic       rcv_event_o,
    // Trackers and pipeline
    input  logic       drain_busy_i,
    input  logic       pipe_idle_i,
    // Snoop engine
    output core_mask_t flush_snp_req_o,
    input  core_mask_t flush_snp_sent_i,
    input  core_mask_t flush_done_i,
    // Snoop filter clear
    output logic       clear_req_o,
    input  logic       sf_busy_i,
    // Region initialization
    input  logic       purge_busy_i,
    output logic       purge_restart_o
);

  typedef enum logic [2:0] {
    RcvIdle,
    RcvDrain,
    RcvFlush,
    RcvSettle,
    RcvClear
  } rcv_state_e;

  rcv_state_e rcv_state_q;
  rcv_state_e rcv_state_d;
  logic       start;
  logic       flush_start;
  logic       flush_finished;
  logic       clear_ready;
  logic       clear_finished;
  core_mask_t flush_snp_req_q;
  core_mask_t done_q;
  logic       purge_seen_q;
  logic       event_q;
  logic       purge_restart_q;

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

  // Ask for SnpFlushAll to every core, and collect one FlushDone from each
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_snp_req_q <= '0;
      done_q          <= '0;
    end else if (flush_start) begin
      flush_snp_req_q <= '1;
      done_q          <= '0;
    end else begin
      flush_snp_req_q <= flush_snp_req_q & ~flush_snp_sent_i;
      if (rcv_state_q == RcvFlush) begin
        done_q <= done_q | (flush_done_i & ~flush_snp_req_q);
      end
    end
  end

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
                                    flush_done_i, sf_busy_i, purge_busy_i}, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(outputs_known, {rcv_active_o, rcv_event_o, flush_snp_req_o, clear_req_o,
                                    purge_restart_o}, clk_i, rst_ni)

endmodule
