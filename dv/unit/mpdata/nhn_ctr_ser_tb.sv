// Counter serializer unit testbench

module nhn_ctr_ser_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_tb_pkg::*;

  localparam longint unsigned WatchdogCycles = 200000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned NumUpTags = 1 << MpTagW;
  localparam region_t Region = 6'd9;

  typedef struct {
    bit       busy;
    ctr_rsp_t rsp;
  } ctr_expect_t;

  typedef struct {
    bit       busy;
    mac_rsp_t rsp;
  } mac_expect_t;

  logic                             clk;
  logic                             rst_n;
  longint unsigned                  cycle;
  int unsigned                      errors;
  string                            test_name;

  logic                             ctr_req_valid;
  ctr_req_t                         ctr_req;
  logic                             ctr_req_ready;
  logic                             ctr_rsp_valid;
  ctr_rsp_t                         ctr_rsp;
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
  logic                             idle;
  logic                             page_lock_valid;
  page_addr_t                       page_lock_page;
  logic                             seq_take;
  trk_mask_t                        seq_release;
  logic                             seq_active;
  logic                             reenc_req_valid;
  reenc_req_t                       reenc_req;
  logic                             mark_valid;
  line_mark_t                       mark;
  logic                             reenc_event;

  // Requests waiting to be offered, and what each tag expects
  ctr_req_t                         ctr_queue       [          $];
  mac_req_t                         mac_queue       [          $];
  ctr_expect_t                      ctr_expect      [  NumUpTags];
  mac_expect_t                      mac_expect      [  NumUpTags];
  int unsigned                      p_offer = 90;
  int unsigned                      ctr_answers;
  int unsigned                      mac_answers;
  int unsigned                      overflows;
  int unsigned                      failed_incrs;
  ctr_op_e                          ctr_expect_op   [  NumUpTags];
  int unsigned                      in_flight;
  int unsigned                      in_flight_max;

  // Reference: leaf and MAC state as of every accepted request
  minor_t                           ref_minor       [line_addr_t];
  major_t                           ref_major       [page_addr_t];
  keyid_t                           ref_kid         [line_addr_t];
  mac_t                             ref_mac         [line_addr_t];
  bit                               fail_page       [page_addr_t];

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

  // Report each answered operation's write as done in the next cycle
  logic    write_done_valid;
  mp_tag_t write_done_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_done_valid <= 1'b0;
      write_done_tag   <= '0;
    end else begin
      write_done_valid <= ctr_rsp_valid && !ctr_rsp.overflow;
      write_done_tag   <= ctr_rsp.tag;
    end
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
      .seq_avail_i       (1'b0),
      .seq_idx_i         ('0),
      .seq_take_o        (seq_take),
      .seq_release_o     (seq_release),
      .seq_active_o      (seq_active),
      .lock_page_busy_i  (1'b0),
      .reenc_req_valid_o (reenc_req_valid),
      .reenc_req_o       (reenc_req),
      .reenc_req_ready_i (1'b0),
      .reenc_done_valid_i(1'b0),
      .reenc_done_i      ('0),
      .write_done_valid_i(write_done_valid),
      .write_done_tag_i  (write_done_tag),
      .mark_valid_o      (mark_valid),
      .mark_o            (mark),
      .mark_ready_i      (1'b0),
      .mark_done_i       (1'b0),
      .reenc_event_o     (reenc_event),
      .idle_o            (idle)
  );

  nhn_md_model u_md (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .md_req_valid_i(md_req_valid),
      .md_req_i      (md_req),
      .md_req_ready_o(md_req_ready),
      .md_rsp_valid_o(md_rsp_valid),
      .md_rsp_o      (md_rsp)
  );

  function automatic major_t major_of(line_addr_t line);
    page_addr_t page;
    page = line_page(line);
    if (!ref_major.exists(page)) begin
      line_data_t leaf;
      ref_major[page] = {$urandom(), $urandom()};
      leaf = u_md.get(md_leaf_line(page));
      leaf[MajorW-1:0] = ref_major[page];
      u_md.lines[md_leaf_line(page)] = leaf;
    end
    return ref_major[page];
  endfunction

  function automatic minor_t minor_of(line_addr_t line);
    return ref_minor.exists(line) ? ref_minor[line] : '0;
  endfunction

  function automatic bit page_fails(line_addr_t line);
    return fail_page.exists(line_page(line)) && fail_page[line_page(line)];
  endfunction

  function automatic bit kid_fails(line_addr_t line);
    return u_md.fail_line.exists(md_kid_line(line_page(line))) &&
        u_md.fail_line[md_kid_line(line_page(line))];
  endfunction

  // Apply an accepted request to the reference and return the answer it expects
  function automatic ctr_rsp_t expect_ctr(ctr_req_t req);
    ctr_rsp_t rsp;
    rsp = '0;
    rsp.tag = req.tag;
    void'(major_of(req.line));
    // The key ID update goes ahead of every increment, whatever its outcome
    if (req.op == CtrIncr && !kid_fails(req.line)) ref_kid[req.line] = req.keyid;
    if (req.op == CtrIncr && kid_fails(req.line) && !page_fails(req.line)) begin
      // Fail the increment, although the leaf has taken it
      if (minor_of(req.line) != MinorMax) ref_minor[req.line] = minor_of(req.line) + 1'b1;
      rsp.fail = 1'b1;
      rsp.ctr  = 'x;
    end else if (page_fails(req.line)) begin
      rsp.fail = 1'b1;
      rsp.ctr  = 'x;
    end else if (req.op == CtrRead) begin
      rsp.ctr  = data_ctr(epoch[line_region(req.line)], major_of(req.line), minor_of(req.line));
      rsp.zero = minor_of(req.line) == '0;
    end else if (minor_of(req.line) == MinorMax) begin
      // The page is re-keyed: major counter raised, written minors back to one
      page_addr_t page;
      page = line_page(req.line);
      ref_major[page] = major_of(req.line) + 1'b1;
      foreach (ref_minor[l]) begin
        if (line_page(l) == page && ref_minor[l] != '0) ref_minor[l] = minor_t'(1);
      end
      ref_minor[req.line] = minor_t'(1);
      rsp.ctr = data_ctr(epoch[line_region(req.line)], ref_major[page], minor_t'(1));
    end else begin
      ref_minor[req.line] = minor_of(req.line) + 1'b1;
      rsp.ctr = data_ctr(epoch[line_region(req.line)], major_of(req.line), minor_of(req.line));
    end
    return rsp;
  endfunction

  function automatic mac_rsp_t expect_mac(mac_req_t req);
    mac_rsp_t rsp;
    rsp = '0;
    rsp.tag = req.tag;
    if (u_md.fail_line.exists(
            md_dmac_line(req.line)
        ) && u_md.fail_line[md_dmac_line(
            req.line
        )]) begin
      rsp.fail = 1'b1;
      rsp.mac  = 'x;
    end else if (req.op == MacWrite) begin
      ref_mac[req.line] = req.mac;
      rsp.mac = 'x;
    end else begin
      rsp.mac = ref_mac.exists(req.line) ? ref_mac[req.line] : '0;
    end
    return rsp;
  endfunction

  // Offer requests, take answers and compare them with the reference
  always @(posedge clk) begin
    if (!rst_n) begin
      ctr_req_valid <= 1'b0;
      ctr_req       <= '0;
      mac_req_valid <= 1'b0;
      mac_req       <= '0;
    end else begin
      if (ctr_req_valid && ctr_req_ready) begin
        ctr_expect[ctr_req.tag] = '{busy: 1, rsp: expect_ctr(ctr_req)};
        void'(ctr_queue.pop_front());
        in_flight++;
      end
      if (mac_req_valid && mac_req_ready) begin
        mac_expect[mac_req.tag] = '{busy: 1, rsp: expect_mac(mac_req)};
        void'(mac_queue.pop_front());
        in_flight++;
      end
      if (in_flight > in_flight_max) in_flight_max = in_flight;

      if (ctr_rsp_valid) begin
        ctr_rsp_t want;
        want = ctr_expect[ctr_rsp.tag].rsp;
        if (!ctr_expect[ctr_rsp.tag].busy)
          fail($sformatf("counter answer for idle tag %0d", ctr_rsp.tag));
        else if (ctr_rsp !=? want) fail($sformatf("counter answer %p, expected %p", ctr_rsp, want));
        ctr_expect[ctr_rsp.tag].busy = 0;
        ctr_answers++;
        in_flight--;
      end
      if (mac_rsp_valid) begin
        mac_rsp_t want;
        want = mac_expect[mac_rsp.tag].rsp;
        if (!mac_expect[mac_rsp.tag].busy)
          fail($sformatf("MAC answer for idle tag %0d", mac_rsp.tag));
        else if (mac_rsp !=? want) fail($sformatf("MAC answer %p, expected %p", mac_rsp, want));
        mac_expect[mac_rsp.tag].busy = 0;
        mac_answers++;
        in_flight--;
      end

      // Keep an offered request until it is taken
      if (!(ctr_req_valid && !ctr_req_ready)) begin
        ctr_req_valid <= 1'b0;
        if (ctr_queue.size() != 0 && !ctr_expect[ctr_queue[0].tag].busy && $urandom_range(
                99
            ) < p_offer && !(ctr_req_valid && ctr_req.tag == ctr_queue[0].tag)) begin
          ctr_req_valid <= 1'b1;
          ctr_req       <= ctr_queue[0];
        end
      end
      if (!(mac_req_valid && !mac_req_ready)) begin
        mac_req_valid <= 1'b0;
        if (mac_queue.size() != 0 && !mac_expect[mac_queue[0].tag].busy && $urandom_range(
                99
            ) < p_offer && !(mac_req_valid && mac_req.tag == mac_queue[0].tag)) begin
          mac_req_valid <= 1'b1;
          mac_req       <= mac_queue[0];
        end
      end
    end
  end

  int unsigned next_ctr_tag;
  int unsigned next_mac_tag;

  function automatic void push_ctr(ctr_op_e op, line_addr_t line, keyid_t keyid);
    ctr_queue.push_back('{op: op, line: line, keyid: keyid, port: '0,
                        tag: mp_tag_t'(next_ctr_tag)});
    next_ctr_tag = (next_ctr_tag + 1) % NumUpTags;
  endfunction

  function automatic void push_mac(mac_op_e op, line_addr_t line, mac_t mac);
    mac_queue.push_back('{op: op, line: line, mac: mac, tag: mp_tag_t'(next_mac_tag)});
    next_mac_tag = (next_mac_tag + 1) % NumUpTags;
  endfunction

  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (idle && ctr_queue.size() == 0 && mac_queue.size() == 0 && u_md.jobs.size() == 0 &&
          !ctr_req_valid && !mac_req_valid)
        quiet++;
      else quiet = 0;
    end
    foreach (ctr_expect[t])
      if (ctr_expect[t].busy) fail($sformatf("counter tag %0d never answered", t));
    foreach (mac_expect[t])
      if (mac_expect[t].busy) fail($sformatf("MAC tag %0d never answered", t));
  endtask

  // Compare the metadata lines with the reference after the traffic
  function automatic void check_lines();
    foreach (ref_minor[l]) begin
      line_data_t leaf;
      line_data_t kid;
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
        fail($sformatf("major of line %h changed", l));
      if (ref_kid.exists(l) && kid_keyid(kid, line_in_page(l)) != ref_kid[l])
        fail($sformatf(
             "key ID line of %h holds %0d, expected %0d",
             l,
             kid_keyid(
                 kid, line_in_page(l)
             ),
             ref_kid[l]
             ));
    end
    foreach (ref_mac[l]) begin
      if (mac_word(u_md.get(md_dmac_line(l)), l[MdWordW-1:0]) != ref_mac[l])
        fail($sformatf("data MAC of line %h differs", l));
    end
    if (u_md.op_count[MdOpSetKeyId] != u_md.op_count[MdOpIncrMinor])
      fail($sformatf(
           "%0d key ID updates for %0d increments, %0d overflows, %0d failures",
           u_md.op_count[MdOpSetKeyId],
           u_md.op_count[MdOpIncrMinor],
           overflows,
           failed_incrs
           ));
    if (u_md.errors != 0) fail("metadata model errors");
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctr_rsp_valid && ctr_rsp.overflow) overflows++;
    if (rst_n && ctr_rsp_valid && ctr_rsp.fail && ctr_expect_op[ctr_rsp.tag] == CtrIncr)
      failed_incrs++;
    if (rst_n && ctr_req_valid && ctr_req_ready) ctr_expect_op[ctr_req.tag] = ctr_req.op;
  end

  // Random counter and MAC traffic over a few pages
  task automatic test_random(input int unsigned ops, input int unsigned pages);
    $display("random: %0d counter and MAC requests over %0d pages", ops, pages);
    for (int i = 0; i < ops; i++) begin
      line_addr_t line;
      line = make_line(Region, $urandom_range(pages - 1), $urandom_range(LinesPerPage - 1));
      if ($urandom_range(2) == 0)
        push_mac($urandom_range(1) ? MacWrite : MacRead, line, {$urandom(), $urandom()});
      else push_ctr($urandom_range(1) ? CtrIncr : CtrRead, line, keyid_t'($urandom()));
    end
    drain();
    check_lines();
    $display("random: %0d counter and %0d MAC answers, up to %0d in flight", ctr_answers,
             mac_answers, in_flight_max);
  endtask

  task automatic test_same_page();
    $display("same_page: increments to every line of one page, three rounds, reads between");
    u_md.p_ready = 100;
    p_offer = 100;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        push_ctr(CtrIncr, make_line(Region, 2, i), keyid_t'(i + round));
        if (i % 8 == 0) push_ctr(CtrRead, make_line(Region, 2, i), '0);
      end
    end
    drain();
    check_lines();
    for (int i = 0; i < LinesPerPage; i++) begin
      if (ref_minor[make_line(Region, 2, i)] != 3) fail("reference minor not three");
    end
  endtask

  // Page lock seen from outside
  int unsigned lock_rises;
  page_addr_t  lock_pages [$];
  int unsigned reenc_reqs;

  always @(posedge clk) begin
    if (rst_n && page_lock_valid && !$past(page_lock_valid)) begin
      lock_rises++;
      lock_pages.push_back(page_lock_page);
    end
    if (rst_n && reenc_req_valid) reenc_reqs++;
    if (rst_n && (seq_take || seq_release != '0 || mark_valid))
      fail("sequencer used a tracker or a mark without lines to re-encrypt");
  end

  task automatic test_overflow();
    line_addr_t line;
    line_data_t leaf;
    $display("overflow: an increment at the last minor counter re-keys its page");
    line = make_line(Region, 4, 17);
    void'(major_of(line));
    leaf = u_md.get(md_leaf_line(line_page(line)));
    leaf[MajorW+MinorW*17+:MinorW] = MinorMax - 1'b1;
    u_md.lines[md_leaf_line(line_page(line))] = leaf;
    ref_minor[line] = MinorMax - 1'b1;
    push_ctr(CtrIncr, line, 6'd4);
    push_ctr(CtrIncr, line, 6'd5);
    push_ctr(CtrRead, line, '0);
    push_ctr(CtrIncr, make_line(Region, 4, 18), 6'd6);
    drain();
    check_lines();
    if (overflows != 0) fail($sformatf("%0d answers with overflow set", overflows));
    if (u_md.op_count[MdOpRekeyLeaf] != 1)
      fail($sformatf("%0d rekeys, expected one", u_md.op_count[MdOpRekeyLeaf]));
    if (lock_rises != 1 || lock_pages[0] != line_page(line))
      fail($sformatf("page locked %0d times, expected once for page %h", lock_rises, line_page(line)
           ));
    if (reenc_reqs != 0) fail("line re-encrypted on a page with no other written line");
    if (page_lock_valid || seq_active) fail("page still locked");
    $display("overflow: held increment answered after the rekey, page unlocked");
  endtask

  task automatic test_fail();
    $display(
        "fail: a failing leaf fails its counters, and each increment still sends its key ID update");
    fail_page[line_page(make_line(Region, 6, 0))] = 1;
    void'(major_of(make_line(Region, 6, 0)));
    u_md.fail_line[md_leaf_line(line_page(make_line(Region, 6, 0)))] = 1;
    for (int i = 0; i < 8; i++) begin
      push_ctr(i % 2 ? CtrIncr : CtrRead, make_line(Region, 6, i), 6'd1);
      push_ctr(CtrIncr, make_line(Region, 7, i), 6'd2);
    end
    u_md.fail_line[md_dmac_line(make_line(Region, 6, 0))] = 1;
    push_mac(MacRead, make_line(Region, 6, 0), '0);
    drain();
    if (mac_answers != 1) fail("MAC read not answered");
    u_md.fail_line.delete();
    fail_page.delete();
    foreach (ref_minor[l])
      if (line_page(l) == line_page(make_line(Region, 6, 0))) fail("failed page counted");
    check_lines();
  endtask

  task automatic test_kid_fail();
    int unsigned failed0 = failed_incrs;
    $display("kid_fail: a failing key ID line fails the increments of its page, not its reads");
    u_md.fail_line[md_kid_line(line_page(make_line(Region, 9, 0)))] = 1;
    for (int i = 0; i < 8; i++) begin
      push_ctr(i % 2 ? CtrIncr : CtrRead, make_line(Region, 9, i), 6'd3);
      push_ctr(CtrIncr, make_line(Region, 10, i), 6'd4);
    end
    drain();
    u_md.fail_line.delete();
    check_lines();
    if (failed_incrs - failed0 != 4)
      fail($sformatf("%0d failed increments, expected four", failed_incrs - failed0));
  endtask

  task automatic test_inflight();
    longint unsigned start;
    real rate;
    $display("inflight: long metadata latency, one request a cycle");
    u_md.p_ready = 100;
    u_md.latency_min = 40;
    u_md.latency_max = 40;
    p_offer = 100;
    for (int i = 0; i < 400; i++) begin
      push_ctr(i % 3 ? CtrRead : CtrIncr, make_line(Region, i % 16, i / 16), keyid_t'(i));
      push_mac(i % 2 ? MacRead : MacWrite, make_line(Region, 20 + i % 16, i / 16), {
               $urandom(), $urandom()});
    end
    start = cycle;
    drain();
    rate = real'(800) / real'(cycle - start);
    $display("inflight: up to %0d metadata operations in flight, %0.2f requests per cycle",
             u_md.in_flight_max, rate);
    if (u_md.in_flight_max < 32) fail("fewer than 32 metadata operations in flight");
    check_lines();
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
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $display("ctrser test %s", test_name);
    case (test_name)
      "random": test_random(3000, 3);
      "same_page": test_same_page();
      "overflow": test_overflow();
      "fail": test_fail();
      "kid_fail": test_kid_fail();
      "inflight": test_inflight();
      default: fail({"unknown test ", test_name});
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
