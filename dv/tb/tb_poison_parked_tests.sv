// Requests parked behind an overflowing write

module tb_poison_parked_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned ArrivalLimit = 2000;
  localparam byte_mask_t MergeMask = 64'h00FF_00FF_00FF_00FF;

  // Lines of the page
  localparam int unsigned PageNumber = 130;
  localparam int unsigned LineOverflow = 0;
  localparam int unsigned LineParked = 21;
  localparam int unsigned LineOther = 40;

  // Core 0 parks its read, core 1 fills the read's filter set and core 2 holds the line of a
  // parked WriteUnique, so that the decision of each parked request sends a snoop
  localparam int unsigned Reader = 0;
  localparam int unsigned Filler = 1;
  localparam int unsigned Sharer = 2;
  localparam int unsigned FillTag = 64;

  // Cycles from the overflowing write's last data beat to the post of the parked request
  localparam int unsigned ParkOffset = 2;

  typedef enum int unsigned {
    ParkReadShared,
    ParkWriteUnique
  } park_e;

  // Tests of this module
  string known[$] = '{
      "poison_parked_read_int",
      "poison_parked_write_int",
      "poison_parked_wu_int",
      "poison_parked_read_enc"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  function automatic line_addr_t page_line(region_t r, int unsigned idx);
    return tb_top.u_mp_tests.page_line(r, PageNumber, idx);
  endfunction

  // Traffic of the parked and the overflowing line while a case runs
  bit watching;
  line_addr_t parked;
  line_addr_t overflowing;
  line_addr_t read_line[axi_id_t];
  line_addr_t write_line[axi_id_t];
  longint unsigned parked_reads[$];
  logic [1:0] parked_read_resp[$];
  longint unsigned parked_writes[$];
  logic [1:0] parked_write_resp[$];
  longint unsigned overflow_arrival;
  longint unsigned overflow_data;
  longint unsigned overflow_bresp;
  longint unsigned parked_arrival;

  always @(posedge tb_top.clk) begin
    if (watching) begin
      line_addr_t line;

      // Map AXI IDs to data lines
      if (tb_top.arvalid && tb_top.arready) begin
        if (tb_ref_pkg::data_line(tb_top.araddr, line)) read_line[tb_top.arid] = line;
        else read_line.delete(tb_top.arid);
      end
      if (tb_top.awvalid && tb_top.awready) begin
        if (tb_ref_pkg::data_line(tb_top.awaddr, line)) write_line[tb_top.awid] = line;
        else write_line.delete(tb_top.awid);
      end

      // Log the responses of both lines
      if (tb_top.rvalid && tb_top.rready && tb_top.rlast && read_line.exists(
              tb_top.rid
          ) && read_line[tb_top.rid] == parked) begin
        parked_reads.push_back(cycle);
        parked_read_resp.push_back(tb_top.rresp);
      end
      if (tb_top.bvalid && tb_top.bready && write_line.exists(tb_top.bid)) begin
        if (write_line[tb_top.bid] == parked) begin
          parked_writes.push_back(cycle);
          parked_write_resp.push_back(tb_top.bresp);
        end
        if (write_line[tb_top.bid] == overflowing && tb_top.bresp == AxiOkay && overflow_bresp == 0)
          overflow_bresp = cycle;
      end

      // Log when the two requests and the overflowing data reach the block
      for (int p = 0; p < NumPorts; p++) begin
        if (!tb_top.req_valid[p]) continue;
        if (tb_top.req_msg[p].addr == overflowing && overflow_arrival == 0)
          overflow_arrival = cycle;
        if (tb_top.req_msg[p].addr == parked && parked_arrival == 0) parked_arrival = cycle;
      end
      if (tb_top.adat_valid[PortDma] && tb_top.adat_msg[PortDma].op == AdatWriteData &&
          tb_top.adat_msg[PortDma].beat && overflow_data == 0 && overflow_arrival != 0)
        overflow_data = cycle;
    end
  end

  task automatic watch(input line_addr_t x, input line_addr_t m);
    overflowing = x;
    parked = m;
    read_line.delete();
    write_line.delete();
    parked_reads.delete();
    parked_read_resp.delete();
    parked_writes.delete();
    parked_write_resp.delete();
    overflow_arrival = 0;
    overflow_data = 0;
    overflow_bresp = 0;
    parked_arrival = 0;
    watching = 1;
  endtask

  // Fill the parked line's filter set with lines of the plaintext region, so that a caching
  // request for the line takes a victim in its decision
  task automatic fill_set(input string tag, input line_addr_t m);
    sf_set_t set = line_set(m);
    line_addr_t base = line_addr_t'({tb_top.u_poison_tests.region_of(ModePlain), 24'(0)});
    int unsigned first = int'(base >> SfSetW) + FillTag;
    tb_info($sformatf(
            "%s: core %0d fills filter set %h of %h with %0d lines", tag, Filler, set, m, SfWays));
    for (int unsigned t = 0; t < SfWays; t++) begin
      line_addr_t line = set_line(set, first + t);
      tb_result_t r;
      tb_top.u_mp_tests.load(Filler, line, r);
      tb_check(r.done && r.got_data && !r.poison && line_set(line) == set, $sformatf(
               "%s: fill ReadShared of %h by core %0d failed", tag, line, Filler));
    end
  endtask

  // Cycle of the snoop that the parked request's decision sent, or 0
  function automatic longint unsigned decision_snoop(park_e kind, line_addr_t m, int unsigned mark);
    sf_set_t set = line_set(m);
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      tb_snoop_t s = tb_top.snoop_log[i];
      bit victim = s.core == Filler && s.op == SnpCleanInvalid && line_set(s.addr) == set;
      if (kind == ParkReadShared && victim) return s.t;
      if (kind == ParkWriteUnique && s.core == Sharer && s.addr == m) return s.t;
    end
    return 0;
  endfunction

  // The parked request must have been decided before the page was unlocked, so before the
  // lock, and must have completed after the sequence wrote its lines, so it was still
  // waiting for its counter at the lock. Anything else is a set-up fault that ends the test.
  task automatic check_parked(input string tag, input park_e kind, input line_addr_t m,
                              input int unsigned mark, input tb_result_t res);
    longint unsigned decided = decision_snoop(kind, m, mark);
    longint unsigned last_line = tb_ref_pkg::reenc_line_t;
    string what = (kind == ParkReadShared) ? "ReadShared" : "WriteUnique";
    bit reached = 1;
    tb_info($sformatf(
            "%s: overflowing request at %0d, its data at %0d; %s of %h at %0d, decided at %0d",
            tag,
            overflow_arrival,
            overflow_data,
            what,
            m,
            parked_arrival,
            decided
            ));
    foreach (parked_reads[i])
      tb_info($sformatf(
              "%s: AXI read of %h answered at %0d with response %0d",
              tag,
              m,
              parked_reads[i],
              parked_read_resp[i]
              ));
    foreach (parked_writes[i])
      tb_info($sformatf(
              "%s: AXI write of %h answered at %0d with response %0d",
              tag,
              m,
              parked_writes[i],
              parked_write_resp[i]
              ));
    tb_info($sformatf(
            "%s: last re-encrypted line written at %0d, overflowing write answered at %0d, %s done at %0d",
            tag,
            last_line,
            overflow_bresp,
            what,
            res.t_done
            ));
    if (decided == 0 || overflow_bresp == 0 || decided >= overflow_bresp) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: no snoop of the %s's decision before the overflowing write's response, so it waited on the page lock and not for its counter",
               tag,
               what
               ));
    end else if (last_line <= overflow_arrival || res.t_done <= last_line) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: the %s completed before the sequence wrote its last line, so it held its counter before the lock",
               tag,
               what
               ));
    end
    if (!reached) tb_top.finish_test();
    check_count++;
    tb_info($sformatf("%s: the %s waited for its counter behind the overflowing write", tag, what));
  endtask

  // Line X of a page at minor 127 and line M of it written once. The DMA port overflows X and
  // a request for M follows at once, which waits for its counter behind the overflow while the
  // sequence's read or write of M fails twice.
  task automatic parked_case(input string name, input region_mode_e mode, input bit write_fails,
                             input park_e kind);
    region_t r = tb_top.u_poison_tests.region_of(mode);
    line_addr_t x = page_line(r, LineOverflow);
    line_addr_t m = page_line(r, LineParked);
    line_addr_t other = page_line(r, LineOther);
    line_data_t last_data;
    keyid_t key;
    int unsigned pages0;
    int unsigned mark;
    tb_result_t rx;
    tb_result_t rm;
    tb_result_t res;

    // Write the page and drive X to minor 127
    tb_top.u_poison_tests.start(mode);
    key = tb_top.agent_keyid(PortDma);
    tb_info($sformatf(
            "%s: write %h and %h of page %0d in the %s region, then drive %h to minor 127",
            name,
            m,
            other,
            PageNumber,
            tb_top.u_mp_tests.mode_name(
                mode
            ),
            x
            ));
    tb_top.u_poison_tests.write_full(name, PortDma, m, random_line());
    tb_top.u_poison_tests.write_full(name, PortDma, other, random_line());
    tb_top.u_reenc_tests.drive_minor(PortDebug, x, MinorMax);
    tb_top.u_mp_tests.settle(DrainLimit);
    last_data = tb_ref_pkg::latest(m);

    // Make the parked request's decision visible as a snoop
    if (kind == ParkReadShared) begin
      fill_set(name, m);
    end else begin
      tb_top.u_mp_tests.load(Sharer, m, res);
      tb_check(res.done && res.got_data && !res.poison, $sformatf(
               "%s: ReadShared of %h by core %0d failed", name, m, Sharer));
    end
    tb_top.u_mp_tests.settle(DrainLimit);

    // Fail the sequence's access of M twice
    tb_info($sformatf(
            "%s: SLVERR twice on the sequence's %s of %h", name, write_fails ? "write" : "read", m
            ));
    tb_top.u_mem.inject(write_fails, m, AxiSlvErr, 2);
    tb_ref_pkg::reenc_not_written[m] = 1;
    tb_ref_pkg::poison_required[m] = 1;
    tb_ref_pkg::poison_allowed[m] = 1;
    if (kind == ParkWriteUnique) tb_ref_pkg::merge_unknown[m] = 1;
    tb_top.u_poison_tests.clear_event(EvtDataMacFail);
    pages0 = tb_ref_pkg::reenc_pages_done;

    // Overflow X and send the request for M right behind it
    tb_info($sformatf(
            "%s: the DMA port overflows %h, and %s sends a %s of %h %0d cycles after its data",
            name,
            x,
            (kind == ParkReadShared) ? "core 0" : "the debug port",
            (kind == ParkReadShared) ? "ReadShared" : "partial WriteUnique",
            m,
            ParkOffset
            ));
    mark = tb_top.snoop_log.size();
    watch(x, m);
    fork
      tb_top.u_tests.write_unique(PortDma, x, '1, random_line(), rx);
      begin
        int unsigned waited = 0;
        while (overflow_data == 0 && waited < ArrivalLimit) begin
          @(posedge tb_top.clk);
          waited++;
        end
        repeat (ParkOffset) @(posedge tb_top.clk);
        if (kind == ParkReadShared) tb_top.u_mp_tests.request(Reader, ReqReadShared, m, rm);
        else tb_top.u_tests.write_unique(PortDebug, m, MergeMask, random_line(), rm);
      end
    join
    tb_top.u_mp_tests.settle(DrainLimit);
    watching = 0;
    check_parked(name, kind, m, mark, rm);

    // Outcomes of both requests
    tb_check(rx.done && rx.got_writego && rx.got_comp && !rx.err, $sformatf(
             "%s: overflowing WriteUnique: WriteGo %0d Comp %0d err %0d",
             name,
             rx.got_writego,
             rx.got_comp,
             rx.err
             ));
    if (kind == ParkReadShared) begin
      tb_check(rm.done && rm.got_data && rm.poison, $sformatf(
               "%s: parked ReadShared of %h: CompData %0d poison %0d, expected poisoned CompData",
               name,
               m,
               rm.got_data,
               rm.poison
               ));
      if (rm.got_data && !rm.poison)
        tb_check(
            rm.data == last_data, $sformatf(
            "%s: parked ReadShared of %h returned data other than the line's last data", name, m));
    end else begin
      tb_check(rm.done && rm.got_writego && rm.got_comp && !rm.err, $sformatf(
               "%s: parked partial WriteUnique of %h: WriteGo %0d Comp %0d err %0d, expected Comp without err",
               name,
               m,
               rm.got_writego,
               rm.got_comp,
               rm.err
               ));
    end
    void'(tb_top.u_reenc_tests.reenc_time(name, PortDma, pages0));
    tb_check(tb_top.u_mem.rules_left() == 0, $sformatf(
             "%s: %0d injected errors unused", name, tb_top.u_mem.rules_left()));
    tb_top.u_mem.clear_rules();

    // One memory record, no data MAC failure and no lock
    tb_ref_pkg::expect_record(write_fails ? ErrMemWrite : ErrMemRead, m, key, port_idx_t'(PortDma));
    tb_ref_pkg::merge_unknown[m] = 1;
    tb_top.u_poison_tests.expect_no_mac_failure(name);

    // Unlock every key ID, so that a lock found above cannot refuse the reads below
    tb_top.u_apb.write(RegKeyidLockLo, '1);
    tb_top.u_apb.write(RegKeyidLockHi, '1);

    // M reads as poison, X and the other line read their data
    tb_info($sformatf("%s: %h reads as poison, %h and %h are served", name, m, x, other));
    tb_top.u_poison_tests.expect_poisoned(name, PortDebug, m);
    if (tb_top.core_state(Reader, m) != StateI) tb_top.u_mp_tests.evict(Reader, m);
    tb_top.u_mp_tests.request(Reader, ReqReadShared, m, res);
    tb_check(
        res.done && res.got_data && res.poison, $sformatf(
        "%s: later ReadShared of %h from core 0: poison %0d, expected poison", name, m, res.poison
        ));
    tb_top.u_poison_tests.expect_served(name, PortDebug, x, tb_ref_pkg::latest(x));
    tb_top.u_poison_tests.expect_served(name, PortDma, other, tb_ref_pkg::latest(other));
    tb_top.u_poison_tests.expect_no_mac_failure(name);

    // End the poison
    tb_top.u_poison_tests.rewrite(name, PortDebug, m);
    tb_top.check_records();
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "poison_parked_read_int": parked_case(name, ModeIntegrity, 0, ParkReadShared);
      "poison_parked_write_int": parked_case(name, ModeIntegrity, 1, ParkReadShared);
      "poison_parked_wu_int": parked_case(name, ModeIntegrity, 1, ParkWriteUnique);
      "poison_parked_read_enc": parked_case(name, ModeEncrypt, 0, ParkReadShared);
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
