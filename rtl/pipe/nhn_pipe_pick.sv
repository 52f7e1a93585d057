// Request pipeline stage A

`include "nhn_assert.svh"

module nhn_pipe_pick
  import nhn_pkg::*;
  import nhn_pipe_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Room in R
    input  logic                             enter_i,
    // Sets of the operations in R, E, C and D
    input  logic         [NumHeldStages-1:0] held_valid_i,
    input  sf_set_t      [NumHeldStages-1:0] held_set_i,
    // Bank that the operation in C may write in D
    input  logic                             c_writes_i,
    input  sf_bank_t                         c_bank_i,
    // Ports
    input  port_mask_t                       port_req_valid_i,
    input  req_info_t    [     NumPorts-1:0] port_req_i,
    input  port_mask_t                       port_req_granted_i,
    output port_mask_t                       port_req_ready_o,
    // Tracker supply
    input  logic                             a_new_avail_i,
    input  trk_idx_t                         a_trk_idx_i,
    output logic                             a_take_o,
    output logic                             a_take_granted_o,
    output port_idx_t                        a_take_port_o,
    // Woken waiters, filter repairs, scrubs and region purges
    input  logic                             wake_valid_i,
    input  trk_idx_t                         wake_trk_i,
    input  req_info_t                        wake_req_i,
    output logic                             wake_ready_o,
    input  logic                             repair_valid_i,
    input  trk_idx_t                         repair_trk_i,
    input  line_addr_t                       repair_addr_i,
    input  repair_info_t                     repair_i,
    input  repair_kind_e                     repair_kind_i,
    output logic                             repair_ready_o,
    input  logic                             mark_valid_i,
    input  line_mark_t                       mark_i,
    output logic                             mark_ready_o,
    input  logic                             scrub_req_i,
    input  sf_set_t                          scrub_set_i,
    output logic                             scrub_ack_o,
    input  logic                             purge_req_i,
    input  sf_set_t                          purge_set_i,
    input  region_t                          purge_region_i,
    output logic                             purge_ack_o,
    // Recovery sequence, which holds scrubs and purges
    input  logic                             rcv_hold_i,
    // Operation entering R
    output stage_op_t                        pick_o
);

  typedef logic [BankSkipW-1:0] skip_count_t;
  typedef logic [PurgeWaitW-1:0] purge_wait_t;

  localparam skip_count_t SkipLimit = skip_count_t'(BankSkipLimit);
  localparam purge_wait_t PurgeLimit = purge_wait_t'(PurgeWaitLimit);

  function automatic logic set_held(sf_set_t set, logic [NumHeldStages-1:0] valid,
                                    sf_set_t [NumHeldStages-1:0] sets);
    logic match;
    match = 1'b0;
    for (int s = 0; s < NumHeldStages; s++) begin
      match = match || (valid[s] && (sets[s] == set));
    end
    return match;
  endfunction

  sf_set_t                    wake_set;
  sf_set_t                    repair_set;
  sf_set_t                    mark_set;
  sf_set_t     [NumPorts-1:0] port_set;
  logic                       wake_free;
  logic                       repair_free;
  logic                       mark_free;
  logic                       scrub_free;
  logic                       wake_ok;
  logic                       repair_ok;
  logic                       mark_ok;
  logic                       scrub_ok;
  logic                       purge_ok;
  logic                       purge_first;
  port_mask_t                 port_ok;
  port_mask_t                 port_other_bank;
  port_mask_t                 alternates;
  port_mask_t                 rr_gnt;
  port_idx_t                  rr_idx;
  logic                       rr_valid;
  port_mask_t                 alt_gnt;
  port_idx_t                  alt_idx;
  logic                       alt_any;
  logic                       override;
  port_mask_t                 port_gnt;
  port_idx_t                  port_idx;
  req_info_t                  port_req;
  logic                       port_granted;
  logic                       take_wake;
  logic                       take_repair;
  logic                       take_mark;
  logic                       take_port;
  logic                       take_scrub;
  logic                       take_purge;
  skip_count_t                skip_q;
  purge_wait_t                purge_wait_q;

  // Hold every candidate whose set is in R to D
  assign wake_set = line_set(wake_req_i.addr);
  assign repair_set = line_set(repair_addr_i);
  assign mark_set = line_set(mark_i.addr);
  assign wake_free = !set_held(wake_set, held_valid_i, held_set_i);
  assign repair_free = !set_held(repair_set, held_valid_i, held_set_i);
  assign mark_free = !set_held(mark_set, held_valid_i, held_set_i);
  assign scrub_free = !set_held(scrub_set_i, held_valid_i, held_set_i);
  assign purge_ok = purge_req_i && !rcv_hold_i && !set_held(purge_set_i, held_valid_i, held_set_i);

  // Hold every other candidate once a purge has yielded PurgeWaitLimit cycles, so that busy
  // ports cannot stall a region initialization
  assign purge_first = purge_ok && (purge_wait_q == PurgeLimit);
  assign wake_ok = wake_valid_i && wake_free && !purge_first;
  assign repair_ok = repair_valid_i && repair_free && !purge_first;
  assign mark_ok = mark_valid_i && mark_free && !purge_first;
  assign scrub_ok = scrub_req_i && scrub_free && !purge_first && !rcv_hold_i;

  // Offer a port only with a tracker for it
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_set[p] = line_set(port_req_i[p].addr);
      port_ok[p] = port_req_valid_i[p] && (port_req_granted_i[p] || a_new_avail_i) &&
          !purge_first && !set_held(port_set[p], held_valid_i, held_set_i);
      port_other_bank[p] = set_bank(port_set[p]) != c_bank_i;
    end
  end

  nhn_rr_arb #(
      .N(NumPorts)
  ) u_port_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (port_ok),
      .advance_i(take_port && !override),
      .gnt_o    (rr_gnt),
      .gnt_idx_o(rr_idx),
      .valid_o  (rr_valid)
  );

  // Find the lowest port on another bank than the operation in C
  assign alternates = port_ok & port_other_bank;

  nhn_prio_enc #(
      .N(NumPorts)
  ) u_alt_pick (
      .req_i   (alternates),
      .onehot_o(alt_gnt),
      .idx_o   (alt_idx),
      .valid_o (alt_any)
  );

  // Take the other bank instead of the round-robin winner a few times in a row at most. The
  // arbiter pointer stays on the winner, so the winner waits a bounded time.
  assign override = c_writes_i && ((rr_gnt & ~port_other_bank) != '0) && alt_any &&
      (skip_q < SkipLimit);
  assign port_gnt = override ? alt_gnt : rr_gnt;
  assign port_idx = override ? alt_idx : rr_idx;

  // Select the winner's request with its one-hot grant
  always_comb begin
    port_req     = '0;
    port_granted = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (port_gnt[p]) begin
        port_req     = req_info_t'(port_req | port_req_i[p]);
        port_granted = port_granted | port_req_granted_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (take_port) begin
      skip_q <= override ? skip_q + 1'b1 : '0;
    end
  end

  // Count the cycles that a waiting purge has yielded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_wait_q <= '0;
    end else if (!purge_req_i || take_purge) begin
      purge_wait_q <= '0;
    end else if (purge_wait_q != PurgeLimit) begin
      purge_wait_q <= purge_wait_q + 1'b1;
    end
  end

  // Pick woken waiters, then repairs, then marks, then ports, then the scrubber, then purges
  assign take_wake = enter_i && wake_ok;
  assign take_repair = enter_i && !wake_ok && repair_ok;
  assign take_mark = enter_i && !wake_ok && !repair_ok && mark_ok;
  assign take_port = enter_i && !wake_ok && !repair_ok && !mark_ok && rr_valid;
  assign take_scrub = enter_i && !wake_ok && !repair_ok && !mark_ok && !rr_valid && scrub_ok;
  assign take_purge = enter_i && !wake_ok && !repair_ok && !mark_ok && !rr_valid && !scrub_ok &&
      purge_ok;

  assign wake_ready_o = take_wake;
  assign repair_ready_o = take_repair;
  assign mark_ready_o = take_mark;
  assign scrub_ack_o = take_scrub;
  assign purge_ack_o = take_purge;
  assign port_req_ready_o = take_port ? port_gnt : '0;
  assign a_take_o = take_port;
  assign a_take_granted_o = take_port && port_granted;
  assign a_take_port_o = port_idx;

  // Build the operation for R
  always_comb begin
    pick_o = '0;
    if (take_wake) begin
      pick_o.valid  = 1'b1;
      pick_o.op.src = OpWake;
      pick_o.op.trk = wake_trk_i;
      pick_o.op.req = wake_req_i;
      pick_o.set    = wake_set;
    end else if (take_repair) begin
      pick_o.valid       = 1'b1;
      pick_o.op.src      = OpRepair;
      pick_o.op.trk      = repair_trk_i;
      pick_o.op.req.addr = repair_addr_i;
      pick_o.op.repair   = repair_i;
      pick_o.kind        = repair_kind_i;
      pick_o.set         = repair_set;
    end else if (take_mark) begin
      pick_o.valid        = 1'b1;
      pick_o.op.src       = OpRepair;
      pick_o.op.req.addr  = mark_i.addr;
      pick_o.op.req.keyid = mark_i.keyid;
      pick_o.op.req.port  = mark_i.port;
      pick_o.kind         = RepairMark;
      pick_o.mark         = 1'b1;
      pick_o.check        = mark_i.check;
      pick_o.set          = mark_set;
    end else if (take_port) begin
      pick_o.valid       = 1'b1;
      pick_o.op.src      = OpPort;
      pick_o.op.trk      = a_trk_idx_i;
      pick_o.op.granted  = port_granted;
      pick_o.op.req      = port_req;
      pick_o.op.req.port = port_idx;
      pick_o.set         = line_set(port_req.addr);
    end else if (take_scrub) begin
      pick_o.valid        = 1'b1;
      pick_o.op.src       = OpScrub;
      pick_o.op.scrub_set = scrub_set_i;
      pick_o.set          = scrub_set_i;
    end else if (take_purge) begin
      pick_o.valid        = 1'b1;
      pick_o.op.src       = OpScrub;
      pick_o.op.scrub_set = purge_set_i;
      pick_o.set          = purge_set_i;
      pick_o.purge        = 1'b1;
      pick_o.region       = purge_region_i;
    end
  end

  // One pick per cycle, only of a candidate that asks and whose set is free
  `NHN_ASSERT_ONEHOT0(one_pick, {take_wake, take_repair, take_mark, take_port, take_scrub,
                                 take_purge}, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_port, port_req_ready_o, clk_i, rst_ni)
  `NHN_ASSERT(port_pick_offered, take_port |-> (port_gnt & ~port_ok) == '0, clk_i, rst_ni)
  `NHN_ASSERT(pick_set_free, pick_o.valid |-> !set_held(pick_o.set, held_valid_i, held_set_i),
              clk_i, rst_ni)
  `NHN_ASSERT(take_has_tracker, a_take_o |-> a_take_granted_o || a_new_avail_i, clk_i, rst_ni)
  `NHN_ASSERT(override_other_bank, take_port && override |-> (port_gnt & ~port_other_bank) == '0,
              clk_i, rst_ni)

  // Handshakes of the trackers and the scrubber
  `NHN_ASSERT_HANDSHAKE(wake_request, wake_valid_i, wake_ready_o, {wake_trk_i, wake_req_i}, clk_i,
                        rst_ni)
  `NHN_ASSERT_HANDSHAKE(repair_request, repair_valid_i, repair_ready_o, {
                        repair_trk_i, repair_addr_i, repair_i, repair_kind_i}, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mark_request, mark_valid_i, mark_ready_o, mark_i, clk_i, rst_ni)
  `NHN_ASSERT(scrub_ack_on_request, scrub_ack_o |-> scrub_req_i, clk_i, rst_ni)
  `NHN_ASSERT(no_maintenance_in_recovery, rcv_hold_i |-> !scrub_ack_o && !purge_ack_o, clk_i,
              rst_ni)
  `NHN_ASSERT(purge_ack_on_request, purge_ack_o |-> purge_req_i, clk_i, rst_ni)
  `NHN_ASSERT(purge_first_taken, enter_i && purge_first |-> purge_ack_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(candidates_known, {port_req_valid_i, wake_valid_i, repair_valid_i,
                                       mark_valid_i, scrub_req_i, purge_req_i, enter_i, rcv_hold_i
                    }, clk_i, rst_ni)
  `NHN_ASSERT(purge_known, purge_req_i |-> !$isunknown({purge_set_i, purge_region_i}), clk_i,
              rst_ni)

  `NHN_ASSERT_INIT(skip_limit_fits, BankSkipLimit < (1 << BankSkipW))
  `NHN_ASSERT_INIT(purge_limit_fits, PurgeWaitLimit < (1 << PurgeWaitW))

endmodule
