// Snoop filter clear of the recovery sequence

module nhn_sf_keep_tb;
  import nhn_pkg::*;
  import nhn_pipe_pkg::SfLostEntry;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned KeepCycles = SfSets + 2;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 clear_req;
  logic                                 clear_keep;
  core_mask_t                           fenced;
  logic                                 busy;
  logic                                 lost_valid;
  sf_set_t                              lost_set;
  logic                                 rd_en;
  sf_set_t                              rd_set;
  sf_set_entries_t                      rd_entries;
  sf_way_mask_t                         rd_ce;
  sf_way_mask_t                         rd_ue;
  logic                                 wr_en;
  sf_set_t                              wr_set;
  sf_set_entries_t                      wr_entries;
  logic            [ScrubIntervalW-1:0] scrub_interval;
  logic                                 scrub_req;
  sf_set_t                              scrub_set;
  logic                                 scrub_ack;

  nhn_sf u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_req_i     (clear_req),
      .clear_keep_i    (clear_keep),
      .fenced_i        (fenced),
      .busy_o          (busy),
      .lost_valid_o    (lost_valid),
      .lost_set_o      (lost_set),
      .rd_en_i         (rd_en),
      .rd_set_i        (rd_set),
      .rd_entries_o    (rd_entries),
      .rd_ce_o         (rd_ce),
      .rd_ue_o         (rd_ue),
      .wr_check_valid_i(1'b0),
      .wr_check_i      ('0),
      .wr_en_i         (wr_en),
      .wr_set_i        (wr_set),
      .wr_entries_i    (wr_entries),
      .scrub_interval_i(scrub_interval),
      .scrub_req_o     (scrub_req),
      .scrub_set_o     (scrub_set),
      .scrub_ack_i     (scrub_ack)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model of the stored entries, ways made uncorrectable, and each set's flag that it held a
  // poisoned entry when last written
  sf_set_entries_t model       [SfSets];
  sf_way_mask_t    broken      [SfSets];
  logic            poisoned    [SfSets];
  string           test_name;
  int unsigned     errors;
  int unsigned     kept;
  int unsigned     dropped;
  int unsigned     poison_odds;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: %s", msg);
    $error("%s", msg);
  endfunction

  // A Unique entry lists exactly one core, as the pipeline writes it
  function automatic sf_entry_t random_entry();
    sf_entry_t entry;
    entry.valid     = $urandom_range(3) != 0;
    entry.is_unique = 1'($urandom);
    entry.presence  = core_mask_t'($urandom);
    if (entry.is_unique) entry.presence = core_mask_t'(1) << $urandom_range(NumCores - 1);
    entry.owner  = keyid_t'($urandom);
    entry.poison = $urandom_range(poison_odds - 1) == 0;
    entry.tag    = sf_tag_t'($urandom);
    if (!entry.valid && entry.poison) entry = SfLostEntry;
    return entry;
  endfunction

  // What a clear that keeps poisoned entries leaves of one way. The Unique holder of an entry
  // may hold the line dirty, so a fenced holder leaves the line marked too.
  function automatic sf_entry_t kept_entry(sf_entry_t entry, logic ue);
    sf_entry_t result;
    logic      fenced_holder;
    result = '0;
    fenced_holder = entry.valid && entry.is_unique && ((entry.presence & fenced) != '0);
    if (entry.valid && (entry.poison || fenced_holder) && !ue) begin
      result.valid  = 1'b1;
      result.owner  = entry.owner;
      result.poison = 1'b1;
      result.tag    = entry.tag;
    end
    return result;
  endfunction

  // Flag after a write: the OR of the poison flags of the valid entries, and the earlier flag
  // too when a way holds the lost mark, whose entry may have been the poisoned one
  function automatic logic flag_after(logic earlier, sf_set_entries_t entries);
    logic any_poisoned;
    logic any_lost;
    any_poisoned = 1'b0;
    any_lost = 1'b0;
    for (int w = 0; w < SfWays; w++) begin
      if (entries[w].valid && entries[w].poison) any_poisoned = 1'b1;
      if (entries[w] == SfLostEntry) any_lost = 1'b1;
    end
    return any_poisoned || (any_lost && earlier);
  endfunction

  task automatic write_set(sf_set_t set, sf_set_entries_t entries);
    rd_en      = 1'b0;
    wr_en      = 1'b1;
    wr_set     = set;
    wr_entries = entries;
    @(negedge clk);
    wr_en = 1'b0;
    model[set] = entries;
    broken[set] = '0;
    poisoned[set] = flag_after(poisoned[set], entries);
  endtask

  // Forget every entry and flag, as a plain clear or a reset does
  task automatic model_empty();
    for (int s = 0; s < SfSets; s++) begin
      model[s]    = '0;
      broken[s]   = '0;
      poisoned[s] = 1'b0;
    end
  endtask

  // Read one set and compare it with the model
  task automatic check_set(sf_set_t set);
    rd_en  = 1'b1;
    rd_set = set;
    @(negedge clk);
    rd_en = 1'b0;
    for (int w = 0; w < SfWays; w++) begin
      if (rd_entries[w] !== model[set][w]) begin
        fail($sformatf("set %0d way %0d holds %h, expected %h", set, w, rd_entries[w], model[set][w]
             ));
      end
    end
    if (rd_ce !== '0 || rd_ue !== '0) begin
      fail($sformatf("set %0d reads with errors %h %h", set, rd_ce, rd_ue));
    end
  endtask

  task automatic flip(sf_set_t set, int unsigned bit_index);
    int unsigned row;
    row = set >> SfBankW;
    case (set_bank(
        set
    ))
      2'd0: u_dut.g_bank[0].u_ram.flip_bit(row, bit_index);
      2'd1: u_dut.g_bank[1].u_ram.flip_bit(row, bit_index);
      2'd2: u_dut.g_bank[2].u_ram.flip_bit(row, bit_index);
      default: u_dut.g_bank[3].u_ram.flip_bit(row, bit_index);
    endcase
    #0;
  endtask

  // Fill every set, with single flips that the clear corrects and double
  // flips that it drops
  task automatic fill();
    sf_way_mask_t flipped[SfSets];
    for (int s = 0; s < SfSets; s++) begin
      flipped[s] = '0;
      sf_set_entries_t entries;
      for (int w = 0; w < SfWays; w++) entries[w] = random_entry();
      write_set(sf_set_t'(s), entries);
    end
    for (int n = 0; n < SfSets / 4; n++) begin
      sf_set_t set;
      int unsigned way;
      int unsigned first;
      int unsigned second;
      set = sf_set_t'($urandom_range(SfSets - 1));
      way = $urandom_range(SfWays - 1);
      if (flipped[set][way]) continue;
      flipped[set][way] = 1'b1;
      first = $urandom_range(SfCodeW - 1);
      flip(set, way * SfCodeW + first);
      if (n % 2 == 0) begin
        second = (first + 1 + $urandom_range(SfCodeW - 2)) % SfCodeW;
        flip(set, way * SfCodeW + second);
        broken[set][way] = 1'b1;
      end
    end
    @(negedge clk);
  endtask

  // Pulse a clear and count the busy cycles that follow it
  task automatic clear(logic keep, output int unsigned cycles);
    clear_req  = 1'b1;
    clear_keep = keep;
    #1;
    if (!busy) fail("busy low in the cycle of the clear request");
    if (scrub_req) fail("scrub request in the cycle of the clear request");
    @(negedge clk);
    clear_req = 1'b0;
    clear_keep = 1'b0;
    cycles = 0;
    while (busy === 1'b1) begin
      cycles++;
      if (scrub_req !== 1'b0) fail("scrub request while the clear runs");
      @(negedge clk);
    end
  endtask

  // The clear writes every set, so each flag then tells whether the set kept a mark
  task automatic expect_kept();
    for (int s = 0; s < SfSets; s++) begin
      for (int w = 0; w < SfWays; w++) begin
        sf_entry_t after;
        after = kept_entry(model[s][w], broken[s][w]);
        if (after.valid) kept++;
        else if (model[s][w].valid) dropped++;
        model[s][w] = after;
      end
      broken[s]   = '0;
      poisoned[s] = flag_after(1'b0, model[s]);
    end
  endtask

  task automatic check_all();
    for (int s = 0; s < SfSets; s++) check_set(sf_set_t'(s));
  endtask

  task automatic test_keep();
    int unsigned cycles;

    $display("keep: clear that keeps poisoned entries");
    fill();
    clear(1'b1, cycles);
    $display("  clear took %0d cycles", cycles);
    if (cycles != KeepCycles)
      fail($sformatf("clear took %0d cycles, expected %0d", cycles, KeepCycles));
    expect_kept();
    check_all();
    $display("  %0d poisoned entries kept, %0d entries dropped", kept, dropped);
    if (kept == 0 || dropped == 0) fail("nothing kept or nothing dropped");

    $display("keep: a second clear keeps the same entries");
    clear(1'b1, cycles);
    check_all();

    $display("keep: a clear request in mid clear starts over");
    fill();
    clear_req  = 1'b1;
    clear_keep = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    repeat (SfSets / 3) @(negedge clk);
    clear(1'b1, cycles);
    if (cycles != KeepCycles) fail($sformatf("restarted clear took %0d cycles", cycles));
    expect_kept();
    check_all();

    $display("keep: a plain clear in mid clear drops every entry");
    fill();
    clear_req  = 1'b1;
    clear_keep = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    repeat (SfSets / 2) @(negedge clk);
    clear(1'b0, cycles);
    if (cycles != SfClearCycles) fail($sformatf("plain clear took %0d cycles", cycles));
    model_empty();
    check_all();
  endtask

  // A reset in mid clear, then the reset clear and a write right after it
  task automatic test_reset();
    int unsigned cycles;
    sf_set_entries_t entries;

    $display("reset: in the middle of a clear that keeps poisoned entries");
    fill();
    clear_req  = 1'b1;
    clear_keep = 1'b1;
    @(negedge clk);
    clear_req  = 1'b0;
    clear_keep = 1'b0;
    repeat ($urandom_range(1, SfSets)) @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (!busy) fail("busy low in reset");
    repeat (2) @(negedge clk);
    rst_n  = 1'b1;
    cycles = 0;
    while (busy === 1'b1) begin
      cycles++;
      @(negedge clk);
    end
    if (cycles != SfClearCycles) fail($sformatf("reset clear took %0d cycles", cycles));
    model_empty();
    for (int w = 0; w < SfWays; w++) entries[w] = random_entry();
    write_set(sf_set_t'(5), entries);
    check_all();
  endtask

  function automatic sf_entry_t make_entry(logic valid, logic is_unique, core_mask_t presence,
                                           logic poison);
    sf_entry_t entry;
    entry           = '0;
    entry.valid     = valid;
    entry.is_unique = is_unique;
    entry.presence  = presence;
    entry.owner     = keyid_t'($urandom);
    entry.poison    = poison;
    entry.tag       = sf_tag_t'($urandom);
    return entry;
  endfunction

  // Check one way of a set read after a clear against the entry written before it
  function automatic void expect_way(int unsigned way, sf_entry_t written, logic marked);
    sf_entry_t after;
    after = rd_entries[way];
    if (marked) begin
      if (!(after.valid && after.poison && after.presence == '0 && !after.is_unique &&
            after.tag == written.tag && after.owner == written.owner))
        fail($sformatf("way %0d holds %h, expected its line marked without cores", way, after));
    end else if (after.valid) begin
      fail($sformatf("way %0d kept as %h, expected it dropped", way, after));
    end
  endfunction

  // Entries whose Unique holder is fenced keep their line with a poison mark
  task automatic test_fenced();
    localparam sf_set_t Set = sf_set_t'(9);
    int unsigned cycles;
    sf_set_entries_t entries;
    sf_set_entries_t written;
    logic [SfWays-1:0] marked;

    $display("fenced: core 1 fenced, one set of every kind of entry");
    fenced = 4'b0010;
    for (int w = 0; w < SfWays; w++) entries[w] = '0;
    entries[0] = make_entry(1'b1, 1'b1, 4'b0010, 1'b0);
    entries[1] = make_entry(1'b1, 1'b1, 4'b0100, 1'b0);
    entries[2] = make_entry(1'b1, 1'b0, 4'b1010, 1'b0);
    entries[3] = make_entry(1'b1, 1'b1, 4'b0010, 1'b1);
    entries[4] = make_entry(1'b0, 1'b1, 4'b0010, 1'b0);
    entries[5] = make_entry(1'b1, 1'b1, 4'b0010, 1'b0);
    entries[6] = make_entry(1'b1, 1'b1, 4'b0010, 1'b0);
    entries[7] = make_entry(1'b1, 1'b0, 4'b0010, 1'b0);
    entries[8] = make_entry(1'b1, 1'b0, 4'b0000, 1'b1);
    entries[9] = make_entry(1'b1, 1'b1, 4'b1000, 1'b1);
    write_set(Set, entries);
    flip(Set, 5 * SfCodeW + 2);
    flip(Set, 5 * SfCodeW + 9);
    broken[Set][5] = 1'b1;
    flip(Set, 6 * SfCodeW + 4);
    @(negedge clk);
    written = model[Set];
    clear(1'b1, cycles);
    if (cycles != KeepCycles)
      fail($sformatf("clear took %0d cycles, expected %0d", cycles, KeepCycles));

    // Check the set by the rule, then every set against the model
    marked    = '0;
    marked[0] = 1'b1;
    marked[3] = 1'b1;
    marked[6] = 1'b1;
    marked[8] = 1'b1;
    marked[9] = 1'b1;
    rd_en     = 1'b1;
    rd_set    = Set;
    @(negedge clk);
    rd_en = 1'b0;
    for (int w = 0; w < SfWays; w++) expect_way(w, written[w], marked[w]);
    model_empty();
    for (int w = 0; w < SfWays; w++) model[Set][w] = kept_entry(written[w], w == 5);
    poisoned[Set] = flag_after(1'b0, model[Set]);
    check_all();
    $display(
        "  Unique on core 1 kept with its mark, Unique on core 2, Shared with core 1, invalid");
    $display("  and uncorrectable ways dropped, marks of core 3's poisoned line kept");

    $display("fenced: random entries and fences, twice");
    for (int round = 0; round < 2; round++) begin
      kept    = 0;
      dropped = 0;
      fenced  = core_mask_t'($urandom_range(1, (1 << NumCores) - 1));
      fill();
      clear(1'b1, cycles);
      if (cycles != KeepCycles)
        fail($sformatf("clear took %0d cycles, expected %0d", cycles, KeepCycles));
      expect_kept();
      check_all();
      $display("  fenced %b: %0d entries kept, %0d dropped", fenced, kept, dropped);
      if (kept == 0 || dropped == 0) fail("nothing kept or nothing dropped");
    end

    $display("fenced: a plain clear keeps nothing");
    fill();
    clear(1'b0, cycles);
    model_empty();
    check_all();
  endtask

  // Cycle count and the lost sets reported since the last clear request
  longint unsigned cycle;
  longint unsigned clear_cycle;
  sf_set_t         lost_seen   [$];
  longint unsigned lost_cycles [$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (clear_req) begin
      clear_cycle = cycle;
      lost_seen.delete();
      lost_cycles.delete();
    end
    if (rst_n && lost_valid === 1'b1) begin
      lost_seen.push_back(lost_set);
      lost_cycles.push_back(cycle);
    end
  end

  // Check the lost sets against the expected ones, each C + 3 + s cycles after the request
  task automatic expect_lost(string what, logic expected[SfSets]);
    int unsigned n;
    int unsigned want;
    want = 0;
    for (int s = 0; s < SfSets; s++) if (expected[s]) want++;
    if (lost_seen.size() != want)
      fail($sformatf("%s: %0d lost sets reported, expected %0d", what, lost_seen.size(), want));
    n = 0;
    for (int s = 0; s < SfSets && n < lost_seen.size(); s++) begin
      if (!expected[s]) continue;
      if (lost_seen[n] != sf_set_t'(s))
        fail($sformatf("%s: lost report %0d names set %0d, expected %0d", what, n, lost_seen[n], s
             ));
      else if (lost_cycles[n] != clear_cycle + 3 + s)
        fail($sformatf(
             "%s: set %0d reported %0d cycles after the clear request, expected %0d",
             what,
             s,
             lost_cycles[n] - clear_cycle,
             3 + s
             ));
      n++;
    end
    $display("  %s: %0d lost sets reported", what, lost_seen.size());
  endtask

  // Uncorrectable ways and ways the pipeline marked lost, with and without a fence
  task automatic test_lost();
    int unsigned cycles;
    logic expected[SfSets];
    sf_set_entries_t entries;

    // Fill sparsely with poison when no core is fenced, so that sets with and without a flag
    // both hold lost ways
    for (int round = 0; round < 4; round++) begin
      int unsigned want;
      fenced = round >= 2 ? '0 : core_mask_t'($urandom_range(1, (1 << NumCores) - 1));
      poison_odds = round >= 2 ? 40 : 3;
      $display("lost: round %0d, fenced %b, poison in 1 of %0d entries", round, fenced,
               poison_odds);
      fill();

      // Mark ways lost as the pipeline does, some in sets with uncorrectable ways too
      for (int n = 0; n < 8; n++) begin
        sf_set_t set;
        set = sf_set_t'($urandom_range(SfSets - 1));
        if (n == 0) set = '0;
        if (n == 1) set = sf_set_t'(SfSets - 1);
        entries = model[set];
        entries[$urandom_range(SfWays-1)] = SfLostEntry;
        write_set(set, entries);
      end
      want = 0;
      for (int s = 0; s < SfSets; s++) begin
        logic lost;
        lost = 1'b0;
        for (int w = 0; w < SfWays; w++)
        if (broken[s][w] || model[s][w] == SfLostEntry) lost = 1'b1;
        expected[s] = lost && (fenced != '0 || poisoned[s]);
        if (lost && !expected[s]) want++;
      end
      if (fenced == '0 && want == 0) fail("no lost set without a flag, the round shows nothing");

      clear(1'b1, cycles);
      if (cycles != KeepCycles)
        fail($sformatf("clear took %0d cycles, expected %0d", cycles, KeepCycles));
      expect_lost(fenced == '0 ? "no core fenced, flags" : "cores fenced", expected);
      expect_kept();
      check_all();
      if (lost_valid !== 1'b0) fail("lost report after the clear");
    end

    poison_odds = 3;
    $display("lost: a second clear finds nothing lost");
    fenced = 4'b1000;
    clear(1'b1, cycles);
    for (int s = 0; s < SfSets; s++) expected[s] = 1'b0;
    expect_lost("second clear", expected);

    $display("lost: a plain clear reports nothing");
    fill();
    entries = model[3];
    entries[0] = SfLostEntry;
    write_set(sf_set_t'(3), entries);
    clear(1'b0, cycles);
    expect_lost("plain clear", expected);
  endtask

  // Make one way uncorrectable with two flips
  task automatic break_way(sf_set_t set, int unsigned way);
    flip(set, way * SfCodeW + 3);
    flip(set, way * SfCodeW + 11);
    broken[set][way] = 1'b1;
  endtask

  // Expect reports for the listed sets only
  task automatic expect_lost_sets(string what, sf_set_t sets[$]);
    logic expected[SfSets];
    for (int s = 0; s < SfSets; s++) expected[s] = 1'b0;
    foreach (sets[i]) expected[sets[i]] = 1'b1;
    expect_lost(what, expected);
  endtask

  // Run a clear that keeps poisoned entries and check its length and what it leaves
  task automatic keep_clear();
    int unsigned cycles;
    clear(1'b1, cycles);
    if (cycles != KeepCycles)
      fail($sformatf("clear took %0d cycles, expected %0d", cycles, KeepCycles));
  endtask

  // The flag of each set, seen through the reports of clears with no core fenced
  task automatic test_flag();
    localparam sf_set_t Poisoned = sf_set_t'(4);
    localparam sf_set_t Cleared = sf_set_t'(5);
    localparam sf_set_t MarkedLost = sf_set_t'(6);
    localparam sf_set_t NeverPoisoned = sf_set_t'(7);
    localparam sf_set_t Sound = sf_set_t'(8);
    localparam sf_set_t Kept = sf_set_t'(9);
    localparam sf_set_t PlainCleared = sf_set_t'(10);
    localparam sf_set_t ResetCleared = sf_set_t'(11);
    localparam sf_set_t Control = sf_set_t'(14);
    localparam sf_set_t BackToBack = sf_set_t'(SfSets - 1);
    sf_set_entries_t entries;
    sf_set_entries_t clean;
    sf_set_t         none    [$];

    fenced = '0;
    for (int w = 0; w < SfWays; w++) clean[w] = '0;
    clean[0] = make_entry(1'b1, 1'b0, 4'b0101, 1'b0);
    clean[1] = make_entry(1'b1, 1'b1, 4'b0001, 1'b0);

    $display("flag: a poisoned entry that breaks locks, with no core fenced");
    entries = clean;
    entries[3] = make_entry(1'b1, 1'b1, 4'b0010, 1'b1);
    write_set(Poisoned, entries);
    break_way(Poisoned, 3);

    $display("flag: a poison written away before the break locks nothing");
    entries = clean;
    entries[2] = make_entry(1'b1, 1'b1, 4'b0100, 1'b1);
    write_set(Cleared, entries);
    entries[2].poison = 1'b0;
    write_set(Cleared, entries);
    break_way(Cleared, 2);

    $display("flag: a poisoned way written back as the lost mark keeps the flag, twice");
    entries = clean;
    entries[1] = make_entry(1'b1, 1'b0, 4'b0000, 1'b1);
    write_set(MarkedLost, entries);
    entries[1] = SfLostEntry;
    write_set(MarkedLost, entries);
    entries[0] = make_entry(1'b1, 1'b1, 4'b1000, 1'b0);
    write_set(MarkedLost, entries);

    $display("flag: lost and broken ways in a set never poisoned lock nothing");
    entries = clean;
    entries[4] = SfLostEntry;
    write_set(NeverPoisoned, entries);
    break_way(NeverPoisoned, 0);

    $display("flag: a poisoned set with nothing lost locks nothing");
    entries = clean;
    entries[6] = make_entry(1'b1, 1'b1, 4'b0001, 1'b1);
    write_set(Sound, entries);

    $display("flag: a broken clean way beside a poisoned one locks");
    entries = clean;
    entries[0] = make_entry(1'b1, 1'b0, 4'b0110, 1'b1);
    write_set(Kept, entries);
    break_way(Kept, 1);

    $display("flag: a lost mark written in the cycle after the poison, then the clear");
    entries = clean;
    entries[9] = make_entry(1'b1, 1'b1, 4'b0100, 1'b1);
    write_set(BackToBack, entries);
    entries[9] = SfLostEntry;
    write_set(BackToBack, entries);
    keep_clear();
    expect_lost_sets("first clear", '{Poisoned, MarkedLost, Kept, BackToBack});
    expect_kept();
    check_all();

    $display("flag: the clear's write sets the flag of a set that keeps a mark, and only that");
    break_way(Poisoned, 0);
    break_way(Kept, 5);
    break_way(BackToBack, 2);
    keep_clear();
    expect_lost_sets("second clear", '{Kept});
    expect_kept();
    check_all();

    $display("flag: a plain clear and a reset clear every flag");
    entries = clean;
    entries[7] = make_entry(1'b1, 1'b1, 4'b0010, 1'b1);
    write_set(PlainCleared, entries);
    write_set(Control, entries);
    clear_req  = 1'b1;
    clear_keep = 1'b0;
    @(negedge clk);
    clear_req = 1'b0;
    while (busy === 1'b1) @(negedge clk);
    model_empty();
    entries = clean;
    entries[7] = SfLostEntry;
    write_set(PlainCleared, entries);
    entries[8] = make_entry(1'b1, 1'b0, 4'b0001, 1'b1);
    write_set(Control, entries);
    entries[8] = SfLostEntry;
    write_set(Control, entries);
    keep_clear();
    expect_lost_sets("after a plain clear", '{Control});
    expect_kept();

    entries = clean;
    entries[12] = make_entry(1'b1, 1'b1, 4'b1000, 1'b1);
    write_set(ResetCleared, entries);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    while (busy === 1'b1) @(negedge clk);
    model_empty();
    entries = clean;
    entries[12] = SfLostEntry;
    write_set(ResetCleared, entries);
    keep_clear();
    expect_lost_sets("after a reset", none);
    expect_kept();
    check_all();
  endtask

  initial begin
    cycle = 0;
    poison_odds = 3;
    clear_cycle = 0;
    errors = 0;
    kept = 0;
    dropped = 0;
    rst_n = 1'b0;
    clear_req = 1'b0;
    clear_keep = 1'b0;
    fenced = '0;
    rd_en = 1'b0;
    rd_set = '0;
    wr_en = 1'b0;
    wr_set = '0;
    wr_entries = '0;
    scrub_interval = ScrubIntervalW'(3);
    scrub_ack = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "keep";
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (busy === 1'b1) @(negedge clk);
    case (test_name)
      "keep":   test_keep();
      "reset":  test_reset();
      "fenced": test_fenced();
      "lost":   test_lost();
      "flag":   test_flag();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $error("watchdog");
    $finish;
  end

endmodule
