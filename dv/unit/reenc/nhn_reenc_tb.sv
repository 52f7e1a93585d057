// Page re-encryption unit testbench

module nhn_reenc_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_tb_pkg::*;

  localparam longint unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxErrors = 20;
  localparam region_t Region = 6'd13;

  // The sequencer holds at most the trackers that take the other 63 lines of
  // a page through in three rounds
  localparam int unsigned RoundShare = (LinesPerPage + 1) / 3;

  // Steps of a counter operation of the data path model
  typedef enum int {
    OpFree,
    OpQueued,
    OpCtr,
    OpMem
  } op_state_e;

  typedef struct {
    op_state_e       state;
    ctr_req_t        req;
    longint unsigned seq;
    int unsigned     timer;
  } op_t;

  // Steps of a re-encryption line operation of the data path model
  typedef enum int {
    ReFree,
    ReWait,
    ReMacRead,
    ReMacWrite,
    ReDone
  } re_state_e;

  typedef struct {
    re_state_e   state;
    reenc_req_t  req;
    int unsigned timer;
    bit          mac_sent;
  } re_t;

  logic                             clk;
  logic                             rst_n;
  longint unsigned                  cycle;
  int unsigned                      errors;
  string                            test_name;

  // Serializer ports
  logic                             ctr_req_valid;
  ctr_req_t                         ctr_req;
  logic                             ctr_req_ready;
  logic                             ctr_rsp_valid;
  ctr_rsp_t                         ctr_rsp;
  logic                             write_done_valid;
  mp_tag_t                          write_done_tag;
  mp_tag_t                          write_done_queue    [           $];
  bit                               held_answered;
  mp_tag_t                          held_tag;
  logic                             mac_req_valid;
  mac_req_t                         mac_req;
  logic                             mac_req_ready;
  logic                             mac_rsp_valid;
  mac_rsp_t                         mac_rsp;
  epoch_t          [NumRegions-1:0] epoch;
  logic                             md_req_valid;
  md_req_t                          md_req;
  logic                             md_req_ready;
  logic                             md_rsp_valid;
  md_rsp_t                          md_rsp;
  logic                             page_lock_valid;
  page_addr_t                       page_lock_page;
  logic                             seq_avail;
  trk_idx_t                         seq_idx;
  logic                             seq_take;
  trk_mask_t                        seq_release;
  logic                             seq_active;
  logic                             lock_page_busy;
  logic                             reenc_req_valid;
  reenc_req_t                       reenc_req;
  logic                             reenc_req_ready;
  logic                             reenc_done_valid;
  reenc_done_t                      reenc_done;
  logic                             mark_valid;
  line_mark_t                       mark;
  line_addr_t                       mark_addr;
  logic                             mark_ready;
  logic                             mark_done;
  logic                             reenc_event;
  logic                             idle;

  // Knobs
  int unsigned                      p_offer = 90;
  int unsigned                      p_avail = 70;
  int unsigned                      p_reenc_ready = 80;
  int unsigned                      p_mark_ready = 70;
  int unsigned                      p_mac_fail = 0;
  int unsigned                      p_mismatch = 0;
  int unsigned                      p_axi_err = 0;
  int unsigned                      mark_delay_max = 12;
  int unsigned                      mem_min = 2;
  int unsigned                      mem_max = 40;
  int unsigned                      re_min = 4;
  int unsigned                      re_max = 60;
  bit                               integrity = 1;

  // Data path model: one counter operation per tracker, one per line
  op_t                              ops                 [ NumTrackers];
  ctr_req_t                         ctr_queue           [           $];
  bit                               line_busy           [ line_addr_t];
  longint unsigned                  next_seq;

  // Re-encryption line operations by slot, and the MAC accesses they make
  re_t                              re                  [ NumTrackers];
  mac_req_t                         mac_queue           [           $];
  trk_idx_t                         done_queue          [           $];
  bit                               done_err            [ NumTrackers];
  bit                               done_fail           [ NumTrackers];
  bit                               done_mismatch       [ NumTrackers];

  // Lines given a MAC mismatch or a failed write whatever the knobs say
  bit                               force_mismatch      [ line_addr_t];
  bit                               force_err           [ line_addr_t];

  // Supply and pipeline models
  trk_mask_t                        seq_held;
  line_mark_t                       mark_todo           [           $];
  int unsigned                      mark_delay          [           $];

  // Pages whose line at the last minor the serializer has seen answered, on
  // which no line may be left out of a sequence
  bit                               strict_page         [ page_addr_t];

  // Reference, in the order of the answers. A failing page is left out.
  bit                               fail_page           [ page_addr_t];
  int unsigned                      fail_held;
  minor_t                           ref_minor           [ line_addr_t];
  major_t                           ref_major           [ page_addr_t];
  keyid_t                           ref_kid             [ line_addr_t];

  // The running re-encryption
  bit                               seq_on;
  page_addr_t                       seq_page;
  bit                               seq_reenc           [LinesPerPage];
  bit                               seq_reenc_done      [LinesPerPage];
  bit                               seq_err             [LinesPerPage];
  bit                               seq_marked          [LinesPerPage];
  bit                               seq_mark_done       [LinesPerPage];
  bit                               seq_mismatch        [LinesPerPage];
  bit                               seq_checked         [LinesPerPage];
  bit                               seq_check_done      [LinesPerPage];
  int unsigned                      seq_marks_done;
  int unsigned                      seq_errs;
  int unsigned                      seq_mismatches;
  int unsigned                      seq_in_flight;
  int unsigned                      seq_flight_max;
  longint unsigned                  seq_start;

  // Counts
  int unsigned                      ctr_answers;
  int unsigned                      rekeys;
  int unsigned                      locks;
  int unsigned                      events;
  int unsigned                      reenc_lines;
  int unsigned                      reenc_in_flight_max;
  int unsigned                      marks;
  int unsigned                      checks;
  int unsigned                      checks_and_marks;
  int unsigned                      mac_answers;
  int unsigned                      mac_answers_locked;
  longint unsigned                  lock_cycles_max;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  nhn_ctr_ser dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctr_req_valid_i   (ctr_req_valid),
      .ctr_req_i         (ctr_req),
      .ctr_req_ready_o   (ctr_req_ready),
      .ctr_rsp_valid_o   (ctr_rsp_valid),
      .ctr_rsp_o         (ctr_rsp),
      .mac_req_valid_i   (mac_req_valid),
      .mac_req_i         (mac_req),
      .mac_req_ready_o   (mac_req_ready),
      .mac_rsp_valid_o   (mac_rsp_valid),
      .mac_rsp_o         (mac_rsp),
      .epoch_i           (epoch),
      .md_req_valid_o    (md_req_valid),
      .md_req_o          (md_req),
      .md_req_ready_i    (md_req_ready),
      .md_rsp_valid_i    (md_rsp_valid),
      .md_rsp_i          (md_rsp),
      .page_lock_valid_o (page_lock_valid),
      .page_lock_page_o  (page_lock_page),
      .seq_avail_i       (seq_avail),
      .seq_idx_i         (seq_idx),
      .seq_take_o        (seq_take),
      .seq_release_o     (seq_release),
      .seq_active_o      (seq_active),
      .lock_page_busy_i  (lock_page_busy),
      .reenc_req_valid_o (reenc_req_valid),
      .reenc_req_o       (reenc_req),
      .reenc_req_ready_i (reenc_req_ready),
      .reenc_done_valid_i(reenc_done_valid),
      .reenc_done_i      (reenc_done),
      .write_done_valid_i(write_done_valid),
      .write_done_tag_i  (write_done_tag),
      .mark_valid_o      (mark_valid),
      .mark_o            (mark),
      .mark_ready_i      (mark_ready),
      .mark_done_i       (mark_done),
      .reenc_event_o     (reenc_event),
      .idle_o            (idle)
  );

  assign mark_addr = mark.addr;

  nhn_md_model u_md (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .md_req_valid_i(md_req_valid),
      .md_req_i      (md_req),
      .md_req_ready_o(md_req_ready),
      .md_rsp_valid_o(md_rsp_valid),
      .md_rsp_o      (md_rsp)
  );

  // Reference access
  function automatic minor_t minor_of(line_addr_t line);
    return ref_minor.exists(line) ? ref_minor[line] : '0;
  endfunction

  function automatic keyid_t kid_of(line_addr_t line);
    return ref_kid.exists(line) ? ref_kid[line] : '0;
  endfunction

  function automatic major_t major_of(page_addr_t page);
    if (!ref_major.exists(page)) begin
      line_data_t leaf;
      ref_major[page] = {$urandom(), $urandom()};
      leaf = u_md.get(md_leaf_line(page));
      leaf[MajorW-1:0] = ref_major[page];
      u_md.lines[md_leaf_line(page)] = leaf;
    end
    return ref_major[page];
  endfunction

  function automatic epoch_t epoch_of(line_addr_t line);
    return epoch[line_region(line)];
  endfunction

  // Give a line a minor counter and key ID in the metadata and the reference
  function automatic void preset_line(line_addr_t line, minor_t minor, keyid_t keyid);
    line_data_t leaf;
    line_data_t kid;
    void'(major_of(line_page(line)));
    leaf = u_md.get(md_leaf_line(line_page(line)));
    leaf[MajorW+MinorW*line_in_page(line)+:MinorW] = minor;
    u_md.lines[md_leaf_line(line_page(line))] = leaf;
    kid = u_md.get(md_kid_line(line_page(line)));
    kid[KeyIdW*line_in_page(line)+:KeyIdW] = keyid;
    u_md.lines[md_kid_line(line_page(line))] = kid;
    ref_minor[line] = minor;
    ref_kid[line] = keyid;
  endfunction

  // Fill a page: each line at a random minor (some zero) and key ID
  function automatic void preset_page(page_addr_t page, int unsigned p_zero);
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t line;
      line = {page, page_line_t'(i)};
      if ($urandom_range(99) < p_zero) preset_line(line, '0, keyid_t'($urandom()));
      else preset_line(line, minor_t'($urandom_range(126, 1)), keyid_t'($urandom()));
    end
  endfunction

  function automatic page_addr_t page_of(int unsigned page);
    return line_page(make_line(Region, page, 0));
  endfunction

  // Trackers that neither an operation nor the sequencer holds
  function automatic bit trk_free(int unsigned t);
    return ops[t].state == OpFree && !seq_held[t] && re[t].state == ReFree;
  endfunction

  function automatic bit trk_for_op(int unsigned t);
    return trk_free(t) && !(seq_avail && seq_idx == trk_idx_t'(t));
  endfunction

  // Start a counter operation on a free tracker. Returns 0 when the line is
  // busy or no tracker is free.
  function automatic bit start_op(ctr_op_e op, line_addr_t line, keyid_t keyid, port_idx_t port);
    int unsigned pick;
    int unsigned free_count;
    if (line_busy.exists(line) && line_busy[line]) return 0;
    void'(major_of(line_page(line)));
    free_count = 0;
    for (int t = 0; t < NumTrackers; t++) if (trk_for_op(t)) free_count++;
    if (free_count <= SequencerReserve) return 0;
    pick = $urandom_range(NumTrackers - 1);
    while (!trk_for_op(pick)) pick = (pick + 1) % NumTrackers;
    ops[pick].state = OpQueued;
    ops[pick].req   = '{op: op, line: line, keyid: keyid, port: port, tag: mp_tag_t'(pick)};
    line_busy[line] = 1;
    ctr_queue.push_back(ops[pick].req);
    return 1;
  endfunction

  task automatic start_op_wait(ctr_op_e op, line_addr_t line, keyid_t keyid, port_idx_t port);
    while (!start_op(op, line, keyid, port)) @(posedge clk);
  endtask

  // The held increment's writer: the oldest increment waiting for its
  // counter on the page whose line is at the last minor
  function automatic int writer_of(page_addr_t page);
    int w;
    longint unsigned best;
    w = -1;
    best = '1;
    for (int t = 0; t < NumTrackers; t++) begin
      if (ops[t].state == OpCtr && ops[t].req.op == CtrIncr && line_page(
              ops[t].req.line
          ) == page && minor_of(
              ops[t].req.line
          ) == MinorMax && ops[t].seq < best) begin
        w = t;
        best = ops[t].seq;
      end
    end
    return w;
  endfunction

  function automatic bit incr_waiting(line_addr_t line);
    for (int t = 0; t < NumTrackers; t++) begin
      if (ops[t].state == OpCtr && ops[t].req.op == CtrIncr && ops[t].req.line == line) return 1;
    end
    return 0;
  endfunction

  // Check the finished sequence when the held increment is answered, then
  // apply the rekey to the reference
  function automatic void finish_page(page_addr_t page, page_line_t writer);
    int unsigned lines;
    if (!seq_on || seq_page != page) begin
      fail($sformatf("held increment of page %h answered without its sequence", page));
      return;
    end
    lines = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t line;
      line = {page, page_line_t'(i)};
      if (seq_reenc[i]) lines++;
      if (page_line_t'(i) == writer) begin
        if (seq_reenc[i]) fail($sformatf("overflowing line %h re-encrypted", line));
      end else if (minor_of(line) == '0) begin
        if (seq_reenc[i]) fail($sformatf("line %h at minor 0 re-encrypted", line));
      end else if (!seq_reenc[i] && (!incr_waiting(line) || strict_page.exists(page))) begin
        fail($sformatf("line %h at minor %0d not re-encrypted", line, minor_of(line)));
      end
      if (seq_reenc[i] && !seq_reenc_done[i])
        fail($sformatf("line %h not done before the held answer", line));
      if (seq_err[i] && !seq_marked[i]) fail($sformatf("line %h failed but was not marked", line));
      if (seq_mismatch[i] && !seq_checked[i])
        fail($sformatf("line %h mismatched but was not checked", line));
    end
    if (seq_marks_done != seq_errs + seq_mismatches)
      fail($sformatf(
           "%0d checks and marks written of %0d before the held answer",
           seq_marks_done,
           seq_errs + seq_mismatches
           ));
    if (seq_flight_max > (lines + 2) / 3)
      fail($sformatf(
           "%0d line operations in flight for %0d lines, more than three rounds need",
           seq_flight_max,
           lines
           ));
    $display("page %h: %0d lines re-encrypted, %0d checked, %0d marked, %0d cycles locked", page,
             lines, seq_mismatches, seq_errs, cycle - seq_start);
    ref_major[page] = major_of(page) + 1'b1;
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t line;
      line = {page, page_line_t'(i)};
      if (minor_of(line) != '0) ref_minor[line] = minor_t'(1);
    end
  endfunction

  // Expected answer to an operation in the order of the answers
  function automatic ctr_rsp_t expect_ctr(ctr_req_t req);
    ctr_rsp_t   rsp;
    page_addr_t page;
    page = line_page(req.line);
    rsp = '0;
    rsp.tag = req.tag;
    void'(major_of(page));
    if (req.op == CtrRead) begin
      rsp.ctr  = data_ctr(epoch_of(req.line), major_of(page), minor_of(req.line));
      rsp.zero = minor_of(req.line) == '0;
    end else begin
      if (minor_of(req.line) == MinorMax) begin
        // Operations of the page still waiting are released in arrival order,
        // apart from increments that overflowed too and may have been deferred
        for (int t = 0; t < NumTrackers; t++) begin
          if (ops[t].state == OpCtr && line_page(
                  ops[t].req.line
              ) == page && ops[t].req.tag != req.tag && minor_of(
                  ops[t].req.line
              ) != MinorMax)
            released[t] = 1;
        end
        released_seq[page] = 0;
        finish_page(page, line_in_page(req.line));
        ref_minor[req.line] = minor_t'(1);
        rekeys++;
      end else begin
        ref_minor[req.line] = minor_of(req.line) + 1'b1;
      end
      ref_kid[req.line] = req.keyid;
      rsp.ctr = data_ctr(epoch_of(req.line), major_of(page), minor_of(req.line));
    end
    return rsp;
  endfunction

  // Report the done writes to the serializer, one a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      write_done_valid <= 1'b0;
      write_done_tag   <= '0;
      write_done_queue.delete();
    end else begin
      write_done_valid <= write_done_queue.size() != 0;
      if (write_done_queue.size() != 0) write_done_tag <= write_done_queue.pop_front();
    end
  end

  // Offer counter requests and take their answers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctr_req_valid <= 1'b0;
      ctr_req       <= '0;
    end else begin
      if (ctr_req_valid && ctr_req_ready) begin
        ops[ctr_req.tag].state = OpCtr;
        ops[ctr_req.tag].seq   = next_seq++;
        void'(ctr_queue.pop_front());
      end

      if (ctr_rsp_valid) begin
        op_t      op;
        ctr_rsp_t want;
        op = ops[ctr_rsp.tag];
        if (op.state != OpCtr) begin
          fail($sformatf("counter answer for tag %0d with no request", ctr_rsp.tag));
        end else begin
          page_addr_t page;
          bit         held;
          bit         on_lock;
          page = line_page(op.req.line);
          held = op.req.op == CtrIncr && minor_of(op.req.line) == MinorMax;
          on_lock = page_lock_valid && page_lock_page == page;
          // Only the held increment is answered on the locked page, until
          // its write is done
          if (on_lock && !held_answered && !held)
            fail($sformatf("answer for line %h while its page is locked", op.req.line));
          if (held && on_lock) begin
            held_answered = 1;
            held_tag = ctr_rsp.tag;
          end
          if (held && !on_lock)
            fail($sformatf("held increment of line %h answered outside its lock", op.req.line));
          if (fail_page.exists(page)) begin
            // Every answer of a page whose metadata fails is a failure
            if (!ctr_rsp.fail || ctr_rsp.overflow)
              fail($sformatf("answer %p for line %h of a failing page", ctr_rsp, op.req.line));
            if (op.req.op == CtrIncr && minor_of(op.req.line) == MinorMax) fail_held++;
          end else begin
            want = expect_ctr(op.req);
            if (ctr_rsp != want) fail($sformatf("counter answer %p, expected %p", ctr_rsp, want));
          end
          ctr_answers++;
          if (ctr_rsp.zero || ctr_rsp.fail) begin
            ops[ctr_rsp.tag].state = OpFree;
            line_busy[op.req.line] = 0;
            if (op.req.op == CtrIncr) write_done_queue.push_back(ctr_rsp.tag);
          end else begin
            ops[ctr_rsp.tag].state = OpMem;
            ops[ctr_rsp.tag].timer = $urandom_range(mem_max, mem_min);
          end
        end
      end

      // Finish memory accesses
      for (int t = 0; t < NumTrackers; t++) begin
        if (ops[t].state == OpMem) begin
          if (ops[t].timer == 0) begin
            ops[t].state = OpFree;
            line_busy[ops[t].req.line] = 0;
            if (ops[t].req.op == CtrIncr) write_done_queue.push_back(mp_tag_t'(t));
          end else begin
            ops[t].timer--;
          end
        end
      end

      if (!(ctr_req_valid && !ctr_req_ready)) begin
        ctr_req_valid <= 1'b0;
        if (ctr_queue.size() != 0 && $urandom_range(99) < p_offer) begin
          ctr_req_valid <= 1'b1;
          ctr_req       <= ctr_queue[0];
        end
      end
    end
  end

  // Page drain as the data path reports it, a cycle late
  always @(posedge clk) begin
    if (!rst_n) begin
      lock_page_busy <= 1'b0;
    end else begin
      bit busy;
      busy = 0;
      for (int t = 0; t < NumTrackers; t++) begin
        if (ops[t].state == OpMem && line_page(ops[t].req.line) == page_lock_page) busy = 1;
      end
      lock_page_busy <= busy && page_lock_valid;
    end
  end

  // Tracker supply
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_avail <= 1'b0;
      seq_idx   <= '0;
      seq_held = '0;
    end else begin
      if (seq_take) begin
        if (!seq_avail) fail("tracker taken while none was offered");
        if (!seq_active) fail("tracker taken while the sequencer does not ask");
        seq_held[seq_idx] = 1'b1;
      end
      if ((seq_release & ~seq_held) != '0) fail("sequencer released a tracker it did not hold");
      seq_held = seq_held & ~seq_release;
      if ($countones(seq_held) > SequencerReserve)
        fail($sformatf("sequencer holds %0d trackers", $countones(seq_held)));
      if (!page_lock_valid && seq_held != '0)
        fail("sequencer holds trackers while no page is locked");

      seq_avail <= 1'b0;
      if ($urandom_range(99) < p_avail) begin
        int unsigned pick;
        pick = $urandom_range(NumTrackers - 1);
        for (int k = 0; k < NumTrackers; k++) begin
          if (!seq_avail && trk_free((pick + k) % NumTrackers)) begin
            seq_avail <= 1'b1;
            seq_idx   <= trk_idx_t'((pick + k) % NumTrackers);
          end
          if (trk_free((pick + k) % NumTrackers)) break;
        end
      end
    end
  end

  // Re-encryption line operations
  always @(posedge clk) begin
    if (!rst_n) begin
      reenc_req_ready  <= 1'b0;
      reenc_done_valid <= 1'b0;
      reenc_done       <= '0;
      mac_req_valid    <= 1'b0;
      mac_req          <= '0;
      seq_in_flight = 0;
    end else begin
      if (reenc_req_valid && reenc_req_ready) begin
        reenc_req_t r;
        page_line_t idx;
        int         w;
        r   = reenc_req;
        idx = line_in_page(r.line);
        w   = writer_of(line_page(r.line));
        if (!seq_on || line_page(r.line) != seq_page)
          fail($sformatf("line %h re-encrypted outside the locked page", r.line));
        else if (seq_reenc[idx]) fail($sformatf("line %h re-encrypted twice", r.line));
        if (!seq_held[r.slot] || re[r.slot].state != ReFree)
          fail($sformatf("re-encryption on slot %0d, which is not an idle sequencer tracker", r.slot
               ));
        for (int t = 0; t < NumTrackers; t++) begin
          if (ops[t].state == OpMem && line_page(ops[t].req.line) == line_page(r.line))
            fail($sformatf(
                 "line %h re-encrypted while line %h has its memory access open",
                 r.line,
                 ops[t].req.line
                 ));
        end
        if (w < 0) fail($sformatf("no held writer on the page of line %h", r.line));
        else if (r.port != ops[w].req.port)
          fail($sformatf("port %0d, expected the writer's %0d", r.port, ops[w].req.port));
        if (minor_of(r.line) == '0) fail($sformatf("line %h at minor 0 re-encrypted", r.line));
        if (r.keyid != kid_of(r.line))
          fail($sformatf("line %h key ID %0d, expected %0d", r.line, r.keyid, kid_of(r.line)));
        if (r.old_ctr != data_ctr(epoch_of(r.line), major_of(line_page(r.line)), minor_of(r.line)))
          fail($sformatf("line %h old counter %h", r.line, r.old_ctr));
        if (r.new_ctr != data_ctr(epoch_of(r.line), major_of(line_page(r.line)) + 1'b1, 1))
          fail($sformatf("line %h new counter %h", r.line, r.new_ctr));
        seq_reenc[idx] = 1;
        reenc_lines++;
        re[r.slot].state = ReWait;
        re[r.slot].req = r;
        re[r.slot].timer = $urandom_range(re_max, re_min);
        re[r.slot].mac_sent = 0;
        seq_in_flight++;
        if (seq_in_flight > reenc_in_flight_max) reenc_in_flight_max = seq_in_flight;
        if (seq_in_flight > seq_flight_max) seq_flight_max = seq_in_flight;
        if (seq_in_flight > RoundShare)
          fail($sformatf("%0d line operations in flight", seq_in_flight));
      end
      reenc_req_ready <= $urandom_range(99) < p_reenc_ready;

      if (mac_req_valid && mac_req_ready) void'(mac_queue.pop_front());
      if (mac_rsp_valid) begin
        int unsigned s;
        s = mac_rsp.tag;
        mac_answers++;
        if (page_lock_valid) mac_answers_locked++;
        if (re[s].state == ReMacRead) begin
          re[s].state = ReWait;
          re[s].timer = $urandom_range(re_max / 2, 1);
        end else if (re[s].state == ReMacWrite) begin
          re[s].state = ReDone;
        end else begin
          fail($sformatf("MAC answer for slot %0d with no MAC access", s));
        end
      end

      // Step each operation: read and its MAC, write and its MAC, done
      for (int s = 0; s < NumTrackers; s++) begin
        if (re[s].state == ReWait) begin
          if (re[s].timer != 0) begin
            re[s].timer--;
          end else if (!re[s].mac_sent && integrity) begin
            re[s].state = ReMacRead;
            re[s].mac_sent = 1;
            mac_queue.push_back('{op: MacRead, line: re[s].req.line, mac: '0, tag: mp_tag_t'(s)
                                });
          end else if (re[s].mac_sent && integrity) begin
            re[s].state = ReMacWrite;
            mac_queue.push_back('{op: MacWrite, line: re[s].req.line,
                                mac: {$urandom(), $urandom()}, tag: mp_tag_t'(s)});
          end else begin
            re[s].state = ReDone;
          end
        end
        if (re[s].state == ReDone) begin
          line_addr_t line;
          line = re[s].req.line;
          re[s].state = ReFree;
          done_err[s] = $urandom_range(99) < p_axi_err;
          done_fail[s] = !done_err[s] && integrity && $urandom_range(99) < p_mac_fail;
          // A mismatch fails the line, and its write can still fail on AXI
          done_mismatch[s] = integrity && p_mismatch != 0 && $urandom_range(99) < p_mismatch;
          if (force_mismatch.exists(line)) done_mismatch[s] = 1;
          if (force_err.exists(line)) done_err[s] = 1;
          if (done_mismatch[s]) done_fail[s] = 1;
          done_queue.push_back(trk_idx_t'(s));
        end
      end

      reenc_done_valid <= 1'b0;
      if (done_queue.size() != 0) begin
        trk_idx_t s;
        s = done_queue.pop_front();
        reenc_done_valid <= 1'b1;
        reenc_done <= '{
            slot: s,
            fail: done_fail[s],
            mismatch: done_mismatch[s],
            err: done_err[s]
        };
        seq_reenc_done[line_in_page(re[s].req.line)] = 1;
        if (done_err[s]) begin
          seq_err[line_in_page(re[s].req.line)] = 1;
          seq_errs++;
        end
        if (done_mismatch[s]) begin
          seq_mismatch[line_in_page(re[s].req.line)] = 1;
          seq_mismatches++;
        end
        if (done_err[s] && done_mismatch[s]) checks_and_marks++;
        seq_in_flight--;
      end

      if (!(mac_req_valid && !mac_req_ready)) begin
        mac_req_valid <= 1'b0;
        if (mac_queue.size() != 0) begin
          mac_req_valid <= 1'b1;
          mac_req       <= mac_queue[0];
        end
      end
    end
  end

  // Poison marks through the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      mark_ready <= 1'b0;
      mark_done  <= 1'b0;
      mark_todo.delete();
      mark_delay.delete();
    end else begin
      if (mark_valid && mark_ready) begin
        page_line_t idx;
        int         w;
        idx = line_in_page(mark_addr);
        w   = writer_of(line_page(mark_addr));
        if (!seq_on || line_page(mark_addr) != seq_page) begin
          fail($sformatf("check or mark for line %h outside the locked page", mark_addr));
        end else if (mark.check) begin
          // A check carries the line's key ID and the overflowing writer's port
          if (!seq_mismatch[idx]) fail($sformatf("check for line %h, which matched", mark_addr));
          else if (seq_checked[idx]) fail($sformatf("line %h checked twice", mark_addr));
          else seq_checked[idx] = 1;
          if (mark.keyid != kid_of(mark_addr))
            fail($sformatf(
                 "check of line %h with key ID %0d, expected %0d",
                 mark_addr,
                 mark.keyid,
                 kid_of(
                     mark_addr
                 )
                 ));
          if (w < 0) fail($sformatf("check of line %h with no held writer", mark_addr));
          else if (mark.port != ops[w].req.port)
            fail($sformatf(
                 "check of line %h with port %0d, expected the writer's %0d",
                 mark_addr,
                 mark.port,
                 ops[w].req.port
                 ));
          checks++;
        end else begin
          if (!seq_err[idx]) fail($sformatf("mark for line %h, which did not fail", mark_addr));
          else if (seq_marked[idx]) fail($sformatf("line %h marked twice", mark_addr));
          else seq_marked[idx] = 1;
          if (mark.keyid != '0 || mark.port != '0)
            fail($sformatf("mark of line %h carries a key ID or port", mark_addr));
          // The check of a line must go ahead of its own mark
          if (seq_mismatch[idx] && !seq_checked[idx])
            fail($sformatf("mark of line %h sent before its check", mark_addr));
          marks++;
        end
        mark_todo.push_back(mark);
        mark_delay.push_back($urandom_range(mark_delay_max, 1));
      end
      mark_ready <= $urandom_range(99) < p_mark_ready;
      mark_done  <= 1'b0;
      if (mark_delay.size() != 0) begin
        if (mark_delay[0] == 0) begin
          line_mark_t m;
          m = mark_todo.pop_front();
          mark_done <= 1'b1;
          void'(mark_delay.pop_front());
          if (seq_on && line_page(m.addr) == seq_page) begin
            if (m.check) seq_check_done[line_in_page(m.addr)] = 1;
            else seq_mark_done[line_in_page(m.addr)] = 1;
          end
          seq_marks_done++;
        end else begin
          mark_delay[0]--;
        end
      end
    end
  end

  // The sequence ends only once every check and mark of its page is done
  always @(posedge clk) begin
    if (rst_n && dut.u_lock.u_seq.finish) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        if (seq_mismatch[i] && !seq_check_done[i])
          fail($sformatf("sequence finished before the check of line %0d was done", i));
        if (seq_err[i] && !seq_mark_done[i])
          fail($sformatf("sequence finished before the mark of line %0d was done", i));
      end
    end
  end

  // Lock, sequencer activity and event
  bit         prev_lock;
  page_addr_t prev_page;
  bit         prev_md_rsp;
  bit         prev2_md_rsp;
  bit         prev_held_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_lock    = 0;
      prev_md_rsp  = 0;
      prev2_md_rsp = 0;
      prev_held_done = 0;
      held_answered = 0;
    end else begin
      if (seq_active && !page_lock_valid)
        fail("sequencer asks for trackers while no page is locked");
      if (page_lock_valid && prev_lock && page_lock_page != prev_page)
        fail("locked page changed while locked");
      if (page_lock_valid && !prev_lock) begin
        if (seq_on) fail("lock raised while a sequence runs");
        // The serializer registers each metadata answer before it decodes it
        if (!prev2_md_rsp) fail("lock raised without a metadata answer two cycles before");
        seq_on = 1;
        held_answered = 0;
        seq_page = page_lock_page;
        seq_start = cycle;
        seq_errs = 0;
        seq_mismatches = 0;
        seq_marks_done = 0;
        seq_flight_max = 0;
        foreach (seq_reenc[i]) begin
          seq_reenc[i] = 0;
          seq_reenc_done[i] = 0;
          seq_err[i] = 0;
          seq_marked[i] = 0;
          seq_mark_done[i] = 0;
          seq_mismatch[i] = 0;
          seq_checked[i] = 0;
          seq_check_done[i] = 0;
        end
        locks++;
      end
      if (!page_lock_valid && prev_lock) begin
        if (!prev_held_done) fail("lock not cleared in the cycle after the held write is done");
        if (cycle - seq_start > lock_cycles_max) lock_cycles_max = cycle - seq_start;
        seq_on = 0;
      end
      if (reenc_event) begin
        events++;
        if (!page_lock_valid || prev_lock)
          fail("re-encryption event not in the first cycle of the lock");
      end
      prev_lock    = page_lock_valid;
      prev_page    = page_lock_page;
      prev2_md_rsp = prev_md_rsp;
      prev_md_rsp  = md_rsp_valid;
      prev_held_done = write_done_valid && held_answered && write_done_tag == held_tag;
    end
  end

  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 30) begin
      @(posedge clk);
      if (idle && ctr_queue.size() == 0 && mac_queue.size() == 0 && u_md.jobs.size() == 0 &&
          !ctr_req_valid && !seq_active && done_queue.size() == 0)
        quiet++;
      else quiet = 0;
    end
    for (int t = 0; t < NumTrackers; t++) begin
      if (ops[t].state == OpQueued || ops[t].state == OpCtr)
        fail($sformatf("operation on tracker %0d never answered", t));
      if (re[t].state != ReFree) fail($sformatf("line operation on slot %0d never done", t));
    end
    while (ops_busy()) @(posedge clk);
  endtask

  function automatic bit ops_busy();
    for (int t = 0; t < NumTrackers; t++) if (ops[t].state != OpFree) return 1;
    return 0;
  endfunction

  // Compare the metadata with the reference
  function automatic void check_lines();
    foreach (ref_minor[l]) begin
      line_data_t leaf;
      line_data_t kid;
      if (fail_page.exists(line_page(l))) continue;
      leaf = u_md.get(md_leaf_line(line_page(l)));
      kid  = u_md.get(md_kid_line(line_page(l)));
      if (leaf_minor(leaf, line_in_page(l)) != ref_minor[l])
        fail($sformatf(
             "line %h has minor %0d, expected %0d",
             l,
             leaf_minor(
                 leaf, line_in_page(l)
             ),
             ref_minor[l]
             ));
      if (leaf_major(leaf) != ref_major[line_page(l)])
        fail($sformatf(
             "page of line %h has major %h, expected %h",
             l,
             leaf_major(
                 leaf
             ),
             ref_major[line_page(
                 l
             )]
             ));
      if (ref_kid.exists(l) && kid_keyid(kid, line_in_page(l)) != ref_kid[l])
        fail(
            $sformatf(
            "key ID of line %h is %0d, expected %0d", l, kid_keyid(kid, line_in_page(l)), ref_kid[l]
            ));
    end
    if (u_md.op_count[MdOpSetKeyId] != u_md.op_count[MdOpIncrMinor])
      fail($sformatf(
           "%0d key ID updates for %0d increments",
           u_md.op_count[MdOpSetKeyId],
           u_md.op_count[MdOpIncrMinor]
           ));
    if (u_md.op_count[MdOpRekeyLeaf] != rekeys)
      fail($sformatf("%0d rekeys sent, %0d expected", u_md.op_count[MdOpRekeyLeaf], rekeys));
    if (locks != rekeys + fail_held || events != locks)
      fail($sformatf(
           "%0d locks and %0d events for %0d rekeys and %0d failed pages",
           locks,
           events,
           rekeys,
           fail_held
           ));
    if (u_md.errors != 0) fail("metadata model errors");
  endfunction

  // Operations released after a rekey reach the metadata in arrival order.
  // Leaf operations name their line by index, and one operation per line is
  // open, so each metadata request maps to one operation.
  bit              released         [NumTrackers];
  longint unsigned released_seq     [page_addr_t];
  int unsigned     released_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (released[t]) released[t] = 0;
    end else if (md_req_valid && md_req_ready && md_req.line >= MdLeafBase &&
                 md_req.line < MdLmacBase &&
                 (md_req.op == MdOpIncrMinor || md_req.op == MdOpRead)) begin
      page_addr_t page;
      page = page_addr_t'(md_req.line - MdLeafBase);
      if (!(page_lock_valid && page_lock_page == page)) begin
        bit open;
        open = 0;
        for (int t = 0; t < NumTrackers; t++) begin
          if (released[t] && line_page(ops[t].req.line) == page) open = 1;
        end
        // While released operations wait, later ones of the page follow them
        for (int t = 0; t < NumTrackers; t++) begin
          if (ops[t].state == OpCtr && line_page(
                  ops[t].req.line
              ) == page && line_in_page(
                  ops[t].req.line
              ) == md_req.idx && open) begin
            if (ops[t].seq < released_seq[page])
              fail($sformatf("line %h sent to the metadata out of arrival order", ops[t].req.line));
            released_seq[page] = ops[t].seq;
            released[t] = 0;
            released_checked++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctr_rsp_valid) released[ctr_rsp.tag] = 0;
  end

  // Paths taken inside the serializer, counted for the test's own goals only
  int unsigned cov_early;
  int unsigned cov_redo;
  int unsigned cov_park;
  int unsigned cov_defer;
  int unsigned cov_release;
  int unsigned cov_hot;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_lock.early_push) cov_early++;
      if (dut.u_lock.early_push && dut.u_lock.early_redo) cov_redo++;
      if (dut.port_park) cov_park++;
      if (dut.u_lock.defer_push) cov_defer++;
      if (dut.ctr_valid && dut.hot_wait) cov_hot++;
      if (seq_release != '0 && !dut.u_lock.u_seq.finish) cov_release++;
    end
  end

  function automatic void report();
    $display("%0d counter answers, %0d rekeys, %0d lines re-encrypted, up to %0d in flight",
             ctr_answers, rekeys, reenc_lines, reenc_in_flight_max);
    $display("%0d marks, %0d checks (%0d lines with both), %0d MAC answers (%0d while locked)",
             marks, checks, checks_and_marks, mac_answers, mac_answers_locked);
    $display("longest lock %0d cycles", lock_cycles_max);
    $display("%0d answered before the lock (%0d sent again), %0d parked, %0d deferred", cov_early,
             cov_redo, cov_park, cov_defer);
    $display("%0d trackers given back before the end of a sequence", cov_release);
    $display("%0d released operations checked for their order", released_checked);
    $display("%0d cycles an increment waited for one of its page", cov_hot);
  endfunction

  // Random traffic on other pages, to run beside a sequence
  task automatic background(int unsigned count, int unsigned first_page, int unsigned pages);
    for (int i = 0; i < count; i++) begin
      line_addr_t line;
      line = make_line(Region, first_page + $urandom_range(pages - 1),
                       $urandom_range(LinesPerPage - 1));
      if (minor_of(line) < MinorMax - 1)
        void'(start_op($urandom_range(1) ? CtrIncr : CtrRead, line, keyid_t'($urandom()), '0));
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  // One page written and overflowed, with traffic on other pages
  task automatic test_basic();
    line_addr_t over;
    $display("basic: one page overflows while other pages run");
    preset_page(page_of(1), 25);
    over = make_line(Region, 1, 37);
    preset_line(over, MinorMax, 6'd9);
    for (int p = 2; p < 6; p++) preset_page(page_of(p), 50);
    fork
      background(300, 2, 4);
      begin
        repeat (20) @(posedge clk);
        start_op_wait(CtrIncr, over, 6'd21, 3'd2);
      end
    join
    drain();
    check_lines();
    if (rekeys != 1) fail($sformatf("%0d rekeys, expected one", rekeys));
    if (mac_answers_locked == 0) fail("no MAC access answered while the page was locked");
  endtask

  // Reads and writes of the page before, at and after the overflow
  task automatic test_queued();
    $display("queued: operations on the page meet the overflowing increment");
    for (int round = 0; round < 6; round++) begin
      page_addr_t page;
      page = page_of(10 + round);
      preset_page(page, 30);
      preset_line({page, page_line_t'(round)}, MinorMax, 6'd3);
      // Let some lines reach the last minor too
      preset_line({page, page_line_t'(round + 20)}, MinorMax, 6'd4);
      if (round % 2 != 0) begin
        // A read of the page shows the serializer its line at the last minor
        start_op_wait(CtrRead, {page, page_line_t'(round + 40)}, '0, 3'd2);
        drain();
        strict_page[page] = 1;
      end
      if (round % 2 == 0) begin
        // A page not seen before: increments right behind the overflowing one
        // reach the metadata before the lock
        start_op_wait(CtrIncr, {page, page_line_t'(round)}, 6'd30, 3'd0);
        for (int i = 0; i < 6; i++) begin
          void'(start_op(i % 3 ? CtrIncr : CtrRead, {page, page_line_t'(30 + i)},
                         keyid_t'($urandom()), 3'd2));
        end
      end
      fork
        begin
          for (int i = 0; i < 24; i++) begin
            line_addr_t line;
            line = {page, page_line_t'($urandom_range(LinesPerPage - 1))};
            if (line_in_page(line) != page_line_t'(round))
              void'(start_op(
                  $urandom_range(1) ? CtrIncr : CtrRead, line, keyid_t'($urandom()), 3'd1
              ));
            repeat ($urandom_range(2)) @(posedge clk);
          end
        end
        if (round % 2 != 0) begin
          repeat ($urandom_range(10)) @(posedge clk);
          start_op_wait(CtrIncr, {page, page_line_t'(round)}, 6'd30, 3'd0);
        end
        background(40, 30, 3);
        begin
          // More operations on the page as soon as it is unlocked
          while (!(page_lock_valid && page_lock_page == page)) @(posedge clk);
          while (page_lock_valid) @(posedge clk);
          for (int i = 0; i < 8; i++) begin
            void'(start_op(
                i % 2 ? CtrIncr : CtrRead, {page, page_line_t'(50 + i)}, keyid_t'($urandom()), 3'd5
            ));
            @(posedge clk);
          end
        end
      join
      drain();
    end
    check_lines();
    if (rekeys < 6) fail($sformatf("%0d rekeys, expected at least six", rekeys));
    if (cov_early == 0 || cov_redo == 0 || cov_park == 0)
      fail("no operation met the lock both before and after it took effect");
    if (released_checked == 0) fail("no released operation was checked for its order");
    if (cov_hot == 0) fail("no increment waited for an increment of its page");
  endtask

  // MAC mismatches and AXI failures on the page's lines
  task automatic test_errors();
    $display("errors: line operations fail their MAC or AXI, and failed lines are marked");
    p_mac_fail = 20;
    p_axi_err = 25;
    mark_delay_max = 150;
    for (int round = 0; round < 4; round++) begin
      page_addr_t page;
      page = page_of(40 + round);
      preset_page(page, 10);
      preset_line({page, page_line_t'(63 - round)}, MinorMax, 6'd5);
      start_op_wait(CtrIncr, {page, page_line_t'(63 - round)}, 6'd6, port_idx_t'(round));
      drain();
    end
    check_lines();
    if (marks == 0) fail("no line was marked");
  endtask

  // MAC mismatches checked through the pipeline, alone and with failed writes
  task automatic test_checks();
    page_addr_t page;
    line_addr_t over;
    int         mismatch_lines[$];
    int         err_lines     [$];
    int         both_lines    [$];
    $display("checks: mismatched lines are checked under their key ID and the writer's port");
    mark_delay_max = 150;
    p_mark_ready = 40;

    // One page with chosen outcomes, and slow check and mark answers
    page = page_of(100);
    preset_page(page, 0);
    over = {page, page_line_t'(0)};
    preset_line(over, MinorMax, 6'd11);
    mismatch_lines = '{5, 30, 31, 62};
    err_lines      = '{6, 40};
    both_lines     = '{7, 8, 63};
    foreach (mismatch_lines[i]) force_mismatch[{page, page_line_t'(mismatch_lines[i])}] = 1;
    foreach (err_lines[i]) force_err[{page, page_line_t'(err_lines[i])}] = 1;
    foreach (both_lines[i]) begin
      force_mismatch[{page, page_line_t'(both_lines[i])}] = 1;
      force_err[{page, page_line_t'(both_lines[i])}] = 1;
    end
    start_op_wait(CtrIncr, over, 6'd12, 3'd4);
    drain();
    expect_count("checks", checks, mismatch_lines.size() + both_lines.size());
    expect_count("marks", marks, err_lines.size() + both_lines.size());
    expect_count("lines with a check and a mark", checks_and_marks, both_lines.size());
    force_mismatch.delete();
    force_err.delete();

    // Random outcomes on three more pages beside other traffic, each with its writer on
    // another port
    p_mismatch = 25;
    p_axi_err  = 25;
    p_mac_fail = 10;
    for (int round = 0; round < 3; round++) begin
      page = page_of(101 + round);
      preset_page(page, 20);
      over = {page, page_line_t'(10 + round)};
      preset_line(over, MinorMax, keyid_t'(20 + round));
      fork
        background(60, 110, 2);
        start_op_wait(CtrIncr, over, keyid_t'(30 + round), port_idx_t'(5 - round));
      join
      drain();
    end
    check_lines();
    if (rekeys != 4) fail($sformatf("%0d rekeys, expected four", rekeys));
    if (checks_and_marks <= both_lines.size()) fail("no random line had a check and a mark");
  endtask

  function automatic void expect_count(string what, int unsigned seen, int unsigned want);
    if (seen != want) fail($sformatf("%0d %s, expected %0d", seen, what, want));
  endfunction

  // Overflows on several pages at once: each waits for the page before
  task automatic test_second();
    $display("second: overflows on three pages at once");
    for (int p = 0; p < 3; p++) begin
      preset_page(page_of(50 + p), 40);
      preset_line(make_line(Region, 50 + p, 5 * p), MinorMax, 6'd7);
    end
    fork
      for (int p = 0; p < 3; p++)
      start_op_wait(CtrIncr, make_line(Region, 50 + p, 5 * p), 6'd8, 3'd3);
      begin
        // Traffic on the waiting pages, which is not held behind them
        repeat (30) @(posedge clk);
        for (int i = 0; i < 30; i++) begin
          line_addr_t line;
          line = make_line(Region, 50 + $urandom_range(2), 10 + $urandom_range(40));
          if (minor_of(line) < MinorMax - 1)
            void'(start_op($urandom_range(1) ? CtrIncr : CtrRead, line, keyid_t'($urandom()), '0));
          repeat ($urandom_range(6)) @(posedge clk);
        end
      end
    join
    drain();
    check_lines();
    if (rekeys != 3) fail($sformatf("%0d rekeys, expected three", rekeys));
    if (cov_defer < 2) fail($sformatf("%0d overflows deferred, expected two", cov_defer));
  endtask

  // Long random traffic with lines near the last minor
  task automatic test_random();
    $display("random: traffic over eight pages with frequent overflows");
    p_mac_fail = 5;
    p_axi_err  = 5;
    if ($test$plusargs("mismatch")) p_mismatch = 5;
    for (int p = 0; p < 8; p++) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        if ($urandom_range(3) == 0) preset_line(make_line(Region, 60 + p, i), '0, keyid_t'(i));
        else
          preset_line(make_line(Region, 60 + p, i), minor_t'($urandom_range(127, 118)),
                      keyid_t'(i));
      end
    end
    for (int i = 0; i < 3000; i++) begin
      line_addr_t line;
      line = make_line(Region, 60 + $urandom_range(7), $urandom_range(LinesPerPage - 1));
      start_op_wait($urandom_range(2) ? CtrIncr : CtrRead, line, keyid_t'($urandom()),
                    port_idx_t'($urandom_range(5)));
      if ($urandom_range(3) == 0) @(posedge clk);
    end
    drain();
    check_lines();
    if (rekeys < 5) fail($sformatf("%0d rekeys, expected at least five", rekeys));
    if (cov_defer == 0) fail("no overflow deferred");
    if (p_mismatch != 0 && checks == 0) fail("no mismatched line was checked");
  endtask

  // A sequence needs every line of its page and trackers come slowly
  task automatic test_full_page();
    longint unsigned start;
    $display("full_page: 63 lines to re-encrypt with one tracker offered in four cycles");
    p_avail = 25;
    re_min = 30;
    re_max = 120;
    integrity = 0;
    for (int i = 0; i < LinesPerPage; i++)
      preset_line(make_line(Region, 70, i), 7'd50, keyid_t'(i));
    preset_line(make_line(Region, 70, 0), MinorMax, 6'd1);
    start = cycle;
    start_op_wait(CtrIncr, make_line(Region, 70, 0), 6'd2, 3'd4);
    drain();
    check_lines();
    if (reenc_lines != LinesPerPage - 1)
      fail($sformatf("%0d lines re-encrypted, expected 63", reenc_lines));
    if (reenc_in_flight_max != RoundShare)
      fail($sformatf(
           "at most %0d line operations in flight, expected %0d", reenc_in_flight_max, RoundShare));
  endtask

  // The serializer reads the locked page's MAC lines once the first is asked
  // for, so that later line operations find them cached
  longint unsigned       mac_first_cycle;
  longint unsigned       mac_all_cycle;
  logic            [7:0] mac_seen;

  always @(posedge clk) begin
    if (rst_n && md_req_valid && md_req_ready && md_req.op == MdOpRead && page_lock_valid) begin
      for (int k = 0; k < 8; k++) begin
        if (md_req.line == md_dmac_line({page_lock_page, 3'(k), 3'b000})) begin
          if (mac_seen == '0) mac_first_cycle = cycle;
          mac_seen[k] = 1'b1;
          if (mac_seen == '1 && mac_all_cycle == 0) mac_all_cycle = cycle;
        end
      end
    end
  end

  task automatic test_mac_fetch();
    $display("mac_fetch: integrity page of 63 lines, metadata answers in 60 to 100 cycles");
    u_md.latency_min = 60;
    u_md.latency_max = 100;
    re_min = 30;
    re_max = 120;
    integrity = 1;
    mac_seen = '0;
    mac_first_cycle = 0;
    mac_all_cycle = 0;
    for (int i = 0; i < LinesPerPage; i++)
      preset_line(make_line(Region, 90, i), 7'd20, keyid_t'(i));
    preset_line(make_line(Region, 90, 5), MinorMax, 6'd1);
    start_op_wait(CtrIncr, make_line(Region, 90, 5), 6'd2, 3'd4);
    drain();
    check_lines();
    if (reenc_lines != LinesPerPage - 1)
      fail($sformatf("%0d lines re-encrypted, expected 63", reenc_lines));
    if (mac_seen != '1)
      fail($sformatf("MAC lines read while locked: %b, expected all eight", mac_seen));
    else if (mac_all_cycle - mac_first_cycle > 40)
      fail($sformatf(
           "the eight MAC lines were read over %0d cycles, expected at most 40",
           mac_all_cycle - mac_first_cycle
           ));
    $display("mac_fetch: eight MAC lines read within %0d cycles of the first, lock held %0d cycles",
             mac_all_cycle - mac_first_cycle, lock_cycles_max);
  endtask

  // Operations with open memory accesses delay the first line operation
  task automatic test_drain();
    $display("drain: reads and writes of the page hold their memory access for 300 cycles");
    mem_min = 300;
    mem_max = 300;
    preset_page(page_of(80), 20);
    preset_line(make_line(Region, 80, 9), MinorMax, 6'd1);
    for (int i = 10; i < 20; i++) begin
      void'(start_op(i % 2 ? CtrIncr : CtrRead, make_line(Region, 80, i), 6'd3, 3'd1));
    end
    repeat (60) @(posedge clk);
    start_op_wait(CtrIncr, make_line(Region, 80, 9), 6'd2, 3'd1);
    drain();
    check_lines();
  endtask

  // The page's leaf fails when it is read for the sequence: no line is
  // re-encrypted, nothing is rekeyed, and every operation of the page fails
  task automatic test_md_fail();
    page_addr_t page;
    $display("md_fail: the leaf fails its check once the page is locked");
    page = page_of(85);
    preset_page(page, 20);
    preset_line({page, page_line_t'(12)}, MinorMax, 6'd1);
    fork
      background(100, 86, 2);
      begin
        for (int i = 0; i < 6; i++)
        void'(start_op(i % 2 ? CtrIncr : CtrRead, {page, page_line_t'(20 + i)}, 6'd3, 3'd1));
        start_op_wait(CtrIncr, {page, page_line_t'(12)}, 6'd2, 3'd1);
        while (!page_lock_valid) @(posedge clk);
        u_md.fail_line[md_leaf_line(page)] = 1;
        fail_page[page] = 1;
        for (int i = 0; i < 6; i++)
        void'(start_op(i % 2 ? CtrRead : CtrIncr, {page, page_line_t'(40 + i)}, 6'd4, 3'd1));
      end
    join
    drain();
    u_md.fail_line.delete();
    check_lines();
    if (fail_held != 1) fail("held increment of the failing page not answered with a failure");
    if (reenc_lines != 0) fail("lines re-encrypted on a page whose leaf failed");
    if (u_md.op_count[MdOpRekeyLeaf] != 0) fail("failing page rekeyed");
  endtask

  // Reset in the middle of a sequence, then a clean sequence on a new page
  task automatic test_reset();
    $display("reset: reset while lines are re-encrypted");
    preset_page(page_of(90), 10);
    preset_line(make_line(Region, 90, 3), MinorMax, 6'd1);
    p_mac_fail = 10;
    p_axi_err  = 10;
    start_op_wait(CtrIncr, make_line(Region, 90, 3), 6'd2, 3'd1);
    fork
      background(60, 91, 2);
    join_none
    while (seq_in_flight < 4) @(posedge clk);
    repeat ($urandom_range(20)) @(posedge clk);
    disable fork;
    $display("reset: %0d line operations in flight, asserting reset", seq_in_flight);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int t = 0; t < NumTrackers; t++) begin
      if (ops[t].state != OpFree) line_busy[ops[t].req.line] = 0;
      ops[t].state = OpFree;
      re[t].state  = ReFree;
    end
    ctr_queue.delete();
    mac_queue.delete();
    done_queue.delete();
    seq_on = 0;
    // Take the metadata as it was left, as the reference
    foreach (ref_minor[l]) begin
      ref_minor[l] = leaf_minor(u_md.get(md_leaf_line(line_page(l))), line_in_page(l));
      ref_kid[l] = kid_keyid(u_md.get(md_kid_line(line_page(l))), line_in_page(l));
      ref_major[line_page(l)] = leaf_major(u_md.get(md_leaf_line(line_page(l))));
    end
    // Count the metadata operations from the reset on
    foreach (u_md.op_count[k]) u_md.op_count[k] = 0;
    rekeys = 0;
    locks  = 0;
    events = 0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (page_lock_valid || seq_active || reenc_req_valid || mark_valid || seq_take ||
        seq_release != '0 || ctr_rsp_valid || md_req_valid)
      fail("outputs active in the first cycle after reset");
    p_mac_fail = 0;
    p_axi_err  = 0;
    preset_page(page_of(95), 30);
    preset_line(make_line(Region, 95, 60), MinorMax, 6'd1);
    start_op_wait(CtrIncr, make_line(Region, 95, 60), 6'd4, 3'd2);
    drain();
    check_lines();
    if (rekeys != locks) fail("no clean sequence after reset");
  endtask

  initial begin
    #(2 * WatchdogCycles);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    for (int r = 0; r < NumRegions; r++) epoch[r] = epoch_t'($urandom());
    for (int t = 0; t < NumTrackers; t++) begin
      ops[t].state = OpFree;
      re[t].state  = ReFree;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $display("reenc test %s", test_name);
    case (test_name)
      "basic": test_basic();
      "queued": test_queued();
      "errors": test_errors();
      "second": test_second();
      "random": test_random();
      "full_page": test_full_page();
      "drain": test_drain();
      "reset": test_reset();
      "md_fail": test_md_fail();
      "mac_fetch": test_mac_fetch();
      "checks": test_checks();
      default: fail({"unknown test ", test_name});
    endcase
    report();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
