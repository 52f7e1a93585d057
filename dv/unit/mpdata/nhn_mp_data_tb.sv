// Memory protection data path unit testbench

module nhn_mp_data_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_tb_pkg::*;

  localparam longint unsigned WatchdogCycles = 400000;

  // The real serializer re-encrypts a page through its sequencer and the
  // data path when a write overflows, and the write then completes. The
  // serializer stand-in refuses it instead.
`ifdef MPDATA_REAL_SER
  localparam bit RealSeq = 1'b1;
`else
  localparam bit RealSeq = 1'b0;
`endif
  localparam int unsigned MaxErrors = 20;

  // Regions of the tests
  localparam region_t RegPlain = 6'd0;
  localparam region_t RegEncrypt = 6'd1;
  localparam region_t RegIntegrity = 6'd2;
  localparam region_t RegInit = 6'd3;
  localparam region_t RegLocked = 6'd4;
  localparam region_t RegPlain2 = 6'd5;
  localparam region_t RegLate = 6'd6;

  typedef struct {
    mem_done_t  done;
    line_data_t data;
    logic [1:0] beats;
  } result_t;

  logic                             clk;
  logic                             rst_n;
  longint unsigned                  cycle;
  int unsigned                      errors;
  string                            test_name;

  // Tracker side
  logic                             mrd_req_valid;
  trk_rd_req_t                      mrd_req;
  logic                             mrd_req_ready;
  logic                             mrd_beat_valid;
  mem_rd_beat_t                     mrd_beat;
  logic                             mrd_beat_ready;
  logic                             mrd_done_valid;
  mem_done_t                        mrd_done;
  logic                             mwr_req_valid;
  mem_req_t                         mwr_req;
  logic                             mwr_req_ready;
  logic                             mwr_done_valid;
  mem_done_t                        mwr_done;
  logic                             buf_rd_valid;
  buf_rd_req_t                      buf_rd;
  logic                             buf_rd_ready;
  beat_t                            buf_rd_data;

  // Memory port side
  logic                             mem_rd_req_valid;
  mem_req_t                         mem_rd_req;
  logic                             mem_rd_req_ready;
  logic                             mem_beat_valid;
  mem_rd_beat_t                     mem_beat;
  logic                             mem_beat_ready;
  logic                             mem_rd_done_valid;
  mem_done_t                        mem_rd_done;
  logic                             mem_wr_req_valid;
  mem_req_t                         mem_wr_req;
  logic                             mem_wr_req_ready;
  logic                             mem_buf_valid;
  buf_rd_req_t                      mem_buf;
  logic                             mem_buf_ready;
  beat_t                            mem_buf_data;
  logic                             mem_wr_done_valid;
  mem_done_t                        mem_wr_done;

  // Counter serializer side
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

  // Crypto client
  logic                             cry_valid;
  cry_client_req_t                  cry_req;
  logic                             cry_ready;
  logic                             cry_rsp_valid;
  cry_client_rsp_t                  cry_rsp;

  // Sequencer side, from the stand-in or from the serializer's sequencer
  logic                             sb_reenc_valid;
  reenc_req_t                       sb_reenc_req;
  logic                             sb_lock_valid;
  page_addr_t                       sb_lock_page;
  logic                             ser_reenc_valid;
  reenc_req_t                       ser_reenc_req;
  logic                             ser_lock_valid;
  logic                             wr_op_done_valid;
  mp_tag_t                          wr_op_done_tag;
  page_addr_t                       ser_lock_page;
  logic                             seq_avail;
  trk_idx_t                         seq_idx;
  logic                             seq_take;
  logic                             seq_active;
  trk_mask_t                        seq_release;
  logic                             mark_valid;
  line_mark_t                       mark;
  logic                             mark_done;
  bit                               seq_held               [NumTrackers];
  logic                             reenc_req_valid;
  reenc_req_t                       reenc_req;
  logic                             reenc_req_ready;
  logic                             reenc_done_valid;
  reenc_done_t                      reenc_done;
  logic                             lock_page_valid;
  page_addr_t                       lock_page;
  logic                             lock_page_busy;

  // Region state and status
  region_mode_e    [NumRegions-1:0] region_mode;
  region_mask_t                     region_init;
  region_mask_t                     region_locked;
  logic                             err_valid;
  err_report_t                      err;
  region_mask_t                     region_busy;
  logic                             idle;

  // Knobs of the stand-ins, in percent or cycles
  int unsigned                      mem_latency = 60;
  int unsigned                      mem_jitter = 8;
  int unsigned                      mem_write_latency = 40;
  int unsigned                      p_mem_req_ready = 80;
  int unsigned                      p_mem_buf_issue = 80;
  int unsigned                      p_beat_ready = 80;
  int unsigned                      p_buf_ready = 80;
  int unsigned                      p_ctr_ready = 80;
  int unsigned                      p_mac_ready = 80;
  int unsigned                      p_cry_ready = 80;
  int unsigned                      cry_jitter = 3;
  int unsigned                      ctr_latency_min = 2;
  int unsigned                      ctr_latency_max = 10;
  bit                               check_passthrough = 0;
  bit                               beat_interleave = 1;
  bit                               mem_ready_in_reset = 0;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic axi_addr_t addr_of(line_addr_t line);
    return line_axi_addr(line);
  endfunction

  function automatic line_addr_t line_of(axi_addr_t addr);
    return addr[PhysAddrW-1:LineOffsetW];
  endfunction

  function automatic bit region_plain(region_t region);
    return region_mode[region] == ModePlain && !region_init[region] && !region_locked[region];
  endfunction

  function automatic bit region_blocked(region_t region);
    return region_init[region] || region_locked[region];
  endfunction

  // Clock, reset and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  nhn_mp_data dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .mrd_req_valid_i     (mrd_req_valid),
      .mrd_req_i           (mrd_req),
      .mrd_req_ready_o     (mrd_req_ready),
      .mrd_beat_valid_o    (mrd_beat_valid),
      .mrd_beat_o          (mrd_beat),
      .mrd_beat_ready_i    (mrd_beat_ready),
      .mrd_done_valid_o    (mrd_done_valid),
      .mrd_done_o          (mrd_done),
      .mwr_req_valid_i     (mwr_req_valid),
      .mwr_req_i           (mwr_req),
      .mwr_req_ready_o     (mwr_req_ready),
      .mwr_done_valid_o    (mwr_done_valid),
      .mwr_done_o          (mwr_done),
      .wr_op_done_valid_o  (wr_op_done_valid),
      .wr_op_done_tag_o    (wr_op_done_tag),
      .buf_rd_valid_o      (buf_rd_valid),
      .buf_rd_o            (buf_rd),
      .buf_rd_ready_i      (buf_rd_ready),
      .buf_rd_data_i       (buf_rd_data),
      .mem_mrd_req_valid_o (mem_rd_req_valid),
      .mem_mrd_req_o       (mem_rd_req),
      .mem_mrd_req_ready_i (mem_rd_req_ready),
      .mem_mrd_beat_valid_i(mem_beat_valid),
      .mem_mrd_beat_i      (mem_beat),
      .mem_mrd_beat_ready_o(mem_beat_ready),
      .mem_mrd_done_valid_i(mem_rd_done_valid),
      .mem_mrd_done_i      (mem_rd_done),
      .mem_mwr_req_valid_o (mem_wr_req_valid),
      .mem_mwr_req_o       (mem_wr_req),
      .mem_mwr_req_ready_i (mem_wr_req_ready),
      .mem_buf_rd_valid_i  (mem_buf_valid),
      .mem_buf_rd_i        (mem_buf),
      .mem_buf_rd_ready_o  (mem_buf_ready),
      .mem_buf_rd_data_o   (mem_buf_data),
      .mem_mwr_done_valid_i(mem_wr_done_valid),
      .mem_mwr_done_i      (mem_wr_done),
      .ctr_req_valid_o     (ctr_req_valid),
      .ctr_req_o           (ctr_req),
      .ctr_req_ready_i     (ctr_req_ready),
      .ctr_rsp_valid_i     (ctr_rsp_valid),
      .ctr_rsp_i           (ctr_rsp),
      .mac_req_valid_o     (mac_req_valid),
      .mac_req_o           (mac_req),
      .mac_req_ready_i     (mac_req_ready),
      .mac_rsp_valid_i     (mac_rsp_valid),
      .mac_rsp_i           (mac_rsp),
      .cry_valid_o         (cry_valid),
      .cry_o               (cry_req),
      .cry_ready_i         (cry_ready),
      .cry_rsp_valid_i     (cry_rsp_valid),
      .cry_rsp_i           (cry_rsp),
      .reenc_req_valid_i   (reenc_req_valid),
      .reenc_req_i         (reenc_req),
      .reenc_req_ready_o   (reenc_req_ready),
      .reenc_done_valid_o  (reenc_done_valid),
      .reenc_done_o        (reenc_done),
      .lock_page_valid_i   (lock_page_valid),
      .lock_page_i         (lock_page),
      .lock_page_busy_o    (lock_page_busy),
      .mark_valid_i        (mark_valid),
      .mark_i              (mark),
      .region_mode_i       (region_mode),
      .region_init_i       (region_init),
      .region_locked_i     (region_locked),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .region_busy_o       (region_busy),
      .idle_o              (idle)
  );

  // ---------------------------------------------------------------------------
  // Memory port stand-in: sparse memory, read latency with interleaved beats,
  // buffer reads for writes, error injection

  typedef struct {
    trk_idx_t        slot;
    line_addr_t      line;
    longint unsigned due;
    int unsigned     sent;
    bit              err;
    bit              wfail;
    line_data_t      data;
  } rd_job_t;

  typedef struct {
    mem_done_t       done;
    longint unsigned due;
  } done_job_t;

  typedef struct {
    trk_idx_t   slot;
    line_addr_t line;
  } wr_cmd_t;

  typedef struct {
    wr_cmd_t         cmd;
    line_data_t      data;
    bit              err;
    longint unsigned due;
  } wr_job_t;

  // A write whose beats have been asked for, in the order asked
  typedef struct {
    wr_cmd_t    cmd;
    line_data_t data;
    logic [1:0] have;
  } wr_fill_t;

  line_data_t  mem          [line_addr_t];
  int unsigned mem_reads    [line_addr_t];
  int unsigned mem_writes   [line_addr_t];
  int unsigned inject_rd_err[line_addr_t];
  int unsigned inject_wr_err[line_addr_t];
  bit          inject_wfail [line_addr_t];
  rd_job_t     rd_jobs      [int];
  int          rd_next_id;
  int          beat_job;
  done_job_t   rd_dones     [          $];
  wr_cmd_t     wr_cmds      [          $];
  wr_fill_t    wr_fill      [          $];
  int unsigned wr_asked;
  bit          wr_land;
  bit          wr_land_beat;
  wr_job_t     wr_jobs      [          $];
  done_job_t   wr_dones     [          $];
  int unsigned mem_rd_count;
  int unsigned mem_wr_count;

  function automatic line_data_t mem_get(line_addr_t line);
    if (!mem.exists(line)) mem[line] = init_line(line);
    return mem[line];
  endfunction

  // Pop the earliest due done event, one per cycle
  function automatic bit pop_due(ref done_job_t jobs[$], output mem_done_t done);
    int best;
    best = -1;
    foreach (jobs[i]) begin
      if (jobs[i].due <= cycle && (best < 0 || jobs[i].due < jobs[best].due)) best = i;
    end
    if (best < 0) return 0;
    done = jobs[best].done;
    jobs.delete(best);
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_rd_req_ready  <= mem_ready_in_reset;
      mem_beat_valid    <= 1'b0;
      mem_beat          <= '0;
      mem_rd_done_valid <= 1'b0;
      mem_rd_done       <= '0;
      rd_jobs.delete();
      rd_dones.delete();
      beat_job = -1;
    end else begin
      // Accept a read
      if (mem_rd_req_valid && mem_rd_req_ready) begin
        rd_job_t job;
        job.slot = mem_rd_req.slot;
        job.line = line_of(mem_rd_req.addr);
        if (mem_rd_req.addr[LineOffsetW-1:0] != '0 || mem_rd_req.addr[AxiAddrW-1:PhysAddrW] != '0)
          fail($sformatf("memory read address %h outside the data lines", mem_rd_req.addr));
        job.due   = cycle + mem_latency + $urandom_range(mem_jitter);
        job.sent  = 0;
        job.err   = 1'b0;
        job.wfail = 1'b0;
        job.data  = mem_get(job.line);
        if (inject_wfail.exists(job.line) && inject_wfail[job.line]) begin
          job.wfail = 1'b1;
          job.due   = cycle + 2;
        end else if (inject_rd_err.exists(job.line) && inject_rd_err[job.line] != 0) begin
          // The memory port retries a failed read once and fails it on a
          // second error
          inject_rd_err[job.line]--;
          job.due = job.due + mem_latency;
          if (inject_rd_err[job.line] != 0) begin
            inject_rd_err[job.line]--;
            job.err  = 1'b1;
            job.data = random_line();
          end
        end
        if (mem_reads.exists(job.line)) mem_reads[job.line]++;
        else mem_reads[job.line] = 1;
        mem_rd_count++;
        if (job.wfail) begin
          rd_dones.push_back('{done: '{slot: job.slot, err: 1'b1, wfail: 1'b1, mp_fail: 1'b0},
                             due: job.due});
        end else begin
          rd_jobs[rd_next_id] = job;
          rd_next_id++;
        end
      end
      mem_rd_req_ready <= chance(p_mem_req_ready);

      // Present beats one at a time, interleaved over the reads that are due
      if (mem_beat_valid && mem_beat_ready) begin
        rd_jobs[beat_job].sent++;
        if (rd_jobs[beat_job].sent == 2) begin
          rd_dones.push_back('{
                             done: '{
                                 slot: rd_jobs[beat_job].slot,
                                 err: rd_jobs[beat_job].err,
                                 wfail: 1'b0,
                                 mp_fail: 1'b0
                             },
                             due: cycle + 1 + $urandom_range(2)});
          rd_jobs.delete(beat_job);
        end
        beat_job = -1;
      end
      if (beat_job < 0) begin
        int ready_ids[$];
        ready_ids.delete();
        foreach (rd_jobs[j]) begin
          if (rd_jobs[j].due <= cycle) ready_ids.push_back(j);
        end
        if (ready_ids.size() != 0) begin
          rd_job_t job;
          beat_job = ready_ids[$urandom_range(ready_ids.size()-1)];
          // Without interleaving, finish a started line first, then the oldest
          if (!beat_interleave) begin
            foreach (ready_ids[k]) begin
              if (rd_jobs[ready_ids[k]].sent > rd_jobs[beat_job].sent ||
                  (rd_jobs[ready_ids[k]].sent == rd_jobs[beat_job].sent &&
                   rd_jobs[ready_ids[k]].due < rd_jobs[beat_job].due))
                beat_job = ready_ids[k];
            end
          end
          job = rd_jobs[beat_job];
          mem_beat_valid <= 1'b1;
          mem_beat <= '{
              slot: job.slot,
              beat: job.sent[0],
              data: job.data[job.sent*BeatW+:BeatW]
          };
        end else begin
          mem_beat_valid <= 1'b0;
        end
      end

      // Done events, valid for one cycle each
      begin
        mem_done_t done;
        if (pop_due(rd_dones, done)) begin
          mem_rd_done_valid <= 1'b1;
          mem_rd_done       <= done;
        end else begin
          mem_rd_done_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_wr_req_ready  <= 1'b0;
      mem_buf_valid     <= 1'b0;
      mem_buf           <= '0;
      mem_wr_done_valid <= 1'b0;
      mem_wr_done       <= '0;
      wr_cmds.delete();
      wr_jobs.delete();
      wr_dones.delete();
      wr_fill.delete();
      wr_asked = 0;
      wr_land  = 0;
    end else begin
      // Accept a write
      if (mem_wr_req_valid && mem_wr_req_ready) begin
        if (mem_wr_req.addr[LineOffsetW-1:0] != '0 || mem_wr_req.addr[AxiAddrW-1:PhysAddrW] != '0)
          fail($sformatf("memory write address %h outside the data lines", mem_wr_req.addr));
        wr_cmds.push_back('{slot: mem_wr_req.slot, line: line_of(mem_wr_req.addr)});
        mem_wr_count++;
      end
      mem_wr_req_ready <= chance(p_mem_req_ready) && wr_cmds.size() < 4;

      // Take the beat read in the last cycle. Beats come back in the order
      // asked, so a beat belongs to the oldest write still without it.
      if (wr_land) begin
        wr_land = 0;
        foreach (wr_fill[i]) begin
          if (!wr_fill[i].have[wr_land_beat]) begin
            wr_fill[i].data[wr_land_beat*BeatW+:BeatW] = mem_buf_data;
            wr_fill[i].have[wr_land_beat] = 1'b1;
            break;
          end
        end
      end
      while (wr_fill.size() != 0 && wr_fill[0].have == 2'b11) begin
        wr_job_t  job;
        wr_fill_t done_fill;
        done_fill = wr_fill.pop_front();
        job.cmd   = done_fill.cmd;
        job.data  = done_fill.data;
        job.err   = 1'b0;
        job.due   = cycle + mem_write_latency + $urandom_range(mem_jitter);
        // A failed write is retried once with the same data
        if (inject_wr_err.exists(job.cmd.line) && inject_wr_err[job.cmd.line] != 0) begin
          inject_wr_err[job.cmd.line]--;
          job.due = job.due + mem_write_latency;
          if (inject_wr_err[job.cmd.line] != 0) begin
            inject_wr_err[job.cmd.line]--;
            job.err = 1'b1;
          end
        end
        wr_jobs.push_back(job);
      end

      // Read the beats of the queued writes through the buffer port, one
      // request per cycle
      if (mem_buf_valid && mem_buf_ready) begin
        wr_land      = 1;
        wr_land_beat = mem_buf.beat;
        if (mem_buf.beat == 1'b0) begin
          wr_fill.push_back('{cmd: wr_cmds[0], data: '0, have: 2'b00});
          wr_asked = 1;
        end else begin
          void'(wr_cmds.pop_front());
          wr_asked = 0;
        end
      end
      if (mem_buf_valid && !mem_buf_ready) begin
        // Hold the request until taken
      end else if (wr_cmds.size() != 0 && chance(p_mem_buf_issue)) begin
        mem_buf_valid <= 1'b1;
        mem_buf       <= '{slot: wr_cmds[0].slot, beat: wr_asked[0]};
      end else begin
        mem_buf_valid <= 1'b0;
      end

      // Complete writes after the response latency
      for (int i = 0; i < wr_jobs.size(); i++) begin
        if (wr_jobs[i].due <= cycle) begin
          if (!wr_jobs[i].err) begin
            mem[wr_jobs[i].cmd.line] = wr_jobs[i].data;
            if (mem_writes.exists(wr_jobs[i].cmd.line)) mem_writes[wr_jobs[i].cmd.line]++;
            else mem_writes[wr_jobs[i].cmd.line] = 1;
          end
          wr_dones.push_back('{
                             done: '{
                                 slot: wr_jobs[i].cmd.slot,
                                 err: wr_jobs[i].err,
                                 wfail: 1'b0,
                                 mp_fail: 1'b0
                             },
                             due: cycle});
          wr_jobs.delete(i);
          break;
        end
      end
      begin
        mem_done_t done;
        if (pop_due(wr_dones, done)) begin
          mem_wr_done_valid <= 1'b1;
          mem_wr_done       <= done;
        end else begin
          mem_wr_done_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter serializer side

  epoch_t      [NumRegions-1:0] epoch;
  ctr_req_t                     ctr_expect       [$];
  bit                           ctr_hold = 0;
  int unsigned                  ctr_parked_total;
  page_addr_t                   ctr_hold_page;
  int unsigned                  ctr_reads;
  int unsigned                  ctr_incrs;
  int unsigned                  mac_reads;
  int unsigned                  mac_writes;

  // Check and count what the data path asks of the serializer
  always @(posedge clk) begin
    if (rst_n && ctr_req_valid && ctr_req_ready) begin
      line_addr_t line;
      line = ctr_req.line;
      if (region_plain(line_region(line)) || region_blocked(line_region(line)))
        fail($sformatf("counter request for line %h of a plaintext or blocked region", line));
      if (ctr_expect.size() == 0) begin
        fail($sformatf("counter request for line %h that no tracker request asked for", line));
      end else begin
        ctr_req_t want;
        want = ctr_expect.pop_front();
        if (want.line != line || want.op != ctr_req.op || want.keyid != ctr_req.keyid)
          fail($sformatf("counter request %p out of order, expected %p", ctr_req, want));
      end
      if (ctr_req.op == CtrRead) ctr_reads++;
      else ctr_incrs++;
    end
    if (rst_n && mac_req_valid && mac_req_ready) begin
      if (region_mode[line_region(mac_req.line)] != ModeIntegrity)
        fail($sformatf("data MAC request for line %h outside an integrity region", mac_req.line));
      if (mac_req.op == MacRead) mac_reads++;
      else mac_writes++;
    end
  end

`ifdef MPDATA_REAL_SER
  // ---------------------------------------------------------------------------
  // Counter serializer with a metadata model behind it

  logic    md_req_valid;
  md_req_t md_req;
  logic    md_req_ready;
  logic    md_rsp_valid;
  md_rsp_t md_rsp;
  logic    ser_idle;

  nhn_ctr_ser u_ser (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctr_req_valid_i(ctr_req_valid),
      .ctr_req_i      (ctr_req),
      .ctr_req_ready_o(ctr_req_ready),
      .ctr_rsp_valid_o(ctr_rsp_valid),
      .ctr_rsp_o      (ctr_rsp),
      .mac_req_valid_i(mac_req_valid),
      .mac_req_i      (mac_req),
      .mac_req_ready_o(mac_req_ready),
      .mac_rsp_valid_o(mac_rsp_valid),
      .mac_rsp_o      (mac_rsp),
      .epoch_i        (epoch),
      .md_req_valid_o (md_req_valid),
      .md_req_o       (md_req),
      .md_req_ready_i (md_req_ready),
      .md_rsp_valid_i (md_rsp_valid),
      .md_rsp_i       (md_rsp),

      .page_lock_valid_o (ser_lock_valid),
      .page_lock_page_o  (ser_lock_page),
      .seq_avail_i       (seq_avail),
      .seq_idx_i         (seq_idx),
      .seq_take_o        (seq_take),
      .seq_release_o     (seq_release),
      .seq_active_o      (seq_active),
      .lock_page_busy_i  (lock_page_busy),
      .reenc_req_valid_o (ser_reenc_valid),
      .reenc_req_o       (ser_reenc_req),
      .reenc_req_ready_i (reenc_req_ready),
      .reenc_done_valid_i(reenc_done_valid && seq_held[reenc_done.slot]),
      .reenc_done_i      (reenc_done),
      .write_done_valid_i(wr_op_done_valid),
      .write_done_tag_i  (wr_op_done_tag),
      .mark_valid_o      (mark_valid),
      .mark_o            (mark),
      .mark_ready_i      (1'b1),
      .mark_done_i       (mark_done),
      .reenc_event_o     (),
      .idle_o            (ser_idle)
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

  // Counter and MAC state lives in the metadata model
  function automatic major_t major_of(line_addr_t line);
    md_line_t   leaf_line;
    line_data_t leaf;
    leaf_line = md_leaf_line(line_page(line));
    if (!u_md.lines.exists(leaf_line)) begin
      leaf = '0;
      leaf[MajorW-1:0] = {$urandom(), $urandom()};
      u_md.lines[leaf_line] = leaf;
    end
    return leaf_major(u_md.lines[leaf_line]);
  endfunction

  function automatic minor_t minor_of(line_addr_t line);
    void'(major_of(line));
    return leaf_minor(u_md.lines[md_leaf_line(line_page(line))], line_in_page(line));
  endfunction

  function automatic void set_minor(line_addr_t line, minor_t value);
    line_data_t leaf;
    void'(major_of(line));
    leaf = u_md.lines[md_leaf_line(line_page(line))];
    leaf[MajorW+MinorW*line_in_page(line)+:MinorW] = value;
    u_md.lines[md_leaf_line(line_page(line))] = leaf;
  endfunction

  function automatic mac_t mac_of(line_addr_t line);
    return mac_word(u_md.get(md_dmac_line(line)), line[MdWordW-1:0]);
  endfunction

  function automatic void set_mac(line_addr_t line, mac_t value);
    line_data_t data;
    data = u_md.get(md_dmac_line(line));
    data[MacW*line[MdWordW-1:0]+:MacW] = value;
    u_md.lines[md_dmac_line(line)] = data;
  endfunction

  // A failure covers the whole leaf or MAC line
  function automatic void set_ctr_fail(line_addr_t line, bit value);
    u_md.fail_line[md_leaf_line(line_page(line))] = value;
  endfunction

  function automatic void set_mac_fail(line_addr_t line, bit value);
    u_md.fail_line[md_dmac_line(line)] = value;
  endfunction

  function automatic bit ser_drained();
    return ser_idle && u_md.jobs.size() == 0;
  endfunction

  function automatic void set_major(line_addr_t line, major_t value);
    line_data_t leaf;
    void'(major_of(line));
    leaf = u_md.lines[md_leaf_line(line_page(line))];
    leaf[MajorW-1:0] = value;
    u_md.lines[md_leaf_line(line_page(line))] = leaf;
  endfunction

  // The real serializer is never held by this testbench, so wait for all of
  // its answers
  function automatic bit ctr_pending_on(page_addr_t page);
    return !ser_drained();
  endfunction

  // The writer's key ID is recorded in the page's key ID line
  function automatic void check_owner(line_addr_t line, keyid_t keyid);
    if (kid_keyid(u_md.get(md_kid_line(line_page(line))), line_in_page(line)) != keyid)
      fail($sformatf("key ID line does not name %0d as the writer of %h", keyid, line));
  endfunction
`else
  assign ser_reenc_valid = 1'b0;
  assign ser_reenc_req   = '0;
  assign ser_lock_valid  = 1'b0;
  assign ser_lock_page   = '0;
  assign seq_avail       = 1'b0;
  assign seq_idx         = '0;
  assign mark_done       = 1'b0;

  // Poison marks and MAC checks of the sequencer, raised by the tests
  bit         mark_req = 0;
  line_mark_t mark_req_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_valid <= 1'b0;
      mark       <= '0;
    end else begin
      mark_valid <= mark_req;
      mark       <= mark_req_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter serializer stand-in: counters and data MACs per line

  typedef struct {
    ctr_rsp_t        rsp;
    line_addr_t      line;
    longint unsigned due;
  } ctr_job_t;

  typedef struct {
    mac_rsp_t        rsp;
    longint unsigned due;
  } mac_job_t;

  minor_t   minor          [line_addr_t];
  major_t   major          [page_addr_t];
  keyid_t   owner_kid      [line_addr_t];
  mac_t     mac_store      [line_addr_t];
  bit       inject_ctr_fail[line_addr_t];
  bit       inject_mac_fail[line_addr_t];
  bit       lock_at_mac    [line_addr_t];
  ctr_job_t ctr_jobs       [          $];
  mac_job_t mac_jobs       [          $];
  ctr_req_t ctr_parked     [          $];

  // Answer a counter request from the current counters
  function automatic void ctr_answer(ctr_req_t req);
    ctr_job_t   job;
    line_addr_t line;
    line = req.line;
    job.rsp = '0;
    job.rsp.tag = req.tag;
    job.line = line;
    if (inject_ctr_fail.exists(line) && inject_ctr_fail[line]) begin
      job.rsp.fail = 1'b1;
    end else if (req.op == CtrRead) begin
      job.rsp.ctr  = ctr_of(line);
      job.rsp.zero = minor_of(line) == '0;
    end else if (minor_of(line) == MinorMax) begin
      job.rsp.overflow = 1'b1;
    end else begin
      minor[line] = minor_of(line) + 1'b1;
      owner_kid[line] = req.keyid;
      job.rsp.ctr = ctr_of(line);
    end
    job.due = cycle + $urandom_range(ctr_latency_max, ctr_latency_min);
    ctr_jobs.push_back(job);
  endfunction

  function automatic bit ctr_pending_on(page_addr_t page);
    foreach (ctr_jobs[i]) begin
      if (line_page(ctr_jobs[i].line) == page) return 1;
    end
    return 0;
  endfunction

  function automatic minor_t minor_of(line_addr_t line);
    return minor.exists(line) ? minor[line] : '0;
  endfunction

  function automatic void set_minor(line_addr_t line, minor_t value);
    minor[line] = value;
  endfunction

  function automatic major_t major_of(line_addr_t line);
    page_addr_t page;
    page = line_page(line);
    if (!major.exists(page)) major[page] = {$urandom(), $urandom()};
    return major[page];
  endfunction

  function automatic mac_t mac_of(line_addr_t line);
    return mac_store.exists(line) ? mac_store[line] : 64'h0BAD_0BAD_0BAD_0BAD;
  endfunction

  function automatic void set_mac(line_addr_t line, mac_t value);
    mac_store[line] = value;
  endfunction

  function automatic void set_ctr_fail(line_addr_t line, bit value);
    inject_ctr_fail[line] = value;
  endfunction

  function automatic void set_mac_fail(line_addr_t line, bit value);
    inject_mac_fail[line] = value;
  endfunction

  function automatic bit ser_drained();
    return ctr_jobs.size() == 0 && mac_jobs.size() == 0 && ctr_parked.size() == 0;
  endfunction

  function automatic void set_major(line_addr_t line, major_t value);
    major[line_page(line)] = value;
  endfunction

  function automatic void check_owner(line_addr_t line, keyid_t keyid);
    if (owner_kid[line] != keyid)
      fail($sformatf("serializer did not get %0d as the writer of %h", keyid, line));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ctr_req_ready <= 1'b0;
      ctr_rsp_valid <= 1'b0;
      ctr_rsp       <= '0;
      mac_req_ready <= 1'b0;
      mac_rsp_valid <= 1'b0;
      mac_rsp       <= '0;
      ctr_jobs.delete();
      mac_jobs.delete();
      ctr_parked.delete();
    end else begin
      // Counter requests, answered out of order after a random latency.
      // Those of a held page wait, in order, until it is released, as behind
      // the serializer's held increment.
      if (ctr_req_valid && ctr_req_ready) begin
        if (ctr_hold && line_page(ctr_req.line) == ctr_hold_page) begin
          ctr_parked.push_back(ctr_req);
          ctr_parked_total++;
        end else begin
          ctr_answer(ctr_req);
        end
      end
      if (!ctr_hold && ctr_parked.size() != 0) ctr_answer(ctr_parked.pop_front());
      ctr_req_ready <= chance(p_ctr_ready);
      begin
        int best;
        best = -1;
        foreach (ctr_jobs[i]) begin
          if (ctr_jobs[i].due <= cycle && (best < 0 || ctr_jobs[i].due < ctr_jobs[best].due))
            best = i;
        end
        if (best >= 0) begin
          ctr_rsp_valid <= 1'b1;
          ctr_rsp       <= ctr_jobs[best].rsp;
          ctr_jobs.delete(best);
        end else begin
          ctr_rsp_valid <= 1'b0;
        end
      end

      // Data MAC requests
      if (mac_req_valid && mac_req_ready) begin
        mac_job_t   job;
        line_addr_t line;
        line = mac_req.line;
        job.rsp = '0;
        job.rsp.tag = mac_req.tag;
        // Lock the region as the MAC write arrives, ahead of its answer
        if (mac_req.op == MacWrite && lock_at_mac.exists(line)) begin
          region_locked[line_region(line)] = 1'b1;
        end
        if (inject_mac_fail.exists(line) && inject_mac_fail[line]) begin
          job.rsp.fail = 1'b1;
        end else if (mac_req.op == MacRead) begin
          job.rsp.mac = mac_of(line);
        end else begin
          mac_store[line] = mac_req.mac;
        end
        job.due = cycle + $urandom_range(ctr_latency_max, ctr_latency_min);
        mac_jobs.push_back(job);
      end
      mac_req_ready <= chance(p_mac_ready);
      begin
        int best;
        best = -1;
        foreach (mac_jobs[i]) begin
          if (mac_jobs[i].due <= cycle && (best < 0 || mac_jobs[i].due < mac_jobs[best].due))
            best = i;
        end
        if (best >= 0) begin
          mac_rsp_valid <= 1'b1;
          mac_rsp       <= mac_jobs[best].rsp;
          mac_jobs.delete(best);
        end else begin
          mac_rsp_valid <= 1'b0;
        end
      end
    end
  end
`endif

  function automatic cry_ctr_t ctr_of(line_addr_t line);
    return data_ctr(epoch[line_region(line)], major_of(line), minor_of(line));
  endfunction

  function automatic line_addr_t page_line(line_addr_t any_line, int unsigned index);
    return {line_page(any_line), page_line_t'(index)};
  endfunction

  // End of a page re-encryption: the major counter rises and every minor
  // that is not zero becomes one
  function automatic void rekey_page(line_addr_t any_line);
    set_major(any_line, major_of(any_line) + 1'b1);
    for (int i = 0; i < LinesPerPage; i++) begin
      if (minor_of(page_line(any_line, i)) != '0) set_minor(page_line(any_line, i), 7'd1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Crypto engine stand-in behind a client port that is not always granted

  typedef struct {
    cry_client_rsp_t rsp;
    longint unsigned due;
  } cry_job_t;

  cry_job_t        cry_jobs          [$];
  longint unsigned cry_last_due;
  bit              cry_used          [string];
  int unsigned     cry_encrypts;
  int unsigned     cry_decrypts;
  int unsigned     cry_in_flight_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      cry_ready     <= 1'b0;
      cry_rsp_valid <= 1'b0;
      cry_rsp       <= '0;
      cry_jobs.delete();
      cry_last_due = 0;
    end else begin
      if (cry_valid && cry_ready) begin
        cry_job_t   job;
        line_data_t ks;
        string      triple;
        ks = keystream(cry_req.req.keyid, cry_req.req.addr, cry_req.req.counter);
        job.rsp = '0;
        job.rsp.tag = cry_req.tag;
        job.rsp.data = cry_req.req.data ^ ks;
        case (cry_req.req.op)
          CryEncrypt: begin
            cry_encrypts++;
            job.rsp.mac =
                data_tag(cry_req.req.keyid, cry_req.req.addr, cry_req.req.counter, job.rsp.data);
            triple =
                $sformatf("%h/%h/%h", cry_req.req.keyid, cry_req.req.addr, cry_req.req.counter);
            if (cry_used.exists(triple))
              fail($sformatf("key ID, address and counter %s encrypted twice", triple));
            cry_used[triple] = 1;
            if (cry_req.check) fail("encrypt request with a MAC check");
          end
          CryDecrypt: begin
            cry_decrypts++;
            job.rsp.mac = data_tag(cry_req.req.keyid, cry_req.req.addr, cry_req.req.counter,
                                   cry_req.req.data);
          end
          default: fail($sformatf("crypto operation %0d from the data path", cry_req.req.op));
        endcase
        job.rsp.mac_ok = !cry_req.check || job.rsp.mac == cry_req.expect_mac;
        job.due = cycle + CryptoLatency + $urandom_range(cry_jitter);
        if (job.due <= cry_last_due) job.due = cry_last_due + 1;
        cry_last_due = job.due;
        cry_jobs.push_back(job);
        if (cry_jobs.size() > cry_in_flight_max) cry_in_flight_max = cry_jobs.size();
      end
      cry_ready <= chance(p_cry_ready);
      if (cry_jobs.size() != 0 && cry_jobs[0].due <= cycle) begin
        cry_rsp_valid <= 1'b1;
        cry_rsp       <= cry_jobs.pop_front().rsp;
      end else begin
        cry_rsp_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker stand-in: requests into slots, the data buffer, beats and done

  typedef struct {
    bit         busy;
    bit         write;
    bit         accepted;
    bit         done;
    line_addr_t line;
    line_data_t got;
    logic [1:0] beats;
    mem_done_t  result;
  } slot_t;

  slot_t       slots       [NumTrackers];
  bit          slot_taken  [NumTrackers];
  line_data_t  trk_buf     [NumTrackers];
  trk_rd_req_t rd_queue    [          $];
  mem_req_t    wr_queue    [          $];
  bit          line_busy   [line_addr_t];
  err_report_t err_log     [          $];
  int unsigned reads_done;
  int unsigned writes_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      mrd_req_valid  <= 1'b0;
      mrd_req        <= '0;
      mwr_req_valid  <= 1'b0;
      mwr_req        <= '0;
      mrd_beat_ready <= 1'b0;
      buf_rd_ready   <= 1'b0;
      buf_rd_data    <= '0;
    end else begin
      // Requests, held until taken
      if (mrd_req_valid && mrd_req_ready) begin
        void'(rd_queue.pop_front());
        slots[mrd_req.req.slot].accepted = 1;
        if (!region_plain(
                line_region(line_of(mrd_req.req.addr))
            ) && !region_blocked(
                line_region(line_of(mrd_req.req.addr))
            ))
          ctr_expect.push_back('{op: CtrRead, line: line_of(mrd_req.req.addr),
                               keyid: mrd_req.req.keyid, port: mrd_req.req.port, tag: '0});
      end
      if (mwr_req_valid && mwr_req_ready) begin
        void'(wr_queue.pop_front());
        slots[mwr_req.slot].accepted = 1;
        if (!region_plain(
                line_region(line_of(mwr_req.addr))
            ) && !region_blocked(
                line_region(line_of(mwr_req.addr))
            ))
          ctr_expect.push_back('{op: CtrIncr, line: line_of(mwr_req.addr), keyid: mwr_req.keyid,
                               port: mwr_req.port, tag: '0});
      end
      mrd_req_valid <= rd_queue.size() != 0;
      if (rd_queue.size() != 0) mrd_req <= rd_queue[0];
      mwr_req_valid <= wr_queue.size() != 0;
      if (wr_queue.size() != 0) mwr_req <= wr_queue[0];

      // Read beats into the slot
      if (mrd_beat_valid && mrd_beat_ready) begin
        trk_idx_t s;
        s = mrd_beat.slot;
        if (!slots[s].busy || slots[s].write || !slots[s].accepted)
          fail($sformatf("read beat for slot %0d, which has no read", s));
        else if (slots[s].beats[mrd_beat.beat])
          fail($sformatf("second copy of beat %0d for slot %0d", mrd_beat.beat, s));
        slots[s].beats[mrd_beat.beat] = 1'b1;
        slots[s].got[mrd_beat.beat*BeatW+:BeatW] = mrd_beat.data;
      end
      mrd_beat_ready <= chance(p_beat_ready);

      // Done events
      if (mrd_done_valid) begin
        trk_idx_t s;
        s = mrd_done.slot;
        if (!slots[s].busy || slots[s].write || !slots[s].accepted || slots[s].done)
          fail($sformatf("read done for slot %0d, which has no read outstanding", s));
        slots[s].done   = 1;
        slots[s].result = mrd_done;
      end
      if (mwr_done_valid) begin
        trk_idx_t s;
        s = mwr_done.slot;
        if (!slots[s].busy || !slots[s].write || !slots[s].accepted || slots[s].done)
          fail($sformatf("write done for slot %0d, which has no write outstanding", s));
        slots[s].done   = 1;
        slots[s].result = mwr_done;
      end

      // Data buffer reads, data in the next cycle
      if (buf_rd_valid && buf_rd_ready) begin
        if (!slots[buf_rd.slot].busy || !slots[buf_rd.slot].write)
          fail($sformatf("buffer read of slot %0d, which holds no write", buf_rd.slot));
        buf_rd_data <= trk_buf[buf_rd.slot][buf_rd.beat*BeatW+:BeatW];
      end else begin
        buf_rd_data <= {8{$urandom()}};
      end
      buf_rd_ready <= chance(p_buf_ready);

      // Error reports
      if (err_valid) err_log.push_back(err);
    end
  end

  // Take a free slot at random
  task automatic get_slot(output trk_idx_t slot);
    forever begin
      int unsigned free[$];
      for (int s = 0; s < NumTrackers; s++) begin
        if (!slot_taken[s]) free.push_back(s);
      end
      if (free.size() != 0) begin
        slot = trk_idx_t'(free[$urandom_range(free.size()-1)]);
        slot_taken[slot] = 1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // Hold a line so that one operation at a time works on it, as the line CAM does
  task automatic lock_line(input line_addr_t line);
    while (line_busy.exists(line) && line_busy[line]) @(posedge clk);
    line_busy[line] = 1;
  endtask

  function automatic void unlock_line(line_addr_t line);
    line_busy[line] = 0;
  endfunction

  task automatic run_op(input trk_idx_t slot, input bit write, input line_addr_t line,
                        input keyid_t keyid, input line_data_t data, output result_t res,
                        input bit unique_wr = 1'b0, input bit poisoned = 1'b0);
    slots[slot] = '{
        busy: 1,
        write: write,
        accepted: 0,
        done: 0,
        line: line,
        got: '0,
        beats: '0,
        result: '0
    };
    if (write) begin
      trk_buf[slot] = data;
      wr_queue.push_back('{slot: slot, addr: addr_of(line), keyid: keyid, port: '0,
                         unique_wr: unique_wr});
    end else begin
      rd_queue.push_back(
          '{req: '{slot: slot, addr: addr_of(line), keyid: keyid, port: '0, unique_wr: 1'b0},
          poisoned: poisoned});
    end
    while (!slots[slot].done) @(posedge clk);
    res.done  = slots[slot].result;
    res.data  = slots[slot].got;
    res.beats = slots[slot].beats;
    if (!write && !(res.done.err && res.done.wfail) && res.beats != 2'b11)
      fail($sformatf("read of line %h in slot %0d done after beats %b", line, slot, res.beats));
    slots[slot].busy = 0;
    if (write) writes_done++;
    else reads_done++;
  endtask

  // ---------------------------------------------------------------------------
  // Reference: plaintext of every line and its key ID

  line_data_t ref_data[line_addr_t];
  keyid_t     ref_kid [line_addr_t];

  function automatic line_data_t ref_read(line_addr_t line);
    if (ref_data.exists(line)) return ref_data[line];
    if (region_mode[line_region(line)] == ModePlain) return init_line(line);
    return '0;
  endfunction

  function automatic keyid_t kid_of(line_addr_t line);
    return ref_kid.exists(line) ? ref_kid[line] : keyid_t'(line[3:0]);
  endfunction

  // Check that DRAM holds the line encrypted with its current counter
  function automatic void check_stored(line_addr_t line);
    region_t    region;
    line_data_t cipher;
    cry_ctr_t   ctr;
    region = line_region(line);
    if (region_mode[region] == ModePlain) begin
      if (mem_get(line) !== ref_read(line))
        fail($sformatf("plaintext line %h differs in DRAM", line));
      return;
    end
    ctr = ctr_of(line);
    cipher = ref_read(line) ^ keystream(kid_of(line), addr_of(line), ctr);
    if (mem_get(line) !== cipher)
      fail($sformatf("line %h in DRAM is not its plaintext under counter %h", line, ctr));
    if (mem_get(line) === ref_read(line)) fail($sformatf("line %h stored in plaintext", line));
    if (ref_kid.exists(line)) check_owner(line, ref_kid[line]);
    if (region_mode[region] == ModeIntegrity && mac_of(
            line
        ) !== data_tag(
            kid_of(line), addr_of(line), ctr, cipher
        ))
      fail($sformatf("data MAC of line %h does not match its ciphertext", line));
  endfunction

  // Write a line and check the outcome the model expects
  task automatic write_line(input line_addr_t line, input keyid_t keyid, input line_data_t data);
    trk_idx_t slot;
    result_t  res;
    region_t  region;
    bit       overflow;
    region = line_region(line);
    lock_line(line);
    get_slot(slot);
    overflow = !RealSeq && !region_plain(region) && !region_blocked(region) &&
        minor_of(line) == MinorMax;
    run_op(slot, 1'b1, line, keyid, data, res);
    if (region_blocked(region)) begin
      if (res.done.err || res.done.mp_fail)
        fail($sformatf("discarded write of %h done with error", line));
    end else if (overflow) begin
      if (!res.done.err || !res.done.mp_fail)
        fail($sformatf("write of %h at the last minor counter done without refusal", line));
    end else if (res.done.err && !(inject_wr_err.exists(line))) begin
      fail($sformatf("write of %h done with error %p", line, res.done));
    end else if (!res.done.err) begin
      ref_data[line] = data;
      ref_kid[line]  = keyid;
      check_stored(line);
    end
    slot_taken[slot] = 0;
    unlock_line(line);
  endtask

  // Read a line and compare with the model
  task automatic read_line(input line_addr_t line, output result_t res);
    trk_idx_t slot;
    lock_line(line);
    get_slot(slot);
    run_op(slot, 1'b0, line, kid_of(line), '0, res);
    slot_taken[slot] = 0;
    unlock_line(line);
  endtask

  task automatic read_check(input line_addr_t line);
    result_t res;
    region_t region;
    region = line_region(line);
    read_line(line, res);
    if (region_blocked(region)) begin
      if (!res.done.err || !res.done.mp_fail || res.data != '0)
        fail($sformatf("read of %h in a blocked region gave %p", line, res.done));
    end else if (res.done.err) begin
      fail($sformatf("read of %h done with error %p", line, res.done));
    end else if (res.data !== ref_read(line)) begin
      fail($sformatf("read of %h returned %h, expected %h", line, res.data, ref_read(line)));
    end
  endtask

  // Random traffic from several agents over a set of regions and pages
  task automatic random_traffic(input region_t regions[$], input int unsigned agents,
                                input int unsigned ops, input int unsigned pages,
                                input int unsigned write_percent, input int unsigned page_base = 0);
    for (int a = 0; a < agents; a++) begin
      fork
        begin
          for (int n = 0; n < ops; n++) begin
            region_t    region;
            line_addr_t line;
            region = regions[$urandom_range(regions.size()-1)];
            line = make_line(region, page_base + $urandom_range(pages - 1),
                             $urandom_range(LinesPerPage - 1));
            if (chance(write_percent)) begin
              write_line(line, keyid_t'($urandom()), random_line());
            end else begin
              read_check(line);
            end
          end
        end
      join_none
    end
    wait fork;
  endtask

  // Wait until the unit is idle and every stand-in has drained
  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (idle && rd_jobs.size() == 0 && rd_dones.size() == 0 && wr_jobs.size() == 0 &&
          wr_dones.size() == 0 && wr_cmds.size() == 0 && wr_fill.size() == 0 && ser_drained() &&
          cry_jobs.size() == 0 && rd_queue.size() == 0 && wr_queue.size() == 0)
        quiet++;
      else quiet = 0;
    end
    if (region_busy != '0) fail($sformatf("region busy %h while idle", region_busy));
    if (ctr_expect.size() != 0) fail($sformatf("%0d counter requests missing", ctr_expect.size()));
  endtask

  function automatic int unsigned count_errs(err_class_e cls, line_addr_t line);
    int unsigned n;
    n = 0;
    foreach (err_log[i]) begin
      if (err_log[i].cls == cls && err_log[i].addr == line) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Same-cycle pass-through of plaintext traffic, and done events one cycle
  // later from the data path's own registers

  logic      mem_rd_done_valid_d;
  mem_done_t mem_rd_done_d;
  logic      mem_wr_done_valid_d;
  mem_done_t mem_wr_done_d;

  always @(posedge clk) begin
    mem_rd_done_valid_d <= rst_n && mem_rd_done_valid;
    mem_rd_done_d       <= mem_rd_done;
    mem_wr_done_valid_d <= rst_n && mem_wr_done_valid;
    mem_wr_done_d       <= mem_wr_done;
  end

  always @(negedge clk) begin
    if (rst_n && check_passthrough) begin
      if (mem_rd_req_valid !== mrd_req_valid || mrd_req_ready !== mem_rd_req_ready ||
          (mrd_req_valid && mem_rd_req !== mrd_req.req))
        fail("read request not passed through in the same cycle");
      if (mwr_req_valid !== mem_wr_req_valid || mwr_req_ready !== mem_wr_req_ready ||
          (mwr_req_valid && mem_wr_req !== mwr_req))
        fail("write request not passed through in the same cycle");
      if (mrd_beat_valid !== mem_beat_valid || mem_beat_ready !== mrd_beat_ready ||
          (mem_beat_valid && mrd_beat !== mem_beat))
        fail("read beat not passed through in the same cycle");
      if (mrd_done_valid !== mem_rd_done_valid_d || (mrd_done_valid && mrd_done !== mem_rd_done_d))
        fail("read done not passed through one cycle later");
      if (mwr_done_valid !== mem_wr_done_valid_d || (mwr_done_valid && mwr_done !== mem_wr_done_d))
        fail("write done not passed through one cycle later");
      if (buf_rd_valid !== mem_buf_valid || mem_buf_ready !== buf_rd_ready ||
          (buf_rd_valid && buf_rd !== mem_buf) || mem_buf_data !== buf_rd_data)
        fail("buffer read not passed through in the same cycle");
      if (ctr_req_valid !== 1'b0 || mac_req_valid !== 1'b0 || cry_valid !== 1'b0)
        fail("plaintext traffic reached the serializer or the crypto engine");
    end
  end


  // ---------------------------------------------------------------------------
  // Sequencer stand-in: line operations on slots of its own, and the page lock

`ifdef MPDATA_REAL_SER
  // Tracker supply of the sequencer, from the testbench's free slots while
  // a page is re-encrypted, and poison marks taken at once
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_avail <= 1'b0;
      seq_idx   <= '0;
      mark_done <= 1'b0;
    end else begin
      bit offer;
      offer = !seq_avail || seq_take || !seq_active;
      // Take and release with nonblocking writes, so that the stand-in's
      // check of a done event in the release cycle sees the slot still held
      if (seq_avail && seq_take) seq_held[seq_idx] <= 1;

      for (int t = 0; t < NumTrackers; t++) begin
        if (seq_release[t]) begin
          if (!seq_held[t])
            fail($sformatf("sequencer released slot %0d, which it does not hold", t));
          seq_held[t] <= 0;
          slot_taken[t] = 0;
        end
      end
      if (offer) begin
        int unsigned free[$];
        free.delete();
        if (seq_avail && !seq_take) slot_taken[seq_idx] = 0;
        seq_avail <= 1'b0;
        for (int t = 0; t < NumTrackers; t++) begin
          if (!slot_taken[t]) free.push_back(t);
        end
        if (seq_active && free.size() != 0) begin
          trk_idx_t t;
          t = trk_idx_t'(free[$urandom_range(free.size()-1)]);
          slot_taken[t] = 1;
          seq_avail <= 1'b1;
          seq_idx   <= t;
        end
      end
      mark_done <= mark_valid;
      // Count poison marks, not the checks of MAC mismatches
      if (mark_valid && !mark.check) begin
        if (marks.exists(mark.addr)) marks[mark.addr]++;
        else marks[mark.addr] = 1;
      end
    end
  end

`endif

  // The sequencer of the real serializer and the stand-in never run at once.
  // Done events of slots that the real sequencer holds go to it.
  assign reenc_req_valid = ser_reenc_valid || sb_reenc_valid;
  assign reenc_req       = ser_reenc_valid ? ser_reenc_req : sb_reenc_req;
  assign lock_page_valid = ser_lock_valid || sb_lock_valid;
  assign lock_page       = ser_lock_valid ? ser_lock_page : sb_lock_page;

  always @(negedge clk) begin
    if (rst_n && (ser_lock_valid || ser_reenc_valid) && (sb_lock_valid || sb_reenc_valid))
      fail("the serializer's sequencer and the stand-in run at once");
  end
  int unsigned marks               [line_addr_t];

  reenc_req_t  reenc_queue         [          $];
  bit          reenc_out           [NumTrackers];
  bit          reenc_finished      [NumTrackers];
  reenc_done_t reenc_result        [NumTrackers];
  reenc_done_t reenc_of            [line_addr_t];
  int unsigned reenc_in_flight;
  int unsigned reenc_in_flight_max;
  bit          lock_req = 0;
  page_addr_t  lock_req_page;

  // Every line operation's result by its line, the real sequencer's too. A
  // mismatch is a kind of failure.
  line_addr_t  reenc_slot_line     [NumTrackers];
  reenc_done_t reenc_seen          [line_addr_t];

  always @(posedge clk) begin
    if (rst_n && reenc_req_valid && reenc_req_ready)
      reenc_slot_line[reenc_req.slot] = reenc_req.line;
    if (rst_n && reenc_done_valid) begin
      reenc_seen[reenc_slot_line[reenc_done.slot]] = reenc_done;
      if (reenc_done.mismatch && !reenc_done.fail)
        fail($sformatf(
             "line operation of slot %0d done with a mismatch but no failure", reenc_done.slot));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_reenc_valid <= 1'b0;
      sb_reenc_req   <= '0;
      sb_lock_valid  <= 1'b0;
      sb_lock_page   <= '0;
    end else begin
      if (sb_reenc_valid && reenc_req_ready) void'(reenc_queue.pop_front());
      sb_reenc_valid <= reenc_queue.size() != 0;
      if (reenc_queue.size() != 0) sb_reenc_req <= reenc_queue[0];
      if (reenc_done_valid && !seq_held[reenc_done.slot]) begin
        trk_idx_t s;
        s = reenc_done.slot;
        if (!reenc_out[s] || reenc_finished[s])
          fail($sformatf("line operation done for slot %0d, which has none", s));
        reenc_finished[s] = 1;
        reenc_result[s]   = reenc_done;
      end
      sb_lock_valid <= lock_req;
      sb_lock_page  <= lock_req_page;
    end
  end

  // Re-encrypt one line on a slot of the sequencer, as the sequencer asks it
  task automatic reenc_op(input line_addr_t line, input port_idx_t port, output reenc_done_t res);
    trk_idx_t   slot;
    reenc_req_t req;
    get_slot(slot);
    req.slot    = slot;
    req.line    = line;
    req.keyid   = kid_of(line);
    req.port    = port;
    req.old_ctr = ctr_of(line);
    req.new_ctr = data_ctr(epoch[line_region(line)], major_of(line) + 1'b1, 7'd1);
    reenc_out[slot] = 1;
    reenc_finished[slot] = 0;
    reenc_queue.push_back(req);
    while (!reenc_finished[slot]) @(posedge clk);
    reenc_in_flight--;
    res = reenc_result[slot];
    reenc_out[slot] = 0;
    slot_taken[slot] = 0;
  endtask

  // Hold the page's counters, lock it once the held serializer has answered
  // what it had taken, and wait for the data path to drain it
  task automatic lock_and_drain(input line_addr_t any_line);
    ctr_hold      = 1;
    ctr_hold_page = line_page(any_line);
    while (ctr_pending_on(line_page(any_line))) @(posedge clk);
    lock_req      = 1;
    lock_req_page = line_page(any_line);
    do @(negedge clk); while (!lock_page_valid || lock_page_busy);
    // Let the trackers' tasks see their last done events
    repeat (2) @(posedge clk);
  endtask

  task automatic unlock_page();
    lock_req = 0;
    ctr_hold = 0;
  endtask

  // Re-encrypt a page as the sequencer does: every line whose minor is not
  // zero except the overflowing one, up to a number in flight
  task automatic reenc_page(input line_addr_t any_line, input int skip, input port_idx_t port,
                            input int unsigned in_flight, output longint unsigned cycles);
    longint unsigned start;
    int unsigned     started;
    lock_and_drain(any_line);
    start   = cycle;
    started = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      automatic line_addr_t l = page_line(any_line, i);
      if (i == skip || minor_of(l) == '0) continue;
      while (reenc_in_flight >= in_flight) @(posedge clk);
      started++;
      reenc_in_flight++;
      if (reenc_in_flight > reenc_in_flight_max) reenc_in_flight_max = reenc_in_flight;
      fork
        begin
          reenc_done_t res;
          reenc_op(l, port, res);
          reenc_of[l] = res;
        end
      join_none
    end
    wait fork;
    cycles = cycle - start;
    rekey_page(any_line);
    unlock_page();
    $display("reenc: page %h, %0d lines in %0d cycles, up to %0d in flight", line_page(any_line),
             started, cycles, reenc_in_flight_max);
  endtask

  // ---------------------------------------------------------------------------
  // Page drain model: the lines of tracker operations that hold their counter

  line_addr_t  tag_line               [   mp_tag_t];
  line_addr_t  slot_line              [NumTrackers];
  bit          has_ctr                [line_addr_t];
  logic        lock_valid_prev;
  page_addr_t  lock_page_prev;
  int unsigned busy_high_cycles;
  int unsigned busy_held_cycles;
  int unsigned busy_low_locked_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_line.delete();
      has_ctr.delete();
      lock_valid_prev <= 1'b0;
      lock_page_prev  <= '0;
    end else begin
      if (mrd_done_valid) has_ctr.delete(slot_line[mrd_done.slot]);
      if (mwr_done_valid) has_ctr.delete(slot_line[mwr_done.slot]);
      if (mrd_req_valid && mrd_req_ready) slot_line[mrd_req.req.slot] = line_of(mrd_req.req.addr);
      if (mwr_req_valid && mwr_req_ready) slot_line[mwr_req.slot] = line_of(mwr_req.addr);
      if (ctr_req_valid && ctr_req_ready) tag_line[ctr_req.tag] = ctr_req.line;
      if (ctr_rsp_valid) has_ctr[tag_line[ctr_rsp.tag]] = 1;
      lock_valid_prev <= lock_page_valid;
      lock_page_prev  <= lock_page;
    end
  end

  // The data path raises busy in the first cycle of a lock whatever it holds
  always @(negedge clk) begin
    if (rst_n) begin
      bit want;
      want = lock_page_valid && (!lock_valid_prev || lock_page_prev != lock_page);
      if (lock_page_valid) begin
        foreach (has_ctr[l]) begin
          if (line_page(l) == lock_page) begin
            want = 1;
            busy_held_cycles++;
            break;
          end
        end
      end
      if (lock_page_busy !== want)
        fail($sformatf("lock_page_busy %b, model %b for page %h", lock_page_busy, want, lock_page));
      if (lock_page_busy) busy_high_cycles++;
      if (lock_page_valid && !lock_page_busy) busy_low_locked_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Tests

  task automatic setup_regions();
    region_mode               = '{default: ModePlain};
    region_init               = '0;
    region_locked             = '0;
    region_mode[RegEncrypt]   = ModeEncrypt;
    region_mode[RegIntegrity] = ModeIntegrity;
    region_mode[RegInit]      = ModeIntegrity;
    region_init[RegInit]      = 1'b1;
    region_mode[RegLocked]    = ModeEncrypt;
    region_locked[RegLocked]  = 1'b1;
    region_mode[RegLate]      = ModeIntegrity;
    for (int r = 0; r < NumRegions; r++) epoch[r] = epoch_t'($urandom());
  endtask

  task automatic test_plain();
    region_t regions[$] = '{RegPlain, RegPlain2};
    check_passthrough = 1;
    $display("plain: random plaintext traffic with backpressure, checked cycle by cycle");
    random_traffic(regions, 16, 60, 4, 40);
    drain();
    $display("plain: %0d reads and %0d writes", reads_done, writes_done);
  endtask

  task automatic test_rw(input region_t region, input string name);
    line_addr_t lines[$];
    $display("%s: write lines, read them back, overwrite and read again", name);
    for (int i = 0; i < 24; i++) lines.push_back(make_line(region, i / 8, (i * 5) % LinesPerPage));
    foreach (lines[i]) begin
      automatic line_addr_t l = lines[i];
      fork
        write_line(l, keyid_t'(i + 3), random_line());
      join_none
    end
    wait fork;
    foreach (lines[i]) begin
      automatic line_addr_t l = lines[i];
      fork
        read_check(l);
      join_none
    end
    wait fork;
    foreach (lines[i]) begin
      automatic line_addr_t l = lines[i];
      fork
        begin
          write_line(l, keyid_t'(i + 9), random_line());
          read_check(l);
        end
      join_none
    end
    wait fork;
    drain();
    if (cry_encrypts != 48) fail($sformatf("%0d encrypts for 48 writes", cry_encrypts));
    if (region == RegIntegrity && mac_writes != 48)
      fail($sformatf("%0d MAC writes for 48 writes", mac_writes));
    if (region == RegEncrypt && (mac_reads + mac_writes) != 0)
      fail("data MAC traffic in an encrypt-only region");
    $display("%s: %0d encrypts, %0d decrypts, %0d MAC reads, %0d MAC writes", name, cry_encrypts,
             cry_decrypts, mac_reads, mac_writes);
  endtask

  line_addr_t lines_of_zero[$];

  task automatic test_zero();
    result_t res;
    line_addr_t line;
    $display("zero: lines never written read as zeros without a memory access");
    foreach (lines_of_zero[i]) begin
      line = lines_of_zero[i];
      read_line(line, res);
      if (res.done.err || res.data != '0 || res.beats != 2'b11)
        fail($sformatf("read of unwritten line %h gave %p", line, res.done));
    end
    drain();
    if (mem_rd_count != 0 || cry_decrypts != 0 || mac_reads != 0)
      fail($sformatf(
           "zero reads used memory %0d, crypto %0d, MAC %0d", mem_rd_count, cry_decrypts, mac_reads
           ));
    // A written line next to them reads back, and its neighbours stay zero
    line = make_line(RegIntegrity, 0, 1);
    write_line(line, 6'd5, random_line());
    read_check(line);
    read_line(make_line(RegIntegrity, 0, 2), res);
    if (res.done.err || res.data != '0) fail("neighbour of a written line does not read as zero");
    drain();
  endtask

  task automatic test_mac_flip();
    line_addr_t line;
    result_t res;
    $display("mac_flip: a flipped data MAC poisons the read and is reported");
    line = make_line(RegIntegrity, 3, 7);
    write_line(line, 6'd11, random_line());
    set_mac(line, mac_of(line) ^ (mac_t'(1) << 17));
    for (int i = 0; i < 2; i++) begin
      read_line(line, res);
      if (!res.done.err || !res.done.mp_fail || res.done.wfail || res.data != '0)
        fail($sformatf("read with a bad MAC gave %p data %h", res.done, res.data));
    end
    drain();
    if (count_errs(ErrDataMac, line) != 2)
      fail($sformatf("%0d data MAC reports for two bad reads", count_errs(ErrDataMac, line)));
    foreach (err_log[i]) begin
      if (err_log[i].keyid != 6'd11 || err_log[i].port != '0)
        fail($sformatf("report %p names the wrong key ID or port", err_log[i]));
    end
    // Rewriting the line repairs it
    write_line(line, 6'd11, random_line());
    read_check(line);
    drain();
    if (err_log.size() != 2) fail("extra error reports");
  endtask

  task automatic test_cipher_flip();
    line_addr_t line;
    result_t res;
    line_data_t flipped;
    $display("cipher_flip: a flipped ciphertext bit poisons under integrity only");
    line = make_line(RegIntegrity, 1, 9);
    write_line(line, 6'd21, random_line());
    mem[line][300] = !mem[line][300];
    read_line(line, res);
    if (!res.done.err || !res.done.mp_fail || res.data != '0)
      fail($sformatf("integrity read of a flipped line gave %p", res.done));
    line = make_line(RegEncrypt, 1, 9);
    write_line(line, 6'd22, random_line());
    mem[line][300] = !mem[line][300];
    read_line(line, res);
    flipped = ref_read(line);
    flipped[300] = !flipped[300];
    if (res.done.err || res.data !== flipped)
      fail($sformatf("encrypt-only read of a flipped line gave %p %h", res.done, res.data));
    drain();
    if (count_errs(ErrDataMac, make_line(RegIntegrity, 1, 9)) != 1 || err_log.size() != 1)
      fail($sformatf("%0d error reports for one bad MAC", err_log.size()));
  endtask

  task automatic test_mem_error();
    line_addr_t line;
    result_t res;
    $display("mem_error: memory errors reach the tracker as from the memory port");
    line = make_line(RegIntegrity, 2, 4);
    write_line(line, 6'd7, random_line());
    // One error is hidden by the memory port's retry, a second fails the read
    inject_rd_err[line] = 1;
    read_check(line);
    inject_rd_err[line] = 2;
    read_line(line, res);
    if (!res.done.err || res.done.mp_fail || res.done.wfail)
      fail($sformatf("read error gave %p", res.done));
    read_check(line);
    inject_wfail[line] = 1;
    read_line(line, res);
    if (!res.done.err || !res.done.wfail || res.done.mp_fail)
      fail($sformatf("read of a failed write gave %p", res.done));
    inject_wfail[line] = 0;
    line = make_line(RegEncrypt, 2, 5);
    write_line(line, 6'd8, random_line());
    inject_wr_err[line] = 1;
    write_line(line, 6'd8, random_line());
    read_check(line);
    inject_wr_err[line] = 2;
    begin
      trk_idx_t slot;
      lock_line(line);
      get_slot(slot);
      run_op(slot, 1'b1, line, 6'd8, random_line(), res);
      slot_taken[slot] = 0;
      unlock_line(line);
    end
    if (!res.done.err || res.done.mp_fail) fail($sformatf("write error gave %p", res.done));
    // Plaintext errors pass unchanged
    line = make_line(RegPlain, 0, 3);
    inject_rd_err[line] = 2;
    read_line(line, res);
    if (!res.done.err || res.done.mp_fail)
      fail($sformatf("plaintext read error gave %p", res.done));
    drain();
    if (err_log.size() != 0) fail("memory errors reported by the data path");
  endtask

  task automatic test_init_discard();
    line_addr_t line;
    result_t res;
    int unsigned writes_before;
    $display("init_discard: writes to initializing and locked regions are dropped");
    writes_before = mem_wr_count;
    for (int i = 0; i < 8; i++) begin
      write_line(make_line(RegInit, 0, i), 6'd1, random_line());
      write_line(make_line(RegLocked, 0, i), 6'd1, random_line());
    end
    for (int i = 0; i < 4; i++) begin
      read_check(make_line(RegInit, 0, i));
      read_check(make_line(RegLocked, 0, i));
    end
    drain();
    if (mem_wr_count != writes_before || mem_rd_count != 0 || ctr_incrs != 0 || ctr_reads != 0)
      fail("a discarded request reached memory or the serializer");
    if (err_log.size() != 0) fail("discarded requests were reported");
  endtask

  // Write a line of a blocked region as a WriteUnique or a WriteBack and
  // check the done event. Nothing may reach memory either way.
  task automatic blocked_write(input line_addr_t line, input bit unique_wr, input bit refused);
    trk_idx_t slot;
    result_t  res;
    lock_line(line);
    get_slot(slot);
    run_op(slot, 1'b1, line, 6'd9, random_line(), res, unique_wr);
    slot_taken[slot] = 0;
    unlock_line(line);
    if (refused && !(res.done.err && res.done.mp_fail))
      fail($sformatf(
           "%s of %h in a locked region done without error %p",
           unique_wr ? "WriteUnique" : "WriteBack",
           line,
           res.done
           ));
    if (!refused && (res.done.err || res.done.mp_fail))
      fail($sformatf(
           "%s of %h discarded with error %p",
           unique_wr ? "WriteUnique" : "WriteBack",
           line,
           res.done
           ));
  endtask

  task automatic test_locked_unique();
    line_addr_t  late   [          $];
    line_data_t  stored [line_addr_t];
    int unsigned writes;
    int unsigned incrs;
    $display("locked_unique: a WriteUnique fails in a locked region, a WriteBack is discarded");
    writes = mem_wr_count;
    incrs  = ctr_incrs;
    for (int i = 0; i < 6; i++) begin
      automatic line_addr_t l = make_line(RegLocked, 2, i);
      automatic bit unique_wr = i[0];
      fork
        blocked_write(l, unique_wr, unique_wr);
      join_none
    end
    wait fork;

    // An initializing region discards both, without error
    $display("locked_unique: initializing region discards both without error");
    for (int i = 0; i < 6; i++) begin
      automatic line_addr_t l = make_line(RegInit, 2, i);
      automatic bit unique_wr = i[0];
      fork
        blocked_write(l, unique_wr, 1'b0);
      join_none
    end
    wait fork;
    drain();
    if (mem_wr_count != writes || ctr_incrs != incrs)
      fail("a blocked write reached memory or the serializer");
`ifndef MPDATA_REAL_SER
    // Writes taken before their region locks and dropped at their encrypt
    // result. Only the serializer stand-in can hold their counters.
    $display("locked_unique: region locked while the writes wait for their counters");
    for (int round = 0; round < 2; round++) begin
      late.delete();
      for (int i = 0; i < 6; i++) late.push_back(make_line(RegLate, 30 + round, i));
      foreach (late[i]) write_line(late[i], keyid_t'(i + 1), random_line());
      drain();
      foreach (late[i]) stored[late[i]] = mem_get(late[i]);
      writes = mem_wr_count;
      ctr_hold = 1;
      ctr_hold_page = line_page(late[0]);
      foreach (late[i]) begin
        automatic line_addr_t l = late[i];
        automatic bit unique_wr = i[0];
        fork
          blocked_write(l, unique_wr, unique_wr && round == 0);
        join_none
      end
      while (ctr_parked.size() < late.size()) @(posedge clk);
      @(negedge clk);
      region_locked[RegLate] = 1'b1;
      if (round == 1) region_init[RegLate] = 1'b1;
      repeat (2) @(posedge clk);
      ctr_hold = 0;
      wait fork;
      drain();
      if (mem_wr_count != writes) fail("a write dropped at its encrypt result reached memory");
      foreach (late[i]) begin
        if (mem_get(late[i]) !== stored[late[i]]) fail($sformatf("line %h changed", late[i]));
      end
      @(negedge clk);
      region_locked[RegLate] = 1'b0;
      region_init[RegLate]   = 1'b0;
    end
`endif
    if (err_log.size() != 0) fail("blocked writes were reported by the data path");
  endtask

`ifndef MPDATA_REAL_SER
  // A write's MAC write refused because its region locked meanwhile. The
  // data write is not held back by the MAC write, so the write completes
  // without error. Without a lock the same failure fails the write.
  task automatic test_locked_mac_write();
    line_addr_t line;
    line_data_t data;
    result_t    res;
    trk_idx_t   slot;
    int unsigned writes;
    $display("locked_mac_write: a MAC write refused for a lock after the data write");
    line = make_line(RegLate, 40, 3);
    write_line(line, 6'd4, random_line());
    drain();
    for (int round = 0; round < 2; round++) begin
      set_mac_fail(line, 1);
      if (round == 0) lock_at_mac[line] = 1;
      writes = mem_wr_count;
      data   = random_line();
      lock_line(line);
      get_slot(slot);
      run_op(slot, 1'b1, line, 6'd4, data, res, 1'b1);
      slot_taken[slot] = 0;
      unlock_line(line);
      drain();
      if (mem_wr_count != writes + 1)
        fail($sformatf("%0d memory writes for one WriteUnique", mem_wr_count - writes));
      if (round == 0) begin
        if (!region_locked[RegLate]) fail("region not locked by the MAC write");
        if (res.done.err || res.done.mp_fail)
          fail($sformatf("WriteUnique of %h in memory done with error %p", line, res.done));
        if (mem_get(line) !== (data ^ keystream(6'd4, addr_of(line), ctr_of(line))))
          fail($sformatf("line %h in DRAM is not the written data", line));
      end else if (!res.done.err || !res.done.mp_fail) begin
        fail($sformatf("MAC write failure without a lock done as %p", res.done));
      end
      @(negedge clk);
      lock_at_mac.delete(line);
      region_locked[RegLate] = 1'b0;
      set_mac_fail(line, 0);
    end
    if (err_log.size() != 0) fail("MAC write failures were reported by the data path");
  endtask
`endif

  task automatic test_overflow();
    line_addr_t line;
    line_data_t old;
    if (RealSeq) begin
      test_reenc_overflow(RegIntegrity, "overflow");
      return;
    end
    $display("overflow: a write at the last minor counter is refused and reported");
    line = make_line(RegIntegrity, 5, 12);
    write_line(line, 6'd3, random_line());
    old = mem_get(line);
    set_minor(line, MinorMax);
    // Keep DRAM consistent with the raised counter, as the serializer would
    mem[line] = ref_read(line) ^ keystream(kid_of(line), addr_of(line), ctr_of(line));
    set_mac(line, data_tag(kid_of(line), addr_of(line), ctr_of(line), mem[line]));
    old = mem[line];
    write_line(line, 6'd3, random_line());
    if (mem[line] !== old || minor_of(line) != MinorMax)
      fail("refused write changed DRAM or counter");
    read_check(line);
    drain();
    if (count_errs(ErrMemWrite, line) != 1 || err_log.size() != 1)
      fail($sformatf("%0d reports for one refused write", err_log.size()));
  endtask

  task automatic test_page_writes();
    $display("page_writes: back-to-back writes to every line of one page");
    p_mem_req_ready = 100;
    p_ctr_ready = 100;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        automatic line_addr_t l = make_line(RegIntegrity, 9, i);
        fork
          write_line(l, keyid_t'(i), random_line());
        join_none
      end
      wait fork;
    end
    for (int i = 0; i < LinesPerPage; i++) begin
      automatic line_addr_t l = make_line(RegIntegrity, 9, i);
      fork
        read_check(l);
      join_none
    end
    wait fork;
    drain();
    for (int i = 0; i < LinesPerPage; i++) begin
      if (minor_of(make_line(RegIntegrity, 9, i)) != 3)
        fail($sformatf(
             "line %0d of the page has minor %0d after three writes",
             i,
             minor_of(
                 make_line(RegIntegrity, 9, i)
             )
             ));
    end
  endtask

  task automatic test_md_fail();
    line_addr_t line;
    result_t res;
    $display("md_fail: counter and MAC failures poison without a report of the data path");
    line = make_line(RegIntegrity, 6, 1);
    write_line(line, 6'd2, random_line());
    set_ctr_fail(line, 1);
    read_line(line, res);
    if (!res.done.err || !res.done.mp_fail || res.data != '0) fail("counter failure not poisoned");
    begin
      trk_idx_t slot;
      lock_line(line);
      get_slot(slot);
      run_op(slot, 1'b1, line, 6'd2, random_line(), res);
      slot_taken[slot] = 0;
      unlock_line(line);
    end
    if (!res.done.err || !res.done.mp_fail) fail("counter failure on a write not refused");
    set_ctr_fail(line, 0);
    set_mac_fail(line, 1);
    read_line(line, res);
    if (!res.done.err || !res.done.mp_fail || res.data != '0) fail("MAC failure not poisoned");
    set_mac_fail(line, 0);
    read_check(line);
    drain();
    if (err_log.size() != 0) fail("metadata failures reported by the data path");
  endtask

  // A data write that fails twice leaves the old ciphertext in DRAM while
  // the line's counter and data MAC move on, and the line is marked poisoned.
  // A read flagged poisoned decrypts that data without a MAC read or check
  // and completes without error. The same read unflagged fails the MAC
  // check in integrity mode. Plaintext and encrypt-only reads are the same
  // either way.
  task automatic test_poison_read(input bit flagged);
    region_t     regions  [3] = '{RegIntegrity, RegEncrypt, RegPlain};
    string       name;
    line_addr_t  line;
    line_data_t  stale;
    line_data_t  expected;
    result_t     res;
    int unsigned macs;
    int unsigned reads;
    int unsigned decrypts;
    int unsigned errs;
    name = flagged ? "poison_read" : "unpoisoned_read";
    $display("%s: reads %s poisoned of lines whose last data write failed", name,
             flagged ? "flagged" : "not flagged");
    foreach (regions[r]) begin
      line = make_line(regions[r], 7, 3 + r);
      write_line(line, 6'd14, random_line());
      stale = mem_get(line);
      inject_wr_err[line] = 2;
      write_line(line, 6'd14, random_line());
      drain();
      if (mem_get(line) !== stale) fail($sformatf("failed write of %h changed DRAM", line));
      if (regions[r] == RegPlain) expected = stale;
      else expected = stale ^ keystream(6'd14, addr_of(line), ctr_of(line));
      macs     = mac_reads;
      reads    = mem_rd_count;
      decrypts = cry_decrypts;
      errs     = err_log.size();
      begin
        trk_idx_t slot;
        lock_line(line);
        get_slot(slot);
        run_op(slot, 1'b0, line, 6'd14, '0, res, 1'b0, flagged);
        slot_taken[slot] = 0;
        unlock_line(line);
      end
      drain();
      if (mem_rd_count - reads != 1)
        fail($sformatf("%0d memory reads for one read of %h", mem_rd_count - reads, line));
      if (regions[r] == RegIntegrity && !flagged) begin
        if (!res.done.err || !res.done.mp_fail || res.done.wfail || res.data != '0)
          fail($sformatf("unflagged read of %h gave %p data %h", line, res.done, res.data));
        if (mac_reads - macs != 1)
          fail($sformatf("%0d MAC reads for an unflagged read", mac_reads - macs));
        if (count_errs(ErrDataMac, line) != 1 || err_log.size() != errs + 1)
          fail($sformatf("%0d error reports for an unflagged read", err_log.size() - errs));
        else if (err_log[errs].keyid != 6'd14 || err_log[errs].port != '0)
          fail($sformatf("report %p names the wrong key ID or port", err_log[errs]));
      end else begin
        if (res.done.err || res.done.mp_fail || res.done.wfail)
          fail($sformatf("read of %h done with error %p", line, res.done));
        if (res.data !== expected)
          fail($sformatf("read of %h returned %h, expected %h", line, res.data, expected));
        if (mac_reads != macs) fail($sformatf("data MAC read for a read of %h", line));
        if (err_log.size() != errs)
          fail($sformatf("%0d error reports for a read of %h", err_log.size() - errs, line));
      end
      if (regions[r] != RegPlain && cry_decrypts - decrypts != 1)
        fail($sformatf("%0d decrypts for one read of %h", cry_decrypts - decrypts, line));
      inject_wr_err.delete(line);
    end
    // A full write repairs the line, and it reads back checked
    line = make_line(RegIntegrity, 7, 3);
    write_line(line, 6'd15, random_line());
    read_check(line);
    drain();
    if (err_log.size() != (flagged ? 0 : 1)) fail("extra error reports");
  endtask

`ifndef MPDATA_REAL_SER
  // A read of a line whose data MAC does not match waits for its held
  // counter while the sequencer sends a mark. A poison mark of the line
  // poisons the read, which then reads no data MAC and completes without
  // error. A MAC check of the line, or a poison mark of another line, leaves
  // the read to fail its MAC check. Only the serializer stand-in can hold
  // the counter and raise the marks.
  localparam int unsigned MarkAnswerLatency = 6;

  line_addr_t mark_watch_line;
  logic       mark_valid_q;
  line_mark_t mark_q;
  bit         mark_answered;
  bit         mark_at_answer;

  // Note whether the data path's registered mark compare meets the watched
  // line's counter answer
  always @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_q       <= '0;
    end else begin
      if (ctr_rsp_valid && tag_line[ctr_rsp.tag] == mark_watch_line) begin
        mark_answered  = 1;
        mark_at_answer = mark_valid_q && mark_q.addr == mark_watch_line;
      end
      mark_valid_q <= mark_valid;
      mark_q       <= mark;
    end
  end

  task automatic mark_case(input string kind, input int unsigned page, input bit check,
                           input bit other_line, input int unsigned mark_cycles,
                           input bit at_answer = 1'b0);
    line_addr_t  line;
    line_addr_t  target;
    trk_idx_t    slot;
    result_t     res;
    bit          poisoned;
    int unsigned parked;
    int unsigned macs;
    int unsigned reads;
    int unsigned decrypts;
    int unsigned errs;
    poisoned = !check && !other_line;
    line     = make_line(RegIntegrity, page, 6);
    target   = other_line ? page_line(line, 7) : line;
    $display("mark_read: %s (line %h, %0d cycles%s) while the read of %h waits", kind, target,
             mark_cycles, at_answer ? ", last one with the counter answer" : "", line);

    // Write the line and spoil its data MAC
    write_line(line, 6'd17, random_line());
    set_mac(line, mac_of(line) ^ (mac_t'(1) << 41));
    drain();
    macs          = mac_reads;
    reads         = mem_rd_count;
    decrypts      = cry_decrypts;
    errs          = err_log.size();

    // Start the read with its counter held
    ctr_hold      = 1;
    ctr_hold_page = line_page(line);
    parked        = ctr_parked_total;
    lock_line(line);
    get_slot(slot);
    fork
      run_op(slot, 1'b0, line, 6'd17, '0, res);
    join_none
    while (ctr_parked_total == parked) @(posedge clk);

    // Watch the read's counter answer and raise the mark
    mark_watch_line = line;
    mark_answered   = 0;
    mark_at_answer  = 0;
    @(negedge clk);
    mark_req_value = '{addr: target, check: check, keyid: 6'd17, port: '0};
    if (at_answer) begin
      // Release the counter with a fixed latency and time the mark, so that
      // the mark's last compare meets the answer
      ctr_latency_min = MarkAnswerLatency;
      ctr_latency_max = MarkAnswerLatency;
      ctr_hold        = 0;
      repeat (MarkAnswerLatency - mark_cycles) @(negedge clk);
      mark_req = 1;
      repeat (mark_cycles) @(negedge clk);
      mark_req = 0;
      wait fork;
      ctr_latency_min = 2;
      ctr_latency_max = 10;
      if (!mark_at_answer) fail("the mark did not meet the counter answer");
    end else begin
      // Raise the mark while the read waits
      mark_req = 1;
      repeat (mark_cycles) @(negedge clk);
      mark_req = 0;
      repeat (4) @(negedge clk);
      if (slots[slot].done || ctr_parked.size() != 1 || mark_answered)
        fail($sformatf("read of %h did not wait for its held counter", line));

      // Release the counter and let the read finish
      ctr_hold = 0;
      wait fork;
      if (mark_at_answer) fail("the mark was still up at the counter answer");
    end
    if (!mark_answered) fail($sformatf("no counter answer seen for %h", line));
    slot_taken[slot] = 0;
    unlock_line(line);
    drain();

    if (mem_rd_count - reads != 1)
      fail($sformatf("%0d memory reads for one read of %h", mem_rd_count - reads, line));
    if (cry_decrypts - decrypts != 1)
      fail($sformatf("%0d decrypts for one read of %h", cry_decrypts - decrypts, line));
    if (poisoned) begin
      if (res.done.err || res.done.mp_fail || res.done.wfail)
        fail($sformatf("poisoned read of %h done with error %p", line, res.done));
      if (res.data !== ref_read(line))
        fail($sformatf(
             "poisoned read of %h returned %h, expected %h", line, res.data, ref_read(line)));
      if (mac_reads != macs) fail($sformatf("data MAC read for the poisoned read of %h", line));
      if (err_log.size() != errs)
        fail($sformatf("%0d error reports for the poisoned read", err_log.size() - errs));
    end else begin
      if (!res.done.err || !res.done.mp_fail || res.done.wfail || res.data != '0)
        fail($sformatf("read of %h after a %s gave %p data %h", line, kind, res.done, res.data));
      if (mac_reads - macs != 1)
        fail($sformatf("%0d MAC reads for the read of %h", mac_reads - macs, line));
      if (count_errs(ErrDataMac, line) != 1 || err_log.size() != errs + 1)
        fail($sformatf("%0d error reports for the read of %h", err_log.size() - errs, line));
      else if (err_log[errs].keyid != 6'd17 || err_log[errs].port != '0)
        fail($sformatf("report %p names the wrong key ID or port", err_log[errs]));
    end
  endtask

  task automatic test_mark_read();
    $display("mark_read: sequencer marks while a read of a line with a bad MAC waits");
    mark_case("poison mark", 44, 1'b0, 1'b0, 4);
    mark_case("poison mark", 45, 1'b0, 1'b0, 1);
    mark_case("poison mark", 48, 1'b0, 1'b0, 1, 1'b1);
    mark_case("poison mark", 49, 1'b0, 1'b0, 3, 1'b1);
    mark_case("MAC check", 46, 1'b1, 1'b0, 4);
    mark_case("poison mark of another line", 47, 1'b0, 1'b1, 4);
    drain();
    if (err_log.size() != 2)
      fail($sformatf("%0d error reports for two failed reads", err_log.size()));
  endtask
`endif

  task automatic test_mixed();
    region_t regions[$] = '{RegPlain, RegEncrypt, RegIntegrity, RegInit, RegLocked};
    $display("mixed: random traffic over every kind of region, 24 agents");
    random_traffic(regions, 24, 50, 3, 50);
    drain();
    $display("mixed: %0d reads, %0d writes, up to %0d crypto requests in flight", reads_done,
             writes_done, cry_in_flight_max);
    foreach (ref_data[l]) check_stored(l);
  endtask

  // Many crypto results in flight, late by different amounts, while the
  // trackers and the crypto port push back
  task automatic test_crypto_order();
    region_t regions[$] = '{RegEncrypt, RegIntegrity, RegPlain};
    p_cry_ready  = 90;
    cry_jitter   = 32;
    p_beat_ready = 70;
    p_buf_ready  = 70;
    mem_latency  = 10;
    $display("crypto_order: 64 agents, crypto results up to %0d cycles late", cry_jitter);
    random_traffic(regions, NumTrackers, 40, 4, 40);
    drain();
    $display("crypto_order: %0d reads, %0d writes, up to %0d crypto requests in flight",
             reads_done, writes_done, cry_in_flight_max);
    if (cry_in_flight_max <= CryptoLatency)
      fail($sformatf("only %0d crypto requests in flight", cry_in_flight_max));
    foreach (ref_data[l]) check_stored(l);
  endtask

  task automatic test_throughput();
    int unsigned     lines;
    longint unsigned start;
    real             rate;
    line_addr_t      pool  [$];
    $display("throughput: integrity reads of written lines, 60-cycle memory");
    mem_latency = 60;
    mem_jitter = 0;
    beat_interleave = 0;
    p_mem_req_ready = 100;
    p_beat_ready = 100;
    p_buf_ready = 100;
    p_ctr_ready = 100;
    p_mac_ready = 100;
    p_cry_ready = 100;
    cry_jitter = 0;
    ctr_latency_min = 3;
    ctr_latency_max = 3;
`ifdef MPDATA_REAL_SER
    u_md.p_ready = 100;
    u_md.latency_min = 3;
    u_md.latency_max = 3;
`endif
    lines = 640;
    // Place encrypted lines in DRAM directly, as a writer would have left them
    for (int i = 0; i < lines; i++) begin
      line_addr_t l;
      l = make_line(RegIntegrity, i / LinesPerPage, i % LinesPerPage);
      set_minor(l, 7'd1);
      ref_data[l] = random_line();
      ref_kid[l] = keyid_t'(i);
      mem[l] = ref_data[l] ^ keystream(ref_kid[l], addr_of(l), ctr_of(l));
      set_mac(l, data_tag(ref_kid[l], addr_of(l), ctr_of(l), mem[l]));
      pool.push_back(l);
    end
    start = cycle;
    for (int a = 0; a < NumTrackers; a++) begin
      automatic int agent = a;
      fork
        for (int i = agent; i < lines; i += NumTrackers) read_check(pool[i]);
      join_none
    end
    wait fork;
    rate = real'(lines) / real'(cycle - start);
    $display("throughput: %0d lines in %0d cycles, %0.3f lines per cycle (target 0.30)", lines,
             cycle - start, rate);
    if (rate < 0.30) fail($sformatf("encrypted read throughput %0.3f below 0.30", rate));
    drain();

    // Encrypted writes of fresh lines, each a whole line from a tracker
    $display("throughput: integrity writes of fresh lines, 60-cycle memory");
    mem_write_latency = 60;
    pool.delete();
    for (int i = 0; i < lines; i++) begin
      pool.push_back(make_line(RegIntegrity, 16 + i / LinesPerPage, i % LinesPerPage));
    end
    start = cycle;
    for (int a = 0; a < NumTrackers; a++) begin
      automatic int agent = a;
      fork
        for (int i = agent; i < lines; i += NumTrackers) begin
          write_line(pool[i], keyid_t'(i), random_line());
        end
      join_none
    end
    wait fork;
    rate = real'(lines) / real'(cycle - start);
    $display("throughput: %0d written lines in %0d cycles, %0.3f lines per cycle (target 0.30)",
             lines, cycle - start, rate);
    if (rate < 0.30) fail($sformatf("encrypted write throughput %0.3f below 0.30", rate));
    drain();
  endtask

  // Reset in the middle of traffic, checked idle while held, then used at once
  task automatic test_reset();
    region_t regions[$] = '{RegPlain, RegEncrypt, RegIntegrity, RegInit};
    $display("reset: reset in the middle of traffic, then traffic on fresh pages");
    fork
      random_traffic(regions, 32, 1000, 3, 50);
    join_none
    repeat (1500) @(posedge clk);
    disable fork;
    $display("reset: reset with %0d reads and %0d writes done", reads_done, writes_done);
    rst_n = 1'b0;
    repeat (6) begin
      @(negedge clk);
      if (mrd_req_ready || mwr_req_ready || mrd_beat_valid || mrd_done_valid || mwr_done_valid ||
          buf_rd_valid || mem_rd_req_valid || mem_wr_req_valid || ctr_req_valid ||
          mac_req_valid || cry_valid || err_valid || region_busy != '0 || !idle ||
          reenc_req_ready || reenc_done_valid || lock_page_busy)
        fail("unit not idle in reset");
    end
    // Forget the operations that reset cut off. Their lines are not used again.
    for (int t = 0; t < NumTrackers; t++) begin
      slot_taken[t] = 0;
      slots[t].busy = 0;
    end
    rd_queue.delete();
    wr_queue.delete();
    ctr_expect.delete();
    line_busy.delete();
    @(posedge clk);
    rst_n = 1'b1;
    fork
      write_line(make_line(RegIntegrity, 10, 0), 6'd9, random_line());
      read_check(make_line(RegPlain, 10, 1));
      read_check(make_line(RegEncrypt, 10, 2));
    join
    random_traffic(regions, 32, 30, 3, 50, 10);
    drain();
    $display("reset: %0d reads and %0d writes in all", reads_done, writes_done);
  endtask


  // Present a tracker read on the negative edge, ahead of the driver's own
  // register, so that it is valid at the next rising edge
  task automatic present_read(input line_addr_t line, output trk_idx_t slot);
    trk_rd_req_t req;
    lock_line(line);
    get_slot(slot);
    slots[slot] = '{
        busy: 1,
        write: 0,
        accepted: 0,
        done: 0,
        line: line,
        got: '0,
        beats: '0,
        result: '0
    };
    req = '{
        req: '{
            slot: slot,
            addr: addr_of(line),
            keyid: kid_of(line),
            port: '0,
            unique_wr: 1'b0
        },
        poisoned: 1'b0
    };
    rd_queue.push_back(req);
    mrd_req_valid = 1'b1;
    mrd_req = req;
  endtask

  // Count rising edges until the unit takes the slot's read and until its
  // memory read request is taken, then wait for the read and compare its
  // data with the model
  task automatic finish_read(input line_addr_t line, input trk_idx_t slot,
                             output int unsigned take_edges, output int unsigned leave_edges);
    int unsigned edges;
    edges = 0;
    take_edges = 0;
    leave_edges = 0;
    while (leave_edges == 0) begin
      @(posedge clk);
      edges++;
      if (take_edges == 0 && mrd_req_valid && mrd_req_ready && mrd_req.req.slot == slot)
        take_edges = edges;
      if (mem_rd_req_valid && mem_rd_req_ready && mem_rd_req.slot == slot) begin
        leave_edges = edges;
        if (mem_rd_req.addr !== addr_of(line))
          fail($sformatf(
               "memory read of slot %0d at %h, expected %h", slot, mem_rd_req.addr, addr_of(line)));
        if (take_edges == 0)
          fail($sformatf("memory read of line %h left before it was taken", line));
      end
      if (edges > 1000) begin
        fail($sformatf("memory read of line %h never left", line));
        leave_edges = edges;
      end
    end
    while (!slots[slot].done) @(posedge clk);
    if (slots[slot].result.err)
      fail($sformatf("read of %h done with error %p", line, slots[slot].result));
    else if (slots[slot].beats != 2'b11)
      fail($sformatf("read of %h done after beats %b", line, slots[slot].beats));
    else if (slots[slot].got !== ref_read(line))
      fail($sformatf("read of %h returned %h, expected %h", line, slots[slot].got, ref_read(line)));
    slots[slot].busy = 0;
    slot_taken[slot] = 0;
    unlock_line(line);
    reads_done++;
  endtask

  // Reset the unit, release reset on a negative edge with a read already
  // presented, then repeat the read with the unit idle. The unit holds a read
  // presented at the release until the second rising edge, so the memory
  // request is timed from the cycle the unit takes it.
  task automatic first_cycle_case(input line_addr_t line, input string kind);
    trk_idx_t    slot;
    int unsigned first_take;
    int unsigned first_leave;
    int unsigned idle_take;
    int unsigned idle_leave;
    drain();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (mem_rd_req_valid || mrd_beat_valid || mrd_done_valid || ctr_req_valid || cry_valid || !idle)
      fail("unit not idle in reset");
    rst_n = 1'b1;
    present_read(line, slot);
    finish_read(line, slot, first_take, first_leave);
    drain();

    // Measure the same read with the unit idle
    repeat (10) @(negedge clk);
    present_read(line, slot);
    finish_read(line, slot, idle_take, idle_leave);
    $display("first_cycle: %s read of %h after reset taken at edge %0d, left at edge %0d", kind,
             line, first_take, first_leave);
    $display("first_cycle: %s read of %h when idle taken at edge %0d, left at edge %0d", kind,
             line, idle_take, idle_leave);
    if (first_take != 2)
      fail($sformatf(
           "%s read presented at the release taken at edge %0d, not at the second edge",
           kind,
           first_take
           ));
    if (first_leave - first_take != idle_leave - idle_take)
      fail($sformatf(
           "%s read taken in the first cycle after reset left %0d edges after its take, not %0d",
           kind,
           first_leave - first_take,
           idle_leave - idle_take
           ));
  endtask

  // Read valid in the first cycle after reset, with the memory port ready
  // throughout
  task automatic test_first_cycle(input bit plain);
    line_addr_t line;
    $display("first_cycle: %s read presented in the first cycle after reset",
             plain ? "plaintext" : "integrity");
    mem_latency = 20;
    mem_jitter = 0;
    mem_ready_in_reset = 1;
    p_mem_req_ready = 100;
    p_beat_ready = 100;
    p_buf_ready = 100;
    p_ctr_ready = 100;
    p_mac_ready = 100;
    p_cry_ready = 100;
    cry_jitter = 0;
    ctr_latency_min = 3;
    ctr_latency_max = 3;
`ifdef MPDATA_REAL_SER
    u_md.p_ready = 100;
    u_md.latency_min = 3;
    u_md.latency_max = 3;
`endif

    if (plain) begin
      first_cycle_case(make_line(RegPlain, 20, 6), "plaintext");
    end else begin
      // Place an integrity line in DRAM, as a writer would have left it
      line = make_line(RegIntegrity, 20, 5);
      set_minor(line, 7'd1);
      ref_data[line] = random_line();
      ref_kid[line] = 6'd13;
      mem[line] = ref_data[line] ^ keystream(ref_kid[line], addr_of(line), ctr_of(line));
      set_mac(line, data_tag(ref_kid[line], addr_of(line), ctr_of(line), mem[line]));
      first_cycle_case(line, "integrity");
    end
    drain();
    $display("first_cycle: %0d reads in all", reads_done);
  endtask

  // Page re-encryption

  function automatic int unsigned count_reenc(line_addr_t any_line, bit fail_bit, bit err_bit);
    int unsigned n;
    n = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l;
      l = page_line(any_line, i);
      if (reenc_of.exists(l) && reenc_of[l].fail == fail_bit && reenc_of[l].err == err_bit) n++;
    end
    return n;
  endfunction

  // Write the lines of a page under several key IDs, some twice, leaving some
  // at minor 0
  task automatic fill_page(input line_addr_t base, input int unsigned gap);
    for (int i = 0; i < LinesPerPage; i++) begin
      automatic line_addr_t l = page_line(base, i);
      automatic int n = i;
      if (gap != 0 && i % gap == 3) continue;
      fork
        begin
          write_line(l, keyid_t'(n % 7 + 1), random_line());
          if (n % 3 == 0) write_line(l, keyid_t'(n % 5 + 20), random_line());
        end
      join_none
    end
    wait fork;
    drain();
  endtask

  task automatic test_reenc(input region_t region, input string name);
    line_addr_t      base;
    longint unsigned cycles;
    int unsigned     lines;
    int unsigned     decrypts;
    int unsigned     encrypts;
    int unsigned     reads;
    int unsigned     writes;
    int unsigned     macs_read;
    int unsigned     macs_written;
    int              skip;
    $display("%s: re-encrypt a page written under several key IDs", name);
    base = make_line(region, 20, 0);
    skip = 9;
    fill_page(base, 5);
    lines = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (i != skip && minor_of(page_line(base, i)) != '0) lines++;
    end
    decrypts = cry_decrypts;
    encrypts = cry_encrypts;
    reads = mem_rd_count;
    writes = mem_wr_count;
    macs_read = mac_reads;
    macs_written = mac_writes;
    reenc_page(base, skip, 3'd3, SequencerReserve, cycles);
    drain();
    if (count_reenc(base, 0, 0) != lines)
      fail($sformatf("%0d of %0d line operations done cleanly", count_reenc(base, 0, 0), lines));
    if (cry_decrypts - decrypts != lines || cry_encrypts - encrypts != lines)
      fail($sformatf(
           "%0d decrypts and %0d encrypts for %0d lines",
           cry_decrypts - decrypts,
           cry_encrypts - encrypts,
           lines
           ));
    if (mem_rd_count - reads != lines || mem_wr_count - writes != lines)
      fail($sformatf(
           "%0d reads and %0d writes for %0d lines",
           mem_rd_count - reads,
           mem_wr_count - writes,
           lines
           ));
    if (region == RegIntegrity && (mac_reads - macs_read != lines ||
                                   mac_writes - macs_written != lines))
      fail($sformatf(
           "%0d MAC reads and %0d MAC writes for %0d lines",
           mac_reads - macs_read,
           mac_writes - macs_written,
           lines
           ));
    if (region != RegIntegrity && (mac_reads != macs_read || mac_writes != macs_written))
      fail("data MAC traffic in an encrypt-only page");
    if (err_log.size() != 0) fail($sformatf("%0d error reports", err_log.size()));
    // The overflowing line is written next with the new counters
    write_line(page_line(base, skip), 6'd40, random_line());
    for (int i = 0; i < LinesPerPage; i++) begin
      if (ref_data.exists(page_line(base, i))) check_stored(page_line(base, i));
      read_check(page_line(base, i));
    end
    drain();
    if (cycles > 900) fail($sformatf("page re-encryption took %0d cycles", cycles));
  endtask

  // A line whose MAC does not match is written with a MAC that cannot match,
  // and its done tells the sequencer of the mismatch, which the data path
  // does not record. A MAC that cannot be read fails the line without a
  // mismatch, since its metadata failure is recorded elsewhere.
  task automatic test_reenc_mac_fail();
    line_addr_t      base;
    line_addr_t      bad_mac;
    line_addr_t      bad_data;
    line_addr_t      bad_md;
    bit              lost     [line_addr_t];
    longint unsigned cycles;
    cry_ctr_t        ctr;
    line_data_t      cipher;
    result_t         res;
    $display("reenc_mac_fail: lines whose MAC fails or cannot be read stay poisoned, unrecorded");
    base = make_line(RegIntegrity, 21, 0);
    fill_page(base, 0);
    bad_mac  = page_line(base, 5);
    bad_data = page_line(base, 40);
    bad_md   = page_line(base, 20);
    set_mac(bad_mac, mac_of(bad_mac) ^ (mac_t'(1) << 9));
    mem[bad_data][100] = !mem[bad_data][100];
    // The serializer fails the whole MAC line, its stand-in only the line's MAC
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l;
      l = page_line(base, i);
      if (RealSeq ? (md_dmac_line(l) == md_dmac_line(bad_md)) : (l == bad_md)) lost[l] = 1;
    end
    set_mac_fail(bad_md, 1);
    reenc_page(base, -1, 3'd2, SequencerReserve, cycles);
    drain();
    set_mac_fail(bad_md, 0);
    foreach (reenc_of[l]) begin
      if (line_page(l) != line_page(base)) continue;
      if (l == bad_mac || l == bad_data) begin
        if (!reenc_of[l].fail || !reenc_of[l].mismatch || reenc_of[l].err)
          fail($sformatf("line %h with a bad MAC done with %p", l, reenc_of[l]));
      end else if (lost.exists(l)) begin
        if (!reenc_of[l].fail || reenc_of[l].mismatch || reenc_of[l].err)
          fail($sformatf("line %h whose MAC read failed done with %p", l, reenc_of[l]));
      end else if (reenc_of[l].fail || reenc_of[l].mismatch || reenc_of[l].err) begin
        fail($sformatf("good line %h done with %p", l, reenc_of[l]));
      end
    end
    if (count_reenc(base, 0, 0) != LinesPerPage - 2 - lost.size())
      fail($sformatf("%0d good lines done cleanly", count_reenc(base, 0, 0)));
    if (err_log.size() != 0)
      fail($sformatf("%0d error reports during the re-encryption", err_log.size()));
    // The line keeps its plaintext under the new counter, with the MAC inverted
    ctr = ctr_of(bad_mac);
    cipher = ref_read(bad_mac) ^ keystream(kid_of(bad_mac), addr_of(bad_mac), ctr);
    if (mem_get(bad_mac) !== cipher) fail("line with a bad MAC not encrypted again");
    if (mac_of(bad_mac) !== ~data_tag(kid_of(bad_mac), addr_of(bad_mac), ctr, cipher))
      fail("line with a bad MAC written with a MAC that can match");
    read_line(bad_mac, res);
    if (!res.done.err || !res.done.mp_fail || res.data != '0)
      fail($sformatf("read of a line that failed re-encryption gave %p", res.done));
    read_line(bad_data, res);
    if (!res.done.err || !res.done.mp_fail || res.data != '0)
      fail($sformatf("read of a line that failed re-encryption gave %p", res.done));
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l;
      l = page_line(base, i);
      if (l != bad_mac && l != bad_data && !lost.exists(l)) read_check(l);
    end
    drain();
    if (count_errs(
            ErrDataMac, bad_mac
        ) != 1 || count_errs(
            ErrDataMac, bad_data
        ) != 1 || err_log.size() != 2)
      fail($sformatf("%0d error reports after two poisoned reads", err_log.size()));
    foreach (err_log[i]) begin
      if (err_log[i].keyid != kid_of(err_log[i].addr) || err_log[i].port != '0)
        fail($sformatf("report %p names the wrong key ID or port", err_log[i]));
    end
  endtask

  task automatic test_reenc_mem_error();
    line_addr_t      base;
    line_addr_t      rd_once;
    line_addr_t      rd_twice;
    line_addr_t      wr_once;
    line_addr_t      wr_twice;
    line_data_t      old_rd;
    line_data_t      old_wr;
    int unsigned     rd_writes;
    longint unsigned cycles;
    $display("reenc_mem_error: memory errors once and twice on line reads and writes");
    base = make_line(RegIntegrity, 22, 0);
    fill_page(base, 0);
    rd_once = page_line(base, 2);
    rd_twice = page_line(base, 3);
    wr_once = page_line(base, 4);
    wr_twice = page_line(base, 5);
    inject_rd_err[rd_once] = 1;
    inject_rd_err[rd_twice] = 2;
    inject_wr_err[wr_once] = 1;
    inject_wr_err[wr_twice] = 2;
    old_rd = mem_get(rd_twice);
    old_wr = mem_get(wr_twice);
    rd_writes = mem_writes[rd_twice];
    reenc_page(base, -1, 3'd4, SequencerReserve, cycles);
    drain();
    if (reenc_of[rd_twice].fail || !reenc_of[rd_twice].err || reenc_of[wr_twice].fail ||
        !reenc_of[wr_twice].err)
      fail($sformatf("failed lines done with %p and %p", reenc_of[rd_twice], reenc_of[wr_twice]));
    if (count_reenc(base, 0, 0) != LinesPerPage - 2)
      fail($sformatf("%0d other lines done cleanly", count_reenc(base, 0, 0)));
    if (count_errs(
            ErrMemRead, rd_twice
        ) != 1 || count_errs(
            ErrMemWrite, wr_twice
        ) != 1 || err_log.size() != 2)
      fail($sformatf("%0d error reports for two failed lines", err_log.size()));
    foreach (err_log[i]) begin
      if (err_log[i].keyid != kid_of(err_log[i].addr) || err_log[i].port != 3'd4)
        fail($sformatf("report %p names the wrong key ID or port", err_log[i]));
    end
    if (mem_get(rd_twice) !== old_rd || mem_writes[rd_twice] != rd_writes)
      fail("a line whose read failed was written");
    if (mem_get(wr_twice) !== old_wr) fail("a failed write changed DRAM");
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l;
      l = page_line(base, i);
      if (l != rd_twice && l != wr_twice) begin
        check_stored(l);
        read_check(l);
      end
    end
    drain();
  endtask

  task automatic test_reenc_blocked();
    region_t     regions  [          2] = '{RegInit, RegLocked};
    line_addr_t  late     [          $];
    line_data_t  stored   [line_addr_t];
    int unsigned reads;
    int unsigned writes;
    int unsigned decrypts;
    $display("reenc_blocked: line operations of initializing and locked regions write nothing");
    reads = mem_rd_count;
    writes = mem_wr_count;
    decrypts = cry_decrypts;
    foreach (regions[r]) begin
      for (int i = 0; i < 4; i++) begin
        automatic line_addr_t l = make_line(regions[r], 23, i);
        set_minor(l, 7'd3);
        void'(mem_get(l));
        fork
          begin
            reenc_done_t res;
            reenc_op(l, 3'd1, res);
            if (res.fail || res.err) fail($sformatf("blocked line %h done with %p", l, res));
          end
        join_none
      end
    end
    wait fork;
    drain();
    if (mem_rd_count != reads || mem_wr_count != writes || cry_decrypts != decrypts ||
        mac_reads != 0 || mac_writes != 0)
      fail("a line operation of a blocked region reached memory, the engine or the MACs");
    // A region that starts initializing while its lines are re-encrypted
    for (int i = 0; i < 8; i++) late.push_back(make_line(RegLate, 24, i));
    foreach (late[i]) write_line(late[i], keyid_t'(i + 1), random_line());
    drain();
    foreach (late[i]) stored[late[i]] = mem_get(late[i]);
    writes = mem_wr_count;
    foreach (late[i]) begin
      automatic line_addr_t l = late[i];
      fork
        begin
          reenc_done_t res;
          reenc_op(l, 3'd1, res);
          if (res.fail || res.err) fail($sformatf("discarded line %h done with %p", l, res));
        end
      join_none
    end
    repeat (20) @(negedge clk);
    region_init[RegLate] = 1'b1;
    wait fork;
    drain();
    if (mem_wr_count != writes) fail("a line of an initializing region was written");
    foreach (late[i]) begin
      if (mem_get(late[i]) !== stored[late[i]]) fail($sformatf("line %h changed", late[i]));
    end
    @(negedge clk);
    region_init[RegLate] = 1'b0;
`ifndef MPDATA_REAL_SER
    // Tracker writes that wait for their counters while the region begins
    // initializing, as the overflowing write does, are dropped too. Only
    // the serializer stand-in can hold their counters.
    late.delete();
    for (int i = 0; i < 4; i++) late.push_back(make_line(RegLate, 26, i));
    foreach (late[i]) write_line(late[i], keyid_t'(i + 1), random_line());
    drain();
    foreach (late[i]) stored[late[i]] = mem_get(late[i]);
    writes = mem_wr_count;
    ctr_hold = 1;
    ctr_hold_page = line_page(late[0]);
    foreach (late[i]) begin
      automatic line_addr_t l = late[i];
      fork
        write_line(l, 6'd50, random_line());
      join_none
    end
    while (ctr_parked.size() < late.size()) @(posedge clk);
    @(negedge clk);
    region_init[RegLate] = 1'b1;
    repeat (2) @(posedge clk);
    ctr_hold = 0;
    wait fork;
    drain();
    if (mem_wr_count != writes) fail("a write of an initializing region reached memory");
    foreach (late[i]) begin
      if (mem_get(late[i]) !== stored[late[i]]) fail($sformatf("line %h changed", late[i]));
    end
    @(negedge clk);
    region_init[RegLate] = 1'b0;
`endif
    if (err_log.size() != 0) fail("blocked line operations were reported");
  endtask

  // Re-encrypt pages while random traffic runs on them and on other pages
  task automatic reenc_under_traffic(input region_t regions[$], input int unsigned agents,
                                     input int unsigned ops, input int unsigned pages,
                                     input int unsigned page_base, input int unsigned rounds);
    for (int p = 0; p < pages; p++) begin
      fill_page(make_line(RegEncrypt, page_base + p, 0), 0);
      fill_page(make_line(RegIntegrity, page_base + p, 0), 0);
    end
    fork
      random_traffic(regions, agents, ops, pages, 50, page_base);
      begin
        for (int n = 0; n < rounds; n++) begin
          line_addr_t      base;
          longint unsigned cycles;
          region_t         region;
          repeat (50 + $urandom_range(150)) @(posedge clk);
          region = (n % 2 != 0) ? RegEncrypt : RegIntegrity;
          base   = make_line(region, page_base + $urandom_range(pages - 1), 0);
          reenc_page(base, -1, port_idx_t'(n % NumPorts), SequencerReserve, cycles);
        end
      end
    join
    drain();
    foreach (ref_data[l]) check_stored(l);
    foreach (reenc_of[l]) begin
      if (reenc_of[l].fail || reenc_of[l].err)
        fail($sformatf("line operation of %h done with %p", l, reenc_of[l]));
    end
    if (err_log.size() != 0) fail($sformatf("%0d error reports", err_log.size()));
    $display("reenc: %0d reads, %0d writes, %0d line operations, %0d counters held", reads_done,
             writes_done, reenc_of.size(), ctr_parked_total);
    $display("reenc: lock_page_busy high %0d cycles (%0d for held counters), low %0d locked",
             busy_high_cycles, busy_held_cycles, busy_low_locked_cycles);
  endtask

  task automatic test_reenc_mixed();
    region_t regions[$] = '{RegPlain, RegEncrypt, RegIntegrity};
    $display("reenc_mixed: pages re-encrypted under random traffic from 24 agents");
    reenc_under_traffic(regions, 24, 60, 4, 30, 6);
    if (reenc_in_flight_max < SequencerReserve)
      fail($sformatf("only %0d line operations in flight", reenc_in_flight_max));
  endtask

  task automatic test_lock_busy();
    region_t regions[$] = '{RegEncrypt, RegIntegrity};
    $display("lock_busy: page drain against the model, traffic on the locked page");
    mem_latency = 90;
    reenc_under_traffic(regions, 12, 60, 1, 50, 4);
    if (busy_held_cycles == 0 || busy_low_locked_cycles == 0 || ctr_parked_total == 0)
      fail("the page drain was not exercised");
  endtask

  // An overflowing write re-encrypts its page through the serializer's
  // sequencer, with a bad MAC and a failing read among the lines
  task automatic test_reenc_overflow(input region_t region, input string name);
    line_addr_t      base;
    line_addr_t      over;
    line_addr_t      bad_mac;
    line_addr_t      bad_read;
    major_t          major;
    minor_t          minors    [LinesPerPage];
    int unsigned     reads;
    int unsigned     lines;
    bit              integrity;
    longint unsigned start;
    $display("%s: a write at minor 127 re-encrypts its page", name);
    integrity = region_mode[region] == ModeIntegrity;
    base = make_line(region, 25, 0);
    fill_page(base, 5);
    over = page_line(base, 9);
    bad_mac = page_line(base, 12);
    bad_read = page_line(base, 14);
    // Raise the line to the last minor, with DRAM as its writer left it
    set_minor(over, MinorMax);
    mem[over] = ref_read(over) ^ keystream(kid_of(over), addr_of(over), ctr_of(over));
    set_mac(over, data_tag(kid_of(over), addr_of(over), ctr_of(over), mem[over]));
    if (integrity) set_mac(bad_mac, mac_of(bad_mac) ^ (mac_t'(1) << 33));
    inject_rd_err[bad_read] = 2;
    major = major_of(base);
    lines = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      minors[i] = minor_of(page_line(base, i));
      if (i != 9 && minors[i] != '0) lines++;
    end
    reads = mem_rd_count;
    start = cycle;
    write_line(over, 6'd33, random_line());
    $display("%s: the overflowing write took %0d cycles (page target 900)", name, cycle - start);
    if (cycle - start > 900) fail("page re-encryption over 900 cycles");
    drain();
    $display("%s: %0d memory reads for %0d lines, %0d marks, %0d error reports", name,
             mem_rd_count - reads, lines, marks.size(), err_log.size());
    if (major_of(base) != major + 1'b1) fail("major counter not raised once");
    for (int i = 0; i < LinesPerPage; i++) begin
      if (minor_of(page_line(base, i)) != ((minors[i] != '0) ? 7'd1 : 7'd0))
        fail($sformatf(
             "line %0d has minor %0d after the re-encryption", i, minor_of(page_line(base, i))));
    end
    if (mem_rd_count - reads != lines) fail("not every line of the page was read once");
    if (marks.size() != 1 || !marks.exists(bad_read)) fail("the failed line was not marked alone");
    if (count_errs(ErrMemRead, bad_read) != 1) fail("no memory read record for the failed line");
    // The mismatch goes back to the sequencer, unrecorded here
    if (integrity) begin
      reenc_done_t got;
      got = reenc_seen.exists(bad_mac) ? reenc_seen[bad_mac] : '0;
      if (!got.fail || !got.mismatch || got.err)
        fail($sformatf("the line with a bad MAC was done with %p", got));
    end
    if (err_log.size() != 1) fail($sformatf("%0d error reports", err_log.size()));
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l;
      l = page_line(base, i);
      if (l == bad_read || (integrity && l == bad_mac)) continue;
      if (ref_data.exists(l)) check_stored(l);
      read_check(l);
    end
    drain();
  endtask

  // Reset while a page is re-encrypted under traffic, then line operations
  // from the first cycle after reset
  task automatic test_reenc_reset();
    region_t         regions[$] = '{RegPlain, RegEncrypt, RegIntegrity};
    line_addr_t      cut;
    line_addr_t      fresh;
    longint unsigned cycles;
    $display("reenc_reset: reset in the middle of a page re-encryption and traffic");
    cut   = make_line(RegIntegrity, 60, 0);
    fresh = make_line(RegEncrypt, 61, 0);
    fill_page(cut, 0);
    fill_page(fresh, 5);
    fork
      random_traffic(regions, 16, 1000, 2, 50, 62);
      reenc_page(cut, -1, 3'd1, SequencerReserve, cycles);
    join_none
    while (reenc_in_flight < SequencerReserve / 2) @(posedge clk);
    repeat (40) @(posedge clk);
    disable fork;
    $display("reenc_reset: reset with %0d line operations in flight", reenc_in_flight);
    rst_n = 1'b0;
    repeat (6) begin
      @(negedge clk);
      if (mrd_req_ready || mwr_req_ready || mrd_beat_valid || mrd_done_valid || mwr_done_valid ||
          buf_rd_valid || mem_rd_req_valid || mem_wr_req_valid || ctr_req_valid ||
          mac_req_valid || cry_valid || err_valid || region_busy != '0 || !idle ||
          reenc_req_ready || reenc_done_valid || lock_page_busy)
        fail("unit not idle in reset");
    end
    // Forget what reset cut off. The cut pages are not used again.
    for (int t = 0; t < NumTrackers; t++) begin
      slot_taken[t] = 0;
      slots[t].busy = 0;
      reenc_out[t]  = 0;
    end
    rd_queue.delete();
    wr_queue.delete();
    reenc_queue.delete();
    ctr_expect.delete();
    line_busy.delete();
    reenc_in_flight = 0;
    lock_req = 0;
    ctr_hold = 0;
    @(posedge clk);
    rst_n = 1'b1;
    // Re-encrypt a page from the first cycle, as the sequencer would once
    // the page is locked and drained
    for (int i = 0; i < LinesPerPage; i++) begin
      automatic line_addr_t l = page_line(fresh, i);
      if (minor_of(l) == '0) continue;
      fork
        begin
          reenc_done_t res;
          reenc_op(l, 3'd2, res);
          if (res.fail || res.err) fail($sformatf("line %h done with %p after reset", l, res));
        end
      join_none
    end
    wait fork;
    rekey_page(fresh);
    for (int i = 0; i < LinesPerPage; i++) begin
      if (ref_data.exists(page_line(fresh, i))) check_stored(page_line(fresh, i));
      read_check(page_line(fresh, i));
    end
    random_traffic(regions, 16, 30, 2, 50, 70);
    drain();
    if (err_log.size() != 0) fail($sformatf("%0d error reports", err_log.size()));
  endtask

  // Watchdog
  initial begin
    #(2 * WatchdogCycles);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  initial begin
    errors = 0;
    rst_n = 1'b0;
    rd_next_id = 0;
    beat_job = -1;
    setup_regions();
    for (int s = 0; s < NumTrackers; s++) slot_taken[s] = 0;
    for (int i = 0; i < 6; i++) lines_of_zero.push_back(make_line(RegIntegrity, 0, 10 + i));
    for (int i = 0; i < 6; i++) lines_of_zero.push_back(make_line(RegEncrypt, 0, 10 + i));
    if (!$value$plusargs("test=%s", test_name)) test_name = "plain";
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $display("mpdata test %s", test_name);
    case (test_name)
      "plain": test_plain();
      "encrypt": test_rw(RegEncrypt, "encrypt");
      "integrity": test_rw(RegIntegrity, "integrity");
      "zero": test_zero();
      "mac_flip": test_mac_flip();
      "cipher_flip": test_cipher_flip();
      "mem_error": test_mem_error();
      "init_discard": test_init_discard();
      "locked_unique": test_locked_unique();
`ifndef MPDATA_REAL_SER
"locked_mac_write": test_locked_mac_write();
      "mark_read": test_mark_read();
`endif
      "overflow": test_overflow();
      "page_writes": test_page_writes();
      "md_fail": test_md_fail();
      "poison_read": test_poison_read(1'b1);
      "unpoisoned_read": test_poison_read(1'b0);
      "mixed": test_mixed();
      "crypto_order": test_crypto_order();
      "throughput": test_throughput();
      "reset": test_reset();
      "first_cycle": test_first_cycle(1'b0);
      "first_cycle_plain": test_first_cycle(1'b1);
      "reenc_encrypt": test_reenc(RegEncrypt, "reenc_encrypt");
      "reenc_integrity": test_reenc(RegIntegrity, "reenc_integrity");
      "reenc_mac_fail": test_reenc_mac_fail();
      "reenc_mem_error": test_reenc_mem_error();
      "reenc_blocked": test_reenc_blocked();
      "reenc_mixed": test_reenc_mixed();
      "lock_busy": test_lock_busy();
      "reenc_reset": test_reenc_reset();
      "reenc_overflow_encrypt": test_reenc_overflow(RegEncrypt, "reenc_overflow_encrypt");
      "reenc_overflow_integrity": test_reenc_overflow(RegIntegrity, "reenc_overflow_integrity");
      default: fail({"unknown test ", test_name});
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
