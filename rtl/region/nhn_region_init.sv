// Region initialization sequencer

`include "nhn_assert.svh"

module nhn_region_init
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
#(
    // Cycles from a change of region_init_o until the busy inputs show every
    // tracker that the pipeline allocated for operations already past stage R
    parameter int unsigned SettleCycles = 8,
    // Purge operations in flight or waiting to be sent again
    parameter int unsigned PurgeDepth   = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Commands from the registers
    input  logic                          init_cmd_i,
    input  region_t                       init_cmd_region_i,
    input  region_mode_e                  init_cmd_mode_i,
    output logic                          init_busy_o,
    input  logic                          clean_cmd_i,
    output logic                          clean_busy_o,
    // Region state
    input  epoch_t       [NumRegions-1:0] epoch_i,
    output logic                          init_start_o,
    output logic                          init_raise_o,
    output logic                          init_finish_o,
    output region_t                       init_region_o,
    output region_mode_e                  init_mode_o,
    input  logic                          init_raise_ready_i,
    output region_mask_t                  region_unlock_o,
    // Work in flight per region
    input  region_mask_t                  region_trk_busy_i,
    input  region_mask_t                  md_region_busy_i,
    input  region_mask_t                  data_region_busy_i,
    // Snoop filter purge through the request pipeline
    output logic                          purge_req_o,
    output sf_set_t                       purge_set_o,
    output region_t                       purge_region_o,
    input  logic                          purge_ack_i,
    input  logic                          purge_done_i,
    input  logic                          purge_more_i,
    output logic                          purge_busy_o,
    input  logic                          purge_restart_i,
    // Metadata client
    output logic                          md_req_valid_o,
    output md_req_t                       md_req_o,
    input  logic                          md_req_ready_i,
    input  logic                          md_rsp_valid_i,
    input  md_rsp_t                       md_rsp_i,
    // Error reports, those of the region state passed through
    input  logic                          state_err_valid_i,
    input  err_report_t                   state_err_i,
    output logic                          err_valid_o,
    output err_report_t                   err_o
);

  localparam err_class_e ErrInitRefused = err_class_e'(4'd11);
  localparam md_tag_t InitTag = md_tag_t'(0);
  localparam md_tag_t CleanTag = md_tag_t'(1);
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned PurgeCountW = $clog2(PurgeDepth + 1);
  localparam int unsigned SetCountW = SfSetW + 1;
  localparam int unsigned RegionLineW = LineAddrW - RegionW;

  typedef enum logic [3:0] {
    InitIdle,
    InitCheck,
    InitRefuse,
    InitStart,
    InitSettleTrk,
    InitWaitTrk,
    InitPurge,
    InitSettleDrain,
    InitWaitDrain,
    InitInvalidate,
    InitInvalidateWait,
    InitRaise,
    InitZero,
    InitZeroWait,
    InitFinish
  } init_state_e;

  typedef enum logic [1:0] {
    CleanIdle,
    CleanIssue,
    CleanWait
  } clean_state_e;

  typedef logic [SettleW-1:0] settle_t;
  typedef logic [PurgeCountW-1:0] purge_count_t;
  typedef logic [SetCountW-1:0] set_count_t;

  // Sequencer state
  init_state_e                  init_state_q;
  init_state_e                  init_state_d;
  region_t                      region_q;
  region_mode_e                 mode_q;
  settle_t                      settle_q;
  logic                         settle_done;
  logic                         region_idle;
  clean_state_e                 clean_state_q;
  clean_state_e                 clean_state_d;

  // Purge
  logic                         purging;
  logic                         purge_start;
  set_count_t                   next_set_q;
  logic                         sets_left;
  logic                         offer_valid_q;
  sf_set_t                      offer_set_q;
  logic                         offer_load;
  logic                         offer_free;
  logic                         offer_from_retry;
  logic                         offer_new;
  logic                         flight_valid;
  logic         [   SfSetW-1:0] flight_head;
  purge_count_t                 flight_count;
  logic                         flight_space;
  logic                         retry_valid;
  logic         [   SfSetW-1:0] retry_head;
  purge_count_t                 retry_count;
  logic                         retry_space;
  logic                         retry_push;
  logic         [PurgeCountW:0] purge_total;
  logic                         purge_finished;
  logic                         restart_pending_q;
  logic                         restart_apply;
  logic                         retry_pop;
  logic                         unused_fifo_space;

  // Metadata requests
  logic                         init_md_want;
  logic                         clean_md_want;
  logic                         md_free;
  logic                         md_load_init;
  logic                         md_load_clean;
  logic                         md_valid_q;
  md_req_t                      md_req_q;
  logic                         init_md_done;
  logic                         clean_md_done;
  logic                         unused_md_rsp;

  // First line of a region, the address of its records
  function automatic line_addr_t region_line(region_t region);
    return {region, RegionLineW'(0)};
  endfunction

  function automatic md_req_t region_op(md_op_e op, region_t region, md_tag_t tag);
    md_req_t req;
    req = '0;
    req.op = op;
    req.region = region;
    req.tag = tag;
    return req;
  endfunction

  // Wait for trackers and metadata work of the region
  assign region_idle = !region_trk_busy_i[region_q] && !md_region_busy_i[region_q] &&
      !data_region_busy_i[region_q];
  assign settle_done = settle_q == settle_t'(SettleCycles);

  // Step through the initialization. A command at the maximum epoch is
  // refused before anything is touched.
  always_comb begin
    init_state_d = init_state_q;
    unique case (init_state_q)
      InitIdle: begin
        if (init_cmd_i && (init_cmd_mode_i != ModeReserved)) begin
          init_state_d = InitCheck;
        end
      end
      InitCheck: begin
        init_state_d = (epoch_i[region_q] == EpochMax) ? InitRefuse : InitStart;
      end
      InitRefuse: begin
        if (!state_err_valid_i) begin
          init_state_d = InitIdle;
        end
      end
      InitStart: init_state_d = InitSettleTrk;
      InitSettleTrk: begin
        if (settle_done) begin
          init_state_d = InitWaitTrk;
        end
      end
      InitWaitTrk: begin
        if (!region_trk_busy_i[region_q]) begin
          init_state_d = InitPurge;
        end
      end
      InitPurge: begin
        if (purge_finished) begin
          init_state_d = InitSettleDrain;
        end
      end
      InitSettleDrain: begin
        if (settle_done) begin
          init_state_d = InitWaitDrain;
        end
      end
      InitWaitDrain: begin
        if (region_idle) begin
          init_state_d = InitInvalidate;
        end
      end
      InitInvalidate: begin
        if (md_load_init) begin
          init_state_d = InitInvalidateWait;
        end
      end
      InitInvalidateWait: begin
        if (init_md_done) begin
          init_state_d = InitRaise;
        end
      end
      InitRaise: begin
        if (init_raise_ready_i) begin
          init_state_d = (mode_q == ModePlain) ? InitFinish : InitZero;
        end
      end
      InitZero: begin
        if (md_load_init) begin
          init_state_d = InitZeroWait;
        end
      end
      InitZeroWait: begin
        if (init_md_done) begin
          init_state_d = InitFinish;
        end
      end
      InitFinish: init_state_d = InitIdle;
      default: init_state_d = InitIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= InitIdle;
      region_q     <= '0;
      mode_q       <= ModePlain;
      settle_q     <= '0;
    end else begin
      init_state_q <= init_state_d;
      if (init_state_q == InitIdle && init_state_d == InitCheck) begin
        region_q <= init_cmd_region_i;
        mode_q   <= init_cmd_mode_i;
      end
      if (init_state_q == InitSettleTrk || init_state_q == InitSettleDrain) begin
        settle_q <= settle_done ? '0 : settle_q + 1'b1;
      end
    end
  end

  assign init_busy_o   = init_state_q != InitIdle;
  assign init_start_o  = init_state_q == InitStart;
  assign init_raise_o  = init_state_q == InitRaise;
  assign init_finish_o = init_state_q == InitFinish;
  assign init_region_o = region_q;
  assign init_mode_o   = mode_q;

  // Release a lockdown of the region when it starts afresh
  always_comb begin
    region_unlock_o = '0;
    region_unlock_o[region_q] = init_finish_o;
  end

  // Purge: send every set once, and a set again while the pipeline reports
  // that it may still hold a line of the region. A set is never in flight
  // twice, because it is sent again only after its operation finished.
  assign purge_start = init_state_q == InitWaitTrk && init_state_d == InitPurge;
  assign purging = init_state_q == InitPurge;
  assign sets_left = next_set_q != set_count_t'(SfSets);
  assign purge_total = (PurgeCountW + 1)'(flight_count) + (PurgeCountW + 1)'(retry_count) +
      (PurgeCountW + 1)'(offer_valid_q);

  assign offer_free = !offer_valid_q || purge_ack_i;
  assign offer_from_retry = purging && !restart_pending_q && offer_free && retry_valid;
  assign offer_new        = purging && !restart_pending_q && offer_free && !retry_valid &&
      sets_left && (purge_total < (PurgeCountW + 1)'(PurgeDepth));
  assign offer_load = offer_from_retry || offer_new;

  // Restart the purge after a recovery sequence, whose filter clear has
  // removed the lines but not the poison marks of the region. Send nothing
  // until the sets in flight have finished and the sets to send again are
  // dropped, then start over from the first set.
  assign retry_pop = offer_from_retry || (restart_pending_q && retry_valid);
  assign restart_apply = restart_pending_q && !offer_valid_q && !flight_valid && !retry_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= 1'b0;
    end else if (purge_restart_i && purging) begin
      restart_pending_q <= 1'b1;
    end else if (restart_apply || !purging) begin
      restart_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_set_q    <= '0;
      offer_valid_q <= 1'b0;
      offer_set_q   <= '0;
    end else begin
      if (purge_start || restart_apply) begin
        next_set_q <= '0;
      end else if (offer_new) begin
        next_set_q <= next_set_q + 1'b1;
      end
      if (offer_free) begin
        offer_valid_q <= offer_load;
      end
      if (offer_from_retry) begin
        offer_set_q <= sf_set_t'(retry_head);
      end else if (offer_new) begin
        offer_set_q <= sf_set_t'(next_set_q);
      end
    end
  end

  assign purge_busy_o   = purging;
  assign purge_req_o    = offer_valid_q;
  assign purge_set_o    = offer_set_q;
  assign purge_region_o = region_q;

  // Sets in the pipeline, finished in the order they were taken
  nhn_fifo #(
      .Width(SfSetW),
      .Depth(PurgeDepth)
  ) u_flight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(purge_ack_i),
      .push_data_i (offer_set_q),
      .push_ready_o(flight_space),
      .pop_valid_o (flight_valid),
      .pop_data_o  (flight_head),
      .pop_ready_i (purge_done_i),
      .count_o     (flight_count)
  );

  // Sets to send again
  assign retry_push = purge_done_i && purge_more_i;

  nhn_fifo #(
      .Width(SfSetW),
      .Depth(PurgeDepth)
  ) u_retry (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(retry_push),
      .push_data_i (flight_head),
      .push_ready_o(retry_space),
      .pop_valid_o (retry_valid),
      .pop_data_o  (retry_head),
      .pop_ready_i (retry_pop),
      .count_o     (retry_count)
  );

  assign unused_fifo_space = flight_space ^ retry_space;
  assign purge_finished = !sets_left && !offer_valid_q && !flight_valid && !retry_valid &&
      !restart_pending_q && !purge_restart_i;

  // Clean-and-invalidate command
  always_comb begin
    clean_state_d = clean_state_q;
    unique case (clean_state_q)
      CleanIdle: begin
        if (clean_cmd_i) begin
          clean_state_d = CleanIssue;
        end
      end
      CleanIssue: begin
        if (md_load_clean) begin
          clean_state_d = CleanWait;
        end
      end
      CleanWait: begin
        if (clean_md_done) begin
          clean_state_d = CleanIdle;
        end
      end
      default: clean_state_d = CleanIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_state_q <= CleanIdle;
    end else begin
      clean_state_q <= clean_state_d;
    end
  end

  assign clean_busy_o  = clean_state_q != CleanIdle;

  // One metadata request register shared by both commands, the
  // initialization first. The response tag tells whose operation finished.
  assign init_md_want  = init_state_q == InitInvalidate || init_state_q == InitZero;
  assign clean_md_want = clean_state_q == CleanIssue;
  assign md_free       = !md_valid_q || md_req_ready_i;
  assign md_load_init  = md_free && init_md_want;
  assign md_load_clean = md_free && clean_md_want && !init_md_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_valid_q <= 1'b0;
      md_req_q   <= '0;
    end else begin
      if (md_free) begin
        md_valid_q <= md_load_init || md_load_clean;
      end
      if (md_load_init) begin
        md_req_q <=
            region_op((init_state_q == InitZero) ? MdOpZeroNode : MdOpInvRegion, region_q, InitTag);
      end else if (md_load_clean) begin
        md_req_q <= region_op(MdOpCleanInv, '0, CleanTag);
      end
    end
  end

  assign md_req_valid_o = md_valid_q;
  assign md_req_o       = md_req_q;
  assign init_md_done   = md_rsp_valid_i && (md_rsp_i.tag == InitTag);
  assign clean_md_done  = md_rsp_valid_i && (md_rsp_i.tag == CleanTag);

  // A failed region operation has been recorded by the metadata subsystem
  assign unused_md_rsp  = ^{md_rsp_i.data, md_rsp_i.fail, md_rsp_i.overflow};

  // Refusal record, held while reports of the region state pass
  always_comb begin
    err_valid_o = state_err_valid_i || (init_state_q == InitRefuse);
    err_o = state_err_i;
    if (!state_err_valid_i) begin
      err_o.cls   = ErrInitRefused;
      err_o.addr  = region_line(region_q);
      err_o.keyid = '0;
      err_o.port  = '0;
    end
  end

  `NHN_ASSERT_INIT(settle_nonzero, SettleCycles > 0)
  `NHN_ASSERT_INIT(purge_depth_nonzero, PurgeDepth > 1)
  `NHN_ASSERT(purge_ack_with_request, purge_ack_i |-> purge_req_o, clk_i, rst_ni)
  `NHN_ASSERT(purge_done_in_flight, purge_done_i |-> flight_valid, clk_i, rst_ni)
  `NHN_ASSERT(purge_more_with_done, purge_more_i |-> purge_done_i, clk_i, rst_ni)
  `NHN_ASSERT(purge_budget, purge_total <= (PurgeCountW + 1)'(PurgeDepth), clk_i, rst_ni)
  `NHN_ASSERT(purge_only_while_purging, purge_req_o |-> purging, clk_i, rst_ni)
  `NHN_ASSERT(restart_waits_for_flight, restart_apply |-> !flight_valid && !offer_valid_q, clk_i,
              rst_ni)
  `NHN_ASSERT(restart_sends_nothing, restart_pending_q |-> !offer_load, clk_i, rst_ni)
  `NHN_ASSERT(restart_from_first_set, restart_apply |=> next_set_q == '0 && !retry_valid, clk_i,
              rst_ni)
  `NHN_ASSERT_HANDSHAKE(purge_request, purge_req_o, purge_ack_i, {purge_set_o, purge_region_o},
                        clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(md_request, md_req_valid_o, md_req_ready_i, md_req_o, clk_i, rst_ni)
  `NHN_ASSERT(
      md_response_expected,
      md_rsp_valid_i |-> (init_md_done && init_state_q inside {InitInvalidateWait, InitZeroWait}) || (clean_md_done && clean_state_q == CleanWait),
      clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(commands_known, {init_cmd_i, clean_cmd_i}, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(purge_known, {purge_ack_i, purge_done_i, purge_more_i, purge_restart_i}, clk_i,
                    rst_ni)
  `NHN_ASSERT_KNOWN(md_known, {md_req_ready_i, md_rsp_valid_i}, clk_i, rst_ni)

endmodule
