// Lines whose memory write failed twice

module tb_poison_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam byte_mask_t MergeMask = 64'h00FF_00FF_00FF_00FF;
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionPlain = 6'd7;
  localparam keyid_t TenantKey = 6'd24;
  localparam int unsigned DrainLimit = 20000;

  // Lines of a page that a case uses
  localparam int unsigned LineFailed = 9;
  localparam int unsigned LineOther = 40;

  // Tests of this module
  string known[$] = '{
      "poison_wu_partial_plain",
      "poison_wu_partial_enc",
      "poison_wu_partial_int",
      "poison_full_wu_clears"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  function automatic region_t region_of(region_mode_e mode);
    case (mode)
      ModeEncrypt: return RegionEnc;
      ModeIntegrity: return RegionInt;
      default: return RegionPlain;
    endcase
  endfunction

  function automatic string port_name(int unsigned port);
    return tb_top.u_edge_tests.port_name(port);
  endfunction

  // Keys, one key ID for every agent with its policy bit set, and the region in its mode
  task automatic start(input region_mode_e mode);
    tb_top.u_mp_tests.mp_start(TenantKey);
    if (mode != ModePlain) tb_top.u_mp_tests.init_region(region_of(mode), mode);
    tb_top.u_apb.write(TenantKey < 32 ? RegKeyidPolicyLo : RegKeyidPolicyHi,
                       32'(1) << (TenantKey % 32));
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrMemWrite) | 32'(1 << ErrDataMac));
  endtask

  task automatic read_event(input int unsigned e, output logic [31:0] value);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * e), value);
  endtask

  task automatic clear_event(input int unsigned e);
    tb_top.u_apb.write(RegEvt0 + ApbAddrW'(4 * e), 32'h0);
  endtask

  // A full-mask WriteUnique that must complete without error
  task automatic write_full(input string tag, input int unsigned port, input line_addr_t a,
                            input line_data_t data);
    tb_result_t r;
    tb_top.u_tests.write_unique(port, a, '1, data, r);
    tb_check(r.done && r.got_writego && r.got_comp && !r.err, $sformatf(
             "%s: full WriteUnique of %h from the %s port: WriteGo %0d Comp %0d err %0d",
             tag,
             a,
             port_name(
                 port
             ),
             r.got_writego,
             r.got_comp,
             r.err
             ));
  endtask

  // A full-mask WriteUnique whose memory write gets SLVERR, and SLVERR again on its retry
  task automatic write_fails(input string tag, input int unsigned port, input line_addr_t a);
    tb_result_t  r;
    line_data_t  old_memory = tb_top.u_mem.peek(a);
    int unsigned writes = tb_top.u_tests.wr_count(a);
    tb_info($sformatf(
            "%s: full WriteUnique of %h from the %s port, SLVERR on its write and on the retry",
            tag,
            a,
            port_name(
                port
            )
            ));
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(1, a, AxiSlvErr, 2);
    tb_top.u_tests.write_unique(port, a, '1, random_line(), r);
    tb_top.u_mp_tests.settle(DrainLimit);
    tb_check(
        r.done && r.got_comp && r.err, $sformatf(
        "%s: failed WriteUnique: Comp %0d err %0d, expected Comp with err", tag, r.got_comp, r.err
        ));
    writes = tb_top.u_tests.wr_count(a) - writes;
    tb_check(writes == 2, $sformatf(
             "%s: failed WriteUnique made %0d AXI writes of the line, expected 2", tag, writes));
    tb_check(tb_top.u_mem.rules_left() == 0, $sformatf(
             "%s: %0d injected errors unused", tag, tb_top.u_mem.rules_left()));
    tb_check(tb_top.u_mem.peek(a) == old_memory, {tag, ": memory changed by a failed write"});
    tb_ref_pkg::expect_record(ErrMemWrite, a, tb_top.agent_keyid(port), port_idx_t'(port));
    tb_ref_pkg::write_failed(a);
  endtask

  // A partial WriteUnique of a poisoned line: Comp without err
  task automatic write_partial(input string tag, input int unsigned port, input line_addr_t a);
    tb_result_t r;
    tb_info($sformatf(
            "%s: WriteUnique of %h from the %s port, mask %h", tag, a, port_name(port), MergeMask));
    tb_top.u_tests.write_unique(port, a, MergeMask, random_line(), r);
    tb_check(r.done && r.got_writego && r.got_comp && !r.err, $sformatf(
             "%s: partial WriteUnique of the poisoned line: WriteGo %0d Comp %0d err %0d, expected WriteGo and Comp without err",
             tag,
             r.got_writego,
             r.got_comp,
             r.err
             ));
  endtask

  // A ReadOnce of a line must get poisoned CompData
  task automatic expect_poisoned(input string tag, input int unsigned port, input line_addr_t a);
    tb_result_t r;
    tb_top.u_tests.request(port, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && r.poison, $sformatf(
             "%s: ReadOnce of %h from the %s port: data %0d poison %0d, expected poison",
             tag,
             a,
             port_name(
                 port
             ),
             r.got_data,
             r.poison
             ));
  endtask

  // A line must be served with the data given, to a ReadOnce and a core's ReadShared
  task automatic expect_served(input string tag, input int unsigned port, input line_addr_t a,
                               input line_data_t data);
    tb_result_t r;
    tb_top.u_tests.request(port, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && !r.poison && r.data == data, $sformatf(
             "%s: ReadOnce of %h from the %s port: poison %0d, data %0s",
             tag,
             a,
             port_name(
                 port
             ),
             r.poison,
             (r.data == data) ? "as written" : "not as written"
             ));
    tb_top.u_tests.request(3, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison && r.data == data && r.state == StateE, $sformatf(
             "%s: ReadShared of %h from core 3: poison %0d, state %s, data %0s",
             tag,
             a,
             r.poison,
             state_name(
                 r.state
             ),
             (r.data == data) ? "as written" : "not as written"
             ));
    tb_top.u_mp_tests.evict(3, a);
  endtask

  // Print every valid record, for the log of a failing case
  task automatic show_records(input string tag);
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] count;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 12, count);
      tb_info($sformatf(
              "%s: record %0d class %0d line %h port %0d key ID %0d count %0d",
              tag,
              n,
              info[7:4],
              {
                hi[3:0], lo[31:6]
              },
              info[10:8],
              info[21:16],
              count[15:0]
              ));
    end
  endtask

  // No data MAC failure counted, no key ID or region locked, and the records as expected
  task automatic expect_no_mac_failure(input string tag);
    logic [31:0] fails;
    logic [31:0] lo;
    logic [31:0] hi;
    tb_top.u_mp_tests.settle(DrainLimit);
    read_event(EvtDataMacFail, fails);
    tb_check(fails == 0, $sformatf("%s: DATA_MAC_FAIL reads %0d, expected 0", tag, fails));
    if (fails != 0) show_records(tag);
    tb_top.u_apb.read(RegKeyidLockLo, lo);
    tb_top.u_apb.read(RegKeyidLockHi, hi);
    tb_check({hi, lo} == '0, $sformatf(
             "%s: KEYID_LOCK reads %h, expected no key ID locked", tag, {hi, lo}));
    tb_top.mp_check_locks();
    tb_top.check_records();
    tb_info($sformatf("%s: DATA_MAC_FAIL %0d, KEYID_LOCK %h, records checked", tag, fails, {hi, lo}
            ));
  endtask

  // Clear every record and key ID lock, so that the next case starts from none
  task automatic clean_slate();
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (info[0]) tb_top.u_apb.write(RegErrInfo0 + ErrRecordStride * n, 32'h1);
    end
    tb_ref_pkg::records.delete();
    tb_top.u_apb.write(RegKeyidLockLo, '1);
    tb_top.u_apb.write(RegKeyidLockHi, '1);
    clear_event(EvtDataMacFail);
  endtask

  // A full-mask WriteUnique ends the poison, and the line reads back its data
  task automatic rewrite(input string tag, input int unsigned port, input line_addr_t a);
    line_data_t data = random_line();
    tb_info($sformatf("%s: full WriteUnique of %h ends its poison", tag, a));
    write_full(tag, port, a, data);
    tb_top.u_mp_tests.settle(DrainLimit);
    tb_check(!tb_ref_pkg::poison_required.exists(a), {
             tag, ": the model still requires poison after a full WriteUnique"});
    tb_ref_pkg::poison_allowed.delete(a);
    expect_served(tag, port, a, data);
  endtask

  // Write a line of a page and another line of it, then fail a second write of the first. A
  // partial WriteUnique of the failed line from the other port must complete without err and
  // leave it poisoned, while the other line is still served.
  task automatic partial_case(input string name, input region_mode_e mode,
                              input int unsigned writer, input int unsigned page);
    region_t r = region_of(mode);
    line_addr_t a = tb_top.u_mp_tests.page_line(r, page, LineFailed);
    line_addr_t other = tb_top.u_mp_tests.page_line(r, page, LineOther);
    int unsigned merger = (writer == PortDma) ? PortDebug : PortDma;
    line_data_t other_data = random_line();
    string tag = $sformatf("%s (%s writes, %s merges)", name, port_name(writer), port_name(merger));
    clear_event(EvtDataMacFail);
    tb_info($sformatf(
            "%s: write %h and %h of page %0d in the %s region",
            tag,
            a,
            other,
            page,
            tb_top.u_mp_tests.mode_name(
                mode
            )
            ));
    write_full(tag, writer, other, other_data);
    write_full(tag, writer, a, random_line());
    tb_top.u_mp_tests.settle(DrainLimit);

    // Fail the second write of the line
    write_fails(tag, writer, a);
    tb_top.check_records();

    // Merge into the poisoned line from the other port
    write_partial(tag, merger, a);
    expect_no_mac_failure(tag);

    // Read both lines
    tb_info($sformatf("%s: the failed line reads as poison, the other line is served", tag));
    expect_poisoned(tag, merger, a);
    expect_poisoned(tag, writer, a);
    expect_served(tag, merger, other, other_data);
    expect_no_mac_failure(tag);

    // End the poison
    rewrite(tag, merger, a);
    tb_top.check_records();
    clean_slate();
  endtask

  // Case of a partial WriteUnique after a failed write, from both port orders
  task automatic test_partial(input string name, input region_mode_e mode);
    start(mode);
    partial_case(name, mode, PortDma, 100);
    partial_case(name, mode, PortDebug, 101);
    if (mode == ModePlain) tb_top.u_mp_tests.finish_traffic();
    else tb_top.u_mp_tests.finish_mp();
  endtask

  // A failed write poisons its line in every mode, and a full-mask WriteUnique of the line
  // writes it and ends the poison
  task automatic test_full_clears();
    string name = "poison_full_wu_clears";
    region_mode_e modes[3] = '{ModePlain, ModeEncrypt, ModeIntegrity};
    start(ModeEncrypt);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    foreach (modes[i]) begin
      region_t r = region_of(modes[i]);
      line_addr_t a = tb_top.u_mp_tests.page_line(r, 110 + i, LineFailed);
      int unsigned writer = (i % 2 == 0) ? PortDma : PortDebug;
      int unsigned other = (writer == PortDma) ? PortDebug : PortDma;
      string tag = $sformatf("%s (%s region)", name, tb_top.u_mp_tests.mode_name(modes[i]));
      write_full(tag, writer, a, random_line());
      tb_top.u_mp_tests.settle(DrainLimit);
      write_fails(tag, writer, a);
      expect_poisoned(tag, other, a);
      expect_poisoned(tag, writer, a);
      rewrite(tag, other, a);
      expect_no_mac_failure(tag);
    end
    tb_top.u_mp_tests.finish_mp();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "poison_wu_partial_plain": test_partial(name, ModePlain);
      "poison_wu_partial_enc": test_partial(name, ModeEncrypt);
      "poison_wu_partial_int": test_partial(name, ModeIntegrity);
      "poison_full_wu_clears": test_full_clears();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
