// Snoop filter array

`include "nhn_assert.svh"

module nhn_sf
  import nhn_pkg::*;
  import nhn_pipe_pkg::sf_check_t;
  import nhn_pipe_pkg::sf_set_checks_t;
  import nhn_pipe_pkg::SfLostEntry;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Clear of every set. With clear_keep_i the clear keeps the line, owner
    // and a poison mark of every entry that is poisoned or whose Unique holder
    // is fenced, and lists no core.
    input  logic                                 clear_req_i,
    input  logic                                 clear_keep_i,
    input  core_mask_t                           fenced_i,
    output logic                                 busy_o,
    // The clear that keeps poisoned entries read an uncorrectable way of this
    // set while a core was fenced, or in a set whose poison flag was set
    output logic                                 lost_valid_o,
    output sf_set_t                              lost_set_o,
    // Stage R read, data in stage E
    input  logic                                 rd_en_i,
    input  sf_set_t                              rd_set_i,
    output sf_set_entries_t                      rd_entries_o,
    output sf_way_mask_t                         rd_ce_o,
    output sf_way_mask_t                         rd_ue_o,
    // Stage D write
    input  logic                                 wr_en_i,
    input  sf_set_t                              wr_set_i,
    input  sf_set_entries_t                      wr_entries_i,
    // Check bits of the written set, encoded by the pipeline in parallel with
    // its write decision, used in place of the filter's own encoders when set
    input  logic                                 wr_check_valid_i,
    input  sf_set_checks_t                       wr_check_i,
    // Scrubber
    input  logic            [ScrubIntervalW-1:0] scrub_interval_i,
    output logic                                 scrub_req_o,
    output sf_set_t                              scrub_set_o,
    input  logic                                 scrub_ack_i
);

  localparam int unsigned BankDepth = SfSets / SfBanks;
  localparam int unsigned RowAddrW = SfSetW - SfBankW;

  typedef logic [RowAddrW-1:0] row_addr_t;
  typedef logic [SfCodeW-1:0] sf_code_t;
  typedef logic [SfRowW-1:0] sf_row_t;
  typedef logic [ScrubIntervalW-1:0] scrub_count_t;

  localparam row_addr_t LastRow = row_addr_t'(BankDepth - 1);
  localparam scrub_count_t ScrubDue = scrub_count_t'(1);

  function automatic row_addr_t set_row(sf_set_t set);
    return row_addr_t'(set >> SfBankW);
  endfunction

  typedef logic [SfSetW:0] set_count_t;

  // Poisoned way kept by a clear
  typedef struct packed {
    logic    keep;
    keyid_t  owner;
    sf_tag_t tag;
  } kept_way_t;

  logic                         busy_d;
  logic                         busy_q;
  row_addr_t                    clear_row_d;
  row_addr_t                    clear_row_q;

  // Clear that keeps poisoned entries: read set n, hold what it keeps, write
  // it back two cycles later. Sets n and n - 2 sit in different banks.
  logic                         keep_run_q;
  set_count_t                   keep_next_q;
  logic                         keep_read;
  sf_set_t                      keep_read_set;
  logic                         keep_held_q;
  sf_set_t                      keep_held_set_q;
  logic                         keep_write_q;
  sf_set_t                      keep_write_set_q;
  kept_way_t       [SfWays-1:0] keep_ways_q;
  sf_way_mask_t                 keep_fenced;
  sf_way_mask_t                 keep_mark;
  sf_set_entries_t              keep_entries;
  logic                         keep_busy;
  sf_way_mask_t                 keep_lost;
  logic                         lost_valid_q;
  sf_set_t                      lost_set_q;

  // One flag per set, held outside the RAM's code words, that the set held a
  // poisoned entry when it was last written
  logic            [SfSets-1:0] set_poisoned_q;
  logic                         wr_poisoned;
  logic                         wr_lost;
  logic                         flag_wr_q;
  sf_set_t                      flag_wr_set_q;
  logic                         flag_poisoned_q;
  logic                         flag_lost_q;
  logic                         keep_poisoned;
  logic                         keep_flag_q;

  assign keep_read     = keep_run_q && (keep_next_q != set_count_t'(SfSets));
  assign keep_read_set = sf_set_t'(keep_next_q);
  assign keep_busy     = keep_run_q || keep_held_q || keep_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_run_q       <= 1'b0;
      keep_next_q      <= '0;
      keep_held_q      <= 1'b0;
      keep_held_set_q  <= '0;
      keep_write_q     <= 1'b0;
      keep_write_set_q <= '0;
    end else begin
      if (clear_req_i) begin
        keep_run_q  <= clear_keep_i;
        keep_next_q <= '0;
      end else if (keep_read) begin
        keep_next_q <= keep_next_q + 1'b1;
      end else begin
        keep_run_q <= 1'b0;
      end
      keep_held_q      <= keep_read && !clear_req_i;
      keep_held_set_q  <= keep_read_set;
      keep_write_q     <= keep_held_q && !clear_req_i;
      keep_write_set_q <= keep_held_set_q;
    end
  end

  // Keep a way that decodes as valid and is poisoned or held Unique by a fenced
  // core, whose dirty data never reaches memory. An uncorrectable way is
  // dropped, because its line is unknown.
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      keep_fenced[w] = rd_entries_o[w].is_unique && ((rd_entries_o[w].presence & fenced_i) != '0);
      keep_mark[w]   = rd_entries_o[w].valid && !rd_ue_o[w] &&
          (rd_entries_o[w].poison || keep_fenced[w]);
    end
  end

  // Find the ways lost to an uncorrectable error, now or when the pipeline read them. The
  // line of such a way is unknown, so every region must lock when a fenced core may have held
  // it dirty, or when the set's flag says that it may have carried a poison mark.
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      keep_lost[w] = rd_ue_o[w] || (rd_entries_o[w] == SfLostEntry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_q <= 1'b0;
      lost_set_q   <= '0;
    end else begin
      lost_valid_q <= keep_held_q && !clear_req_i && (keep_lost != '0) &&
          ((fenced_i != '0) || keep_flag_q);
      lost_set_q <= keep_held_set_q;
    end
  end

  // Collect the poison flags of the written set. The pipeline writes an
  // uncorrectable way back as the lost mark, the only invalid entry with the
  // poison flag, and that way may have held the poisoned line.
  always_comb begin
    wr_poisoned = 1'b0;
    wr_lost     = 1'b0;
    for (int w = 0; w < SfWays; w++) begin
      wr_poisoned = wr_poisoned || (wr_entries_i[w].valid && wr_entries_i[w].poison);
      wr_lost     = wr_lost || (!wr_entries_i[w].valid && wr_entries_i[w].poison);
    end
  end

  // OR the marks of the kept ways
  always_comb begin
    keep_poisoned = 1'b0;
    for (int w = 0; w < SfWays; w++) begin
      keep_poisoned = keep_poisoned || keep_ways_q[w].keep;
    end
  end

  // Register the stage D write before it reaches the flags, to keep the
  // flag decode off the path through the pipeline's decision. The clear
  // starts no earlier than the cycle after the last write, so its first read
  // sees that write's flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_wr_q       <= 1'b0;
      flag_wr_set_q   <= '0;
      flag_poisoned_q <= 1'b0;
      flag_lost_q     <= 1'b0;
    end else begin
      flag_wr_q       <= wr_en_i;
      flag_wr_set_q   <= wr_set_i;
      flag_poisoned_q <= wr_poisoned;
      flag_lost_q     <= wr_lost;
    end
  end

  // Update the flags. A plain clear empties every set, and the clear that
  // keeps poisoned entries writes the flag of each set it writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_poisoned_q <= '0;
    end else if (clear_req_i && !clear_keep_i) begin
      set_poisoned_q <= '0;
    end else if (keep_write_q) begin
      set_poisoned_q[keep_write_set_q] <= keep_poisoned;
    end else if (flag_wr_q) begin
      set_poisoned_q[flag_wr_set_q] <= flag_poisoned_q ||
          (flag_lost_q && set_poisoned_q[flag_wr_set_q]);
    end
  end

  // Read the flag with the set, beside the RAM read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_flag_q <= 1'b0;
    end else if (keep_read) begin
      keep_flag_q <= set_poisoned_q[keep_read_set];
    end
  end

  assign lost_valid_o = lost_valid_q;
  assign lost_set_o   = lost_set_q;

  always_ff @(posedge clk_i) begin
    if (keep_held_q) begin
      for (int w = 0; w < SfWays; w++) begin
        keep_ways_q[w].keep  <= keep_mark[w];
        keep_ways_q[w].owner <= rd_entries_o[w].owner;
        keep_ways_q[w].tag   <= rd_entries_o[w].tag;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      keep_entries[w]        = '0;
      keep_entries[w].valid  = keep_ways_q[w].keep;
      keep_entries[w].owner  = keep_ways_q[w].keep ? keep_ways_q[w].owner : '0;
      keep_entries[w].poison = keep_ways_q[w].keep;
      keep_entries[w].tag    = keep_ways_q[w].keep ? keep_ways_q[w].tag : '0;
    end
  end

  // Sweep every row of all banks at once
  always_comb begin
    busy_d      = busy_q;
    clear_row_d = clear_row_q;
    if (clear_req_i) begin
      busy_d      = !clear_keep_i;
      clear_row_d = '0;
    end else if (busy_q) begin
      clear_row_d = clear_row_q + 1'b1;
      if (clear_row_q == LastRow) begin
        busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b1;
      clear_row_q <= '0;
    end else begin
      busy_q      <= busy_d;
      clear_row_q <= clear_row_d;
    end
  end

  // Show a requested clear as busy in its own cycle, so that stage A takes
  // nothing that would reach the filter during the sweep
  assign busy_o = busy_q || keep_busy || clear_req_i;

  sf_row_t  wr_row;
  sf_code_t clear_code;
  sf_row_t  clear_row;

  // Encode the written set, and the kept set apart from it, so that the write
  // data leaves the encoders when the pipeline supplies the check bits
  for (genvar w = 0; w < SfWays; w++) begin : g_enc
    // The data bits of the code are the entry itself
    /* verilator lint_off UNUSEDSIGNAL */
    sf_code_t  wr_code;
    /* verilator lint_on UNUSEDSIGNAL */
    sf_code_t  keep_code;
    sf_check_t wr_check;

    nhn_secded_enc #(
        .DataW(SfEntryW)
    ) u_enc (
        .data_i(wr_entries_i[w]),
        .code_o(wr_code)
    );

    nhn_secded_enc #(
        .DataW(SfEntryW)
    ) u_keep_enc (
        .data_i(keep_entries[w]),
        .code_o(keep_code)
    );

    assign wr_check = wr_check_valid_i ? wr_check_i[w] : wr_code[SfCodeW-1:SfEntryW];
    assign wr_row[w*SfCodeW+:SfCodeW] = keep_write_q ? keep_code : {wr_check, wr_entries_i[w]};
  end

  // Encode the invalid entry once, which reduces to constants
  nhn_secded_enc #(
      .DataW(SfEntryW)
  ) u_clear_enc (
      .data_i(SfEntryW'(0)),
      .code_o(clear_code)
  );

  assign clear_row = {SfWays{clear_code}};

  sf_row_t [SfBanks-1:0] bank_rdata;

  // Drive each bank from the clear, the write or the read
  for (genvar b = 0; b < SfBanks; b++) begin : g_bank
    logic      rd_sel;
    logic      wr_sel;
    logic      en;
    logic      we;
    row_addr_t addr;
    sf_row_t   wdata;

    logic      keep_rd_sel;
    logic      keep_wr_sel;

    assign rd_sel      = rd_en_i && (set_bank(rd_set_i) == sf_bank_t'(b));
    assign wr_sel      = wr_en_i && (set_bank(wr_set_i) == sf_bank_t'(b));
    assign keep_rd_sel = keep_read && (set_bank(keep_read_set) == sf_bank_t'(b));
    assign keep_wr_sel = keep_write_q && (set_bank(keep_write_set_q) == sf_bank_t'(b));
    assign en          = rd_sel || wr_sel || busy_q || keep_rd_sel || keep_wr_sel;
    assign we          = wr_sel || busy_q || keep_wr_sel;
    assign wdata       = busy_q ? clear_row : wr_row;

    always_comb begin
      if (busy_q) begin
        addr = clear_row_q;
      end else if (keep_wr_sel) begin
        addr = set_row(keep_write_set_q);
      end else if (keep_rd_sel) begin
        addr = set_row(keep_read_set);
      end else if (wr_sel) begin
        addr = set_row(wr_set_i);
      end else begin
        addr = set_row(rd_set_i);
      end
    end

    nhn_ram_sp #(
        .Depth(BankDepth),
        .Width(SfRowW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  logic [SfBanks-1:0] rd_sel_q;

  // Hold the bank select one-hot, so that stage E starts with a plain AND-OR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q <= '0;
    end else if (keep_read) begin
      rd_sel_q <= SfBanks'(1) << set_bank(keep_read_set);
    end else if (rd_en_i) begin
      rd_sel_q <= SfBanks'(1) << set_bank(rd_set_i);
    end
  end

  // Select each way from the bank read and correct it
  for (genvar w = 0; w < SfWays; w++) begin : g_dec
    sf_code_t code;

    always_comb begin
      code = '0;
      for (int b = 0; b < SfBanks; b++) begin
        code = code | (bank_rdata[b][w*SfCodeW+:SfCodeW] & {SfCodeW{rd_sel_q[b]}});
      end
    end

    nhn_secded_dec #(
        .DataW(SfEntryW)
    ) u_dec (
        .code_i(code),
        .data_o(rd_entries_o[w]),
        .ce_o  (rd_ce_o[w]),
        .ue_o  (rd_ue_o[w])
    );
  end

  logic         scrub_run_d;
  logic         scrub_run_q;
  scrub_count_t scrub_count_d;
  scrub_count_t scrub_count_q;
  sf_set_t      scrub_set_d;
  sf_set_t      scrub_set_q;
  logic         scrub_take;

  assign scrub_req_o = scrub_run_q && (scrub_count_q == ScrubDue) && !clear_req_i;
  assign scrub_set_o = scrub_set_q;
  assign scrub_take  = scrub_req_o && scrub_ack_i;

  // Count down one interval, then hold the request until taken
  always_comb begin
    scrub_run_d   = scrub_run_q;
    scrub_count_d = scrub_count_q;
    scrub_set_d   = scrub_set_q;

    if (scrub_take) begin
      scrub_set_d = scrub_set_q + 1'b1;
    end

    if (clear_req_i || busy_q || keep_busy) begin
      scrub_run_d = 1'b0;
    end else if (!scrub_run_q || scrub_take) begin
      scrub_run_d   = scrub_interval_i != '0;
      scrub_count_d = scrub_interval_i;
    end else if (!scrub_req_o) begin
      if (scrub_interval_i == '0) begin
        scrub_run_d = 1'b0;
      end else begin
        scrub_count_d = scrub_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_run_q   <= 1'b0;
      scrub_count_q <= '0;
      scrub_set_q   <= '0;
    end else begin
      scrub_run_q   <= scrub_run_d;
      scrub_count_q <= scrub_count_d;
      scrub_set_q   <= scrub_set_d;
    end
  end

  // Check the build parameters
  `NHN_ASSERT_INIT(BanksPow2, SfBanks == (1 << SfBankW))
  `NHN_ASSERT_INIT(SetsPow2, SfSets == (1 << SfSetW))
  `NHN_ASSERT_INIT(ClearCycles, SfClearCycles == BankDepth)

  // Check the pipeline contract
  `NHN_ASSERT(NoReadWhileBusy, busy_o |-> !rd_en_i, clk_i, rst_ni)
  `NHN_ASSERT(NoWriteWhileBusy, busy_o |-> !wr_en_i, clk_i, rst_ni)
  `NHN_ASSERT(NoBankConflict, rd_en_i && wr_en_i |-> set_bank(rd_set_i) != set_bank(wr_set_i),
              clk_i, rst_ni)

  // Check the clear that keeps poisoned entries
  `NHN_ASSERT(KeepBanksApart, keep_read && keep_write_q |-> set_bank(keep_read_set) != set_bank(
                              keep_write_set_q), clk_i, rst_ni)
  `NHN_ASSERT(KeepWritesInOrder, keep_write_q |=> !keep_write_q || keep_write_set_q == $past
                                 (keep_write_set_q) + 1'b1, clk_i, rst_ni)
  `NHN_ASSERT(KeepAloneWithClear, !(busy_q && keep_busy), clk_i, rst_ni)

  // Check that no fence is set during the sweep, which would miss the sets already swept
  `NHN_ASSERT(KeepFencesStable, keep_busy |-> $stable(fenced_i), clk_i, rst_ni)

  // Check that a lost way is reported only by the sweep, while stage A stays held
  `NHN_ASSERT(LostInSweep, lost_valid_o |-> busy_o && keep_busy, clk_i, rst_ni)
  `NHN_ASSERT(LostFencedOrPoisoned, lost_valid_o |-> fenced_i != '0 || set_poisoned_q[lost_set_o],
              clk_i, rst_ni)
  `NHN_ASSERT(LostSetsInOrder, lost_valid_o && $past(lost_valid_o) |-> lost_set_o > $past
                               (lost_set_o), clk_i, rst_ni)

  // Check the poison flags: the only invalid entry with the poison flag is the lost mark, the
  // flag write of stage D never meets the sweep, and a lost mark never lowers a flag
  for (genvar w = 0; w < SfWays; w++) begin : g_flag_check
    `NHN_ASSERT(InvalidPoisonIsLost,
                wr_en_i && !wr_entries_i[w].valid && wr_entries_i[w].poison |-> wr_entries_i[w] ==
                SfLostEntry,
                clk_i, rst_ni)
  end
  `NHN_ASSERT(FlagWriteOutsideSweep, flag_wr_q |-> !keep_read && !keep_write_q, clk_i, rst_ni)
  `NHN_ASSERT(
      FlagKeptWithLost,
      flag_wr_q && flag_lost_q && set_poisoned_q[flag_wr_set_q] && !clear_req_i |=> set_poisoned_q[$past
      (flag_wr_set_q)], clk_i, rst_ni)
  `NHN_ASSERT(FlagFollowsClear, keep_write_q && !clear_req_i |=> set_poisoned_q[$past
                                (keep_write_set_q)] == $past(keep_poisoned), clk_i, rst_ni)
  `NHN_ASSERT(FlagsEmptyAfterPlainClear, busy_q |-> set_poisoned_q == '0, clk_i, rst_ni)

  // Check the scrub handshake, which a clear withdraws because no scrub runs while busy
  `NHN_ASSERT(ScrubReqHold, scrub_req_o && !scrub_ack_i |=> clear_req_i || (scrub_req_o && $stable
                            (scrub_set_o)), clk_i, rst_ni)
  `NHN_ASSERT(ScrubAckOnReq, scrub_ack_i |-> scrub_req_o, clk_i, rst_ni)
  `NHN_ASSERT(ScrubIdleWhileBusy, busy_o |-> !scrub_req_o, clk_i, rst_ni)

  // Check for unknown values
  `NHN_ASSERT_KNOWN(ControlKnown, {clear_req_i, clear_keep_i, fenced_i, rd_en_i, wr_en_i,
                                   wr_check_valid_i, scrub_ack_i, scrub_interval_i}, clk_i, rst_ni)
  `NHN_ASSERT(ReadSetKnown, rd_en_i |-> !$isunknown(rd_set_i), clk_i, rst_ni)
  `NHN_ASSERT(WriteKnown, wr_en_i |-> !$isunknown({wr_set_i, wr_entries_i}), clk_i, rst_ni)
  `NHN_ASSERT(WriteCheckKnown, wr_en_i && wr_check_valid_i |-> !$isunknown(wr_check_i), clk_i,
              rst_ni)
  `NHN_ASSERT_KNOWN(StatusKnown, {busy_o, scrub_req_o, lost_valid_o}, clk_i, rst_ni)
  `NHN_ASSERT(ScrubSetKnown, scrub_req_o |-> !$isunknown(scrub_set_o), clk_i, rst_ni)
  `NHN_ASSERT(ReadDataKnown, rd_en_i |=> !$isunknown({rd_entries_o, rd_ce_o, rd_ue_o}), clk_i,
              rst_ni)

endmodule
