// Metadata cache issue stage

`include "nhn_assert.svh"

module nhn_md_issue
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Sequencer: tag clear, sweeps and completions
    input  logic                                  seq_valid_i,
    input  md_op_t                                seq_op_i,
    input  logic                                  seq_urgent_i,
    input  logic                                  seq_hold_clients_i,
    output logic                                  seq_ready_o,
    // Replays of parked operations
    input  logic                                  replay_valid_i,
    input  md_op_t                                replay_op_i,
    output logic                                  replay_ready_o,
    // Installs from MSHRs
    input  logic                                  install_valid_i,
    input  md_op_t                                install_op_i,
    output logic                                  install_ready_o,
    // Walk accesses
    input  logic                                  walk_valid_i,
    input  md_op_t                                walk_op_i,
    output logic                                  walk_ready_o,
    // Client accesses
    input  logic    [           NumMdClients-1:0] client_valid_i,
    input  md_op_t  [           NumMdClients-1:0] client_op_i,
    output logic    [           NumMdClients-1:0] client_ready_o,
    input  logic    [           NumMdClients-1:0] client_wait_i,
    // Resources
    input  logic    [                  MdMshrW:0] mshr_free_i,
    input  logic    [                    ParkW:0] park_free_i,
    input  logic    [$clog2(ErrQueueDepth+1)-1:0] err_count_i,
    // Pipeline
    input  logic    [              PipeDepth-1:0] busy_valid_i,
    input  md_set_t [              PipeDepth-1:0] busy_set_i,
    input  logic    [              PipeDepth-1:0] busy_access_i,
    output logic                                  issue_valid_o,
    output md_op_t                                issue_op_o,
    input  logic                                  issue_ready_i
);

  localparam int unsigned NumSources = 6;
  localparam int unsigned SrcUrgent = 0;
  localparam int unsigned SrcReplay = 1;
  localparam int unsigned SrcInstall = 2;
  localparam int unsigned SrcWalk = 3;
  localparam int unsigned SrcClient = 4;
  localparam int unsigned SrcSeq = 5;

  int                                inflight;
  int                                mshr_spare;
  int                                park_spare;
  logic                              err_room;
  logic   [        NumMdClients-1:0] client_ok;
  logic   [        NumMdClients-1:0] client_pick;
  logic   [        NumMdClients-1:0] client_gnt;
  logic                              client_any;
  logic   [$clog2(NumMdClients)-1:0] client_idx;
  logic   [          NumSources-1:0] eligible;
  logic   [          NumSources-1:0] chosen;
  md_op_t                            client_op;
  logic                              take;

  function automatic logic set_busy(md_set_t set, logic [PipeDepth-1:0] valid,
                                    md_set_t [PipeDepth-1:0] sets);
    logic busy;
    busy = 1'b0;
    for (int s = 0; s < PipeDepth; s++) begin
      if (valid[s] && sets[s] == set) busy = 1'b1;
    end
    return busy;
  endfunction

  // An access may follow accesses to its set, because the pipeline passes
  // their tag rows and lines down to it
  function automatic logic set_blocked(md_set_t set, logic [PipeDepth-1:0] valid,
                                       md_set_t [PipeDepth-1:0] sets, logic [PipeDepth-1:0] access);
    logic blocked;
    blocked = 1'b0;
    for (int s = 0; s < PipeDepth; s++) begin
      if (valid[s] && sets[s] == set && !access[s]) blocked = 1'b1;
    end
    return blocked;
  endfunction

  // Every operation in flight may still take an MSHR, a park entry and a
  // report slot, so count them all as taken
  always_comb begin
    inflight = 0;
    for (int s = 0; s < PipeDepth; s++) inflight += int'(busy_valid_i[s]);
  end

  assign mshr_spare = int'(mshr_free_i) - inflight;
  assign park_spare = int'(park_free_i) - inflight;
  assign err_room   = int'(err_count_i) + inflight < ErrQueueDepth;

  for (genvar c = 0; c < NumMdClients; c++) begin : g_client_ok
    assign client_ok[c] = client_valid_i[c] && !client_wait_i[c] && !seq_hold_clients_i &&
        !set_blocked(
        md_line_set(client_op_i[c].line), busy_valid_i, busy_set_i, busy_access_i
    ) && mshr_spare > int'(ClientMshrReserve) && park_spare > int'(ClientParkReserve);
  end

  // Take the clients in turn
  nhn_rr_arb #(
      .N(NumMdClients)
  ) u_client_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (client_ok),
      .advance_i(take && chosen[SrcClient]),
      .gnt_o    (client_gnt),
      .gnt_idx_o(client_idx),
      .valid_o  (client_any)
  );

  assign client_op = client_op_i[client_idx];

  always_comb begin
    eligible = '0;
    eligible[SrcUrgent] = seq_valid_i && seq_urgent_i;
    eligible[SrcReplay] = replay_valid_i;
    eligible[SrcInstall] = install_valid_i;
    eligible[SrcWalk] = walk_valid_i;
    eligible[SrcClient] = client_any;
    eligible[SrcSeq] = seq_valid_i && !seq_urgent_i &&
        !set_busy(md_line_set(seq_op_i.line), busy_valid_i, busy_set_i) &&
        (!seq_op_i.clean || mshr_spare > int'(ClientMshrReserve));
    if (!err_room) eligible = '0;
  end

  // Fixed priority: sources nearer the top free resources sooner
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NumSources)-1:0] chosen_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          chosen_any;

  nhn_prio_enc #(
      .N(NumSources)
  ) u_source (
      .req_i   (eligible),
      .onehot_o(chosen),
      .idx_o   (chosen_idx),
      .valid_o (chosen_any)
  );

  always_comb begin
    issue_op_o = seq_op_i;
    if (chosen[SrcReplay]) issue_op_o = replay_op_i;
    if (chosen[SrcInstall]) issue_op_o = install_op_i;
    if (chosen[SrcWalk]) issue_op_o = walk_op_i;
    if (chosen[SrcClient]) issue_op_o = client_op;
  end

  assign issue_valid_o   = chosen_any;
  assign take            = issue_valid_o && issue_ready_i;

  assign seq_ready_o     = take && (chosen[SrcUrgent] || chosen[SrcSeq]);
  assign replay_ready_o  = take && chosen[SrcReplay];
  assign install_ready_o = take && chosen[SrcInstall];
  assign walk_ready_o    = take && chosen[SrcWalk];
  assign client_pick     = chosen[SrcClient] ? client_gnt : '0;
  assign client_ready_o  = take ? client_pick : '0;

  // The MSHRs offer only replays, installs and walks that pass these checks
  `NHN_ASSERT(replay_offer_checked, replay_valid_i |-> !set_blocked(md_line_set(replay_op_i.line),
                                                                    busy_valid_i, busy_set_i,
                                                                    busy_access_i), clk_i, rst_ni)
  `NHN_ASSERT(install_offer_checked, install_valid_i |-> !set_busy(md_line_set(install_op_i.line),
                                                                   busy_valid_i, busy_set_i),
              clk_i, rst_ni)
  `NHN_ASSERT(walk_offer_checked, walk_valid_i |-> mshr_spare > int'(md_walk_reserve(walk_op_i.line
                                  )) && park_spare > 0 && !set_busy(md_line_set(walk_op_i.line),
                                                                    busy_valid_i, busy_set_i),
              clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_source, chosen, clk_i, rst_ni)
  `NHN_ASSERT(issued_set_idle, issue_valid_o && !chosen[SrcUrgent] |-> !set_blocked(
                               md_line_set(issue_op_o.line), busy_valid_i, busy_set_i, busy_access_i
                               ), clk_i, rst_ni)
  `NHN_ASSERT(only_accesses_follow_accesses,
              issue_valid_o && (chosen[SrcInstall] || chosen[SrcSeq]) |-> !set_busy(
              md_line_set(issue_op_o.line), busy_valid_i, busy_set_i), clk_i, rst_ni)

endmodule
