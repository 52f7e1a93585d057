// Poisoned lines rewritten by a WriteUnique whose Comp is held

module tb_poison_marked_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned ArrivalLimit = 4000;
  localparam int unsigned HoldLimit = 4000;
  localparam int unsigned ChHrsp = 1;
  localparam int unsigned HrspBuffer = 4;

  // Lines of the page: L is poisoned and rewritten, M is served, X overflows
  localparam int unsigned PageNumber = 150;
  localparam int unsigned LineRewritten = 5;
  localparam int unsigned LineServed = 30;
  localparam int unsigned LineOverflow = 63;

  // Plaintext lines that the DMA port writes while its responses are withheld
  localparam int unsigned Blockers = 2;
  localparam int unsigned BlockerPage = 200;

  // Cycles to X's request, from W's write address while W's write is in flight, or from W's
  // write response
  localparam int unsigned DuringDelayMax = 16;
  localparam int unsigned AfterDelayMin = 1;
  localparam int unsigned AfterDelayMax = 40;

  // Tests of this module
  string known[$] = '{"poison_marked_tamper_int", "poison_marked_clean_int"};

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  function automatic line_addr_t page_line(region_t r, int unsigned idx);
    return tb_top.u_mp_tests.page_line(r, PageNumber, idx);
  endfunction

  // Traffic of the case while it runs
  bit watching;
  bit tamper;
  int unsigned tamper_bit;
  line_addr_t line_l;
  line_addr_t line_x;
  page_addr_t page_p;
  int unsigned l_writes;
  axi_id_t l_write_id;
  longint unsigned l_write_t;
  longint unsigned l_bresp_t;
  logic [1:0] l_bresp_code;
  longint unsigned tamper_t;
  longint unsigned w_writego;
  longint unsigned x_request;
  longint unsigned release_t;
  longint unsigned l_reads[$];
  longint unsigned page_reads[$];

  always @(posedge tb_top.clk) begin
    if (watching) begin
      line_addr_t line;

      // W's write of L is the first in the window, and the re-encryption's comes later
      if (tb_top.awvalid && tb_top.awready && tb_ref_pkg::data_line(
              tb_top.awaddr, line
          ) && line == line_l) begin
        l_writes++;
        if (l_writes == 1) begin
          l_write_id = tb_top.awid;
          l_write_t  = cycle;
        end
      end

      // Rewrite L's ciphertext in DRAM as W's write response is taken. No read of L can be
      // issued before that response, so the re-encryption reads the changed line.
      if (tb_top.bvalid && tb_top.bready && l_writes != 0 && l_bresp_t == 0 &&
          tb_top.bid == l_write_id) begin
        l_bresp_t = cycle;
        l_bresp_code = tb_top.bresp;
        if (tamper && tb_top.bresp == AxiOkay) begin
          tb_top.u_mem.flip_data(line_l, tamper_bit);
          tb_ref_pkg::poison_required[line_l] = 1;
          tb_ref_pkg::poison_allowed[line_l] = 1;
          tamper_t = cycle;
        end
      end

      // Reads of the page, which only the re-encryption issues in the window
      if (tb_top.arvalid && tb_top.arready && tb_ref_pkg::data_line(
              tb_top.araddr, line
          ) && line_page(
              line
          ) == page_p) begin
        if (line == line_l) l_reads.push_back(cycle);
        else page_reads.push_back(cycle);
      end

      // W's WriteGo is the first WriteGo of the DMA port in the window
      if (w_writego == 0 && tb_top.hrsp_valid[PortDma] &&
          tb_top.hrsp_msg[PortDma].op == HrspWriteGo)
        w_writego = cycle;
      if (x_request == 0 && tb_top.req_valid[PortDebug] && tb_top.req_msg[PortDebug].addr == line_x)
        x_request = cycle;
    end
  end

  task automatic watch(input line_addr_t l, input line_addr_t x, input bit change);
    line_l = l;
    line_x = x;
    page_p = line_page(l);
    tamper = change;
    l_writes = 0;
    l_write_t = 0;
    l_bresp_t = 0;
    l_bresp_code = AxiOkay;
    tamper_t = 0;
    w_writego = 0;
    x_request = 0;
    release_t = 0;
    l_reads.delete();
    page_reads.delete();
    watching = 1;
  endtask

  // Return the DMA port's home response credits
  function automatic void release_credits();
    tb_top.u_dma.u_link.credit_hold[ChHrsp] = 0;
    tb_top.u_dma.u_link.set_backpressure(ChHrsp, HrspBuffer, 0, 0);
    release_t = cycle;
  endfunction

  function automatic string first_time(longint unsigned t[$]);
    return (t.size() == 0) ? "none" : $sformatf("%0d", t[0]);
  endfunction

  task automatic check_keyid_locks(input string name, input logic [63:0] expected);
    logic [31:0] lo;
    logic [31:0] hi;
    tb_top.u_apb.read(RegKeyidLockLo, lo);
    tb_top.u_apb.read(RegKeyidLockHi, hi);
    tb_check({hi, lo} == expected, $sformatf(
             "%s: KEYID_LOCK reads %h, expected %h", name, {hi, lo}, expected));
  endtask

  task automatic check_mac_fails(input string name, input int unsigned expected);
    logic [31:0] fails;
    tb_top.u_poison_tests.read_event(EvtDataMacFail, fails);
    tb_check(fails == expected, $sformatf(
             "%s: DATA_MAC_FAIL reads %0d, expected %0d", name, fails, expected));
  endtask

  // L is poisoned by a write that fails twice, and a full-mask WriteUnique W of L from the DMA
  // port, whose Comp cannot leave for lack of a response credit, writes it. The 128th
  // WriteUnique of X then re-encrypts the page while W is still open. With change set, L's
  // ciphertext is altered in DRAM as W's write response is taken, so the re-encryption's read
  // of L fails its MAC on a line that is no longer poisoned.
  task automatic marked_case(input string name, input bit change);
    region_t r = tb_top.u_poison_tests.region_of(ModeIntegrity);
    region_t plain = tb_top.u_poison_tests.region_of(ModePlain);
    line_addr_t l = page_line(r, LineRewritten);
    line_addr_t m = page_line(r, LineServed);
    line_addr_t x = page_line(r, LineOverflow);
    page_addr_t page = line_page(l);
    bit during = 1'($urandom_range(0, 1));
    int unsigned delay;
    line_data_t w_data = random_line();
    line_addr_t y_lines[Blockers];
    tb_result_t y_res[Blockers];
    tb_result_t rw;
    tb_result_t rx;
    bit x_done = 0;
    bit reached = 1;
    bit held;
    int unsigned pages0;
    major_t major0;
    keyid_t key;
    logic [63:0] key_bit;

    // Take the timing from plusargs where given
    void'($value$plusargs("marked_during=%d", during));
    delay = during ? $urandom_range(0, DuringDelayMax) :
        $urandom_range(AfterDelayMin, AfterDelayMax);
    void'($value$plusargs("marked_delay=%d", delay));
    tamper_bit = $urandom_range(0, LineW - 1);
    for (int i = 0; i < Blockers; i++)
      y_lines[i] = tb_top.u_mp_tests.page_line(plain, BlockerPage, i);

    // Region, policy and a single response credit for the DMA port
    tb_top.u_poison_tests.start(ModeIntegrity);
    key = tb_top.agent_keyid(PortDma);
    key_bit = 64'(1) << key;
    tb_top.u_dma.u_link.set_backpressure(ChHrsp, 1, 0, 0);
    tb_top.u_poison_order_tests.page_setup(name, l, m, x);

    // Poison L by a write that fails twice
    tb_top.u_poison_tests.write_fails(name, PortDebug, l);
    tb_top.u_mp_tests.settle(DrainLimit);
    tb_top.check_records();
    tb_top.u_poison_tests.expect_poisoned(name, PortDma, l);
    tb_top.u_poison_tests.expect_poisoned(name, PortDebug, l);
    tb_top.u_poison_tests.clean_slate();
    tb_top.u_mp_tests.settle(DrainLimit);

    // The home node must hold exactly one response credit of the DMA port, which W's WriteGo
    // takes
    if (tb_top.u_dma.u_link.in_home[ChHrsp] != 1 || tb_top.u_dma.u_link.ready_credits[ChHrsp] != 0
        || tb_top.u_dma.u_link.delay_line[ChHrsp].size() != 0) begin
      tb_error($sformatf(
               "%s: set-up: the home node holds %0d response credits of the DMA port, expected 1",
               name,
               tb_top.u_dma.u_link.in_home[ChHrsp]
               ));
      tb_top.finish_test();
    end
    tb_top.u_dma.u_link.credit_hold[ChHrsp] = 1;

    tb_info($sformatf(
            "%s: W rewrites L %h from the DMA port with its responses withheld; X %h overflows %0d cycles after W's write %0s; L's ciphertext %0s",
            name,
            l,
            x,
            delay,
            during ? "address" : "response",
            change ? $sformatf(
                "bit %0d flipped at W's write response", tamper_bit
            ) : "unchanged"
            ));
    if (change) tb_ref_pkg::reenc_mac_fail[l] = 1;
    tb_top.u_poison_tests.clear_event(EvtDataMacFail);
    pages0 = tb_ref_pkg::reenc_pages_done;
    major0 = tb_ref_pkg::mp_page_major(page);
    watch(l, x, change);
    fork
      // Send W
      tb_top.u_tests.write_unique(PortDma, l, '1, w_data, rw);

      // Send two more WriteUniques of the DMA port behind W's WriteGo. Their WriteGos take the
      // port's response output, so that W's Comp waits in W's transaction, because a Comp that
      // finds room in the port can wait there after its tracker has retired.
      begin
        int unsigned waited = 0;
        while (w_writego == 0 && waited < ArrivalLimit) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (w_writego != 0) begin
          for (int i = 0; i < Blockers; i++) begin
            automatic int unsigned k = i;
            fork
              tb_top.u_tests.write_unique(PortDma, y_lines[k], '1, random_line(), y_res[k]);
            join_none
          end
          wait fork;
        end
      end

      // Send X after W's write address or write response
      begin
        int unsigned waited = 0;
        while ((during ? l_write_t : l_bresp_t) == 0 && waited < ArrivalLimit) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if ((during ? l_write_t : l_bresp_t) != 0) begin
          repeat (delay) @(posedge tb_top.clk);
          tb_info($sformatf("%s: the debug port sends the 128th WriteUnique of X", name));
          tb_top.u_tests.write_unique(PortDebug, x, '1, random_line(), rx);
        end
        x_done = 1;
      end

      // Release the credits once X has completed, or after a bound if the re-encryption waits
      // for W's Comp
      begin
        longint unsigned start = cycle;
        while (!x_done) begin
          if (x_request != 0 && cycle >= x_request + HoldLimit) break;
          if (x_request == 0 && cycle >= start + 2 * ArrivalLimit) break;
          @(posedge tb_top.clk);
        end
        tb_info($sformatf(
                "%s: release the DMA port's response credits, X %0s",
                name,
                x_done ? "completed" : "not completed"
                ));
        release_credits();
      end
    join
    tb_top.u_mp_tests.settle(DrainLimit);
    watching = 0;

    // Show the race
    tb_info($sformatf(
            "%s: W's WriteGo at %0d, write address at %0d, write response at %0d; X's request at %0d",
            name,
            w_writego,
            l_write_t,
            l_bresp_t,
            x_request
            ));
    tb_info($sformatf(
            "%s: ciphertext changed at %0d; first re-encryption read of L at %0s, of another line at %0s; credits released at %0d, W's Comp at %0d",
            name,
            tamper_t,
            first_time(
                l_reads
            ),
            first_time(
                page_reads
            ),
            release_t,
            rw.t_done
            ));

    // W must write L first, and the re-encryption must read L afterwards, after the change
    if (w_writego == 0 || l_bresp_t == 0 || l_bresp_code != AxiOkay) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: W got no WriteGo or its write of L got no OKAY response (WriteGo at %0d, response %0d at %0d)",
               name,
               w_writego,
               l_bresp_code,
               l_bresp_t
               ));
    end else if (l_reads.size() == 0 || l_reads[0] <= l_bresp_t) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: the re-encryption did not read L after W's write response", name));
    end else if (change && (tamper_t == 0 || tamper_t >= l_reads[0])) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: L's ciphertext was not changed between W's write response and the re-encryption's read",
               name
               ));
    end else if (during && (x_request == 0 || x_request >= l_bresp_t)) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: X's request at %0d is not before W's write response at %0d",
               name,
               x_request,
               l_bresp_t
               ));
    end else if (!rw.done || rw.t_done < release_t) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: W's Comp arrived at %0d, before the credits were released at %0d",
               name,
               rw.t_done,
               release_t
               ));
    end else if (tb_ref_pkg::mp_minor(
            l
        ) != minor_t'(1) || tb_ref_pkg::mp_page_major(
            page
        ) != major0 + major_t'(1)) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: L at major %0d minor %0d after the re-encryption, expected %0d and 1",
               name,
               tb_ref_pkg::mp_page_major(
                   page
               ),
               tb_ref_pkg::mp_minor(
                   l
               ),
               major0 + major_t'(1)
               ));
    end
    if (!reached) begin
      tb_top.u_poison_tests.show_records(name);
      tb_top.finish_test();
    end
    check_count++;
    held = l_reads[0] < release_t;
    tb_info($sformatf(
            "%s: the re-encryption read L %0d cycles after W's write response, %0s",
            name,
            l_reads[0] - l_bresp_t,
            held ? "while W's Comp was held" : "after W's Comp was released"
            ));

    // Outcomes of the requests
    tb_check(rw.done && rw.got_writego && rw.got_comp && !rw.err, $sformatf(
             "%s: W: WriteGo %0d Comp %0d err %0d, expected WriteGo and Comp without err",
             name,
             rw.got_writego,
             rw.got_comp,
             rw.err
             ));
    tb_check(rx.done && rx.got_writego && rx.got_comp && !rx.err, $sformatf(
             "%s: overflowing WriteUnique of X: WriteGo %0d Comp %0d err %0d",
             name,
             rx.got_writego,
             rx.got_comp,
             rx.err
             ));
    for (int i = 0; i < Blockers; i++)
      tb_check(y_res[i].done && y_res[i].got_comp && !y_res[i].err, $sformatf(
               "%s: WriteUnique of %h from the DMA port: Comp %0d err %0d",
               name,
               y_lines[i],
               y_res[i].got_comp,
               y_res[i].err
               ));
    void'(tb_top.u_reenc_tests.reenc_time(name, PortDebug, pages0));
    tb_ref_pkg::poison_allowed.delete(l);

    if (!change) begin
      // No record, no MAC failure and no lock, and L reads back W's data
      tb_top.u_poison_tests.expect_no_mac_failure(name);
      tb_check(tb_ref_pkg::latest(l) == w_data, $sformatf(
               "%s: the model does not hold W's data as L's latest", name));
      tb_info($sformatf("%s: L %h reads back W's data and M %h is served", name, l, m));
      tb_top.u_poison_tests.expect_served(name, PortDma, l, w_data);
      tb_top.u_poison_tests.expect_served(name, PortDebug, m, tb_ref_pkg::latest(m));
      tb_top.u_poison_tests.expect_no_mac_failure(name);
    end else begin
      // One data MAC record of L with W's key ID and X's port, and the key ID locked
      tb_ref_pkg::poison_allowed[l] = 1;
      tb_ref_pkg::expect_record(ErrDataMac, l, key, port_idx_t'(PortDebug));
      tb_top.check_records();
      check_mac_fails(name, 1);
      check_keyid_locks(name, key_bit);
      tb_top.mp_check_locks();
      if (error_count != 0) tb_top.u_poison_tests.show_records(name);
      tb_info($sformatf(
              "%s: data MAC record of L (key ID %0d, port %0d) and KEYID_LOCK checked",
              name,
              key,
              PortDebug
              ));

      // A read under the locked key ID is refused without a record
      tb_top.u_poison_tests.expect_poisoned(name, PortDebug, l);
      check_mac_fails(name, 1);
      tb_top.check_records();

      // Unlocked, a read of L fails its MAC again, counts in the record and locks the key ID
      tb_info($sformatf("%s: unlock key ID %0d and read L again", name, key));
      tb_top.u_apb.write(RegKeyidLockLo, '1);
      tb_top.u_apb.write(RegKeyidLockHi, '1);
      check_keyid_locks(name, '0);
      tb_top.u_poison_tests.expect_poisoned(name, PortDebug, l);
      tb_ref_pkg::expect_record(ErrDataMac, l, key, port_idx_t'(PortDebug));
      tb_top.check_records();
      check_mac_fails(name, 2);
      check_keyid_locks(name, key_bit);

      // Unlock and end the line's poison
      tb_top.u_apb.write(RegKeyidLockLo, '1);
      tb_top.u_apb.write(RegKeyidLockHi, '1);
      tb_top.u_poison_tests.expect_served(name, PortDma, m, tb_ref_pkg::latest(m));
      tb_top.u_poison_tests.rewrite(name, PortDebug, l);
      tb_top.check_records();
      tb_top.u_poison_tests.clean_slate();
    end
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "poison_marked_tamper_int": marked_case(name, 1);
      "poison_marked_clean_int": marked_case(name, 0);
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
