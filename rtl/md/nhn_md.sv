// Metadata subsystem

`include "nhn_assert.svh"

module nhn_md
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Clients
    input  logic            [NumMdClients-1:0] req_valid_i,
    input  md_req_t         [NumMdClients-1:0] req_i,
    output logic            [NumMdClients-1:0] req_ready_o,
    output logic            [NumMdClients-1:0] rsp_valid_o,
    output md_rsp_t         [NumMdClients-1:0] rsp_o,
    // Crypto client
    output logic                               cry_valid_o,
    output cry_client_req_t                    cry_o,
    input  logic                               cry_ready_i,
    input  logic                               cry_rsp_valid_i,
    input  cry_client_rsp_t                    cry_rsp_i,
    // Memory port
    output logic                               md_rd_req_valid_o,
    output mem_req_t                           md_rd_req_o,
    input  logic                               md_rd_req_ready_i,
    input  logic                               md_rd_beat_valid_i,
    input  mem_rd_beat_t                       md_rd_beat_i,
    input  logic                               md_rd_done_valid_i,
    input  mem_done_t                          md_rd_done_i,
    output logic                               md_wr_req_valid_o,
    output mem_req_t                           md_wr_req_o,
    input  logic                               md_wr_req_ready_i,
    input  logic                               md_wr_done_valid_i,
    input  mem_done_t                          md_wr_done_i,
    input  logic                               md_buf_rd_valid_i,
    input  buf_rd_req_t                        md_buf_rd_i,
    output beat_t                              md_buf_rd_data_o,
    // Configuration and state
    input  axi_addr_t                          md_base_i,
    input  keyid_t                             tree_keyid_i,
    input  epoch_t          [  NumRegions-1:0] epoch_i,
    input  region_mask_t                       region_locked_i,
    input  region_mode_e    [  NumRegions-1:0] region_mode_i,
    input  node_ctr_t       [    NumRoots-1:0] root_i,
    output logic                               root_incr_valid_o,
    output root_idx_t                          root_incr_idx_o,
    // Status
    output region_mask_t                       region_busy_o,
    output logic                               idle_o,
    // Errors
    output logic                               err_valid_o,
    output err_report_t                        err_o,
    output region_mask_t                       region_lock_o,
    // Events
    output logic            [    MdEventW-1:0] evt_o
);

  localparam int unsigned ClientQueueDepth = 2;
  localparam int unsigned ErrQueueCountW = $clog2(ErrQueueDepth + 1);

  // Client queues
  logic    [NumMdClients-1:0] head_valid;
  md_req_t [NumMdClients-1:0] head;
  logic    [NumMdClients-1:0] head_pop;
  logic    [NumMdClients-1:0] head_region_op;
  logic    [NumMdClients-1:0] client_valid;
  md_op_t  [NumMdClients-1:0] client_op;
  logic    [NumMdClients-1:0] client_ready;
  logic    [NumMdClients-1:0] queue_empty;
  logic    [NumMdClients-1:0] client_wait;
  logic    [NumMdClients-1:0] head_touch;
  md_req_t [NumMdClients-1:0] front;
  logic                       region_wait;

  // Serializer increments set aside while their key ID update is answered
  localparam int unsigned NumHeld = 4;
  localparam int unsigned HeldIdxW = $clog2(NumHeld);

  logic         [       NumHeld-1:0] held_valid_q;
  logic         [       NumHeld-1:0] held_ready_q;
  md_req_t      [       NumHeld-1:0] held_req_q;
  logic         [       NumHeld-1:0] held_open;
  logic         [       NumHeld-1:0] held_same_page;
  logic         [       NumHeld-1:0] held_free_mask;
  logic         [       NumHeld-1:0] held_take_mask;
  logic         [       NumHeld-1:0] held_load_mask;
  logic         [      HeldIdxW-1:0] held_idx;
  logic                              held_go;
  logic                              held_free_any;
  logic                              head_open;
  logic                              head_same_page;
  logic                              hold_head;
  logic         [       NumHeld-1:0] held_go_onehot;
  // A free entry is taken by its one-hot mask
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      HeldIdxW-1:0] held_free_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Key ID line pins
  logic         [       NumPins-1:0] pin_valid;
  logic         [       NumPins-1:0] pin_done;
  md_line_t     [       NumPins-1:0] pin_line;
  page_addr_t   [       NumPins-1:0] pin_page;
  logic                              pin_full;
  logic                              client_done;
  logic                              lookup_hit;
  logic                              lookup_miss;
  // The pins use the kind, receiver and line of an answered operation
  /* verilator lint_off UNUSEDSIGNAL */
  md_op_t                            client_done_op;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer
  logic                              seq_req_valid;
  logic                              seq_req_client;
  logic                              seq_req_ready;
  logic                              seq_valid;
  md_op_t                            seq_op;
  logic                              seq_urgent;
  logic                              seq_hold;
  logic                              seq_ready;

  // Issue and pipeline
  logic                              replay_valid;
  md_op_t                            replay_op;
  logic                              replay_ready;
  logic                              install_valid;
  md_op_t                            install_op;
  logic                              install_ready;
  logic                              walk_valid;
  md_op_t                            walk_op;
  logic                              walk_ready;
  logic                              issue_valid;
  md_op_t                            issue_op;
  logic                              issue_ready;
  logic         [     PipeDepth-1:0] busy_valid;
  md_set_t      [     PipeDepth-1:0] busy_set;
  logic         [     PipeDepth-1:0] busy_access;
  logic                              sweep_found;
  logic         [  NumMdClients-1:0] pipe_rsp_valid;
  md_rsp_t      [  NumMdClients-1:0] pipe_rsp;

  // MSHRs and parking
  mshr_mask_t                        mshr_valid;
  md_line_t     [    NumMdMshrs-1:0] mshr_line;
  mshr_mask_t                        mshr_take_cmd;
  mshr_mask_t                        mshr_ready;
  mshr_mask_t                        mshr_writeback;
  mshr_mask_t                        mshr_verified;
  mshr_mask_t                        mshr_fail;
  mshr_mask_t                        mshr_dirty;
  mshr_mask_t                        mshr_client;
  line_data_t   [    NumMdMshrs-1:0] mshr_data;
  logic         [         MdMshrW:0] mshr_free;
  mshr_mask_t                        park_empty;
  logic         [           ParkW:0] park_free;
  logic                              mshr_cmd_valid;
  md_mshr_cmd_t                      mshr_cmd;
  logic                              park_push;
  md_mshr_t                          park_mshr;
  md_op_t                            park_op;
  logic                              walk_rsp_valid;
  md_walk_rsp_t                      walk_rsp;
  mshr_mask_t                        walk_rsp_to;

  // Errors
  logic                              pipe_err_valid;
  err_report_t                       pipe_err;
  region_mask_t                      pipe_lock;
  logic                              mshr_err_valid;
  err_report_t                       mshr_err;
  logic                              mshr_err_ready;
  region_mask_t                      mshr_lock;
  logic                              err_head_valid;
  err_report_t                       err_head;
  logic                              err_head_pop;
  logic         [ErrQueueCountW-1:0] err_count;
  logic                              err_push_ready;
  logic                              err_pick_mshr_q;

  // Queue client requests
  for (genvar c = 0; c < NumMdClients; c++) begin : g_client
    logic [ClientQueueDepth == 1 ? 1 : $clog2(ClientQueueDepth + 1)-1:0] count;

    nhn_fifo #(
        .Width($bits(md_req_t)),
        .Depth(ClientQueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(req_valid_i[c]),
        .push_data_i (req_i[c]),
        .push_ready_o(req_ready_o[c]),
        .pop_valid_o (head_valid[c]),
        .pop_data_o  (head[c]),
        .pop_ready_i (head_pop[c]),
        .count_o     (count)
    );

    assign queue_empty[c] = count == '0;
    assign head_region_op[c] = head[c].op == MdOpInvRegion || head[c].op == MdOpCleanInv;
    if (c == MdClientSer) begin : g_front_ser
      assign client_valid[c] = head_valid[c] && !head_region_op[c] || held_go;
      assign front[c] = held_go ? held_req_q[held_idx] : head[c];
    end else begin : g_front
      assign client_valid[c] = head_valid[c] && !head_region_op[c];
      assign front[c] = head[c];
    end

    // Turn the request into a line access. A serializer rekey first touches
    // its page's key ID line, which stays at the head of the queue.
    always_comb begin
      client_op[c]        = '0;
      client_op[c].pop    = PopAccess;
      client_op[c].dst    = (c == MdClientInit) ? DstInit : DstSer;
      client_op[c].tag    = front[c].tag;
      client_op[c].line   = front[c].line;
      client_op[c].idx    = front[c].idx;
      client_op[c].value  = front[c].value;
      client_op[c].region = front[c].region;
      case (front[c].op)
        MdOpIncrMinor: client_op[c].acc = AccIncrMinor;
        MdOpSetKeyId: client_op[c].acc = AccSetKeyId;
        MdOpSetWord: client_op[c].acc = AccSetWord;
        MdOpRekeyLeaf: client_op[c].acc = AccRekey;
        MdOpZeroNode: begin
          client_op[c].acc  = AccZero;
          client_op[c].line = MdNodeBase[RegionLevel] + md_line_t'(front[c].region);
        end
        default: client_op[c].acc = AccRead;
      endcase
      if (c == MdClientSer && head_touch[c]) begin
        client_op[c].acc  = AccTouch;
        client_op[c].dst  = DstNone;
        client_op[c].line = md_kid_line(md_line_page(head[c].line));
      end
    end

    if (c == MdClientSer) begin : g_pop_ser
      assign head_pop[c] = client_ready[c] && !held_go && !head_touch[c] || hold_head ||
          (seq_req_valid && seq_req_ready && seq_req_client == 1'(c));
    end else begin : g_pop
      assign head_pop[c] = client_ready[c] && !head_touch[c] ||
          (seq_req_valid && seq_req_ready && seq_req_client == 1'(c));
    end
  end

  // Rekey of the serializer's head: touch issued, rekey next
  logic touched_q;

  assign head_touch[MdClientSer]  = !held_go && head[MdClientSer].op == MdOpRekeyLeaf && !touched_q;
  assign head_touch[MdClientInit] = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q <= 1'b0;
    end else if (client_ready[MdClientSer] && !held_go &&
                 head[MdClientSer].op == MdOpRekeyLeaf) begin
      touched_q <= !touched_q;
    end
  end

  // Set aside an increment at the serializer's head whose key ID update is
  // still unanswered, so that the requests behind it are not held for the
  // update's round trip through the pipeline. A request of the page of an
  // increment set aside waits at the head, which keeps the order of each leaf
  // and key ID line and leaves at most one open pin per line. An increment set
  // aside is offered once a registered check finds its pin answered, which
  // cannot reopen while it waits.
  always_comb begin
    head_open = 1'b0;
    for (int p = 0; p < NumPins; p++) begin
      if (pin_valid[p] && !pin_done[p] && pin_page[p] == md_line_page(head[MdClientSer].line)) begin
        head_open = 1'b1;
      end
    end
    for (int h = 0; h < NumHeld; h++) begin
      held_open[h] = 1'b0;
      for (int p = 0; p < NumPins; p++) begin
        if (pin_valid[p] && !pin_done[p] && pin_page[p] == md_line_page(held_req_q[h].line)) begin
          held_open[h] = 1'b1;
        end
      end
      held_same_page[h] = held_valid_q[h] &&
          md_line_page(held_req_q[h].line) == md_line_page(head[MdClientSer].line);
    end
  end

  assign head_same_page = held_same_page != '0 && md_line_kind(
      head[MdClientSer].line
  ) inside {MdKindLeaf, MdKindKeyId};

  nhn_prio_enc #(
      .N(NumHeld)
  ) u_held_free (
      .req_i   (~held_valid_q),
      .onehot_o(held_free_mask),
      .idx_o   (held_free_idx),
      .valid_o (held_free_any)
  );

  nhn_prio_enc #(
      .N(NumHeld)
  ) u_held_go (
      .req_i   (held_valid_q & held_ready_q),
      .onehot_o(held_go_onehot),
      .idx_o   (held_idx),
      .valid_o (held_go)
  );

  assign hold_head = head_valid[MdClientSer] && head[MdClientSer].op == MdOpIncrMinor &&
      head_open && !head_same_page && held_free_any;
  assign held_take_mask = (client_ready[MdClientSer] && held_go) ? held_go_onehot : '0;
  assign held_load_mask = hold_head ? held_free_mask : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      held_ready_q <= '0;
    end else begin
      held_valid_q <= (held_valid_q & ~held_take_mask) | held_load_mask;
      held_ready_q <= ~held_open & ~held_load_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumHeld; h++) begin
      if (held_load_mask[h]) held_req_q[h] <= head[MdClientSer];
    end
  end

  for (genvar a = 0; a < NumHeld; a++) begin : g_held_check
    `NHN_ASSERT(held_increment, held_valid_q[a] |-> held_req_q[a].op == MdOpIncrMinor, clk_i,
                rst_ni)
    for (genvar b = a + 1; b < NumHeld; b++) begin : g_pair
      `NHN_ASSERT(held_pages_differ, !(held_valid_q[a] && held_valid_q[b] && md_line_page(
                  held_req_q[a].line) == md_line_page(held_req_q[b].line)), clk_i, rst_ni)
    end
  end

  // Pin the key ID line of each serializer update until the increment of its
  // leaf is answered. The line's MAC covers the leaf's version, so the line
  // must not reach DRAM between the two: its copy there would carry a MAC under
  // the version before the increment. The increment waits until the update is
  // answered, so that the line is in the cache before the version rises. A
  // rekey pins the line through its touch in the same way, and the touch
  // makes the line dirty, so that it is written back under the new version.
  logic     pin_set;
  md_line_t pin_set_line;
  logic     pin_done_set;
  logic     pin_clear;

  always_comb begin
    client_wait = '0;
    if (head[MdClientSer].op == MdOpSetKeyId || head_touch[MdClientSer]) begin
      client_wait[MdClientSer] = pin_full || region_wait;
    end
    if (head[MdClientSer].op == MdOpIncrMinor ||
        head[MdClientSer].op == MdOpRekeyLeaf && !head_touch[MdClientSer]) begin
      client_wait[MdClientSer] = client_wait[MdClientSer] || head_open;
    end
    if (head_same_page) client_wait[MdClientSer] = 1'b1;
    if (held_go) client_wait[MdClientSer] = 1'b0;
  end

  assign pin_set = client_ready[MdClientSer] && !held_go &&
      (head[MdClientSer].op == MdOpSetKeyId || head_touch[MdClientSer]);
  assign pin_set_line = client_op[MdClientSer].line;
  assign pin_done_set = client_done && client_done_op.pop == PopAccess &&
      (client_done_op.dst == DstSer && client_done_op.acc == AccSetKeyId ||
       client_done_op.dst == DstNone && client_done_op.acc == AccTouch);
  assign pin_clear = client_done && client_done_op.dst == DstSer &&
      client_done_op.pop == PopAccess &&
      (client_done_op.acc == AccIncrMinor || client_done_op.acc == AccRekey);

  nhn_md_pin u_pin (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .set_i       (pin_set),
      .set_line_i  (pin_set_line),
      .done_i      (pin_done_set),
      .done_line_i (client_done_op.line),
      .clear_i     (pin_clear),
      .clear_page_i(md_line_page(client_done_op.line)),
      .valid_o     (pin_valid),
      .done_o      (pin_done),
      .line_o      (pin_line),
      .page_o      (pin_page),
      .full_o      (pin_full)
  );

  // Region operations go to the sequencer, the initialization client first.
  // A sweep must find no pinned line, so new updates wait while a region
  // operation waits for the pins to clear.
  assign region_wait = head_valid[MdClientInit] && head_region_op[MdClientInit] ||
                       head_valid[MdClientSer] && head_region_op[MdClientSer];
  assign seq_req_valid = region_wait && pin_valid == '0;
  assign seq_req_client = (head_valid[MdClientInit] && head_region_op[MdClientInit]) ?
      1'(MdClientInit) : 1'(MdClientSer);

  nhn_md_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (seq_req_valid),
      .req_op_i      (head[seq_req_client].op),
      .req_region_i  (head[seq_req_client].region),
      .req_tag_i     (head[seq_req_client].tag),
      .req_dst_i     (seq_req_client == 1'(MdClientInit) ? DstInit : DstSer),
      .req_ready_o   (seq_req_ready),
      .op_valid_o    (seq_valid),
      .op_o          (seq_op),
      .urgent_o      (seq_urgent),
      .hold_clients_o(seq_hold),
      .op_ready_i    (seq_ready),
      .sweep_found_i (sweep_found),
      .busy_valid_i  (busy_valid),
      .mshr_free_i   (mshr_free)
  );

  nhn_md_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seq_valid_i       (seq_valid),
      .seq_op_i          (seq_op),
      .seq_urgent_i      (seq_urgent),
      .seq_hold_clients_i(seq_hold),
      .seq_ready_o       (seq_ready),
      .replay_valid_i    (replay_valid),
      .replay_op_i       (replay_op),
      .replay_ready_o    (replay_ready),
      .install_valid_i   (install_valid),
      .install_op_i      (install_op),
      .install_ready_o   (install_ready),
      .walk_valid_i      (walk_valid),
      .walk_op_i         (walk_op),
      .walk_ready_o      (walk_ready),
      .client_valid_i    (client_valid),
      .client_op_i       (client_op),
      .client_ready_o    (client_ready),
      .client_wait_i     (client_wait),
      .mshr_free_i       (mshr_free),
      .park_free_i       (park_free),
      .err_count_i       (err_count),
      .busy_valid_i      (busy_valid),
      .busy_set_i        (busy_set),
      .busy_access_i     (busy_access),
      .issue_valid_o     (issue_valid),
      .issue_op_o        (issue_op),
      .issue_ready_i     (issue_ready)
  );

  // Regions whose metadata the cache may hold
  region_mask_t                region_encrypted;

  // Register the metadata base, which must not change while metadata is in
  // use, so that the link decode of stage 3 starts from a flop
  axi_addr_t                   md_base_q;

  // Copy the root counters, so that a level-7 write-back raises a counter
  // held in a flop. A root counter changes only by the increment of the one
  // entry that holds its level-7 node, and is read again only after that
  // entry has written the node back and freed, long after the copy has
  // followed.
  node_ctr_t    [NumRoots-1:0] root_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_base_q <= '0;
      root_q    <= '0;
    end else begin
      md_base_q <= md_base_i;
      root_q    <= root_i;
    end
  end

  always_comb begin
    for (int r = 0; r < NumRegions; r++) region_encrypted[r] = region_mode_i[r] != ModePlain;
  end

  nhn_md_pipe u_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (issue_valid),
      .issue_op_i        (issue_op),
      .issue_ready_o     (issue_ready),
      .busy_valid_o      (busy_valid),
      .busy_set_o        (busy_set),
      .busy_access_o     (busy_access),
      .mshr_valid_i      (mshr_valid),
      .mshr_line_i       (mshr_line),
      .mshr_take_cmd_i   (mshr_take_cmd),
      .mshr_ready_i      (mshr_ready),
      .mshr_writeback_i  (mshr_writeback),
      .mshr_verified_i   (mshr_verified),
      .mshr_fail_i       (mshr_fail),
      .mshr_dirty_i      (mshr_dirty),
      .mshr_client_i     (mshr_client),
      .mshr_data_i       (mshr_data),
      .park_empty_i      (park_empty),
      .mshr_cmd_valid_o  (mshr_cmd_valid),
      .mshr_cmd_o        (mshr_cmd),
      .park_push_o       (park_push),
      .park_mshr_o       (park_mshr),
      .park_op_o         (park_op),
      .rsp_valid_o       (pipe_rsp_valid),
      .rsp_o             (pipe_rsp),
      .walk_rsp_valid_o  (walk_rsp_valid),
      .walk_rsp_o        (walk_rsp),
      .walk_rsp_to_o     (walk_rsp_to),
      .sweep_found_o     (sweep_found),
      .client_done_o     (client_done),
      .lookup_hit_o      (lookup_hit),
      .lookup_miss_o     (lookup_miss),
      .client_done_op_o  (client_done_op),
      .pin_valid_i       (pin_valid),
      .pin_line_i        (pin_line),
      .md_base_i         (md_base_q),
      .region_locked_i   (region_locked_i),
      .region_encrypted_i(region_encrypted),
      .err_valid_o       (pipe_err_valid),
      .err_o             (pipe_err),
      .region_lock_o     (pipe_lock)
  );

  // Register the answers before they leave. Both clients share one answer
  // register because the pipeline answers one operation per cycle. The pins
  // act on the pipeline's answer, a cycle before the client sees it.
  md_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= '0;
    end else begin
      rsp_valid_o <= pipe_rsp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_rsp_valid != '0) begin
      rsp_q <= pipe_rsp[MdClientSer];
    end
  end

  assign rsp_o = {NumMdClients{rsp_q}};

  // Lists whose line has an operation other than an access in the pipeline.
  // Every operation parked on an MSHR is an access to its line, so the check
  // runs on the MSHR lines beside the list choice instead of behind it. The
  // check is made a cycle early with the lines the MSHRs hold next. The
  // operations in stages 0 to 3 are all still in the pipeline a cycle later,
  // and the one in stage 4 has left. An operation issued now is in stage 0
  // then, and only installs and the sequencer issue operations other than
  // accesses, so their sets are compared too. The issue grant and the entry
  // that takes a new line only choose among the results.
  function automatic logic set_blocked_next(
      md_set_t set, logic [PipeDepth-1:0] valid, md_set_t [PipeDepth-1:0] sets,
      logic [PipeDepth-1:0] access, md_set_t install_set, logic install_issued, md_set_t seq_set,
      logic seq_issued);
    logic blocked;
    blocked = install_issued && install_set == set || seq_issued && seq_set == set;
    for (int s = 0; s < PipeDepth - 1; s++) begin
      if (valid[s] && sets[s] == set && !access[s]) blocked = 1'b1;
    end
    return blocked;
  endfunction

  mshr_mask_t replay_blocked;
  mshr_mask_t replay_blocked_q;
  md_set_t    install_set;
  md_set_t    seq_set;
  logic       seq_issued;
  logic       cmd_blocked;

  assign install_set = md_line_set(install_op.line);
  assign seq_set = md_line_set(seq_op.line);
  assign seq_issued = seq_ready && seq_op.pop != PopAccess;
  assign cmd_blocked = set_blocked_next(
      md_line_set(
          mshr_cmd.line
      ),
      busy_valid,
      busy_set,
      busy_access,
      install_set,
      install_ready,
      seq_set,
      seq_issued
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_blocked_q <= '0;
    end else begin
      for (int m = 0; m < NumMdMshrs; m++) begin
        replay_blocked_q[m] <= mshr_take_cmd[m] ? cmd_blocked : set_blocked_next(
            md_line_set(
                mshr_line[m]
            ),
            busy_valid,
            busy_set,
            busy_access,
            install_set,
            install_ready,
            seq_set,
            seq_issued
        );
      end
    end
  end

  assign replay_blocked = replay_blocked_q;

  `NHN_ASSERT(
      only_installs_and_sequencer_not_access,
      issue_valid && issue_ready && issue_op.pop != PopAccess |-> install_ready || seq_ready,
      clk_i, rst_ni)

  nhn_md_park u_park (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (park_push),
      .push_mshr_i     (park_mshr),
      .push_op_i       (park_op),
      .replay_want_i   (mshr_ready | mshr_fail),
      .replay_fail_i   (mshr_fail),
      .replay_blocked_i(replay_blocked),
      .replay_valid_o  (replay_valid),
      .replay_op_o     (replay_op),
      .replay_ready_i  (replay_ready),
      .empty_o         (park_empty),
      .free_o          (park_free)
  );

  nhn_md_mshr u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tree_keyid_i       (tree_keyid_i),
      .epoch_i            (epoch_i),
      .root_i             (root_q),
      .root_incr_valid_o  (root_incr_valid_o),
      .root_incr_idx_o    (root_incr_idx_o),
      .cmd_valid_i        (mshr_cmd_valid),
      .cmd_i              (mshr_cmd),
      .walk_rsp_valid_i   (walk_rsp_valid),
      .walk_rsp_i         (walk_rsp),
      .walk_rsp_to_i      (walk_rsp_to),
      .walk_miss_valid_i  (park_push && park_op.dst == DstWalk),
      .walk_miss_idx_i    (park_op.mshr),
      .region_zero_valid_i(client_ready[MdClientInit] && head[MdClientInit].op == MdOpZeroNode),
      .region_zero_i      (head[MdClientInit].region),
      .busy_valid_i       (busy_valid),
      .busy_set_i         (busy_set),
      .issue_valid_i      (issue_valid && issue_ready),
      .valid_o            (mshr_valid),
      .line_o             (mshr_line),
      .take_cmd_o         (mshr_take_cmd),
      .ready_o            (mshr_ready),
      .writeback_o        (mshr_writeback),
      .verified_o         (mshr_verified),
      .fail_o             (mshr_fail),
      .dirty_o            (mshr_dirty),
      .client_o           (mshr_client),
      .data_o             (mshr_data),
      .free_o             (mshr_free),
      .park_empty_i       (park_empty),
      .park_free_i        (park_free),
      .walk_valid_o       (walk_valid),
      .walk_op_o          (walk_op),
      .walk_ready_i       (walk_ready),
      .install_valid_o    (install_valid),
      .install_op_o       (install_op),
      .install_ready_i    (install_ready),
      .rd_req_valid_o     (md_rd_req_valid_o),
      .rd_req_o           (md_rd_req_o),
      .rd_req_ready_i     (md_rd_req_ready_i),
      .rd_beat_valid_i    (md_rd_beat_valid_i),
      .rd_beat_i          (md_rd_beat_i),
      .rd_done_valid_i    (md_rd_done_valid_i),
      .rd_done_i          (md_rd_done_i),
      .wr_req_valid_o     (md_wr_req_valid_o),
      .wr_req_o           (md_wr_req_o),
      .wr_req_ready_i     (md_wr_req_ready_i),
      .wr_done_valid_i    (md_wr_done_valid_i),
      .wr_done_i          (md_wr_done_i),
      .buf_rd_valid_i     (md_buf_rd_valid_i),
      .buf_rd_i           (md_buf_rd_i),
      .buf_rd_data_o      (md_buf_rd_data_o),
      .cry_valid_o        (cry_valid_o),
      .cry_o              (cry_o),
      .cry_ready_i        (cry_ready_i),
      .cry_rsp_valid_i    (cry_rsp_valid_i),
      .cry_rsp_i          (cry_rsp_i),
      .err_valid_o        (mshr_err_valid),
      .err_o              (mshr_err),
      .err_ready_i        (mshr_err_ready),
      .region_lock_o      (mshr_lock),
      .region_busy_o      (region_busy_o)
  );

  // Queue pipeline reports; the issue stage keeps room for every operation
  nhn_fifo #(
      .Width($bits(err_report_t)),
      .Depth(ErrQueueDepth)
  ) u_err_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pipe_err_valid),
      .push_data_i (pipe_err),
      .push_ready_o(err_push_ready),
      .pop_valid_o (err_head_valid),
      .pop_data_o  (err_head),
      .pop_ready_i (err_head_pop),
      .count_o     (err_count)
  );

  // Alternate between queued pipeline reports and MSHR reports
  logic take_mshr;

  assign take_mshr = mshr_err_valid && (!err_head_valid || !err_pick_mshr_q);
  assign mshr_err_ready = take_mshr;
  assign err_head_pop = err_head_valid && !take_mshr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o     <= 1'b0;
      err_o           <= '0;
      err_pick_mshr_q <= 1'b0;
      region_lock_o   <= '0;
    end else begin
      err_valid_o <= take_mshr || err_head_valid;
      if (take_mshr) begin
        err_o           <= mshr_err;
        err_pick_mshr_q <= 1'b1;
      end else if (err_head_valid) begin
        err_o           <= err_head;
        err_pick_mshr_q <= 1'b0;
      end
      region_lock_o <= pipe_lock | mshr_lock;
    end
  end

  // Count hits and misses at the first lookup, write-backs as the memory port
  // takes them and walks as a client line's fetch takes its MSHR
  logic walk_start;

  assign walk_start = mshr_cmd_valid && mshr_cmd.cmd == MshrFetch && mshr_cmd.client &&
      (md_line_kind(
      mshr_cmd.line
  ) == MdKindLeaf || md_line_kind(
      mshr_cmd.line
  ) == MdKindKeyId || md_line_kind(
      mshr_cmd.line
  ) == MdKindNode);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o[MdEvtHit]       <= lookup_hit;
      evt_o[MdEvtMiss]      <= lookup_miss;
      evt_o[MdEvtWriteback] <= md_wr_req_valid_o && md_wr_req_ready_i;
      evt_o[MdEvtWalk]      <= walk_start;
    end
  end

  // Register the idle flag. A cycle that is idle and takes no request leaves
  // nothing for the next, so the flag never shows idle while work is held.
  logic idle_now;

  assign idle_now = (&queue_empty) && !seq_hold && busy_valid == '0 && !issue_valid &&
      32'(mshr_free) == NumMdMshrs && park_empty == '1 && err_count == '0 && !mshr_err_valid &&
      !err_valid_o && !walk_valid && pin_valid == '0 && held_valid_q == '0 && rsp_valid_o == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= idle_now && (req_valid_i & req_ready_o) == '0;
    end
  end

  // A rekey finds its key ID line pinned, so the line is cached and dirty
  // when the leaf's version changes
  logic rekey_pinned;

  always_comb begin
    rekey_pinned = 1'b0;
    for (int p = 0; p < NumPins; p++) begin
      if (pin_valid[p] && pin_done[p] && pin_page[p] == md_line_page(client_done_op.line)) begin
        rekey_pinned = 1'b1;
      end
    end
  end

  `NHN_ASSERT(rekey_key_id_pinned, client_done && client_done_op.acc == AccRekey |-> rekey_pinned,
              clk_i, rst_ni)
  `NHN_ASSERT(rekey_from_serializer,
              req_valid_i[MdClientInit] |-> req_i[MdClientInit].op != MdOpRekeyLeaf, clk_i, rst_ni)
  `NHN_ASSERT(err_queue_room, pipe_err_valid |-> err_push_ready, clk_i, rst_ni)
  // The early compare gives the same lists as a compare of every stage now
  function automatic mshr_mask_t blocked_now(
      logic [PipeDepth-1:0] valid, md_set_t [PipeDepth-1:0] sets, logic [PipeDepth-1:0] access,
      md_line_t [NumMdMshrs-1:0] lines);
    mshr_mask_t blocked;
    blocked = '0;
    for (int m = 0; m < NumMdMshrs; m++) begin
      for (int s = 0; s < PipeDepth; s++) begin
        if (valid[s] && sets[s] == md_line_set(lines[m]) && !access[s]) blocked[m] = 1'b1;
      end
    end
    return blocked;
  endfunction

  `NHN_ASSERT(replay_blocked_exact, replay_blocked == blocked_now(
              busy_valid, busy_set, busy_access, mshr_line), clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_answer, pipe_rsp_valid, clk_i, rst_ni)
  `NHN_ASSERT(idle_holds_nothing, idle_o |-> idle_now, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(err_valid_known, err_valid_o, clk_i, rst_ni)

endmodule
