// Memory port unit testbench

module nhn_mem_port_tb;
  import nhn_pkg::*;
  import nhn_mem_tb_pkg::*;

  localparam int unsigned NumMdSlots = 16;
  localparam int unsigned NumRecords = NumErrRecords;
  localparam int unsigned LinePool = 80;
  localparam longint unsigned WatchdogCycles = 600000;
  localparam int unsigned DrainCycles = 20000;

  // Fixed memory latency of the latency test, and the cycles that the port
  // may add to a read (one before AR, two after the last R beat) and to a
  // write (four before the last W beat, one after B)
  localparam int unsigned LatencyMemory = 60;
  localparam int unsigned ReadAddedMax = 3;
  localparam int unsigned WriteAddedMax = 5;

  // Request channels
  localparam int unsigned ChTrkRd = 0;
  localparam int unsigned ChTrkWr = 1;
  localparam int unsigned ChMdRd = 2;
  localparam int unsigned ChMdWr = 3;
  localparam int unsigned NumChannels = 4;

  // Metadata lines lie above the data space
  localparam tb_line_t MdLineBit = tb_line_t'(1) << LineAddrW;

  // One memory operation as the requester sees it
  typedef struct {
    int unsigned ch;
    tb_line_t    line;
    int unsigned fails;
    logic [1:0]  fail_beats;
    logic [1:0]  fail_resp;
    line_data_t  data;
  } op_t;

  typedef struct {
    bit          busy;
    bit          accepted;
    op_t         op;
    int unsigned ax_base;
    int unsigned beats;
    beat_t       got[2];
  } slot_t;

  logic                             clk;
  logic                             rst_n;
  longint unsigned                  cycle;

  // Memory port
  logic                             mrd_req_valid;
  mem_req_t                         mrd_req;
  logic                             mrd_req_ready;
  logic                             mrd_beat_valid;
  mem_rd_beat_t                     mrd_beat;
  logic                             mrd_beat_ready;
  logic                             mrd_done_valid;
  mem_done_t                        mrd_done;
  logic                             mwr_req_valid;
  mem_req_t                         mwr_req;
  logic                             mwr_req_ready;
  logic                             buf_rd_valid;
  buf_rd_req_t                      buf_rd;
  logic                             buf_rd_ready;
  beat_t                            buf_rd_data;
  logic                             mwr_done_valid;
  mem_done_t                        mwr_done;
  logic                             md_rd_req_valid;
  mem_req_t                         md_rd_req;
  logic                             md_rd_req_ready;
  logic                             md_rd_beat_valid;
  mem_rd_beat_t                     md_rd_beat;
  logic                             md_rd_done_valid;
  mem_done_t                        md_rd_done;
  logic                             md_wr_req_valid;
  mem_req_t                         md_wr_req;
  logic                             md_buf_rd_valid;
  buf_rd_req_t                      md_buf_rd;
  beat_t                            md_buf_rd_data;
  logic                             md_wr_req_ready;
  logic                             md_wr_done_valid;
  mem_done_t                        md_wr_done;
  logic                             idle;

  // AXI
  logic                             awvalid;
  logic                             awready;
  axi_id_t                          awid;
  axi_addr_t                        awaddr;
  logic            [           7:0] awlen;
  logic            [           2:0] awsize;
  logic            [           1:0] awburst;
  logic                             wvalid;
  logic                             wready;
  beat_t                            wdata;
  logic            [  AxiStrbW-1:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  axi_id_t                          bid;
  logic            [           1:0] bresp;
  logic                             arvalid;
  logic                             arready;
  axi_id_t                          arid;
  axi_addr_t                        araddr;
  logic            [           7:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic                             rvalid;
  logic                             rready;
  axi_id_t                          rid;
  beat_t                            rdata;
  logic            [           1:0] rresp;
  logic                             rlast;

  // Write-failure records, as the error unit holds them
  logic            [NumRecords-1:0] rec_valid;
  line_addr_t      [NumRecords-1:0] rec_line;

  nhn_mem_port u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .mrd_req_valid_i   (mrd_req_valid),
      .mrd_req_i         (mrd_req),
      .mrd_req_ready_o   (mrd_req_ready),
      .mrd_beat_valid_o  (mrd_beat_valid),
      .mrd_beat_o        (mrd_beat),
      .mrd_beat_ready_i  (mrd_beat_ready),
      .mrd_done_valid_o  (mrd_done_valid),
      .mrd_done_o        (mrd_done),
      .mwr_req_valid_i   (mwr_req_valid),
      .mwr_req_i         (mwr_req),
      .mwr_req_ready_o   (mwr_req_ready),
      .buf_rd_valid_o    (buf_rd_valid),
      .buf_rd_o          (buf_rd),
      .buf_rd_ready_i    (buf_rd_ready),
      .buf_rd_data_i     (buf_rd_data),
      .mwr_done_valid_o  (mwr_done_valid),
      .mwr_done_o        (mwr_done),
      .md_rd_req_valid_i (md_rd_req_valid),
      .md_rd_req_i       (md_rd_req),
      .md_rd_req_ready_o (md_rd_req_ready),
      .md_rd_beat_valid_o(md_rd_beat_valid),
      .md_rd_beat_o      (md_rd_beat),
      .md_rd_done_valid_o(md_rd_done_valid),
      .md_rd_done_o      (md_rd_done),
      .md_wr_req_valid_i (md_wr_req_valid),
      .md_wr_req_i       (md_wr_req),
      .md_wr_req_ready_o (md_wr_req_ready),
      .md_buf_rd_valid_o (md_buf_rd_valid),
      .md_buf_rd_o       (md_buf_rd),
      .md_buf_rd_data_i  (md_buf_rd_data),
      .md_wr_done_valid_o(md_wr_done_valid),
      .md_wr_done_o      (md_wr_done),
      .m_axi_awvalid_o   (awvalid),
      .m_axi_awready_i   (awready),
      .m_axi_awid_o      (awid),
      .m_axi_awaddr_o    (awaddr),
      .m_axi_awlen_o     (awlen),
      .m_axi_awsize_o    (awsize),
      .m_axi_awburst_o   (awburst),
      .m_axi_wvalid_o    (wvalid),
      .m_axi_wready_i    (wready),
      .m_axi_wdata_o     (wdata),
      .m_axi_wstrb_o     (wstrb),
      .m_axi_wlast_o     (wlast),
      .m_axi_bvalid_i    (bvalid),
      .m_axi_bready_o    (bready),
      .m_axi_bid_i       (bid),
      .m_axi_bresp_i     (bresp),
      .m_axi_arvalid_o   (arvalid),
      .m_axi_arready_i   (arready),
      .m_axi_arid_o      (arid),
      .m_axi_araddr_o    (araddr),
      .m_axi_arlen_o     (arlen),
      .m_axi_arsize_o    (arsize),
      .m_axi_arburst_o   (arburst),
      .m_axi_rvalid_i    (rvalid),
      .m_axi_rready_o    (rready),
      .m_axi_rid_i       (rid),
      .m_axi_rdata_i     (rdata),
      .m_axi_rresp_i     (rresp),
      .m_axi_rlast_i     (rlast),
      .idle_o            (idle)
  );

  nhn_axi_mem_model u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );

  // Reference state
  line_data_t      ref_mem          [  tb_line_t];
  bit              line_busy        [  tb_line_t];
  tb_line_t        trk_pool         [   LinePool];
  tb_line_t        md_pool          [   LinePool];
  op_t             pending          [NumChannels] [$];
  slot_t           trk_slot         [NumTrackers];
  slot_t           md_slot          [ NumMdSlots];
  int unsigned     issue_left       [NumChannels];
  int unsigned     completed        [NumChannels];
  int unsigned     retried;
  int unsigned     double_errors;
  int unsigned     errors;
  string           test_name;

  // Cycle stamps of the latency test
  longint unsigned accept_cycle     [NumChannels];
  longint unsigned done_cycle       [NumChannels];
  longint unsigned r_last_cycle;
  longint unsigned b_cycle;

  // Stimulus settings
  int unsigned     issue_pct        [NumChannels];
  int unsigned     drive_pct;
  int unsigned     beat_ready_pct;
  int unsigned     buf_ready_pct;
  int unsigned     fail_once_pct;
  int unsigned     fail_twice_pct;
  int unsigned     record_clear_pct;
  bit              drive_in_reset;
  bit              check_idle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung test
  initial begin
    cycle = 0;
    wait (cycle == WatchdogCycles);
    fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
  end

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: %s at cycle %0d", msg, cycle);
    $error("%s", msg);
    $finish;
  endfunction

  function automatic bit is_read(int unsigned ch);
    return ch == ChTrkRd || ch == ChMdRd;
  endfunction

  function automatic bit is_md(int unsigned ch);
    return ch == ChMdRd || ch == ChMdWr;
  endfunction

  function automatic line_data_t ref_line(tb_line_t line);
    return ref_mem.exists(line) ? ref_mem[line] : default_line(line);
  endfunction

  function automatic line_data_t model_line(tb_line_t line);
    return u_mem.mem.exists(line) ? u_mem.mem[line] : default_line(line);
  endfunction

  function automatic bit record_hit(tb_line_t line);
    for (int n = 0; n < NumRecords; n++) begin
      if (rec_valid[n] && rec_line[n] == line_addr_t'(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The error unit records a data write that failed twice
  function automatic void add_record(tb_line_t line);
    if (record_hit(line)) return;
    for (int n = 0; n < NumRecords; n++) begin
      if (!rec_valid[n]) begin
        rec_valid[n] = 1'b1;
        rec_line[n]  = line_addr_t'(line);
        return;
      end
    end
  endfunction

  function automatic int unsigned ax_seen(int unsigned ch, tb_line_t line);
    if (is_read(ch)) return u_mem.ar_seen.exists(line) ? u_mem.ar_seen[line] : 0;
    return u_mem.aw_seen.exists(line) ? u_mem.aw_seen[line] : 0;
  endfunction

  // Queue one operation and set its error plan at the memory
  function automatic void queue_op(op_t op);
    if (line_busy.exists(op.line)) fail($sformatf("line %h queued twice", op.line));
    line_busy[op.line] = 1'b1;
    if (is_read(op.ch)) begin
      u_mem.rd_fail_left[op.line]  = op.fails;
      u_mem.rd_fail_beats[op.line] = op.fail_beats;
      u_mem.rd_fail_resp[op.line]  = op.fail_resp;
    end else begin
      u_mem.wr_fail_left[op.line] = op.fails;
      u_mem.wr_fail_resp[op.line] = op.fail_resp;
    end
    pending[op.ch].push_back(op);
  endfunction

  function automatic op_t make_op(int unsigned ch, tb_line_t line, int unsigned fails);
    op_t op;
    op.ch         = ch;
    op.line       = line;
    op.fails      = fails;
    op.fail_beats = 2'b00;
    op.fail_resp  = RespOkay;
    op.data       = random_line();
    return op;
  endfunction

  function automatic int unsigned random_fails();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < fail_twice_pct) return 2;
    if (roll < fail_twice_pct + fail_once_pct) return 1;
    return 0;
  endfunction

  // Start random operations on free lines
  function automatic void generate_ops();
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      if (issue_left[ch] > 0 && pending[ch].size() < 2 && $urandom_range(99) < issue_pct[ch]) begin
        for (int attempt = 0; attempt < 8; attempt++) begin
          tb_line_t line;
          line = is_md(ch) ? md_pool[$urandom_range(LinePool-1)] :
              trk_pool[$urandom_range(LinePool-1)];
          if (!line_busy.exists(line)) begin
            queue_op(make_op(ch, line, random_fails()));
            issue_left[ch]--;
            break;
          end
        end
      end
    end
  endfunction

  // Software clears a record whose line is quiet
  function automatic void clear_records();
    int n;
    if ($urandom_range(999) >= record_clear_pct) return;
    n = $urandom_range(NumRecords - 1);
    if (rec_valid[n] && !line_busy.exists(tb_line_t'(rec_line[n]))) rec_valid[n] = 1'b0;
  endfunction

  function automatic int free_slot(bit md);
    int unsigned count;
    int unsigned start;
    count = md ? NumMdSlots : NumTrackers;
    start = $urandom_range(count - 1);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned s;
      s = (start + k) % count;
      if (md ? !md_slot[s].busy : !trk_slot[s].busy) return s;
    end
    return -1;
  endfunction

  // Claim a slot and return the request for the channel
  function automatic bit take_op(int unsigned ch, output mem_req_t req);
    int    s;
    slot_t entry;
    if (pending[ch].size() == 0 || $urandom_range(99) >= drive_pct) return 1'b0;
    s = free_slot(is_md(ch));
    if (s < 0) return 1'b0;
    entry.busy     = 1'b1;
    entry.accepted = 1'b0;
    entry.op       = pending[ch].pop_front();
    entry.ax_base  = ax_seen(ch, entry.op.line);
    entry.beats    = 0;
    entry.got[0]   = 'x;
    entry.got[1]   = 'x;
    if (is_md(ch)) md_slot[s] = entry;
    else trk_slot[s] = entry;
    req.slot = trk_idx_t'(s);
    req.addr = {entry.op.line, LineOffsetW'(0)};
    return 1'b1;
  endfunction

  // Check a finished operation against the reference
  function automatic void finish_op(int unsigned ch, logic err, int unsigned slot);
    slot_t       entry;
    op_t         op;
    int unsigned tries;
    bit          want_err;
    string       what;
    entry = is_md(ch) ? md_slot[slot] : trk_slot[slot];
    op = entry.op;
    what = $sformatf("channel %0d slot %0d line %h", ch, slot, op.line);
    if (!entry.busy || !entry.accepted || entry.op.ch != ch) begin
      fail($sformatf("done for a slot without an accepted request, %s", what));
    end
    tries = op.fails == 0 ? 1 : 2;
    want_err = op.fails >= 2;
    if (err !== want_err) fail($sformatf("done err %b, expected %b, %s", err, want_err, what));
    if (ax_seen(ch, op.line) - entry.ax_base != tries) begin
      fail($sformatf(
           "%0d AXI transfers, expected %0d, %s", ax_seen(ch, op.line) - entry.ax_base, tries, what
           ));
    end
    if (ch != ChMdWr && entry.beats != 2 * tries) begin
      fail($sformatf("%0d beats moved, expected %0d, %s", entry.beats, 2 * tries, what));
    end
    if (is_read(ch) && !want_err && {entry.got[1], entry.got[0]} !== ref_line(op.line)) begin
      fail($sformatf("read data differs from memory, %s", what));
    end
    if (!is_read(ch) && !want_err) begin
      ref_mem[op.line] = op.data;
      if (model_line(op.line) !== op.data) fail($sformatf("memory not written, %s", what));
    end
    if (ch == ChTrkWr && want_err) add_record(op.line);
    if (op.fails == 1) retried++;
    if (op.fails >= 2) double_errors++;
    completed[ch]++;
    done_cycle[ch] = cycle;
    line_busy.delete(op.line);
    if (is_md(ch)) md_slot[slot].busy = 1'b0;
    else trk_slot[slot].busy = 1'b0;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (trk_slot[s]) if (trk_slot[s].busy && trk_slot[s].accepted) count++;
    foreach (md_slot[s]) if (md_slot[s].busy && md_slot[s].accepted) count++;
    return count;
  endfunction

  function automatic int unsigned queued();
    int unsigned count;
    count = 0;
    foreach (pending[ch]) count += pending[ch].size();
    foreach (trk_slot[s]) if (trk_slot[s].busy) count++;
    foreach (md_slot[s]) if (md_slot[s].busy) count++;
    return count;
  endfunction

  // Drop every operation in flight when reset is asserted. Lines with a write
  // in flight take what the memory holds, since the write may have landed.
  function automatic void flush_in_reset();
    foreach (trk_slot[s]) begin
      if (trk_slot[s].busy && trk_slot[s].op.ch == ChTrkWr) begin
        ref_mem[trk_slot[s].op.line] = model_line(trk_slot[s].op.line);
      end
      trk_slot[s].busy = 1'b0;
    end
    foreach (md_slot[s]) begin
      if (md_slot[s].busy && md_slot[s].op.ch == ChMdWr) begin
        ref_mem[md_slot[s].op.line] = model_line(md_slot[s].op.line);
      end
      md_slot[s].busy = 1'b0;
    end
    foreach (pending[ch]) pending[ch].delete();
    line_busy.delete();
    u_mem.rd_fail_left.delete();
    u_mem.wr_fail_left.delete();
    rec_valid = '0;
  endfunction

  // Requester side, one process so the reference updates in a fixed order
  always @(posedge clk) begin
    mem_req_t req;
    if (!rst_n && !drive_in_reset) begin
      if (mrd_req_ready || mwr_req_ready || md_rd_req_ready || md_wr_req_ready || rready ||
          bready) begin
        fail("a ready output is high in reset");
      end
      if (arvalid || awvalid || wvalid || buf_rd_valid || mrd_beat_valid || md_rd_beat_valid ||
          mrd_done_valid || mwr_done_valid || md_rd_done_valid || md_wr_done_valid) begin
        fail("a valid output is high in reset");
      end
      flush_in_reset();
      mrd_req_valid   <= 1'b0;
      mwr_req_valid   <= 1'b0;
      md_rd_req_valid <= 1'b0;
      md_wr_req_valid <= 1'b0;
      mrd_beat_ready  <= 1'b0;
      buf_rd_ready    <= 1'b0;
    end else begin
      if (!rst_n && (mrd_req_ready || mwr_req_ready || md_rd_req_ready || md_wr_req_ready)) begin
        fail("a request is taken in reset");
      end

      // Read beats and buffer reads
      if (mrd_beat_valid && mrd_beat_ready) begin
        int unsigned s;
        s = mrd_beat.slot;
        if (!trk_slot[s].busy || !trk_slot[s].accepted || trk_slot[s].op.ch != ChTrkRd) begin
          fail($sformatf("read beat for slot %0d without a read", s));
        end
        trk_slot[s].got[mrd_beat.beat] = mrd_beat.data;
        trk_slot[s].beats++;
      end
      if (md_rd_beat_valid) begin
        int unsigned s;
        s = md_rd_beat.slot;
        if (s >= NumMdSlots || !md_slot[s].busy || !md_slot[s].accepted ||
            md_slot[s].op.ch != ChMdRd) begin
          fail($sformatf("metadata beat for slot %0d without a read", s));
        end
        md_slot[s].got[md_rd_beat.beat] = md_rd_beat.data;
        md_slot[s].beats++;
      end
      if (buf_rd_valid && buf_rd_ready) begin
        int unsigned s;
        s = buf_rd.slot;
        if (!trk_slot[s].busy || !trk_slot[s].accepted || trk_slot[s].op.ch != ChTrkWr) begin
          fail($sformatf("buffer read of slot %0d without a write", s));
        end
        buf_rd_data <= trk_slot[s].op.data[buf_rd.beat*BeatW+:BeatW];
        trk_slot[s].beats++;
      end else begin
        buf_rd_data <= random_beat();
      end

      // Metadata write data comes from the MSHR a cycle after its request
      if (md_buf_rd_valid) begin
        int unsigned s;
        s = md_buf_rd.slot;
        if (s >= NumMdSlots || !md_slot[s].busy || !md_slot[s].accepted ||
            md_slot[s].op.ch != ChMdWr) begin
          fail($sformatf("MSHR read of slot %0d without a metadata write", s));
          md_buf_rd_data <= random_beat();
        end else begin
          md_buf_rd_data <= md_slot[s].op.data[md_buf_rd.beat*BeatW+:BeatW];
        end
      end else begin
        md_buf_rd_data <= random_beat();
      end

      // Completions
      if (mrd_done_valid) finish_op(ChTrkRd, mrd_done.err, mrd_done.slot);
      if (mwr_done_valid) finish_op(ChTrkWr, mwr_done.err, mwr_done.slot);
      if (md_rd_done_valid) begin
        if (md_rd_done.slot >= NumMdSlots) fail("metadata read done for a bad slot");
        finish_op(ChMdRd, md_rd_done.err, md_rd_done.slot);
      end
      if (md_wr_done_valid) begin
        if (md_wr_done.slot >= NumMdSlots) fail("metadata write done for a bad slot");
        finish_op(ChMdWr, md_wr_done.err, md_wr_done.slot);
      end

      // Nothing accepted may be outstanding while idle
      if (check_idle && rst_n && idle && outstanding() != 0) begin
        fail($sformatf("idle with %0d operations outstanding", outstanding()));
      end

      // Accepted requests
      if (mrd_req_valid && mrd_req_ready) begin
        trk_slot[mrd_req.slot].accepted = 1'b1;
        accept_cycle[ChTrkRd] = cycle;
      end
      if (mwr_req_valid && mwr_req_ready) begin
        trk_slot[mwr_req.slot].accepted = 1'b1;
        accept_cycle[ChTrkWr] = cycle;
      end
      if (md_rd_req_valid && md_rd_req_ready) begin
        md_slot[md_rd_req.slot].accepted = 1'b1;
        accept_cycle[ChMdRd] = cycle;
      end
      if (md_wr_req_valid && md_wr_req_ready) begin
        md_slot[md_wr_req.slot].accepted = 1'b1;
        accept_cycle[ChMdWr] = cycle;
      end

      if (rst_n) begin
        generate_ops();
        clear_records();
      end

      // Present new requests once the channel is free
      if (!mrd_req_valid || mrd_req_ready) begin
        mrd_req_valid <= take_op(ChTrkRd, req);
        mrd_req       <= req;
      end
      if (!mwr_req_valid || mwr_req_ready) begin
        mwr_req_valid <= take_op(ChTrkWr, req);
        mwr_req       <= req;
      end
      if (!md_rd_req_valid || md_rd_req_ready) begin
        md_rd_req_valid <= take_op(ChMdRd, req);
        md_rd_req       <= req;
      end
      if (!md_wr_req_valid || md_wr_req_ready) begin
        bit taken;
        taken = take_op(ChMdWr, req);
        md_wr_req_valid <= taken;
        md_wr_req       <= req;
      end

      mrd_beat_ready <= $urandom_range(99) < beat_ready_pct;
      buf_rd_ready   <= $urandom_range(99) < buf_ready_pct;
    end
  end

  // Stamp the last read beat and the write response on the bus
  always @(posedge clk) begin
    if (rvalid && rready && rlast) r_last_cycle <= cycle;
    if (bvalid && bready) b_cycle <= cycle;
  end

  // Test phases
  task automatic set_traffic(int unsigned rd_pct, int unsigned wr_pct, int unsigned md_rd_pct,
                             int unsigned md_wr_pct);
    issue_pct[ChTrkRd] = rd_pct;
    issue_pct[ChTrkWr] = wr_pct;
    issue_pct[ChMdRd]  = md_rd_pct;
    issue_pct[ChMdWr]  = md_wr_pct;
  endtask

  task automatic set_memory(int unsigned lat_min, int unsigned lat_max, int unsigned ready_pct,
                            int unsigned valid_pct, bit reorder, bit interleave);
    u_mem.latency_min = lat_min;
    u_mem.latency_max = lat_max;
    u_mem.ready_pct   = ready_pct;
    u_mem.valid_pct   = valid_pct;
    u_mem.reorder     = reorder;
    u_mem.interleave  = interleave;
  endtask

  function automatic int unsigned total_completed();
    return completed[ChTrkRd] + completed[ChTrkWr] + completed[ChMdRd] + completed[ChMdWr];
  endfunction

  task automatic wait_drained(string phase);
    int unsigned waited;
    int unsigned stalled;
    int unsigned last_total;
    waited = 0;
    stalled = 0;
    last_total = total_completed();
    while ((issue_left[ChTrkRd] + issue_left[ChTrkWr] + issue_left[ChMdRd] + issue_left[ChMdWr]
            + queued()) != 0) begin
      @(negedge clk);
      waited++;
      if (waited % 20000 == 0) begin
        $display("[%0d] %s: %0d queued, %0d/%0d/%0d/%0d done", cycle, phase, queued(),
                 completed[ChTrkRd], completed[ChTrkWr], completed[ChMdRd], completed[ChMdWr]);
      end
      stalled = (total_completed() == last_total) ? stalled + 1 : 0;
      last_total = total_completed();
      if (stalled > DrainCycles) begin
        fail($sformatf(
             "%s: no completion for %0d cycles with %0d queued", phase, DrainCycles, queued()));
      end
    end
    waited = 0;
    while (!idle) begin
      @(negedge clk);
      if (++waited > DrainCycles)
        fail($sformatf("%s: port not idle after the last completion", phase));
    end
    $display("[%0d] %s drained: reads %0d, writes %0d, metadata reads %0d, writes %0d", cycle,
             phase, completed[ChTrkRd], completed[ChTrkWr], completed[ChMdRd], completed[ChMdWr]);
  endtask

  // Run one operation alone and wait for its completion
  task automatic run_op(op_t op);
    @(negedge clk);
    queue_op(op);
    while (line_busy.exists(op.line)) @(negedge clk);
  endtask

  task automatic run_random(int unsigned ops, string phase);
    for (int unsigned ch = 0; ch < NumChannels; ch++) issue_left[ch] = ops;
    wait_drained(phase);
  endtask

  task automatic test_random(bit reorder, bit interleave);
    set_memory(1, 48, 70, 75, reorder, interleave);
    set_traffic(60, 40, 30, 20);
    fail_once_pct = 8;
    fail_twice_pct = 4;
    record_clear_pct = 5;
    run_random(1500, "random traffic");
    if (retried == 0 || double_errors == 0) begin
      fail($sformatf(
           "random traffic missed a case: %0d retried, %0d double errors", retried, double_errors));
    end
  endtask

  // Single and double errors, each response code and beat, one at a time
  task automatic test_errors();
    op_t op;
    logic [1:0] beats[3] = '{2'b01, 2'b10, 2'b11};
    set_memory(1, 20, 60, 70, 1'b1, 1'b1);
    fail_once_pct  = 0;
    fail_twice_pct = 0;
    foreach (beats[b]) begin
      for (int i = 0; i < 2; i++) begin
        op = make_op(ChTrkRd, trk_pool[b*2+i], 1);
        op.fail_beats = beats[b];
        op.fail_resp = i == 0 ? RespSlvErr : RespDecErr;
        run_op(op);
        op = make_op(ChMdRd, md_pool[b*2+i], 1);
        op.fail_beats = beats[b];
        op.fail_resp = i == 0 ? RespSlvErr : RespDecErr;
        run_op(op);
      end
    end
    $display("[%0d] single read errors retried and clean", cycle);
    for (int i = 0; i < 4; i++) begin
      op = make_op(ChTrkRd, trk_pool[10+i], 2);
      op.fail_resp = i[0] ? RespSlvErr : RespDecErr;
      run_op(op);
      op = make_op(ChMdRd, md_pool[10+i], 2);
      op.fail_resp = i[0] ? RespSlvErr : RespDecErr;
      run_op(op);
    end
    $display("[%0d] double read errors reported", cycle);
    for (int i = 0; i < 4; i++) begin
      op = make_op(ChTrkWr, trk_pool[20+i], 1);
      op.fail_resp = i[0] ? RespSlvErr : RespDecErr;
      run_op(op);
      op = make_op(ChMdWr, md_pool[20+i], 1);
      op.fail_resp = i[0] ? RespSlvErr : RespDecErr;
      run_op(op);
      op = make_op(ChTrkRd, trk_pool[20+i], 0);
      run_op(op);
    end
    $display("[%0d] single write errors retried and clean", cycle);
    for (int i = 0; i < 4; i++) begin
      op = make_op(ChTrkWr, trk_pool[30+i], 2);
      op.fail_resp = i[0] ? RespSlvErr : RespDecErr;
      run_op(op);
      op = make_op(ChMdWr, md_pool[30+i], 2);
      op.fail_resp = i[0] ? RespSlvErr : RespDecErr;
      run_op(op);
    end
    $display("[%0d] double write errors reported", cycle);

    // Errors on many IDs at once with interleaved beats
    @(negedge clk);
    rec_valid = '0;
    for (int i = 0; i < 24; i++) begin
      queue_op(make_op(ChTrkRd, trk_pool[40+i], i % 3));
      queue_op(make_op(ChMdRd, md_pool[40+i], (i + 1) % 3));
      if (i < 8) begin
        queue_op(make_op(ChTrkWr, trk_pool[64+i], i % 3));
        queue_op(make_op(ChMdWr, md_pool[64+i], (i + 2) % 3));
      end
    end
    wait_drained("concurrent errors");
  endtask

  // A read of a line whose data write failed twice goes to memory and returns
  // the old line, since the request pipeline poisons such reads itself
  task automatic test_wfail();
    tb_line_t    bad;
    line_data_t  old_data;
    int unsigned ar_before;
    set_memory(1, 30, 70, 75, 1'b1, 1'b1);
    fail_once_pct = 0;
    fail_twice_pct = 0;
    bad = trk_pool[0];
    old_data = ref_line(bad);

    run_op(make_op(ChTrkWr, bad, 2));
    if (!record_hit(bad)) fail("failed write left no record");
    $display("[%0d] write to %h failed twice", cycle, bad);

    ar_before = u_mem.ar_cycles.size();
    run_op(make_op(ChTrkRd, bad, 0));
    if (u_mem.ar_cycles.size() != ar_before + 1) fail("read of the failed line did not reach AXI");
    if (ref_line(bad) !== old_data) fail("failed write changed the reference line");
    $display("[%0d] read of the failed line returned memory", cycle);
  endtask

  function automatic void check_back_to_back(string name, longint unsigned stamps[$],
                                             int unsigned first, int unsigned count);
    if (stamps.size() < first + count) begin
      fail($sformatf("%s: %0d transfers, expected %0d", name, stamps.size() - first, count));
    end
    for (int unsigned i = 1; i < count; i++) begin
      if (stamps[first+i] != stamps[first] + i) begin
        fail($sformatf(
             "%s: transfer %0d at cycle %0d, expected %0d",
             name,
             i,
             stamps[first+i],
             stamps[first] + i
             ));
      end
    end
    $display("[%0d] %s: %0d transfers on consecutive cycles from cycle %0d", cycle, name, count,
             stamps[first]);
  endfunction

  // One AR, one W beat and one AW per cycle when IDs and data are ready
  task automatic test_throughput();
    int unsigned ar_first;
    int unsigned w_first;
    int unsigned aw_first;
    set_memory(24, 24, 100, 100, 1'b1, 1'b1);
    drive_pct      = 100;
    beat_ready_pct = 100;
    buf_ready_pct  = 100;
    fail_once_pct  = 0;
    fail_twice_pct = 0;

    // Tracker reads
    @(negedge clk);
    ar_first = u_mem.ar_cycles.size();
    for (int i = 0; i < 32; i++) queue_op(make_op(ChTrkRd, trk_pool[i], 0));
    wait_drained("tracker reads");
    check_back_to_back("AR, tracker reads", u_mem.ar_cycles, ar_first, 32);

    // Tracker and metadata reads together
    @(negedge clk);
    ar_first = u_mem.ar_cycles.size();
    for (int i = 0; i < 16; i++) begin
      queue_op(make_op(ChTrkRd, trk_pool[32+i], 0));
      queue_op(make_op(ChMdRd, md_pool[i], 0));
    end
    wait_drained("mixed reads");
    check_back_to_back("AR, mixed reads", u_mem.ar_cycles, ar_first, 32);

    // Writes, two W beats each
    @(negedge clk);
    w_first  = u_mem.w_cycles.size();
    aw_first = u_mem.aw_cycles.size();
    for (int i = 0; i < 16; i++) begin
      queue_op(make_op(ChTrkWr, trk_pool[48+i], 0));
      if (i < 8) queue_op(make_op(ChMdWr, md_pool[16+i], 0));
    end
    wait_drained("writes");
    check_back_to_back("W, writes", u_mem.w_cycles, w_first, 48);
    if (u_mem.aw_cycles.size() - aw_first != 24) fail("AW count");

    // Reads and writes at once
    @(negedge clk);
    ar_first = u_mem.ar_cycles.size();
    w_first  = u_mem.w_cycles.size();
    for (int i = 0; i < 16; i++) begin
      queue_op(make_op(ChTrkRd, trk_pool[64+i], 0));
      queue_op(make_op(ChTrkWr, trk_pool[i], 0));
    end
    wait_drained("reads with writes");
    check_back_to_back("AR, reads with writes", u_mem.ar_cycles, ar_first, 16);
    check_back_to_back("W, reads with writes", u_mem.w_cycles, w_first, 32);

    if (u_mem.r_stalls != 0) fail($sformatf("R stalled %0d cycles", u_mem.r_stalls));
  endtask

  // Cycles that the port adds to one operation on an idle port: request
  // accepted to done, less the memory's own time from AR to the last R beat
  // or from the last W beat to B
  task automatic test_latency();
    int unsigned channels[4] = '{ChTrkRd, ChMdRd, ChTrkWr, ChMdWr};
    set_memory(LatencyMemory, LatencyMemory, 100, 100, 1'b0, 1'b0);
    drive_pct      = 100;
    beat_ready_pct = 100;
    buf_ready_pct  = 100;
    fail_once_pct  = 0;
    fail_twice_pct = 0;
    repeat (4) @(negedge clk);
    foreach (channels[c]) begin
      int unsigned     ch;
      longint unsigned total;
      longint unsigned bus;
      longint unsigned added;
      longint unsigned worst;
      ch = channels[c];
      worst = 0;
      for (int i = 0; i < 8; i++) begin
        run_op(make_op(ch, is_md(ch) ? md_pool[i] : trk_pool[i], 0));
        total = done_cycle[ch] - accept_cycle[ch];
        bus   = is_read(ch) ? r_last_cycle - u_mem.ar_cycles[$] : b_cycle - u_mem.w_cycles[$];
        added = total - bus;
        if (added > worst) worst = added;
        repeat (3) @(negedge clk);
      end
      $display(
          "[%0d] latency: channel %0d takes %0d cycles with a %0d-cycle memory, %0d added by the port (at most %0d)",
          cycle, ch, total, LatencyMemory, worst, is_read(ch) ? ReadAddedMax : WriteAddedMax);
      if (worst > (is_read(ch) ? ReadAddedMax : WriteAddedMax)) begin
        fail($sformatf("channel %0d: the port adds %0d cycles", ch, worst));
      end
    end
  endtask

  // Reset in mid-traffic, with a request already waiting when it ends
  task automatic test_reset();
    set_memory(1, 40, 70, 75, 1'b1, 1'b1);
    set_traffic(60, 40, 30, 20);
    fail_once_pct = 8;
    fail_twice_pct = 4;
    record_clear_pct = 5;
    for (int round = 0; round < 3; round++) begin
      for (int unsigned ch = 0; ch < NumChannels; ch++) issue_left[ch] = 100000;
      repeat ($urandom_range(3000, 800)) @(negedge clk);
      $display("[%0d] reset asserted with %0d operations queued or in flight", cycle, queued());
      for (int unsigned ch = 0; ch < NumChannels; ch++) issue_left[ch] = 0;
      rst_n = 1'b0;
      repeat ($urandom_range(6, 2)) @(negedge clk);

      // Hold requests on every channel across the end of reset
      drive_in_reset = 1'b1;
      drive_pct = 100;
      queue_op(make_op(ChTrkRd, trk_pool[0], 0));
      queue_op(make_op(ChTrkWr, trk_pool[1], 0));
      queue_op(make_op(ChMdRd, md_pool[0], 0));
      queue_op(make_op(ChMdWr, md_pool[1], 0));
      repeat (2) @(negedge clk);
      if (!(mrd_req_valid && mwr_req_valid && md_rd_req_valid && md_wr_req_valid)) begin
        fail("requests not presented during reset");
      end
      rst_n = 1'b1;
      drive_in_reset = 1'b0;
      drive_pct = 80;
      wait_drained("first requests after reset");
      run_random(300, "traffic after reset");
    end
  endtask

  initial begin
    for (int i = 0; i < LinePool; i++) begin
      bit unique_line;
      do begin
        trk_pool[i] = tb_line_t'({$urandom, $urandom}) & (MdLineBit - 1);
        unique_line = 1'b1;
        for (int k = 0; k < i; k++) if (trk_pool[k] == trk_pool[i]) unique_line = 1'b0;
      end while (!unique_line);
      // Half the metadata lines share their low bits with a data line
      md_pool[i] = MdLineBit | ((i % 2 == 0) ? trk_pool[i] : tb_line_t'($urandom) &
                                (MdLineBit - 1));
    end
    for (int i = 0; i < LinePool; i++) begin
      for (int k = 0; k < i; k++) if (md_pool[k] == md_pool[i]) md_pool[i] ^= 34'h1000;
    end
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      issue_left[ch] = 0;
      completed[ch]  = 0;
      issue_pct[ch]  = 0;
    end
    foreach (trk_slot[s]) trk_slot[s].busy = 1'b0;
    foreach (md_slot[s]) md_slot[s].busy = 1'b0;
    foreach (accept_cycle[ch]) accept_cycle[ch] = 0;
    foreach (done_cycle[ch]) done_cycle[ch] = 0;
    r_last_cycle     = 0;
    b_cycle          = 0;
    rec_valid        = '0;
    rec_line         = '0;
    retried          = 0;
    double_errors    = 0;
    errors           = 0;
    drive_pct        = 80;
    beat_ready_pct   = 70;
    buf_ready_pct    = 70;
    fail_once_pct    = 0;
    fail_twice_pct   = 0;
    record_clear_pct = 0;
    drive_in_reset   = 1'b0;
    check_idle       = 1'b1;
    mrd_req_valid    = 1'b0;
    mwr_req_valid    = 1'b0;
    md_rd_req_valid  = 1'b0;
    md_wr_req_valid  = 1'b0;
    mrd_req          = '0;
    mwr_req          = '0;
    md_rd_req        = '0;
    md_wr_req        = '0;
    mrd_beat_ready   = 1'b0;
    buf_rd_ready     = 1'b0;
    buf_rd_data      = '0;
    md_buf_rd_data   = '0;
    rst_n            = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("[%0d] memory port test %s", cycle, test_name);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": test_random(1'b1, 1'b1);
      "inorder": test_random(1'b0, 1'b0);
      "errors": test_errors();
      "wfail": test_wfail();
      "throughput": test_throughput();
      "reset": test_reset();
      "latency": test_latency();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (u_mem.errors != 0) fail("memory model found protocol errors");
    $display("[%0d] %0d retried, %0d double errors", cycle, retried, double_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
