// Metadata subsystem testbench

module nhn_md_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
  import nhn_md_tb_pkg::*;

  localparam keyid_t TreeKeyId = 6'd37;
  localparam int unsigned WatchdogCycles = 400000;

  logic                               clk;
  logic                               rst_n;
  longint unsigned                    cycle;

  // Clients
  logic            [NumMdClients-1:0] req_valid;
  md_req_t         [NumMdClients-1:0] req;
  logic            [NumMdClients-1:0] req_ready;
  logic            [NumMdClients-1:0] rsp_valid;
  md_rsp_t         [NumMdClients-1:0] rsp;

  // Crypto
  logic                               cry_valid;
  cry_client_req_t                    cry;
  logic                               cry_ready;
  logic                               cry_rsp_valid;
  cry_client_rsp_t                    cry_rsp;

  // Memory
  logic                               rd_req_valid;
  mem_req_t                           rd_req;
  logic                               rd_req_ready;
  logic                               rd_beat_valid;
  mem_rd_beat_t                       rd_beat;
  logic                               rd_done_valid;
  mem_done_t                          rd_done;
  logic                               wr_req_valid;
  mem_req_t                           wr_req;
  logic                               wr_req_ready;
  logic                               wr_done_valid;
  mem_done_t                          wr_done;
  logic                               buf_rd_valid;
  buf_rd_req_t                        buf_rd;
  beat_t                              buf_rd_data;

  // Configuration and state
  axi_addr_t                          md_base;
  epoch_t          [  NumRegions-1:0] epoch;
  region_mask_t                       region_locked;
  region_mode_e    [  NumRegions-1:0] region_mode;
  region_mask_t                       region_encrypted;
  region_mask_t                       lock_set = '0;
  region_mask_t                       lock_clear = '0;
  node_ctr_t       [    NumRoots-1:0] root;
  logic                               root_incr_valid;
  root_idx_t                          root_incr_idx;
  region_mask_t                       region_busy;
  logic                               idle;
  logic                               err_valid;
  err_report_t                        err;
  region_mask_t                       region_lock;

  nhn_md u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_ready_o       (req_ready),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .cry_valid_o       (cry_valid),
      .cry_o             (cry),
      .cry_ready_i       (cry_ready),
      .cry_rsp_valid_i   (cry_rsp_valid),
      .cry_rsp_i         (cry_rsp),
      .md_rd_req_valid_o (rd_req_valid),
      .md_rd_req_o       (rd_req),
      .md_rd_req_ready_i (rd_req_ready),
      .md_rd_beat_valid_i(rd_beat_valid),
      .md_rd_beat_i      (rd_beat),
      .md_rd_done_valid_i(rd_done_valid),
      .md_rd_done_i      (rd_done),
      .md_wr_req_valid_o (wr_req_valid),
      .md_wr_req_o       (wr_req),
      .md_wr_req_ready_i (wr_req_ready),
      .md_wr_done_valid_i(wr_done_valid),
      .md_wr_done_i      (wr_done),
      .md_buf_rd_valid_i (buf_rd_valid),
      .md_buf_rd_i       (buf_rd),
      .md_buf_rd_data_o  (buf_rd_data),
      .md_base_i         (md_base),
      .tree_keyid_i      (TreeKeyId),
      .epoch_i           (epoch),
      .region_locked_i   (region_locked),
      .region_mode_i     (region_mode),
      .root_i            (root),
      .root_incr_valid_o (root_incr_valid),
      .root_incr_idx_o   (root_incr_idx),
      .region_busy_o     (region_busy),
      .idle_o            (idle),
      .err_valid_o       (err_valid),
      .err_o             (err),
      .region_lock_o     (region_lock),
      .evt_o             (evt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Event pulses
  logic [MdEventW-1:0] evt;
  int unsigned evt_count[MdEventW];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < MdEventW; e++) if (evt[e]) evt_count[e]++;
    end
  end

  // Progress and failure accounting
  int unsigned errors;
  string test_name;

  function automatic void fail(string msg);
    errors++;
    $display("TB ERROR @%0d: %s", cycle, msg);
  endfunction

  // Memory behind the metadata port
  typedef struct {
    md_line_t    line;
    trk_idx_t    slot;
    longint unsigned due;
    int unsigned beat;
  } rd_job_t;

  typedef struct {
    md_line_t        line;
    trk_idx_t        slot;
    line_data_t      data;
    int unsigned     got;
    int unsigned     asked;
    longint unsigned due;
    bit              err;
    int unsigned     id;
  } wr_job_t;

  line_data_t  mem                 [md_line_t];
  rd_job_t     rd_jobs             [        $];
  wr_job_t     wr_jobs             [        $];
  int unsigned rd_latency_max = 30;
  int unsigned wr_latency_max = 30;
  int unsigned ready_pct = 80;
  int unsigned mem_reads;
  int unsigned mem_writes;
  int unsigned fail_next_writes;
  int unsigned wr_ids;
  int unsigned buf_rd_job          [        2];
  md_line_t    written_lines       [        $];
  int unsigned rd_jobs_peak;
  md_line_t    read_lines          [        $];

  bit          buf_rd_beat_q       [        2];
  bit          buf_rd_pending      [        2];

  function automatic md_line_t addr_line(axi_addr_t addr);
    return md_line_t'((addr - md_base) >> LineOffsetW);
  endfunction

  function automatic line_data_t mem_line(md_line_t line);
    if (mem.exists(line)) return mem[line];
    return garbage_line(line);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      wr_req_ready  <= 1'b0;
      rd_beat_valid <= 1'b0;
      rd_done_valid <= 1'b0;
      wr_done_valid <= 1'b0;
      buf_rd_valid  <= 1'b0;
      rd_jobs.delete();
      wr_jobs.delete();
      buf_rd_pending = '{1'b0, 1'b0};
    end else begin
      // Accept requests
      if (rd_req_valid && rd_req_ready) begin
        rd_job_t j;
        j.line = addr_line(rd_req.addr);
        j.slot = rd_req.slot;
        j.due  = cycle + 4 + $urandom_range(rd_latency_max);
        j.beat = 0;
        rd_jobs.push_back(j);
        read_lines.push_back(j.line);
        mem_reads++;
      end
      if (wr_req_valid && wr_req_ready) begin
        wr_job_t j;
        j.line  = addr_line(wr_req.addr);
        j.slot  = wr_req.slot;
        j.got   = 0;
        j.asked = 0;
        j.due   = 0;
        j.err   = fail_next_writes != 0;
        j.id    = wr_ids++;
        written_lines.push_back(j.line);
        if (fail_next_writes != 0) fail_next_writes--;
        wr_jobs.push_back(j);
      end
      if (rd_jobs.size() > rd_jobs_peak) rd_jobs_peak = rd_jobs.size();
      rd_req_ready <= ($urandom_range(99) < ready_pct);
      wr_req_ready <= ($urandom_range(99) < ready_pct);

      // Capture the beat that the subsystem returns a cycle after its request
      if (buf_rd_pending[1]) begin
        for (int i = 0; i < wr_jobs.size(); i++) begin
          if (wr_jobs[i].id == buf_rd_job[1]) begin
            wr_jobs[i].data[buf_rd_beat_q[1]*BeatW+:BeatW] = buf_rd_data;
            wr_jobs[i].got++;
            if (wr_jobs[i].got == BeatsPerLine) begin
              wr_jobs[i].due = cycle + 2 + $urandom_range(wr_latency_max);
            end
          end
        end
      end
      buf_rd_pending[1] = buf_rd_pending[0];
      buf_rd_job[1] = buf_rd_job[0];
      buf_rd_beat_q[1] = buf_rd_beat_q[0];
      buf_rd_pending[0] = 1'b0;

      // Read write data beats from the MSHR, one per cycle
      buf_rd_valid <= 1'b0;
      for (int i = 0; i < wr_jobs.size(); i++) begin
        if (wr_jobs[i].asked < BeatsPerLine && $urandom_range(3) != 0) begin
          buf_rd_valid <= 1'b1;
          buf_rd <= '{slot: wr_jobs[i].slot, beat: 1'(wr_jobs[i].asked)};
          buf_rd_beat_q[0] = 1'(wr_jobs[i].asked);
          buf_rd_job[0] = wr_jobs[i].id;
          buf_rd_pending[0] = 1'b1;
          wr_jobs[i].asked++;
          break;
        end
      end

      // Write responses in any order
      wr_done_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < wr_jobs.size(); i++) begin
          if (wr_jobs[i].got == BeatsPerLine && wr_jobs[i].due <= cycle) begin
            if (pick < 0 || $urandom_range(1) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          wr_done_valid <= 1'b1;
          wr_done <= '{
              slot: wr_jobs[pick].slot,
              err: wr_jobs[pick].err,
              wfail: 1'b0,
              mp_fail: 1'b0
          };
          if (!wr_jobs[pick].err) mem[wr_jobs[pick].line] = wr_jobs[pick].data;
          mem_writes++;
          wr_jobs.delete(pick);
        end
      end

      // Read beats in any order, then the done event
      rd_beat_valid <= 1'b0;
      rd_done_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < rd_jobs.size(); i++) begin
          if (rd_jobs[i].due <= cycle && (pick < 0 || $urandom_range(1) == 0)) pick = i;
        end
        if (pick >= 0) begin
          if (rd_jobs[pick].beat < BeatsPerLine) begin
            rd_beat_valid <= 1'b1;
            rd_beat <= '{
                slot: rd_jobs[pick].slot,
                beat: 1'(rd_jobs[pick].beat),
                data: mem_line(rd_jobs[pick].line) [rd_jobs[pick].beat*BeatW+:BeatW]
            };
            rd_jobs[pick].beat++;
          end else begin
            rd_done_valid <= 1'b1;
            rd_done <= '{slot: rd_jobs[pick].slot, err: 1'b0, wfail: 1'b0, mp_fail: 1'b0};
            rd_jobs.delete(pick);
          end
        end
      end
    end
  end

  // Crypto engine stand-in: in order, 16 cycles or a few more
  typedef struct {
    cry_client_rsp_t rsp;
    longint unsigned due;
  } cry_job_t;

  cry_job_t    cry_jobs[$];
  int unsigned cry_requests;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cry_ready     <= 1'b0;
      cry_rsp_valid <= 1'b0;
      cry_jobs.delete();
    end else begin
      if (cry_valid && cry_ready) begin
        cry_job_t j;
        mac_t m;
        m = model_mac(cry.req.keyid, cry.req.addr, cry.req.counter, cry.req.data);
        if (cry.req.op != CryMac) fail("crypto request is not MAC only");
        if (cry.req.keyid != TreeKeyId) fail("crypto request without TREE_KEYID");
        j.rsp = '{
            tag: cry.tag,
            data: cry.req.data,
            mac: m,
            mac_ok: !cry.check || m == cry.expect_mac
        };
        j.due = cycle + CryptoLatency - 1 + $urandom_range(2);
        if (cry_jobs.size() != 0 && j.due < cry_jobs[$].due) j.due = cry_jobs[$].due;
        cry_jobs.push_back(j);
        cry_requests++;
      end
      cry_ready <= $urandom_range(9) != 0;
      cry_rsp_valid <= 1'b0;
      if (cry_jobs.size() != 0 && cry_jobs[0].due <= cycle) begin
        cry_rsp_valid <= 1'b1;
        cry_rsp <= cry_jobs.pop_front().rsp;
      end
    end
  end

  // Region modes: regions 48 and up are plaintext and hold no metadata
  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      if (r >= 48) region_mode[r] = ModePlain;
      else if (r % 2 == 0) region_mode[r] = ModeIntegrity;
      else region_mode[r] = ModeEncrypt;
      region_encrypted[r] = region_mode[r] != ModePlain;
    end
  end

  // Root counters and region locks, as the registers and error unit keep them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root <= '0;
      region_locked <= '0;
    end else begin
      if (root_incr_valid) root[root_incr_idx] <= root[root_incr_idx] + 1;
      region_locked <= (region_locked | region_lock | lock_set) & ~lock_clear;
    end
  end

  // Error reports
  err_report_t reports[$];

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      reports.push_back(err);
      $display("TB: report class %0d address %h @%0d", err.cls, err.addr, cycle);
      if (err.keyid != '0 || err.port != '0) fail("report with key ID or port");
    end
  end

  // Reference model of the lines the clients see
  line_data_t model[md_line_t];

  function automatic line_data_t model_line(md_line_t line);
    md_kind_e kind;
    if (model.exists(line)) return model[line];
    kind = md_line_kind(line);
    if (kind == MdKindLeaf || kind == MdKindKeyId || kind == MdKindNode) return '0;
    return garbage_line(line);
  endfunction

  // Expected outcome of one request, applied to the model in arrival order
  typedef struct {
    md_line_t   line;
    line_data_t data;
    bit         overflow;
    bit         fail;
    bit         any;
  } expect_t;

  expect_t         expected                 [NumMdClients] [md_tag_t];
  longint unsigned rsp_cycles               [NumMdClients] [       $];
  int unsigned     answered_under_writeback;
  md_tag_t         line_order               [   md_line_t] [       $];
  int unsigned     outstanding              [NumMdClients];
  int unsigned     responses;
  int unsigned     failed_responses;
  int unsigned     accesses_sent;
  bit              expect_fail_all;

  function automatic expect_t apply_model(md_req_t r);
    expect_t e;
    line_data_t d;
    e.line = r.line;
    e.overflow = 1'b0;
    e.fail = expect_fail_all;
    e.any = 1'b0;
    if (r.op == MdOpZeroNode) e.line = MdNodeBase[RegionLevel] + md_line_t'(r.region);
    d = model_line(e.line);
    case (r.op)
      MdOpIncrMinor: begin
        if (d[MajorW+MinorW*r.idx+:MinorW] == MinorMax) e.overflow = 1'b1;
        else d[MajorW+MinorW*r.idx+:MinorW] = d[MajorW+MinorW*r.idx+:MinorW] + 1;
      end
      MdOpSetKeyId: d[KeyIdW*r.idx+:KeyIdW] = r.value[KeyIdW-1:0];
      MdOpSetWord: d[MacW*r.idx[MdWordW-1:0]+:MacW] = r.value;
      MdOpRekeyLeaf: begin
        d[MajorW-1:0] = d[MajorW-1:0] + 1;
        for (int i = 0; i < LinesPerPage; i++) begin
          if (d[MajorW+MinorW*i+:MinorW] != '0) d[MajorW+MinorW*i+:MinorW] = 1;
        end
      end
      MdOpZeroNode: d = '0;
      MdOpInvRegion, MdOpCleanInv: e.any = 1'b1;
      default: ;
    endcase
    if (!e.fail && !e.any) model[e.line] = d;
    e.data = d;
    return e;
  endfunction

  md_tag_t next_tag[NumMdClients];

  // Send one request on a client and record its expected answer
  task automatic send(int c, md_op_e op, md_line_t line, page_line_t idx = '0, md_word_t value = '0,
                      region_t region = '0);
    md_req_t r;
    while (outstanding[c] >= 48) @(posedge clk);
    while (expected[c].exists(next_tag[c])) next_tag[c]++;
    r = '{op: op, line: line, idx: idx, value: value, region: region, tag: next_tag[c]};
    next_tag[c]++;
    req_valid[c] <= 1'b1;
    req[c] <= r;
    do @(posedge clk); while (!req_ready[c]);
    if (op != MdOpInvRegion && op != MdOpCleanInv) accesses_sent++;
    expected[c][r.tag] = apply_model(r);
    line_order[expected[c][r.tag].line].push_back(r.tag);
    outstanding[c]++;
    req_valid[c] <= 1'b0;
  endtask

  // Check every response against its expectation and its line's order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumMdClients; c++) begin
        if (rsp_valid[c]) begin
          expect_t e;
          responses++;
          if (rsp[c].fail) failed_responses++;
          if (!expected[c].exists(rsp[c].tag)) begin
            fail($sformatf("client %0d: response with unknown tag %0d", c, rsp[c].tag));
          end else begin
            rsp_cycles[c].push_back(cycle);
            e = expected[c][rsp[c].tag];
            foreach (wr_jobs[i]) begin
              if (wr_jobs[i].line == e.line) begin
                answered_under_writeback++;
                break;
              end
            end
            expected[c].delete(rsp[c].tag);
            outstanding[c]--;
            if (line_order[e.line].size() == 0 || line_order[e.line][0] != rsp[c].tag) begin
              fail($sformatf("client %0d: tag %0d of line %h out of order", c, rsp[c].tag, e.line));
            end else begin
              void'(line_order[e.line].pop_front());
            end
            if (rsp[c].fail != e.fail) begin
              fail($sformatf(
                   "client %0d: line %h fail %0d, expected %0d", c, e.line, rsp[c].fail, e.fail));
            end else if (!e.fail && !e.any) begin
              if (rsp[c].overflow != e.overflow)
                fail($sformatf("line %h overflow %0d", e.line, rsp[c].overflow));
              if (rsp[c].data != e.data) begin
                fail($sformatf(
                     "client %0d: line %h data %h, expected %h", c, e.line, rsp[c].data, e.data));
              end
            end
          end
        end
      end
    end
  end

  // Wait for every answer and for the subsystem to settle
  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((outstanding[0] != 0 || outstanding[1] != 0 || !idle) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100000) fail("drain timed out");
    repeat (5) @(posedge clk);
  endtask

  // Every access counts once as a hit or a miss, unless it failed at its first
  // lookup. Every memory write is a write-back. A walk follows a miss, or a hit
  // on a line whose data cannot be corrected.
  task automatic check_events();
    int unsigned looked_up;
    looked_up = evt_count[MdEvtHit] + evt_count[MdEvtMiss];
    $display("TB: events: %0d hits, %0d misses, %0d write-backs, %0d walks", evt_count[MdEvtHit],
             evt_count[MdEvtMiss], evt_count[MdEvtWriteback], evt_count[MdEvtWalk]);
    if (looked_up > accesses_sent || looked_up + failed_responses < accesses_sent) begin
      fail($sformatf(
           "%0d hits and misses for %0d accesses, %0d of them failed",
           looked_up,
           accesses_sent,
           failed_responses
           ));
    end
    if (evt_count[MdEvtWriteback] != mem_writes) begin
      fail($sformatf(
           "%0d write-back events for %0d memory writes", evt_count[MdEvtWriteback], mem_writes));
    end
    if (evt_count[MdEvtWalk] > looked_up) begin
      fail($sformatf("%0d walks for %0d lookups", evt_count[MdEvtWalk], looked_up));
    end
  endtask

  // Lines of a page
  function automatic page_addr_t page_of(region_t region, int unsigned rest);
    return page_addr_t'({region, 18'(rest)});
  endfunction

  task automatic clean_invalidate();
    send(1, MdOpCleanInv, '0);
    drain();
  endtask

  task automatic expect_reports(err_class_e cls, int unsigned count, line_addr_t addr,
                                bit check_addr);
    int unsigned seen;
    seen = 0;
    foreach (reports[i]) begin
      if (reports[i].cls == cls && (!check_addr || reports[i].addr == addr)) seen++;
    end
    if (seen < count)
      fail($sformatf("expected %0d reports of class %0d, saw %0d", count, cls, seen));
  endtask

  task automatic expect_no_reports();
    if (reports.size() != 0) fail($sformatf("%0d unexpected error reports", reports.size()));
  endtask

  // A data write as the serializer issues it: key ID first, then the minor
  bit no_kid;

  task automatic write_line(page_addr_t page, page_line_t idx, keyid_t keyid);
    if (!no_kid) send(0, MdOpSetKeyId, md_kid_line(page), idx, md_word_t'(keyid));
    send(0, MdOpIncrMinor, md_leaf_line(page), idx);
  endtask

  `include "nhn_md_tests.svh"

  // Trace of issued operations, with +trace
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n && u_dut.u_pipe.u_finish.p4_valid_q && (u_dut.u_pipe.u_finish.p4_left_q || u_dut.u_pipe.u_finish.p4_clear_hints_q)) begin
      $display("TRACE @%0d hints: node of group %0d hash %0d left %0d, clear all %0d", cycle,
               u_dut.u_pipe.u_finish.p4_left_group_q, u_dut.u_pipe.u_finish.p4_left_hash_q,
               u_dut.u_pipe.u_finish.p4_left_q, u_dut.u_pipe.u_finish.p4_clear_hints_q);
    end
    if (trace && rst_n && u_dut.issue_valid && u_dut.issue_ready) begin
      $display("TRACE @%0d issue pop %0d acc %0d dst %0d line %h idx %0d replay %0d mshr %0d",
               cycle, u_dut.issue_op.pop, u_dut.issue_op.acc, u_dut.issue_op.dst,
               u_dut.issue_op.line, u_dut.issue_op.idx, u_dut.issue_op.replay, u_dut.issue_op.mshr);
    end
    if (trace && rst_n && cry_valid && cry_ready) begin
      $display("TRACE @%0d crypto tag %0d check %0d addr %h ctr %h", cycle, cry.tag, cry.check,
               cry.req.addr, cry.req.counter);
    end
    if (trace && rst_n && cry_rsp_valid) begin
      $display("TRACE @%0d crypto result tag %0d ok %0d", cycle, cry_rsp.tag, cry_rsp.mac_ok);
    end
    if (trace && rst_n && wr_req_valid && wr_req_ready) begin
      $display("TRACE @%0d write line %h slot %0d", cycle, addr_line(wr_req.addr), wr_req.slot);
    end
    if (trace && rst_n && rd_req_valid && rd_req_ready) begin
      $display("TRACE @%0d read line %h slot %0d", cycle, addr_line(rd_req.addr), rd_req.slot);
    end
    if (trace && rst_n && u_dut.u_pipe.tag_we) begin
      $display("TRACE @%0d tag write set %0d seen %b", cycle, u_dut.u_pipe.u_finish.p4_set_q,
               u_dut.u_pipe.u_finish.u_hint.seen_q[u_dut.u_pipe.u_finish.p4_set_q]);
      $display("TRACE @%0d tag write set %0d valid %b dirty %b", cycle,
               u_dut.u_pipe.u_finish.p4_set_q, {
               u_dut.u_pipe.u_finish.p4_row_q[7].valid, u_dut.u_pipe.u_finish.p4_row_q[6].valid,
               u_dut.u_pipe.u_finish.p4_row_q[5].valid, u_dut.u_pipe.u_finish.p4_row_q[4].valid,
               u_dut.u_pipe.u_finish.p4_row_q[3].valid, u_dut.u_pipe.u_finish.p4_row_q[2].valid,
               u_dut.u_pipe.u_finish.p4_row_q[1].valid, u_dut.u_pipe.u_finish.p4_row_q[0].valid}, {
               u_dut.u_pipe.u_finish.p4_row_q[7].dirty, u_dut.u_pipe.u_finish.p4_row_q[6].dirty,
               u_dut.u_pipe.u_finish.p4_row_q[5].dirty, u_dut.u_pipe.u_finish.p4_row_q[4].dirty,
               u_dut.u_pipe.u_finish.p4_row_q[3].dirty, u_dut.u_pipe.u_finish.p4_row_q[2].dirty,
               u_dut.u_pipe.u_finish.p4_row_q[1].dirty, u_dut.u_pipe.u_finish.p4_row_q[0].dirty});
    end
    if (trace && rst_n && u_dut.u_pipe.u_finish.p4_valid_q) begin
      $display("TRACE @%0d p4 act %0d pop %0d line %h mshr %0d", cycle,
               u_dut.u_pipe.u_finish.p4_act_q, u_dut.u_pipe.u_finish.p4_op_q.pop,
               u_dut.u_pipe.u_finish.p4_op_q.line, u_dut.u_pipe.u_finish.p4_mshr_q);
    end
  end

  // Run the selected test
  initial begin
    errors = 0;
    rst_n = 1'b0;
    req_valid = '0;
    req = '0;
    md_base = MdBaseReset;
    fail_next_writes = 0;
    expect_fail_all = 1'b0;
    for (int r = 0; r < NumRegions; r++) epoch[r] = epoch_t'($urandom_range(1, 16'hFFFF));
    for (int c = 0; c < NumMdClients; c++) begin
      next_tag[c] = '0;
      outstanding[c] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "lazy";
    no_kid = $test$plusargs("no_kid");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("TB: test %s, %0d sets of %0d ways", test_name, MdSets, MdWays);
    run_test(test_name);
    drain();
    if (!idle) fail("not idle at the end");
    check_events();
    $display("TB: %0d responses, %0d memory reads, %0d writes, %0d crypto requests", responses,
             mem_reads, mem_writes, cry_requests);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WatchdogCycles * 10);
    for (int m = 0; m < NumMdMshrs; m++) begin
      $display("TB: MSHR %0d state %0d line %h ctr_valid %0d rd_pend %0d rd_busy %0d op_busy %0d",
               m, u_dut.u_mshr.state_q[m], u_dut.u_mshr.line_q[m], u_dut.u_mshr.ctr_valid_q[m],
               u_dut.u_mshr.rd_pend_q[m], u_dut.u_mshr.rd_busy_q[m], u_dut.u_mshr.op_busy_q[m]);
    end
    $display("TB: walk valid %0d line %h, park free %0d", u_dut.walk_valid, u_dut.walk_op.line,
             u_dut.park_free);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
