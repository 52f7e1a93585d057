// Snoop filter unit testbench

module nhn_sf_tb;
  import nhn_pkg::*;

  localparam int unsigned RandomCycles = 200000;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned HotSets = 24;

  logic                                              clk;
  logic                                              rst_n;
  logic                                              clear_req;
  logic                                              busy;
  logic                                              rd_en;
  sf_set_t                                           rd_set;
  sf_set_entries_t                                   rd_entries;
  sf_way_mask_t                                      rd_ce;
  sf_way_mask_t                                      rd_ue;
  logic                                              wr_en;
  sf_set_t                                           wr_set;
  sf_set_entries_t                                   wr_entries;
  logic                                              wr_check_valid;
  nhn_pipe_pkg::sf_set_checks_t                      wr_check;
  nhn_pipe_pkg::sf_set_checks_t                      enc_check;
  nhn_pipe_pkg::sf_set_checks_t                      check_flips;
  logic                         [ScrubIntervalW-1:0] scrub_interval;
  logic                                              scrub_req;
  sf_set_t                                           scrub_set;
  logic                                              scrub_ack;

  nhn_sf u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_req_i     (clear_req),
      .clear_keep_i    (1'b0),
      .fenced_i        ('0),
      .busy_o          (busy),
      .rd_en_i         (rd_en),
      .rd_set_i        (rd_set),
      .rd_entries_o    (rd_entries),
      .rd_ce_o         (rd_ce),
      .rd_ue_o         (rd_ue),
      .wr_en_i         (wr_en),
      .wr_set_i        (wr_set),
      .wr_entries_i    (wr_entries),
      .wr_check_valid_i(wr_check_valid),
      .wr_check_i      (wr_check),
      .scrub_interval_i(scrub_interval),
      .scrub_req_o     (scrub_req),
      .scrub_set_o     (scrub_set),
      .scrub_ack_i     (scrub_ack)
  );

  // Make check bits for the written set, with chosen bits inverted
  for (genvar w = 0; w < SfWays; w++) begin : g_check_gen
    logic [SfCodeW-1:0] code;

    nhn_secded_enc #(
        .DataW(SfEntryW)
    ) u_enc (
        .data_i(wr_entries[w]),
        .code_o(code)
    );

    assign enc_check[w] = code[SfCodeW-1:SfEntryW];
  end

  assign wr_check = enc_check ^ check_flips;

  // Array model, one entry per set and way
  sf_set_entries_t model     [SfSets];

  int unsigned     errors;
  longint unsigned cycle;
  string           test_name;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung test
  initial begin
    cycle = 0;
    wait (cycle == WatchdogCycles);
    fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
  end

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: %s at cycle %0d", msg, cycle);
    $error("%s", msg);
    $finish;
  endtask

  function automatic sf_entry_t random_entry();
    sf_entry_t entry;
    entry.valid     = 1'($urandom);
    entry.is_unique = 1'($urandom);
    entry.presence  = core_mask_t'($urandom);
    entry.owner     = keyid_t'($urandom);
    entry.poison    = 1'($urandom);
    entry.tag       = sf_tag_t'($urandom);
    // Write an invalid entry with the poison flag only as the lost mark, as the pipeline does
    if (!entry.valid && entry.poison) entry = nhn_pipe_pkg::SfLostEntry;
    return entry;
  endfunction

  // Clear the poison flag of an invalid entry in a bit pattern, because the pipeline writes such
  // an entry only as the lost mark
  function automatic sf_set_entries_t as_written(sf_set_entries_t entries);
    for (int w = 0; w < SfWays; w++) if (!entries[w].valid) entries[w].poison = 1'b0;
    return entries;
  endfunction

  function automatic sf_set_entries_t random_set_entries();
    sf_set_entries_t entries;
    for (int w = 0; w < SfWays; w++) entries[w] = random_entry();
    return entries;
  endfunction

  function automatic sf_set_t random_set_in_bank(sf_bank_t bank);
    sf_set_t set;
    set = sf_set_t'($urandom);
    set[SfBankW-1:0] = bank;
    return set;
  endfunction

  // Idle every input
  task automatic idle_inputs();
    clear_req      = 1'b0;
    rd_en          = 1'b0;
    rd_set         = '0;
    wr_en          = 1'b0;
    wr_set         = '0;
    wr_entries     = '0;
    scrub_ack      = 1'b0;
    wr_check_valid = 1'b0;
    check_flips    = '0;
  endtask

  // Compare the outputs with a read issued in the cycle before
  task automatic check_read(sf_set_t set, sf_set_entries_t expected, sf_way_mask_t exp_ce,
                            sf_way_mask_t exp_ue);
    for (int w = 0; w < SfWays; w++) begin
      if (rd_entries[w] !== expected[w]) begin
        fail($sformatf("set %0d way %0d read %h, expected %h", set, w, rd_entries[w], expected[w]));
      end
    end
    if (rd_ce !== exp_ce) fail($sformatf("set %0d ce %h, expected %h", set, rd_ce, exp_ce));
    if (rd_ue !== exp_ue) fail($sformatf("set %0d ue %h, expected %h", set, rd_ue, exp_ue));
  endtask

  // Drive one cycle with an optional read and write, then check the read.
  // raw_flips marks stored data bits that an uncorrectable entry returns inverted.
  task automatic step(input logic do_rd, input sf_set_t r_set, input logic do_wr,
                      input sf_set_t w_set, input sf_set_entries_t w_entries,
                      input sf_way_mask_t exp_ce = '0, input sf_way_mask_t exp_ue = '0,
                      input sf_set_entries_t raw_flips = '0);
    sf_set_entries_t expected;
    expected   = model[r_set] ^ raw_flips;
    rd_en      = do_rd;
    rd_set     = r_set;
    wr_en      = do_wr;
    wr_set     = w_set;
    wr_entries = w_entries;
    if (do_wr) model[w_set] = w_entries;
    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    if (do_rd) check_read(r_set, expected, exp_ce, exp_ue);
  endtask

  task automatic read_set(input sf_set_t set, input sf_way_mask_t exp_ce = '0,
                          input sf_way_mask_t exp_ue = '0, input sf_set_entries_t raw_flips = '0);
    step(1'b1, set, 1'b0, '0, '0, exp_ce, exp_ue, raw_flips);
  endtask

  task automatic write_set(sf_set_t set, sf_set_entries_t entries);
    step(1'b0, '0, 1'b1, set, entries);
  endtask

  task automatic idle_cycle();
    step(1'b0, '0, 1'b0, '0, '0);
  endtask

  // Flip one stored bit through the RAM model
  task automatic flip(sf_set_t set, int unsigned bit_index);
    int unsigned row;
    sf_bank_t    bank;
    row  = set >> SfBankW;
    bank = set_bank(set);
    case (bank)
      2'd0: u_dut.g_bank[0].u_ram.flip_bit(row, bit_index);
      2'd1: u_dut.g_bank[1].u_ram.flip_bit(row, bit_index);
      2'd2: u_dut.g_bank[2].u_ram.flip_bit(row, bit_index);
      default: u_dut.g_bank[3].u_ram.flip_bit(row, bit_index);
    endcase

    // Let the wrapper apply the flip before the next one, because it keeps
    // only the last request of a time step
    #0;
  endtask

  // Count busy cycles from the current falling edge
  task automatic measure_busy(output int unsigned busy_cycles);
    busy_cycles = 0;
    while (busy === 1'b1) begin
      busy_cycles++;
      if (scrub_req !== 1'b0) fail("scrub request while busy");
      @(negedge clk);
    end
    if (busy !== 1'b0) fail("busy unknown");
  endtask

  // Assert reset part way into a cycle, release it on a falling edge and
  // time the clear that follows
  task automatic reset_dut(int unsigned offset = 0);
    int unsigned busy_cycles;
    #(offset);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    if (busy !== 1'b1) fail("busy low in reset");
    rst_n = 1'b1;
    measure_busy(busy_cycles);
    $display("reset clear took %0d cycles", busy_cycles);
    if (busy_cycles != SfClearCycles) begin
      fail($sformatf("reset clear took %0d cycles, expected %0d", busy_cycles, SfClearCycles));
    end
    for (int s = 0; s < SfSets; s++) model[s] = '0;
  endtask

  // Read every set back against the model
  task automatic sweep_check();
    for (int s = 0; s < SfSets; s++) read_set(sf_set_t'(s));
    idle_cycle();
  endtask

  task automatic test_directed();
    sf_set_entries_t pattern;
    sf_set_entries_t held;
    sf_set_t         set;

    $display("directed: single write and read");
    pattern = random_set_entries();
    write_set(sf_set_t'(5), pattern);
    read_set(sf_set_t'(5));
    idle_cycle();

    $display("directed: one row in every bank");
    for (int b = 0; b < SfBanks; b++) write_set(sf_set_t'(8 + b), random_set_entries());
    for (int b = 0; b < SfBanks; b++) read_set(sf_set_t'(8 + b));
    read_set(sf_set_t'(5));

    $display("directed: first and last sets, extreme patterns");
    for (int w = 0; w < SfWays; w++) pattern[w] = (w % 2 == 0) ? '1 : '0;
    write_set(sf_set_t'(0), as_written(pattern));
    write_set(sf_set_t'(SfSets - 1), as_written(~pattern));
    read_set(sf_set_t'(0));
    read_set(sf_set_t'(SfSets - 1));
    for (int w = 0; w < SfWays; w++) pattern[w] = {SfEntryW / 2{2'b01}};
    write_set(sf_set_t'(SfSets - 2), as_written(pattern));
    read_set(sf_set_t'(SfSets - 2));

    $display("directed: read after write, back to back");
    for (int i = 0; i < 32; i++) begin
      set = sf_set_t'($urandom);
      write_set(set, random_set_entries());
      read_set(set);
    end

    $display("directed: read and write of other banks in one cycle");
    for (int i = 0; i < 64; i++) begin
      sf_set_t r_set;
      sf_set_t w_set;
      r_set = sf_set_t'($urandom);
      w_set = random_set_in_bank(sf_bank_t'(set_bank(r_set) + 1 + ($urandom % 3)));
      step(1'b1, r_set, 1'b1, w_set, random_set_entries());
      read_set(w_set);
    end
    idle_cycle();

    $display("directed: read data holds across idle cycles and writes");
    set = sf_set_t'(77);
    write_set(set, random_set_entries());
    read_set(set);
    held = model[set];
    for (int i = 0; i < 6; i++) begin
      write_set(set + sf_set_t'(i), random_set_entries());
      if (rd_entries !== held || rd_ce !== '0 || rd_ue !== '0) fail("read data did not hold");
    end
    sweep_check();
  endtask

  task automatic test_random();
    sf_set_t hot[HotSets];
    int unsigned reads;
    int unsigned writes;
    int unsigned pairs;
    int unsigned clears;
    int unsigned resets;
    int unsigned scrubs;

    for (int i = 0; i < HotSets; i++) hot[i] = sf_set_t'($urandom);
    reads       = 0;
    writes      = 0;
    pairs       = 0;
    clears      = 0;
    resets      = 0;
    scrubs      = 0;
    scrub_check = 1'b1;

    for (int unsigned c = 0; c < RandomCycles; c++) begin
      logic            do_rd;
      logic            do_wr;
      sf_set_t         r_set;
      sf_set_t         w_set;
      sf_set_entries_t w_entries;

      // Rarely clear everything in mid traffic
      if ($urandom % 8000 == 0) begin
        int unsigned busy_cycles;
        clear_req = 1'b1;
        idle_cycle();
        clear_req = 1'b0;
        measure_busy(busy_cycles);
        if (busy_cycles != SfClearCycles) fail($sformatf("clear took %0d cycles", busy_cycles));
        for (int s = 0; s < SfSets; s++) model[s] = '0;
        clears++;
      end

      // Rarely reset in mid traffic, then access in the first free cycle
      if ($urandom % 20000 == 0) begin
        reset_dut(1 + $urandom % 4);
        resets++;
      end

      // Change the scrub interval now and then, including stopping it
      if ($urandom % 1000 == 0) scrub_interval = ScrubIntervalW'($urandom % 24);

      do_rd = ($urandom % 4) != 0;
      do_wr = ($urandom % 3) != 0;
      r_set = ($urandom % 2) ? hot[$urandom%HotSets] : sf_set_t'($urandom);
      w_set = ($urandom % 2) ? hot[$urandom%HotSets] : sf_set_t'($urandom);
      w_entries = random_set_entries();

      // Take a pending scrub now and then in place of the read
      scrub_ack = scrub_req && ($urandom % 3 == 0);
      if (scrub_ack) begin
        do_rd = 1'b1;
        r_set = scrub_set;
        scrubs++;
      end

      // Keep the read and the write in different banks, as the pipeline does
      if (do_rd && do_wr && set_bank(r_set) == set_bank(w_set)) begin
        if ($urandom % 2 && !scrub_ack) do_rd = 1'b0;
        else w_set[SfBankW-1:0] = w_set[SfBankW-1:0] + 1'b1;
      end

      reads += do_rd;
      writes += do_wr;
      pairs += do_rd && do_wr;
      step(do_rd, r_set, do_wr, w_set, w_entries);
      scrub_ack = 1'b0;
      if (c % 50000 == 0) $display("random: cycle %0d, %0d reads, %0d writes", c, reads, writes);
    end
    idle_cycle();
    $display("random: %0d reads, %0d writes, %0d in one cycle, %0d scrubs, %0d clears, %0d resets",
             reads, writes, pairs, scrubs, clears, resets);
    if (scrubs == 0 || clears == 0 || resets == 0) fail("a case was never exercised");
    sweep_check();
  endtask

  task automatic test_ecc();
    sf_set_t     set;
    int unsigned way;
    int unsigned first;
    int unsigned second;

    $display("ecc: every single-bit flip of one entry");
    for (int unsigned k = 0; k < SfCodeW; k++) begin
      set = sf_set_t'($urandom);
      way = $urandom % SfWays;
      write_set(set, random_set_entries());
      flip(set, way * SfCodeW + k);
      read_set(set, sf_way_mask_t'(1) << way);

      // Write back the corrected set, as a scrub does
      write_set(set, rd_entries);
      read_set(set);
    end

    $display("ecc: single-bit flips in several ways of one set");
    for (int i = 0; i < 32; i++) begin
      sf_way_mask_t hit;
      set = sf_set_t'($urandom);
      hit = sf_way_mask_t'($urandom);
      write_set(set, random_set_entries());
      for (int w = 0; w < SfWays; w++) begin
        if (hit[w]) flip(set, w * SfCodeW + ($urandom % SfCodeW));
      end
      read_set(set, hit);
      write_set(set, rd_entries);
      read_set(set);
    end

    $display("ecc: double-bit flips");
    for (int i = 0; i < 3 * SfCodeW; i++) begin
      sf_way_mask_t    single;
      sf_set_entries_t raw_flips;
      set    = sf_set_t'($urandom);
      way    = $urandom % SfWays;
      first  = $urandom % SfCodeW;
      second = (first + 1 + ($urandom % (SfCodeW - 1))) % SfCodeW;
      single = sf_way_mask_t'($urandom);
      single[way] = 1'b0;
      write_set(set, random_set_entries());
      flip(set, way * SfCodeW + first);
      flip(set, way * SfCodeW + second);
      for (int w = 0; w < SfWays; w++) begin
        if (single[w]) flip(set, w * SfCodeW + ($urandom % SfCodeW));
      end

      // The code keeps the entry in its low bits, and the decoder leaves an
      // uncorrectable entry as stored
      raw_flips = '0;
      if (first < SfEntryW) raw_flips[way][first] = 1'b1;
      if (second < SfEntryW) raw_flips[way][second] = 1'b1;
      read_set(set, single, sf_way_mask_t'(1) << way, raw_flips);

      // Write the set again, as recovery would, and expect clean data
      write_set(set, random_set_entries());
      read_set(set);
    end
    sweep_check();
  endtask

  // Write sets with check bits given at the write port, some of them inverted,
  // and expect every inverted bit to be found by the read
  task automatic test_check_bits();
    localparam int unsigned CheckW = SfCodeW - SfEntryW;
    sf_set_t      set;
    sf_way_mask_t exp_ce;
    sf_way_mask_t exp_ue;
    int unsigned  first;
    int unsigned  counts [3];

    wr_check_valid = 1'b1;
    counts = '{0, 0, 0};
    $display("check_bits: given check bits, clean, one and two bits inverted");
    for (int i = 0; i < 600; i++) begin
      int unsigned mode;
      mode = $urandom % 3;
      counts[mode]++;
      set = sf_set_t'($urandom);
      exp_ce = '0;
      exp_ue = '0;
      check_flips = '0;
      if (mode == 1) begin
        exp_ce = sf_way_mask_t'($urandom) | sf_way_mask_t'(1);
        for (int w = 0; w < SfWays; w++) begin
          if (exp_ce[w]) check_flips[w][$urandom%CheckW] = 1'b1;
        end
      end else if (mode == 2) begin
        int unsigned way;
        way = $urandom % SfWays;
        first = $urandom % CheckW;
        exp_ue[way] = 1'b1;
        check_flips[way][first] = 1'b1;
        check_flips[way][(first+1+($urandom%(CheckW-1)))%CheckW] = 1'b1;
      end
      write_set(set, random_set_entries());
      check_flips = '0;
      read_set(set, exp_ce, exp_ue);
    end
    $display("check_bits: %0d clean, %0d with single flips, %0d with double flips", counts[0],
             counts[1], counts[2]);

    $display("check_bits: the filter's own encoders again");
    wr_check_valid = 1'b0;
    for (int i = 0; i < 64; i++) begin
      set = sf_set_t'($urandom);
      write_set(set, random_set_entries());
      read_set(set);
    end
  endtask

  task automatic test_clear();
    int unsigned busy_cycles;

    $display("clear: fill random sets, then clear on request");
    for (int s = 0; s < SfSets; s++) begin
      sf_set_entries_t entries;
      entries = random_set_entries();
      for (int w = 0; w < SfWays; w++) entries[w].valid = 1'b1;
      write_set(sf_set_t'(s), entries);
    end
    sweep_check();
    clear_req = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    measure_busy(busy_cycles);
    $display("clear: request took %0d cycles", busy_cycles);
    if (busy_cycles != SfClearCycles) begin
      fail($sformatf("clear took %0d cycles, expected %0d", busy_cycles, SfClearCycles));
    end
    for (int s = 0; s < SfSets; s++) model[s] = '0;
    sweep_check();

    $display("clear: a second request in mid clear starts over");
    for (int i = 0; i < 64; i++) write_set(sf_set_t'($urandom), random_set_entries());
    clear_req = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    repeat (SfClearCycles / 2) @(negedge clk);
    clear_req = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    measure_busy(busy_cycles);
    if (busy_cycles != SfClearCycles) begin
      fail($sformatf("restarted clear took %0d cycles, expected %0d", busy_cycles, SfClearCycles));
    end
    for (int s = 0; s < SfSets; s++) model[s] = '0;
    sweep_check();
  endtask

  // Scrub reference: the request rises a whole interval after the last grant,
  // after the clear ends or after the scrubber is started
  logic            ref_running;
  longint unsigned ref_start;
  int unsigned     ref_length;
  sf_set_t         ref_set;
  logic            scrub_check;
  int unsigned     scrub_grants;

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      ref_running = 1'b0;
      ref_set     = '0;
    end else if (scrub_check) begin
      logic exp_req;
      exp_req = ref_running && !busy && (cycle - ref_start >= ref_length);
      if (scrub_req !== exp_req) begin
        fail($sformatf("scrub request %b, expected %b", scrub_req, exp_req));
      end
      if (exp_req && scrub_set !== ref_set) begin
        fail($sformatf("scrub set %0d, expected %0d", scrub_set, ref_set));
      end
    end
  end

  // Advance the reference at the rising edge with this cycle's inputs
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      logic cur_req;
      logic grant;
      cur_req = ref_running && !busy && (cycle - ref_start >= ref_length);
      grant   = cur_req && scrub_ack;
      if (grant) begin
        ref_set = ref_set + 1'b1;
        scrub_grants++;
      end
      if (clear_req || busy) begin
        ref_running = 1'b0;
      end else if (!ref_running || grant) begin
        ref_running = scrub_interval != 0;
        ref_start   = cycle;
        ref_length  = scrub_interval;
      end else if (!cur_req && scrub_interval == 0) begin
        ref_running = 1'b0;
      end
    end
  end

  // Grant a pending request after a random delay
  task automatic scrub_serve(int unsigned grants, int unsigned max_delay);
    int unsigned target;
    target = scrub_grants + grants;
    while (scrub_grants < target) begin
      while (scrub_req !== 1'b1) @(negedge clk);
      repeat ($urandom % (max_delay + 1)) @(negedge clk);
      scrub_ack = 1'b1;
      @(negedge clk);
      scrub_ack = 1'b0;
    end
  endtask

  // Measure the cycles from a grant to the next request
  task automatic scrub_gap(int unsigned interval);
    longint unsigned granted;
    while (scrub_req !== 1'b1) @(negedge clk);
    scrub_ack = 1'b1;
    granted   = cycle;
    @(negedge clk);
    scrub_ack = 1'b0;
    while (scrub_req !== 1'b1) @(negedge clk);
    if (cycle - granted != interval) begin
      fail($sformatf("scrub gap %0d cycles, expected %0d", cycle - granted, interval));
    end
  endtask

  task automatic test_scrub();
    int unsigned busy_cycles;
    int unsigned quiet;
    int unsigned gaps[4];

    gaps        = '{1, 2, 7, 300};
    scrub_check = 1'b1;

    $display("scrub: gaps of 1, 2, 7 and 300 cycles");
    foreach (gaps[i]) begin
      scrub_interval = ScrubIntervalW'(gaps[i]);
      scrub_gap(gaps[i]);
      scrub_gap(gaps[i]);
    end

    $display("scrub: held until granted, random delays");
    scrub_interval = ScrubIntervalW'(5);
    scrub_serve(200, 40);

    $display("scrub: every set in order, wrapping");
    scrub_interval = ScrubIntervalW'(1);
    scrub_serve(SfSets + 3, 1);

    $display("scrub: interval changes in mid count");
    scrub_interval = ScrubIntervalW'(50);
    scrub_serve(1, 0);
    repeat (10) @(negedge clk);
    scrub_interval = ScrubIntervalW'(3);
    scrub_serve(4, 5);
    repeat (2) @(negedge clk);
    scrub_interval = ScrubIntervalW'(200);
    scrub_serve(3, 2);

    $display("scrub: interval zero stops the scrubber");
    scrub_interval = ScrubIntervalW'(40);
    scrub_serve(1, 0);
    repeat (10) @(negedge clk);
    scrub_interval = '0;
    quiet = 0;
    repeat (500) begin
      @(negedge clk);
      quiet += scrub_req === 1'b0;
    end
    if (quiet != 500) fail("scrub request with interval zero");
    scrub_interval = ScrubIntervalW'(4);
    scrub_serve(10, 3);

    $display("scrub: a clear withdraws a pending request");
    scrub_interval = ScrubIntervalW'(8);
    while (scrub_req !== 1'b1) @(negedge clk);
    repeat (3) @(negedge clk);
    clear_req = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    measure_busy(busy_cycles);
    if (busy_cycles != SfClearCycles) fail("clear length changed by the scrubber");
    scrub_serve(6, 4);

    $display("scrub: granted at the first cycle of each request");
    scrub_interval = ScrubIntervalW'(1);
    scrub_serve(50, 0);
    scrub_interval = '0;
    repeat (4) @(negedge clk);
    $display("scrub: %0d grants, next set %0d", scrub_grants, ref_set);
  endtask

  initial begin
    errors       = 0;
    scrub_check  = 1'b0;
    scrub_grants = 0;
    idle_inputs();
    scrub_interval = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    $display("nhn_sf_tb: test %s, %0d sets, %0d-bit rows", test_name, SfSets, SfRowW);

    @(negedge clk);
    reset_dut();
    sweep_check();

    case (test_name)
      "directed":   test_directed();
      "random":     test_random();
      "ecc":        test_ecc();
      "clear":      test_clear();
      "scrub":      test_scrub();
      "check_bits": test_check_bits();
      default:      fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("errors found");
    end
    $finish;
  end

endmodule
