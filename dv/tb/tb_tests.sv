// Top-level test sequences

module tb_tests;
  import nhn_pkg::*;
  import tb_pkg::*;


  // Register under test and its writable bits
  typedef struct {
    logic [ApbAddrW-1:0] addr;
    string name;
    logic [31:0] reset;
    logic [31:0] rw;
  } reg_t;

  // Crypto request sent by the model self-test
  typedef struct {
    cry_req_t        req;
    longint unsigned t;
  } sent_t;

  localparam int None = -1;

  line_addr_t  fresh_base = line_addr_t'(30'h0040_0000);
  int unsigned fresh_count;

  // Lines spread over sets and banks
  function automatic line_addr_t fresh_line();
    fresh_count++;
    return fresh_base + line_addr_t'(fresh_count * 37);
  endfunction

  function automatic int unsigned rd_count(line_addr_t a);
    return tb_top.u_mem.rd_count.exists(a) ? tb_top.u_mem.rd_count[a] : 0;
  endfunction

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mem.wr_count.exists(a) ? tb_top.u_mem.wr_count[a] : 0;
  endfunction

  function automatic int unsigned snoop_mark();
    return tb_top.snoop_log.size();
  endfunction

  task automatic request(input int unsigned a, input req_op_e op, input line_addr_t addr,
                         output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 0, r);
  endtask

  task automatic request_raw(input int unsigned a, input req_op_e op, input line_addr_t addr,
                             output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 1, r);
  endtask

  task automatic write_unique(input int unsigned a, input line_addr_t addr, input byte_mask_t mask,
                              input line_data_t data, output tb_result_t r);
    tb_top.agent_req(a, ReqWriteUnique, addr, mask, data, 0, r);
  endtask

  // Check how a request completed
  function automatic void expect_result(string name, tb_result_t r, bit data, bit comp,
                                        cache_state_e state);
    tb_check(r.done && !r.aborted, {name, ": did not complete"});
    if (!r.done) return;
    tb_check(r.got_data == data, $sformatf(
             "%s: CompData %0s", name, data ? "missing" : "not expected"));
    tb_check(r.got_comp == comp, $sformatf("%s: Comp %0s", name, comp ? "missing" : "not expected"
             ));
    tb_check(r.state == state, $sformatf(
             "%s: granted %s, expected %s", name, state_name(r.state), state_name(state)));
    tb_check(!r.poison && !r.err, $sformatf("%s: poison %0d err %0d", name, r.poison, r.err));
  endfunction

  function automatic void expect_state(string name, int unsigned c, line_addr_t a,
                                       cache_state_e state);
    cache_state_e s = tb_top.core_state(c, a);
    tb_check(s == state, $sformatf(
             "%s: core %0d holds %s, expected %s", name, c, state_name(s), state_name(state)));
  endfunction

  // Compare the snoops for one line since a mark with the expected op per core
  function automatic void expect_snoops(string name, int unsigned mark, line_addr_t addr,
                                        int expected[NumCores]);
    int seen[NumCores];
    int unsigned count[NumCores];
    for (int c = 0; c < NumCores; c++) begin
      seen[c]  = None;
      count[c] = 0;
    end
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      tb_snoop_t s = tb_top.snoop_log[i];
      if (s.addr != addr) continue;
      count[s.core]++;
      seen[s.core] = int'(s.op);
    end
    for (int c = 0; c < NumCores; c++) begin
      if (expected[c] == None) begin
        tb_check(count[c] == 0, $sformatf(
                 "%s: unexpected %s to core %0d", name, snp_name(snp_op_e'(seen[c])), c));
      end else begin
        tb_check(count[c] == 1 && seen[c] == expected[c], $sformatf(
                 "%s: core %0d got %0d snoops (last %s), expected one %s",
                 name,
                 c,
                 count[c],
                 (count[c] != 0) ? snp_name(
                     snp_op_e'(seen[c])
                 ) : "none",
                 snp_name(
                     snp_op_e'(expected[c])
                 )
                 ));
      end
    end
  endfunction

  // Wait until a given snoop has left the block
  task automatic wait_snoop(input int unsigned mark, input int unsigned core,
                            input line_addr_t addr, input snp_op_e op, input int unsigned limit);
    for (int unsigned i = 0; i < limit; i++) begin
      for (int j = mark; j < tb_top.snoop_log.size(); j++) begin
        if (tb_top.snoop_log[j].core == core && tb_top.snoop_log[j].addr == addr &&
            tb_top.snoop_log[j].op == op)
          return;
      end
      @(posedge tb_top.clk);
    end
    tb_error($sformatf(
             "no %s to core %0d for line %h within %0d cycles", snp_name(op), core, addr, limit));
  endtask

  task automatic load(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_load(c, a, r);
  endtask

  task automatic store(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_store(c, a, r);
  endtask

  // Bring a line to Shared in the listed cores
  task automatic make_shared(input line_addr_t a, input int unsigned cores[$]);
    tb_result_t r;
    foreach (cores[i]) load(cores[i], a, r);
    foreach (cores[i]) begin
      expect_state($sformatf("setup shared %h", a), cores[i], a,
                   (cores.size() > 1) ? StateS : StateE);
    end
  endtask

  // Bring a line to Unique in one core, clean or dirty
  task automatic make_unique(input line_addr_t a, input int unsigned owner, input bit dirty);
    tb_result_t r;
    if (dirty) store(owner, a, r);
    else load(owner, a, r);
    expect_state($sformatf("setup unique %h", a), owner, a, dirty ? StateM : StateE);
  endtask

  function automatic void all_backpressure_off();
    for (int a = 0; a < NumAgents; a++) tb_top.agent_credit_delay(a, 0, 0);
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, 0, 0);
  endfunction

  task automatic finish_traffic();
    tb_top.quiesce(20000);
    tb_top.flush_all();
    tb_top.quiesce(20000);
    tb_top.check_memory_image();
  endtask

  // Bring-up: one read, one store, one forward
  task automatic test_smoke();
    tb_result_t  r;
    line_addr_t  a = fresh_line();
    int unsigned mark;
    tb_info("smoke: ReadShared from core 0");
    request(0, ReqReadShared, a, r);
    expect_result("smoke ReadShared", r, 1, 0, StateE);
    store(0, a, r);
    tb_info("smoke: forwarded ReadShared from core 1");
    mark = snoop_mark();
    request(1, ReqReadShared, a, r);
    expect_result("smoke forward", r, 1, 0, StateS);
    expect_snoops("smoke forward", mark, a, '{int'(SnpShared), None, None, None});
    expect_state("smoke forward", 0, a, StateS);
    finish_traffic();
  endtask

  // Every request in every filter state
  task automatic test_req_states();
    tb_result_t  r;
    line_addr_t  a;
    int unsigned mark;
    int unsigned rd0;
    int unsigned wr0;
    line_data_t  d;

    tb_info("req_states: ReadShared");
    a = fresh_line();
    rd0 = rd_count(a);
    mark = snoop_mark();
    request(0, ReqReadShared, a, r);
    expect_result("ReadShared absent", r, 1, 0, StateE);
    expect_snoops("ReadShared absent", mark, a, '{None, None, None, None});
    tb_check(rd_count(a) > rd0, "ReadShared absent: no memory read");

    a = fresh_line();
    make_shared(a, '{1, 2});
    rd0  = rd_count(a);
    mark = snoop_mark();
    request(0, ReqReadShared, a, r);
    expect_result("ReadShared shared", r, 1, 0, StateS);
    expect_snoops("ReadShared shared", mark, a, '{None, None, None, None});
    tb_check(rd_count(a) > rd0, "ReadShared shared: no memory read");
    expect_state("ReadShared shared", 1, a, StateS);

    a = fresh_line();
    make_unique(a, 1, 0);
    mark = snoop_mark();
    wr0  = wr_count(a);
    request(0, ReqReadShared, a, r);
    expect_result("ReadShared unique clean", r, 1, 0, StateS);
    expect_snoops("ReadShared unique clean", mark, a, '{None, int'(SnpShared), None, None});
    expect_state("ReadShared unique clean", 1, a, StateS);
    tb_check(wr_count(a) == wr0, "ReadShared unique clean: memory written for clean data");

    a = fresh_line();
    make_unique(a, 1, 1);
    mark = snoop_mark();
    wr0  = wr_count(a);
    request(0, ReqReadShared, a, r);
    expect_result("ReadShared unique dirty", r, 1, 0, StateS);
    expect_snoops("ReadShared unique dirty", mark, a, '{None, int'(SnpShared), None, None});
    expect_state("ReadShared unique dirty", 1, a, StateS);
    tb_top.quiesce(5000);
    tb_check(wr_count(a) > wr0, "ReadShared unique dirty: dirty data not written to memory");
    tb_check(tb_top.u_mem.peek(a) == tb_ref_pkg::latest(a),
             "ReadShared unique dirty: memory does not hold the forwarded data");

    a = fresh_line();
    make_unique(a, 1, 0);
    mark = snoop_mark();
    rd0  = rd_count(a);
    request_raw(1, ReqReadShared, a, r);
    expect_result("ReadShared by the unique holder", r, 1, 0, StateE);
    expect_snoops("ReadShared by the unique holder", mark, a, '{None, None, None, None});
    tb_check(rd_count(a) > rd0, "ReadShared by the unique holder: no memory read");
    mark = snoop_mark();
    request(2, ReqReadShared, a, r);
    expect_result("ReadShared after holder reread", r, 1, 0, StateS);
    expect_snoops("ReadShared after holder reread", mark, a, '{None, int'(SnpShared), None, None});

    tb_info("req_states: ReadUnique");
    a = fresh_line();
    mark = snoop_mark();
    rd0 = rd_count(a);
    request(0, ReqReadUnique, a, r);
    expect_result("ReadUnique absent", r, 1, 0, StateE);
    expect_snoops("ReadUnique absent", mark, a, '{None, None, None, None});
    tb_check(rd_count(a) > rd0, "ReadUnique absent: no memory read");

    a = fresh_line();
    make_shared(a, '{1, 2});
    mark = snoop_mark();
    rd0  = rd_count(a);
    request(0, ReqReadUnique, a, r);
    expect_result("ReadUnique shared", r, 1, 0, StateE);
    expect_snoops("ReadUnique shared", mark, a,
                  '{None, int'(SnpInvalidate), int'(SnpInvalidate), None});
    tb_check(rd_count(a) > rd0, "ReadUnique shared: no memory read");
    expect_state("ReadUnique shared", 1, a, StateI);
    expect_state("ReadUnique shared", 2, a, StateI);

    a = fresh_line();
    make_shared(a, '{0, 1});
    mark = snoop_mark();
    request_raw(0, ReqReadUnique, a, r);
    expect_result("ReadUnique by a sharer", r, 1, 0, StateE);
    expect_snoops("ReadUnique by a sharer", mark, a, '{None, int'(SnpInvalidate), None, None});
    tb_top.core_evict(0, a, r);

    a = fresh_line();
    make_unique(a, 1, 0);
    mark = snoop_mark();
    request(0, ReqReadUnique, a, r);
    expect_result("ReadUnique unique clean", r, 1, 0, StateE);
    expect_snoops("ReadUnique unique clean", mark, a, '{None, int'(SnpUnique), None, None});
    expect_state("ReadUnique unique clean", 1, a, StateI);

    a = fresh_line();
    make_unique(a, 1, 1);
    mark = snoop_mark();
    request(0, ReqReadUnique, a, r);
    expect_result("ReadUnique unique dirty", r, 1, 0, StateM);
    expect_snoops("ReadUnique unique dirty", mark, a, '{None, int'(SnpUnique), None, None});
    expect_state("ReadUnique unique dirty", 1, a, StateI);

    tb_info("req_states: CleanUnique");
    a = fresh_line();
    make_shared(a, '{0, 1, 2});
    mark = snoop_mark();
    rd0  = rd_count(a);
    request(0, ReqCleanUnique, a, r);
    expect_result("CleanUnique present", r, 0, 1, StateE);
    expect_snoops("CleanUnique present", mark, a,
                  '{None, int'(SnpInvalidate), int'(SnpInvalidate), None});
    expect_state("CleanUnique present", 0, a, StateE);
    tb_check(rd_count(a) == rd0, "CleanUnique present: memory read");

    tb_info("req_states: ReadOnce");
    a = fresh_line();
    mark = snoop_mark();
    request(PortDma, ReqReadOnce, a, r);
    expect_result("ReadOnce absent", r, 1, 0, StateI);
    expect_snoops("ReadOnce absent", mark, a, '{None, None, None, None});
    mark = snoop_mark();
    request(0, ReqReadShared, a, r);
    expect_result("ReadOnce absent leaves no entry", r, 1, 0, StateE);
    expect_snoops("ReadOnce absent leaves no entry", mark, a, '{None, None, None, None});

    a = fresh_line();
    make_shared(a, '{1, 2});
    mark = snoop_mark();
    request(PortDma, ReqReadOnce, a, r);
    expect_result("ReadOnce shared", r, 1, 0, StateI);
    expect_snoops("ReadOnce shared", mark, a, '{None, None, None, None});
    expect_state("ReadOnce shared", 1, a, StateS);

    a = fresh_line();
    make_unique(a, 1, 0);
    mark = snoop_mark();
    request(PortDma, ReqReadOnce, a, r);
    expect_result("ReadOnce unique clean", r, 1, 0, StateI);
    expect_snoops("ReadOnce unique clean", mark, a, '{None, int'(SnpOnce), None, None});
    expect_state("ReadOnce unique clean", 1, a, StateE);

    a = fresh_line();
    make_unique(a, 1, 1);
    mark = snoop_mark();
    request(0, ReqReadOnce, a, r);
    expect_result("ReadOnce unique dirty", r, 1, 0, StateI);
    expect_snoops("ReadOnce unique dirty", mark, a, '{None, int'(SnpOnce), None, None});
    expect_state("ReadOnce unique dirty", 1, a, StateM);
    expect_state("ReadOnce unique dirty", 0, a, StateI);

    tb_info("req_states: WriteUnique");
    a = fresh_line();
    mark = snoop_mark();
    wr0 = wr_count(a);
    write_unique(PortDma, a, 64'h0000_0000_FF00_00F0, random_line(), r);
    expect_result("WriteUnique absent", r, 0, 1, StateI);
    expect_snoops("WriteUnique absent", mark, a, '{None, None, None, None});
    tb_check(wr_count(a) > wr0, "WriteUnique absent: no memory write");

    a = fresh_line();
    make_shared(a, '{1, 2});
    mark = snoop_mark();
    write_unique(PortDma, a, 64'h00FF_0000_0000_0001, random_line(), r);
    expect_result("WriteUnique shared", r, 0, 1, StateI);
    expect_snoops("WriteUnique shared", mark, a,
                  '{None, int'(SnpInvalidate), int'(SnpInvalidate), None});
    expect_state("WriteUnique shared", 1, a, StateI);
    mark = snoop_mark();
    request(3, ReqReadShared, a, r);
    expect_result("WriteUnique shared removes the entry", r, 1, 0, StateE);
    expect_snoops("WriteUnique shared removes the entry", mark, a, '{None, None, None, None});

    a = fresh_line();
    make_unique(a, 1, 1);
    mark = snoop_mark();
    write_unique(PortDebug, a, 64'hF000_0000_0000_000F, random_line(), r);
    expect_result("WriteUnique unique dirty", r, 0, 1, StateI);
    expect_snoops("WriteUnique unique dirty", mark, a, '{None, int'(SnpCleanInvalid), None, None});
    expect_state("WriteUnique unique dirty", 1, a, StateI);
    mark = snoop_mark();
    request(3, ReqReadShared, a, r);
    expect_result("WriteUnique unique removes the entry", r, 1, 0, StateE);
    expect_snoops("WriteUnique unique removes the entry", mark, a, '{None, None, None, None});

    tb_info("req_states: WriteBack");
    a = fresh_line();
    make_unique(a, 0, 1);
    wr0 = wr_count(a);
    tb_top.core_evict(0, a, r);
    tb_check(r.got_writego && !r.got_comp, "WriteBack by the holder: no WriteGo");
    tb_top.quiesce(5000);
    tb_check(wr_count(a) > wr0, "WriteBack by the holder: no memory write");
    mark = snoop_mark();
    request(1, ReqReadShared, a, r);
    expect_result("WriteBack removes the entry", r, 1, 0, StateE);
    expect_snoops("WriteBack removes the entry", mark, a, '{None, None, None, None});

    a = fresh_line();
    request_raw(0, ReqWriteBack, a, r);
    tb_check(r.got_comp && !r.got_writego && r.state == StateI,
             "WriteBack with the entry absent: expected Comp with I");

    a = fresh_line();
    make_unique(a, 1, 0);
    request_raw(0, ReqWriteBack, a, r);
    tb_check(r.got_comp && !r.got_writego && r.state == StateI,
             "WriteBack by a non-holder: expected Comp with I");
    mark = snoop_mark();
    request(2, ReqReadShared, a, r);
    expect_result("WriteBack by a non-holder keeps the holder", r, 1, 0, StateS);
    expect_snoops("WriteBack by a non-holder keeps the holder", mark, a,
                  '{None, int'(SnpShared), None, None});

    tb_info("req_states: Evict");
    a = fresh_line();
    request_raw(0, ReqEvict, a, r);
    tb_check(r.got_comp && r.state == StateI, "Evict with the entry absent: expected Comp with I");

    a = fresh_line();
    make_shared(a, '{0, 1, 2});
    tb_top.core_evict(0, a, r);
    tb_check(r.got_comp && r.state == StateI, "Evict of a shared line: expected Comp with I");
    mark = snoop_mark();
    request(3, ReqReadUnique, a, r);
    expect_result("Evict clears the sharer", r, 1, 0, StateE);
    expect_snoops("Evict clears the sharer", mark, a,
                  '{None, int'(SnpInvalidate), int'(SnpInvalidate), None});

    a = fresh_line();
    make_unique(a, 0, 0);
    tb_top.core_evict(0, a, r);
    tb_check(r.got_comp && r.state == StateI, "Evict by the holder: expected Comp with I");
    mark = snoop_mark();
    request(1, ReqReadShared, a, r);
    expect_result("Evict by the holder removes the entry", r, 1, 0, StateE);
    expect_snoops("Evict by the holder removes the entry", mark, a, '{None, None, None, None});

    a = fresh_line();
    make_unique(a, 1, 1);
    request_raw(0, ReqEvict, a, r);
    tb_check(r.got_comp && r.state == StateI, "Evict by a non-holder: expected Comp with I");
    mark = snoop_mark();
    request(2, ReqReadShared, a, r);
    expect_result("Evict by a non-holder keeps the holder", r, 1, 0, StateS);
    expect_snoops("Evict by a non-holder keeps the holder", mark, a,
                  '{None, int'(SnpShared), None, None});

    finish_traffic();
  endtask

  // Requests a port may not send
  task automatic test_protocol_err();
    tb_result_t r;
    req_op_e ops[$] = '{
        ReqReadShared,
        ReqReadUnique,
        ReqCleanUnique,
        ReqWriteBack,
        ReqEvict,
        ReqReserved
    };
    for (int p = PortDma; p <= PortDebug; p++) begin
      foreach (ops[i]) begin
        line_addr_t  a = fresh_line();
        int unsigned rd0 = rd_count(a);
        tb_info($sformatf("protocol_err: %s from port %0d", op_name(ops[i]), p));
        request_raw(p, ops[i], a, r);
        tb_check(r.done && r.got_comp && r.err && !r.got_data, $sformatf(
                 "%s from port %0d: expected an error Comp", op_name(ops[i]), p));
        tb_check(rd_count(a) == rd0, $sformatf("%s from port %0d: memory read", op_name(ops[i]), p
                 ));
        tb_ref_pkg::expect_record(ErrProtocol, a, tb_top.agent_keyid(p), port_idx_t'(p));
      end
    end
    begin
      line_addr_t a = fresh_line();
      tb_info("protocol_err: reserved opcode from core 2");
      tb_ref_pkg::poison_allowed[a] = 1;
      request_raw(2, ReqReserved, a, r);
      tb_check(r.done && r.got_comp && r.err && !r.got_data,
               "reserved opcode from core 2: expected an error Comp");
      tb_ref_pkg::expect_record(ErrProtocol, a, tb_top.agent_keyid(2), port_idx_t'(2));
    end
    tb_top.quiesce(5000);
    tb_top.check_records();
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrProtocol));
    tb_top.wait_cycles(4);
    tb_check(tb_top.irq === 1'b1, "interrupt low with protocol records and the class enabled");
    while (tb_ref_pkg::records.size() != 0)
      tb_top.clear_record(tb_ref_pkg::records[0].cls, tb_ref_pkg::records[0].addr);
    tb_top.wait_cycles(4);
    tb_check(tb_top.irq === 1'b0, "interrupt high after every record was cleared");
    tb_top.check_records();
    finish_traffic();
  endtask

  // No snoop reaches a core for a line before that core's CompAck
  task automatic test_compack_order();
    req_op_e first_ops[3] = '{ReqReadShared, ReqReadUnique, ReqCleanUnique};
    req_op_e later_ops[3] = '{ReqReadUnique, ReqReadShared, ReqReadOnce};
    for (int round = 0; round < 3; round++) begin
      tb_result_t r0;
      tb_result_t r1;
      line_addr_t a = fresh_line();
      longint unsigned ack_t = 0;
      longint unsigned snoop_t = 0;
      tb_info($sformatf(
              "compack_order: core 0 %s, CompAck held, then %s from %0s",
              op_name(
                  first_ops[round]
              ),
              op_name(
                  later_ops[round]
              ),
              (later_ops[round] == ReqReadOnce) ? "the DMA port" : "core 1"
              ));
      if (first_ops[round] == ReqCleanUnique) make_shared(a, '{0, 2});
      tb_top.quiesce(2000);
      tb_top.clear_logs();
      tb_top.log_enable = 1;
      tb_top.core_response_hold(0, 1);
      fork
        request(0, first_ops[round], a, r0);
        begin
          while (!r0.done) @(posedge tb_top.clk);
          request((later_ops[round] == ReqReadOnce) ? PortDma : 1, later_ops[round], a, r1);
        end
        begin
          while (!r0.done) @(posedge tb_top.clk);
          tb_top.wait_cycles(150);
          tb_top.core_response_hold(0, 0);
        end
      join
      tb_top.log_enable = 0;
      foreach (tb_top.arsp_log[i]) begin
        if (ack_t == 0 && tb_top.arsp_log[i].port == 0 && tb_top.arsp_log[i].msg.op == ArspCompAck)
          ack_t = tb_top.arsp_log[i].t;
      end
      foreach (tb_top.snoop_log[i]) begin
        if (snoop_t == 0 && tb_top.snoop_log[i].core == 0 && tb_top.snoop_log[i].addr == a)
          snoop_t = tb_top.snoop_log[i].t;
      end
      tb_check(r0.done && r1.done && !r0.poison && !r1.poison, $sformatf(
               "compack_order round %0d: a request did not complete", round));
      tb_check(ack_t != 0 && snoop_t != 0, $sformatf(
               "compack_order round %0d: CompAck or snoop not seen", round));
      tb_check(snoop_t > ack_t, $sformatf(
               "compack_order round %0d: snoop to core 0 at %0d before its CompAck at %0d",
               round,
               snoop_t,
               ack_t
               ));
    end
    finish_traffic();
  endtask

  // Seventeen distinct errors: sixteen records and one overflow
  task automatic test_record_overflow();
    tb_result_t r;
    logic [31:0] overflow;
    line_addr_t first;
    tb_info("record_overflow: 18 protocol errors on distinct lines");
    for (int n = 0; n < NumErrRecords + 2; n++) begin
      line_addr_t a = fresh_line();
      if (n == 0) first = a;
      request_raw((n % 2) ? PortDebug : PortDma, ReqReadShared, a, r);
      tb_check(r.done && r.err, $sformatf("record_overflow: request %0d without an error Comp", n));
      tb_ref_pkg::expect_record(ErrProtocol, a, tb_top.agent_keyid((n % 2) ? PortDebug : PortDma),
                                port_idx_t'((n % 2) ? PortDebug : PortDma));
    end
    tb_top.check_records();
    tb_info("record_overflow: a repeat of a recorded error merges, then clearing frees a record");
    request_raw(PortDma, ReqReadShared, first, r);
    tb_ref_pkg::expect_record(ErrProtocol, first, tb_top.agent_keyid(PortDma), PortDma);
    tb_top.clear_record(ErrProtocol, first);
    begin
      line_addr_t a = fresh_line();
      request_raw(PortDebug, ReqEvict, a, r);
      tb_ref_pkg::expect_record(ErrProtocol, a, tb_top.agent_keyid(PortDebug), PortDebug);
    end
    tb_top.check_records();
    tb_top.u_apb.write(RegErrOverflow, 32'h1);
    tb_ref_pkg::record_overflow = 0;
    tb_top.u_apb.read(RegErrOverflow, overflow);
    tb_check(overflow[15:0] == 0, "record_overflow: a write did not clear ERR_OVERFLOW");
    finish_traffic();
  endtask

  // Evict and WriteBack crossing a snoop to the same core and line
  task automatic crossing_case(input string name, input int unsigned requester, input req_op_e op,
                               input bit owner_dirty, input bit owner_shared, input snp_op_e snoop,
                               input cache_state_e grant);
    tb_result_t  rr;
    tb_result_t  rv;
    line_addr_t  a = fresh_line();
    int unsigned mark;
    tb_info({"crossing: ", name});
    if (owner_shared) make_shared(a, '{1, 2});
    else make_unique(a, 1, owner_dirty);
    tb_top.core_snoop_knobs(1, 1, 0, 0);
    mark = snoop_mark();
    fork
      begin
        if (op == ReqWriteUnique) write_unique(requester, a, random_mask(), random_line(), rr);
        else request(requester, op, a, rr);
      end
      begin
        wait_snoop(mark, 1, a, snoop, 2000);
        tb_top.core_evict(1, a, rv);
      end
      begin
        wait_snoop(mark, 1, a, snoop, 2000);
        tb_top.wait_cycles(30);
        tb_top.core_snoop_knobs(1, 0, 0, 0);
      end
    join
    // SnpOnce leaves the holder's state, so its crossing WriteBack still gets WriteGo
    if (snoop == SnpOnce && owner_dirty) begin
      tb_check(rv.done && rv.got_writego && !rv.got_comp, {
               name, ": WriteBack after SnpOnce did not get WriteGo"});
    end else begin
      tb_check(rv.done && rv.got_comp && !rv.got_writego && rv.state == StateI, {
               name, ": crossing WriteBack or Evict did not get Comp with I"});
    end
    tb_check(rr.done && !rr.poison && !rr.err, {name, ": request did not complete cleanly"});
    tb_check(rr.state == grant, $sformatf(
             "%s: granted %s, expected %s", name, state_name(rr.state), state_name(grant)));
    tb_top.quiesce(5000);
  endtask

  task automatic test_crossing();
    tb_result_t  r;
    int unsigned mark;
    line_addr_t  a;

    crossing_case("Evict crosses SnpUnique", 0, ReqReadUnique, 0, 0, SnpUnique, StateE);
    crossing_case("WriteBack crosses SnpShared", 0, ReqReadShared, 1, 0, SnpShared, StateS);
    crossing_case("WriteBack crosses SnpUnique", 0, ReqReadUnique, 1, 0, SnpUnique, StateM);
    crossing_case("WriteBack crosses SnpCleanInvalid", PortDma, ReqWriteUnique, 1, 0,
                  SnpCleanInvalid, StateI);
    crossing_case("Evict crosses SnpInvalidate", 0, ReqReadUnique, 0, 1, SnpInvalidate, StateE);
    crossing_case("Evict crosses SnpShared", 2, ReqReadShared, 0, 0, SnpShared, StateS);
    crossing_case("Evict crosses SnpOnce", PortDma, ReqReadOnce, 0, 0, SnpOnce, StateI);
    crossing_case("WriteBack crosses SnpOnce", PortDebug, ReqReadOnce, 1, 0, SnpOnce, StateI);

    // The crossing WriteBack clears the presence bit left by SnpShared
    tb_info("crossing: presence after a crossing WriteBack");
    a = fresh_line();
    make_unique(a, 1, 1);
    tb_top.core_snoop_knobs(1, 1, 0, 0);
    mark = snoop_mark();
    fork
      request(0, ReqReadShared, a, r);
      begin
        tb_result_t rv;
        wait_snoop(mark, 1, a, SnpShared, 2000);
        tb_top.core_evict(1, a, rv);
      end
      begin
        wait_snoop(mark, 1, a, SnpShared, 2000);
        tb_top.wait_cycles(30);
        tb_top.core_snoop_knobs(1, 0, 0, 0);
      end
    join
    expect_result("crossing WriteBack, reader", r, 1, 0, StateS);
    mark = snoop_mark();
    request(2, ReqReadUnique, a, r);
    expect_result("crossing WriteBack, later ReadUnique", r, 1, 0, StateE);
    expect_snoops("crossing WriteBack, later ReadUnique", mark, a,
                  '{int'(SnpInvalidate), None, None, None});
    finish_traffic();
  endtask

  // CleanUnique whose line was taken by an earlier snoop
  task automatic test_cleanunique_lost();
    tb_result_t  r0;
    tb_result_t  r1;
    line_addr_t  a = fresh_line();
    int unsigned mark;

    tb_info("cleanunique_lost: core 0 upgrades while core 1's upgrade invalidates it");
    make_shared(a, '{0, 1});
    tb_top.core_snoop_knobs(0, 1, 0, 0);
    mark = snoop_mark();
    fork
      store(1, a, r1);
      begin
        wait_snoop(mark, 0, a, SnpInvalidate, 2000);
        store(0, a, r0);
      end
      begin
        wait_snoop(mark, 0, a, SnpInvalidate, 2000);
        tb_top.wait_cycles(20);
        tb_top.core_snoop_knobs(0, 0, 0, 0);
      end
    join
    expect_result("cleanunique_lost winner", r1, 0, 1, StateE);
    expect_result("cleanunique_lost loser", r0, 1, 0, StateM);
    expect_state("cleanunique_lost", 0, a, StateM);
    expect_state("cleanunique_lost", 1, a, StateI);

    tb_info("cleanunique_lost: three sharers upgrade in the same cycle");
    for (int round = 0; round < 4; round++) begin
      tb_result_t rs[3];
      int unsigned comps = 0;
      int unsigned datas = 0;
      a = fresh_line();
      make_shared(a, '{0, 1, 2});
      fork
        store(0, a, rs[0]);
        store(1, a, rs[1]);
        store(2, a, rs[2]);
      join
      for (int i = 0; i < 3; i++) begin
        tb_check(rs[i].done && !rs[i].poison && !rs[i].err, $sformatf(
                 "cleanunique race %0d: core %0d did not complete", round, i));
        if (rs[i].got_comp) comps++;
        if (rs[i].got_data) datas++;
      end
      tb_check(
          comps == 1 && datas == 2, $sformatf(
          "cleanunique race %0d: %0d Comp and %0d CompData, expected 1 and 2", round, comps, datas
          ));
    end
    finish_traffic();
  endtask

  // ReadOnce served by forwarding from the unique holder
  task automatic test_readonce_fwd();
    tb_result_t  r;
    line_addr_t  a;
    int unsigned mark;

    tb_info("readonce_fwd: DMA ReadOnce of a clean unique line");
    a = fresh_line();
    make_unique(a, 1, 0);
    mark = snoop_mark();
    request(PortDma, ReqReadOnce, a, r);
    expect_result("ReadOnce clean", r, 1, 0, StateI);
    expect_snoops("ReadOnce clean", mark, a, '{None, int'(SnpOnce), None, None});
    expect_state("ReadOnce clean", 1, a, StateE);

    tb_info("readonce_fwd: ReadOnce of a dirty line, holder keeps writing");
    a = fresh_line();
    make_unique(a, 2, 1);
    for (int i = 0; i < 3; i++) begin
      mark = snoop_mark();
      request((i == 1) ? 0 : PortDebug, ReqReadOnce, a, r);
      expect_result($sformatf("ReadOnce dirty %0d", i), r, 1, 0, StateI);
      expect_snoops($sformatf("ReadOnce dirty %0d", i), mark, a,
                    '{None, None, int'(SnpOnce), None});
      expect_state($sformatf("ReadOnce dirty %0d", i), 2, a, StateM);
      store(2, a, r);
    end

    tb_info("readonce_fwd: ReadOnce racing the holder's stores");
    a = fresh_line();
    make_unique(a, 3, 1);
    fork
      for (int i = 0; i < 6; i++) request(PortDma, ReqReadOnce, a, r);
      for (int i = 0; i < 6; i++) begin
        tb_result_t rs;
        store(3, a, rs);
        tb_top.wait_cycles($urandom_range(0, 20));
      end
    join
    finish_traffic();
  endtask

  // WriteUnique with partial and full masks in every filter state
  task automatic wu_case(input string name, input int unsigned agent, input int unsigned setup,
                         input byte_mask_t mask);
    tb_result_t r;
    line_addr_t a = fresh_line();
    int unsigned mark;
    int unsigned rd0;
    int expected[NumCores] = '{None, None, None, None};
    tb_info({"writeunique: ", name});
    case (setup)
      1: begin
        make_shared(a, '{1, 2});
        expected[1] = int'(SnpInvalidate);
        expected[2] = int'(SnpInvalidate);
      end
      2: begin
        make_unique(a, 1, 0);
        expected[1] = int'(SnpCleanInvalid);
      end
      3: begin
        make_unique(a, 1, 1);
        expected[1] = int'(SnpCleanInvalid);
      end
      default: ;
    endcase
    mark = snoop_mark();
    rd0  = rd_count(a);
    write_unique(agent, a, mask, random_line(), r);
    expect_result(name, r, 0, 1, StateI);
    tb_check(r.got_writego, {name, ": no WriteGo"});
    expect_snoops(name, mark, a, expected);
    if (mask == '1) tb_check(rd_count(a) == rd0, {name, ": full-mask write read memory"});
    mark = snoop_mark();
    request(3, ReqReadShared, a, r);
    expect_result({name, ", later read"}, r, 1, 0, StateE);
    expect_snoops({name, ", later read"}, mark, a, '{None, None, None, None});
  endtask

  task automatic test_writeunique();
    byte_mask_t masks[4] = '{
        64'h0000_0000_0000_0001,
        64'h8000_0000_0000_0000,
        64'h0F0F_0000_FFFF_0000,
        '1
    };
    for (int s = 0; s < 4; s++) begin
      for (int m = 0; m < 4; m++) begin
        wu_case($sformatf("state %0d mask %h", s, masks[m]), (m % 2) ? PortDebug : PortDma, s,
                masks[m]);
      end
    end
    wu_case("core 2, partial", 2, 0, 64'h00FF_FF00_0000_FF00);
    wu_case("core 0, full over shared", 0, 1, '1);

    tb_info("writeunique: DMA and debug write one line at once");
    for (int round = 0; round < 4; round++) begin
      tb_result_t r1;
      tb_result_t r2;
      tb_result_t r3;
      line_addr_t a = fresh_line();
      make_unique(a, 1, 1);
      fork
        write_unique(PortDma, a, random_mask(), random_line(), r1);
        write_unique(PortDebug, a, random_mask(), random_line(), r2);
        store(1, a, r3);
      join
      tb_check(r1.done && r2.done && !r1.err && !r2.err, "concurrent WriteUnique failed");
    end
    finish_traffic();
  endtask

  // Requests from every agent meeting on one line
  task automatic test_same_line();
    req_op_e core_ops[4] = '{ReqReadShared, ReqReadUnique, ReqReadOnce, ReqReadShared};
    for (int round = 0; round < 12; round++) begin
      tb_result_t r[NumAgents];
      line_addr_t a = fresh_line();
      int unsigned owner = round % NumCores;
      tb_info($sformatf("same_line: round %0d, core %0d holds %h dirty", round, owner, a));
      make_unique(a, owner, 1);
      for (int k = 0; k < NumAgents; k++) begin
        automatic int unsigned ag = k;
        fork
          begin
            tb_top.wait_cycles((round < 6) ? 0 : $urandom_range(0, 6));
            if (ag == owner) store(ag, a, r[ag]);
            else if (ag == PortDma) request(ag, ReqReadOnce, a, r[ag]);
            else if (ag == PortDebug) write_unique(ag, a, random_mask(), random_line(), r[ag]);
            else request(ag, core_ops[(ag+round)%4], a, r[ag]);
          end
        join_none
      end
      wait fork;
      for (int k = 0; k < NumAgents; k++) begin
        tb_check(r[k].done && !r[k].poison && !r[k].err, $sformatf(
                 "same_line round %0d: agent %0d did not complete", round, k));
      end
      for (int c = 0; c < NumCores; c++) begin
        tb_result_t rv;
        tb_top.core_evict(c, a, rv);
      end
    end
    finish_traffic();
  endtask

  // WriteUnique from every agent at once, to different lines and then to one line
  task automatic test_wu_race();
    for (int round = 0; round < 16; round++) begin
      tb_result_t r[NumAgents];
      line_addr_t lines[NumAgents];
      bit one_line = (round >= 8);
      lines[0] = fresh_line();
      for (int k = 1; k < NumAgents; k++) lines[k] = one_line ? lines[0] : fresh_line();
      tb_info($sformatf("wu_race: round %0d, %0s", round, one_line ? "one line" : "six lines"));
      for (int k = 0; k < NumAgents; k++) begin
        automatic int unsigned ag = k;
        fork
          begin
            tb_top.wait_cycles((round % 4 == 0) ? 0 : $urandom_range(0, 3));
            write_unique(ag, lines[ag], (round % 2) ? '1 : random_mask(), random_line(), r[ag]);
          end
        join_none
      end
      wait fork;
      for (int k = 0; k < NumAgents; k++) begin
        tb_check(r[k].done && r[k].got_comp && !r[k].err, $sformatf(
                 "wu_race round %0d: agent %0d did not complete", round, k));
      end
      for (int k = 0; k < NumAgents; k++) begin
        tb_result_t rr;
        request(k % NumCores, ReqReadShared, lines[k], rr);
        tb_check(rr.done && rr.got_data && !rr.poison, $sformatf(
                 "wu_race round %0d: read of %h failed", round, lines[k]));
        tb_top.core_flush(k % NumCores);
      end
    end
    finish_traffic();
  endtask

  // Snoop filter victims: fill one set past its 16 ways
  task automatic test_sf_victim();
    tb_result_t r;
    sf_set_t set = sf_set_t'(12'h5A4);
    line_addr_t lines[$];
    int unsigned victims = 0;
    int unsigned held;

    for (int t = 0; t < 24; t++) lines.push_back(set_line(set, t + 8));
    for (int t = 0; t < 24; t++) begin
      int unsigned mark = snoop_mark();
      int unsigned c = t % 2;
      if (t % 3 == 0) store(c, lines[t], r);
      else load(c, lines[t], r);
      tb_check(r.done && !r.poison, $sformatf("sf_victim: fill %0d failed", t));
      tb_top.wait_cycles(200);
      for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
        tb_snoop_t s = tb_top.snoop_log[i];
        if (line_set(s.addr) != set) continue;
        tb_check(s.op == SnpCleanInvalid, $sformatf(
                 "sf_victim: %s for line %h", snp_name(s.op), s.addr));
        tb_check(s.addr != lines[t], "sf_victim: the new line was chosen as victim");
        victims++;
      end
      if (t >= SfWays) begin
        tb_check(victims == t + 1 - SfWays, $sformatf(
                 "sf_victim: %0d back-invalidations after %0d lines, expected %0d",
                 victims,
                 t + 1,
                 t + 1 - SfWays
                 ));
      end else begin
        tb_check(victims == 0, $sformatf(
                 "sf_victim: back-invalidation with %0d lines in the set", t + 1));
      end
    end

    // Inclusion: the cores hold no more lines of the set than it has ways
    held = 0;
    foreach (lines[i]) begin
      for (int c = 0; c < NumCores; c++) if (tb_top.core_state(c, lines[i]) != StateI) held++;
    end
    tb_check(held <= SfWays, $sformatf("sf_victim: cores hold %0d lines of one set", held));
    tb_info($sformatf("sf_victim: %0d back-invalidations, %0d lines held", victims, held));

    // Every line reads back its latest data
    foreach (lines[i]) begin
      request(PortDma, ReqReadOnce, lines[i], r);
      tb_check(r.done && !r.poison, $sformatf("sf_victim: ReadOnce of %h failed", lines[i]));
    end
    for (int i = 0; i < 24; i++) begin
      store(2 + i % 2, lines[i], r);
    end
    finish_traffic();
  endtask

  // Back-invalidation racing the same core's dirty WriteBack
  task automatic test_victim_wb_race();
    tb_result_t r;
    tb_result_t rv;
    sf_set_t set = sf_set_t'(12'h2C8);
    line_addr_t lines[$];
    line_addr_t victim;
    int unsigned mark;
    bit found;

    for (int t = 0; t < SfWays; t++) begin
      lines.push_back(set_line(set, t + 3));
      store(0, lines[t], r);
    end
    tb_info("victim_wb_race: core 0 holds every way of the set dirty");
    tb_top.core_snoop_knobs(0, 1, 0, 0);
    mark = snoop_mark();
    fork
      begin
        request(1, ReqReadShared, set_line(set, 40), r);
      end
      begin
        found = 0;
        for (int i = 0; i < 3000 && !found; i++) begin
          for (int j = mark; j < tb_top.snoop_log.size(); j++) begin
            if (tb_top.snoop_log[j].core == 0 && tb_top.snoop_log[j].op == SnpCleanInvalid) begin
              victim = tb_top.snoop_log[j].addr;
              found  = 1;
            end
          end
          if (!found) @(posedge tb_top.clk);
        end
        tb_check(found, "victim_wb_race: no back-invalidation to core 0");
        if (found) begin
          tb_info($sformatf("victim_wb_race: victim %h, core 0 writes it back", victim));
          fork
            tb_top.core_evict(0, victim, rv);
            begin
              tb_top.wait_cycles(30);
              tb_top.core_snoop_knobs(0, 0, 0, 0);
            end
          join
        end else begin
          tb_top.core_snoop_knobs(0, 0, 0, 0);
        end
      end
    join
    tb_check(r.done && !r.poison, "victim_wb_race: the new read failed");
    if (found) begin
      tb_check(rv.done && rv.got_comp && !rv.got_writego && rv.state == StateI,
               "victim_wb_race: the crossing WriteBack did not get Comp with I");
      tb_top.quiesce(5000);
      tb_check(tb_top.u_mem.peek(victim) == tb_ref_pkg::latest(victim),
               "victim_wb_race: the victim's dirty data is not in memory");
      expect_state("victim_wb_race", 0, victim, StateI);
    end
    finish_traffic();
  endtask

  // Retry and CreditGrant under saturation
  task automatic test_retry_fairness();
    int unsigned peak = 0;
    bit done = 0;
    int unsigned retry_ports[$];
    longint unsigned retry_times[$];
    longint unsigned retry_out[$];
    localparam int unsigned GrantSkew = 8;
    int unsigned grant_ports[$];
    int unsigned weights[7] = '{0, 0, 1, 0, 0, 0, 0};

    tb_top.u_mem.set_latency(400, 500, 60, 60);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_limits(a, MaxOutstanding, 0);
    tb_info("retry_fairness: six agents with 16 requests each against 64 trackers");
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    fork
      begin
        fork
          tb_top.core_stream(0, line_addr_t'(30'h0100_0000), 160, ReqReadShared);
          tb_top.core_stream(1, line_addr_t'(30'h0110_0000), 160, ReqReadShared);
          tb_top.core_stream(2, line_addr_t'(30'h0120_0000), 160, ReqReadOnce);
          tb_top.core_stream(3, line_addr_t'(30'h0130_0000), 160, ReqReadUnique);
          begin
            line_addr_t pool[$];
            for (int n = 0; n < 200; n++) pool.push_back(line_addr_t'(30'h0140_0000 + n));
            tb_top.agent_random(PortDma, 160, pool, 0, weights);
          end
          begin
            line_addr_t pool[$];
            for (int n = 0; n < 200; n++) pool.push_back(line_addr_t'(30'h0150_0000 + n));
            tb_top.agent_random(PortDebug, 160, pool, 0, weights);
          end
        join
        done = 1;
      end
      while (!done) begin
        int unsigned total = 0;
        for (int a = 0; a < NumAgents; a++) total += tb_top.agent_outstanding(a);
        if (total > peak) peak = total;
        @(posedge tb_top.clk);
      end
    join
    tb_top.quiesce(20000);
    tb_info($sformatf(
            "retry_fairness: peak %0d outstanding, %0d Retry, %0d CreditGrant",
            peak,
            tb_top.retries_total,
            tb_top.grants_total
            ));
    tb_check(peak > NumTrackers - InternalReserve, $sformatf(
             "retry_fairness: only %0d requests outstanding", peak));
    tb_check(tb_top.retries_total > 0, "retry_fairness: no Retry under saturation");
    tb_check(
        tb_top.retries_total == tb_top.grants_total, $sformatf(
        "retry_fairness: %0d Retry but %0d CreditGrant", tb_top.retries_total, tb_top.grants_total
        ));

    // Grants follow the order of the Retries. A Retry is decided between its request's arrival
    // on req_i and its own departure on hrsp_o, so Retry A is certainly queued ahead of Retry B
    // when A left before B's request arrived, and then A's grant must come first.
    begin
      longint unsigned arrival[NumPorts][txn_id_t];
      int unsigned k = 0;
      foreach (tb_top.grant_log[g]) begin
        int unsigned e_port = tb_top.grant_log[g].port;
        hrsp_msg_t e_msg = tb_top.grant_log[g].msg;
        longint unsigned e_t = tb_top.grant_log[g].t;
        while (k < tb_top.req_log.size() && tb_top.req_log[k].t <= e_t) begin
          if (!tb_top.req_log[k].msg.granted)
            arrival[tb_top.req_log[k].port][tb_top.req_log[k].msg.txn_id] = tb_top.req_log[k].t;
          k++;
        end
        if (e_msg.op == HrspRetry) begin
          retry_ports.push_back(e_port);
          retry_out.push_back(e_t);
          if (arrival[e_port].exists(e_msg.txn_id))
            retry_times.push_back(arrival[e_port][e_msg.txn_id]);
          else begin
            tb_error($sformatf(
                     "retry_fairness: Retry of txn %0d on port %0d without its request",
                     e_msg.txn_id,
                     e_port
                     ));
            retry_times.push_back(e_t);
          end
        end else begin
          grant_ports.push_back(e_port);
        end
      end
    end
    // Match each CreditGrant to its port's oldest waiting Retry, then look for a grant that went
    // ahead of a Retry certainly queued before it by more than GrantSkew cycles (each port's
    // response output can hold a grant behind its own messages).
    begin
      longint unsigned granted_at[$];
      longint unsigned grant_t[$];
      int unsigned overtakes = 0;
      foreach (tb_top.grant_log[q])
      if (tb_top.grant_log[q].msg.op == HrspCreditGrant) grant_t.push_back(tb_top.grant_log[q].t);
      foreach (retry_ports[n]) granted_at.push_back(0);
      foreach (grant_ports[g]) begin
        int match = -1;
        foreach (retry_ports[n]) begin
          if (granted_at[n] == 0 && retry_ports[n] == grant_ports[g]) begin
            match = n;
            break;
          end
        end
        if (match < 0) begin
          tb_error($sformatf(
                   "retry_fairness: CreditGrant %0d to port %0d without a Retry", g, grant_ports[g]
                   ));
          break;
        end
        granted_at[match] = grant_t[g];
      end
      foreach (retry_ports[b]) begin
        if (granted_at[b] == 0) continue;
        foreach (retry_ports[a]) begin
          if (a == b || retry_out[a] >= retry_times[b]) continue;
          if (granted_at[a] == 0 || granted_at[a] > granted_at[b] + GrantSkew) begin
            overtakes++;
            if (overtakes <= 4)
              tb_error($sformatf(
                       "retry_fairness: port %0d (request at %0d) granted at %0d, ahead of port %0d (Retry at %0d) granted at %0d",
                       retry_ports[b],
                       retry_times[b],
                       granted_at[b],
                       retry_ports[a],
                       retry_out[a],
                       granted_at[a]
                       ));
            break;
          end
        end
      end
      tb_info($sformatf(
              "retry_fairness: %0d grants checked, %0d out of order", grant_ports.size(), overtakes
              ));
    end
    tb_top.log_enable = 0;
    for (int a = 0; a < NumAgents; a++) tb_top.agent_limits(a, 8, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    finish_traffic();
  endtask

  // AXI error responses
  task automatic test_axi_rd_err_once();
    tb_result_t  r;
    line_addr_t  a = fresh_line();
    int unsigned rd0 = rd_count(a);
    tb_info("axi_rd_err_once: one SLVERR on a ReadShared");
    tb_top.u_mem.inject(0, a, AxiSlvErr, 1);
    request(0, ReqReadShared, a, r);
    expect_result("read after one SLVERR", r, 1, 0, StateE);
    tb_check(rd_count(a) == rd0 + 2, $sformatf(
             "read after one SLVERR: %0d memory reads", rd_count(a) - rd0));
    tb_info("axi_rd_err_once: one DECERR on a ReadOnce");
    a = fresh_line();
    tb_top.u_mem.inject(0, a, AxiDecErr, 1);
    request(PortDma, ReqReadOnce, a, r);
    expect_result("ReadOnce after one DECERR", r, 1, 0, StateI);
    tb_top.check_records();
    finish_traffic();
  endtask

  task automatic test_axi_rd_err_twice();
    tb_result_t r;
    line_addr_t a = fresh_line();
    line_addr_t b = fresh_line();
    tb_info("axi_rd_err_twice: two SLVERR on a ReadShared");
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrMemRead));
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(0, a, AxiSlvErr, 2);
    request(0, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && r.poison && r.state == StateI,
             "read after two SLVERR: expected poisoned CompData");
    expect_state("read after two SLVERR", 0, a, StateI);
    tb_ref_pkg::expect_record(ErrMemRead, a, tb_top.agent_keyid(0), 0);

    tb_info("axi_rd_err_twice: two DECERR on a ReadOnce");
    tb_ref_pkg::poison_allowed[b] = 1;
    tb_top.u_mem.inject(0, b, AxiDecErr, 2);
    request(PortDma, ReqReadOnce, b, r);
    tb_check(r.done && r.got_data && r.poison && r.state == StateI,
             "ReadOnce after two DECERR: expected poisoned CompData");
    tb_ref_pkg::expect_record(ErrMemRead, b, tb_top.agent_keyid(PortDma), PortDma);
    tb_top.quiesce(5000);
    tb_top.check_records();
    tb_check(tb_top.irq === 1'b1, "interrupt low with a memory read record");

    tb_info("axi_rd_err_twice: records cleared, the lines read normally again");
    tb_top.clear_record(ErrMemRead, a);
    tb_top.clear_record(ErrMemRead, b);
    tb_top.wait_cycles(4);
    tb_check(tb_top.irq === 1'b0, "interrupt high after the records were cleared");
    tb_ref_pkg::poison_allowed.delete(a);
    tb_ref_pkg::poison_allowed.delete(b);
    request(2, ReqReadShared, a, r);
    tb_check(r.done && !r.poison && r.got_data, "read of a line after a cleared read error");
    request(PortDebug, ReqReadOnce, b, r);
    tb_check(r.done && !r.poison && r.got_data, "ReadOnce of a line after a cleared read error");
    tb_top.check_records();
    finish_traffic();
  endtask

  task automatic test_axi_wr_err_once();
    tb_result_t  r;
    line_addr_t  a = fresh_line();
    line_addr_t  b = fresh_line();
    int unsigned wr0;
    tb_info("axi_wr_err_once: one SLVERR on a WriteBack");
    make_unique(a, 0, 1);
    wr0 = wr_count(a);
    tb_top.u_mem.inject(1, a, AxiSlvErr, 1);
    tb_top.core_evict(0, a, r);
    tb_check(r.done && r.got_writego, "WriteBack with one SLVERR: no WriteGo");
    tb_top.quiesce(5000);
    tb_check(wr_count(a) == wr0 + 2, $sformatf(
             "WriteBack with one SLVERR: %0d memory writes", wr_count(a) - wr0));
    tb_check(tb_top.u_mem.peek(a) == tb_ref_pkg::latest(a),
             "WriteBack with one SLVERR: memory does not hold the data");

    tb_info("axi_wr_err_once: one DECERR on a partial WriteUnique");
    make_unique(b, 1, 1);
    tb_top.u_mem.inject(1, b, AxiDecErr, 1);
    write_unique(PortDma, b, 64'h00F0_0000_0000_0F00, random_line(), r);
    expect_result("WriteUnique with one DECERR", r, 0, 1, StateI);
    request(2, ReqReadShared, b, r);
    expect_result("read after WriteUnique with one DECERR", r, 1, 0, StateE);
    tb_top.check_records();
    finish_traffic();
  endtask

  task automatic test_axi_wr_err_twice();
    tb_result_t  r;
    line_addr_t  a = fresh_line();
    line_addr_t  b = fresh_line();
    line_data_t  new_a = random_line();
    line_data_t  new_b = random_line();
    int unsigned rd0;
    tb_info("axi_wr_err_twice: two SLVERR on a WriteBack");
    make_unique(a, 0, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(1, a, AxiSlvErr, 2);
    tb_top.core_evict(0, a, r);
    tb_check(r.done && r.got_writego, "WriteBack with two SLVERR: no WriteGo");
    tb_top.quiesce(5000);
    tb_ref_pkg::poison_required[a] = 1;
    tb_ref_pkg::expect_record(ErrMemWrite, a, tb_top.agent_keyid(0), 0);
    tb_top.check_records();

    // Reads of a poisoned line leave the write record's count at 1
    tb_info("axi_wr_err_twice: a read of the failed line is poisoned without a memory read");
    rd0 = rd_count(a);
    request(1, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && r.poison && r.state == StateI,
             "read of a line whose write failed twice: expected poison");
    tb_check(rd_count(a) == rd0, "read of a line whose write failed twice: memory was read");
    request(PortDebug, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && r.poison,
             "ReadOnce of a line whose write failed twice: expected poison");
    tb_check(rd_count(a) == rd0, "ReadOnce of a line whose write failed twice: memory was read");
    tb_top.quiesce(5000);
    tb_top.check_records();

    tb_info("axi_wr_err_twice: two DECERR on a WriteUnique");
    tb_ref_pkg::poison_allowed[b] = 1;
    tb_top.u_mem.inject(1, b, AxiDecErr, 2);
    write_unique(PortDma, b, '1, random_line(), r);
    tb_check(r.done && r.got_comp && r.err, "WriteUnique with two DECERR: expected an error Comp");
    tb_ref_pkg::poison_required[b] = 1;
    tb_ref_pkg::expect_record(ErrMemWrite, b, tb_top.agent_keyid(PortDma), PortDma);
    tb_top.quiesce(5000);
    tb_top.check_records();

    tb_info("axi_wr_err_twice: records cleared, the lines stay poisoned");
    tb_top.clear_record(ErrMemWrite, a);
    tb_top.clear_record(ErrMemWrite, b);
    tb_top.check_records();
    rd0 = rd_count(a);
    request(2, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && r.poison && r.state == StateI,
             "read after the write record was cleared: expected poison");
    tb_check(rd_count(a) == rd0, "read after the write record was cleared: memory was read");
    rd0 = rd_count(b);
    request(PortDebug, ReqReadOnce, b, r);
    tb_check(r.done && r.got_data && r.poison,
             "ReadOnce after the write record was cleared: expected poison");
    tb_check(rd_count(b) == rd0, "ReadOnce after the write record was cleared: memory was read");
    tb_top.quiesce(5000);
    tb_top.check_records();

    tb_info("axi_wr_err_twice: full-line WriteUniques write the lines and end the poison");
    tb_ref_pkg::rebase(a, tb_top.u_mem.peek(a));
    tb_ref_pkg::rebase(b, tb_top.u_mem.peek(b));
    write_unique(PortDma, a, '1, new_a, r);
    expect_result("full-line WriteUnique to a poisoned line", r, 0, 1, StateI);
    write_unique(3, b, '1, new_b, r);
    expect_result("full-line WriteUnique from a core to a poisoned line", r, 0, 1, StateI);
    tb_ref_pkg::poison_required.delete(a);
    tb_ref_pkg::poison_required.delete(b);
    tb_ref_pkg::poison_allowed.delete(a);
    tb_ref_pkg::poison_allowed.delete(b);
    rd0 = rd_count(a);
    request(2, ReqReadShared, a, r);
    expect_result("read after the full-line WriteUnique", r, 1, 0, StateE);
    tb_check(r.data == new_a, "read after the full-line WriteUnique: not the written data");
    tb_check(rd_count(a) > rd0, "read after the full-line WriteUnique: no memory read");
    request(PortDebug, ReqReadOnce, b, r);
    expect_result("ReadOnce after the full-line WriteUnique", r, 1, 0, StateI);
    tb_check(r.data == new_b, "ReadOnce after the full-line WriteUnique: not the written data");
    tb_top.check_records();
    finish_traffic();
  endtask

  // Two cores read one line whose memory read fails
  task automatic test_two_reader_poison();
    tb_result_t r0;
    tb_result_t r1;
    line_addr_t a = fresh_line();
    tb_info("two_reader_poison: cores 0 and 1 read a line that always answers SLVERR");
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(0, a, AxiSlvErr, 1000);
    fork
      request(0, ReqReadShared, a, r0);
      request(1, ReqReadShared, a, r1);
    join
    tb_check(r0.done && r0.poison && r0.state == StateI, "two_reader_poison: core 0 not poisoned");
    tb_check(r1.done && r1.poison && r1.state == StateI, "two_reader_poison: core 1 not poisoned");
    tb_top.u_mem.clear_rules();
    tb_ref_pkg::expect_record(ErrMemRead, a, '0, '0, 0);
    tb_ref_pkg::records[0].count = 2;
    tb_top.quiesce(5000);
    tb_top.check_records();
    finish_traffic();
  endtask

  // Snoop response later than the timeout, and one never sent
  task automatic test_snoop_timeout();
    tb_result_t r;
    line_addr_t a = fresh_line();
    line_addr_t b = fresh_line();
    line_data_t d;
    localparam int unsigned Timeout = 64;

    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSnpTimeout));

    tb_info("snoop_timeout: the M owner answers SnpUnique after the timeout");
    make_unique(a, 1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.core_snoop_fault(1, 0, 8 * Timeout);
    request(0, ReqReadUnique, a, r);
    tb_check(r.done && r.got_data && r.poison && r.state == StateI,
             "late snoop response: the requester is not poisoned");
    tb_check(r.t_done - r.t_issue >= Timeout, "late snoop response: poison before the timeout");
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 0);
    tb_top.wait_cycles(10 * Timeout);
    expect_state("late snoop response", 1, a, StateI);

    // The owner's data is lost, so a read from memory must be poisoned
    tb_ref_pkg::poison_required[a] = 1;
    request(2, ReqReadShared, a, r);
    tb_check(r.done && r.poison, "read after a lost owner response: expected poison");
    request(PortDebug, ReqReadOnce, a, r);
    tb_check(r.done && r.poison, "ReadOnce after a lost owner response: expected poison");

    tb_info("snoop_timeout: a full-mask WriteUnique clears the poison");
    write_unique(PortDma, a, '1, random_line(), r);
    expect_result("WriteUnique over a poisoned entry", r, 0, 1, StateI);
    tb_ref_pkg::poison_allowed.delete(a);
    request(3, ReqReadShared, a, r);
    tb_check(r.done && !r.poison && r.got_data, "read after the full-mask WriteUnique");

    tb_info("snoop_timeout: the M owner never answers");
    make_unique(b, 1, 1);
    tb_ref_pkg::poison_allowed[b] = 1;
    tb_top.core_snoop_fault(1, 1, 0);
    request(0, ReqReadShared, b, r);
    tb_check(r.done && r.got_data && r.poison && r.state == StateI,
             "dropped snoop response: the requester is not poisoned");
    tb_ref_pkg::expect_record(ErrSnpTimeout, b, tb_top.agent_keyid(0), 0);
    expect_state("dropped snoop response", 1, b, StateM);

    // The silent owner stays listed, so a later reader is served from it
    tb_ref_pkg::poison_allowed.delete(b);
    request(2, ReqReadShared, b, r);
    tb_check(r.done && !r.poison && r.got_data,
             "read after a dropped response: the listed owner's data was not forwarded");
    tb_info("snoop_timeout: WriteUnique whose SnpCleanInvalid is dropped");
    begin
      line_addr_t c = fresh_line();
      make_unique(c, 2, 1);
      tb_ref_pkg::poison_allowed[c] = 1;
      tb_top.core_snoop_fault(2, 1, 0);
      write_unique(PortDma, c, random_mask(), random_line(), r);
      tb_check(r.done && r.got_comp && r.err,
               "WriteUnique with a dropped snoop response: expected an error Comp");
      tb_ref_pkg::expect_record(ErrSnpTimeout, c, tb_top.agent_keyid(PortDma), PortDma);
      tb_top.core_flush(2);
      tb_ref_pkg::poison_allowed.delete(c);
    end
    tb_info("snoop_timeout: CleanUnique whose SnpInvalidate is dropped");
    begin
      line_addr_t c = fresh_line();
      make_shared(c, '{0, 3});
      tb_ref_pkg::poison_allowed[c] = 1;
      tb_top.core_snoop_fault(3, 1, 0);
      request(0, ReqCleanUnique, c, r);
      tb_check(r.done && r.got_comp && r.err,
               "CleanUnique with a dropped snoop response: expected an error Comp");
      tb_ref_pkg::expect_record(ErrSnpTimeout, c, tb_top.agent_keyid(0), 0);
    end
    tb_top.quiesce(5000);
    tb_top.check_records();
    tb_check(tb_top.irq === 1'b1, "interrupt low with snoop timeout records");
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    finish_traffic();
  endtask

  // Correctable error in a stored filter entry
  // Reach the filter RAM of bank 0 for fault injection
`ifndef NHN_TB_SF_RAM0
  `define NHN_TB_SF_RAM0 tb_top.dut.u_coh_sub.u_sf.g_bank[0].u_ram
`endif

  task automatic test_sf_correctable();
    tb_result_t r;
    sf_set_t set = sf_set_t'(12'h3A0);
    line_addr_t lines[$];
    logic [31:0] ce;
    logic [31:0] info;
    logic [31:0] lo;
    logic [31:0] hi;
    bit found = 0;
    for (int t = 0; t < SfWays; t++) begin
      lines.push_back(set_line(set, t + 5));
      load(t % NumCores, lines[t], r);
    end
    tb_top.u_apb.write(RegCtrl, 32'h0);
    begin
      int unsigned bit_index = $urandom_range(0, SfRowW - 1);
      tb_info($sformatf("sf_correctable: flip bit %0d of set %h", bit_index, set));
      `NHN_TB_SF_RAM0.flip_bit(set >> SfBankW, bit_index);
    end
    for (int t = 0; t < SfWays; t++) begin
      request(PortDma, ReqReadOnce, lines[t], r);
      tb_check(r.done && !r.poison, $sformatf("sf_correctable: ReadOnce %0d failed", t));
    end
    for (int t = 0; t < SfWays; t++) store((t + 1) % NumCores, lines[t], r);
    tb_top.u_apb.read(RegCeCount, ce);
    tb_check(ce[15:0] == 1, $sformatf("sf_correctable: CE_COUNT %0d, expected 1", ce[15:0]));

    // A correctable error makes no record
    for (int n = 0; n < NumErrRecords; n++) begin
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      found = 1;
      tb_error($sformatf(
               "sf_correctable: record %0d of class %0d for line %h, a correctable error makes none",
               n,
               info[7:4],
               {
                 hi[3:0], lo[31:6]
               }
               ));
    end
    tb_check(!found, "sf_correctable: the corrected entry left a record");
    tb_top.check_records();
    finish_traffic();
  endtask

  // Random mixed traffic with credit backpressure
  task automatic random_traffic(input int unsigned core_ops, input int unsigned io_ops,
                                input bit pressure);
    line_addr_t pool[$];
    sf_set_t hot_set = sf_set_t'($urandom());
    int unsigned core_weights[7] = '{30, 28, 8, 6, 10, 6, 12};
    int unsigned io_weights[7] = '{0, 0, 6, 4, 0, 0, 0};
    bit traffic_done = 0;

    // Lines of one set force victims; the rest spread out
    int unsigned hot = 24;
    int unsigned spread = 40;
    void'($value$plusargs("hot_lines=%d", hot));
    void'($value$plusargs("spread_lines=%d", spread));
    for (int t = 0; t < hot; t++) pool.push_back(set_line(hot_set, t + 1));
    for (int t = 0; t < spread; t++) pool.push_back(line_addr_t'(30'h0200_0000 + t * 5));
    if (pressure) begin
      for (int a = 0; a < NumAgents; a++) begin
        tb_top.agent_limits(a, $urandom_range(4, MaxOutstanding), 1);
        tb_top.agent_credit_delay(a, 0, $urandom_range(0, 12));
      end
      for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, $urandom_range(0, 8), 0);
      tb_top.u_mem.set_latency(20, 120, 20, 120);
      tb_top.u_mem.reorder = 1;
      tb_top.u_mem.interleave = 1;
      tb_top.u_mem.stall_pct = 10;
    end
    tb_info($sformatf("random traffic: %0d operations per core, %0d per I/O port", core_ops, io_ops
            ));
    fork
      begin
        fork
          tb_top.agent_random(0, core_ops, pool, 6, core_weights);
          tb_top.agent_random(1, core_ops, pool, 6, core_weights);
          tb_top.agent_random(2, core_ops, pool, 6, core_weights);
          tb_top.agent_random(3, core_ops, pool, 6, core_weights);
          tb_top.agent_random(PortDma, io_ops, pool, 10, io_weights);
          tb_top.agent_random(PortDebug, io_ops, pool, 20, io_weights);
        join
        traffic_done = 1;
      end
      while (!traffic_done) begin
        logic [31:0] status;
        tb_top.wait_cycles(500);

        // The block is not idle while it waits for a memory read
        if (tb_top.u_mem.reads.size() != 0 && !traffic_done) begin
          tb_top.u_apb.read(RegStatus, status);
          if (tb_top.u_mem.reads.size() != 0)
            tb_check(!status[1], "random traffic: STATUS.IDLE set with a memory read outstanding");
        end
        if (cycle % 2000 < 500)
          tb_info($sformatf(
                  "random traffic: %0d reads checked, %0d stores",
                  tb_ref_pkg::reads_checked,
                  tb_ref_pkg::stores_done
                  ));
      end
    join
  endtask

  // Every request with one credit per home-to-agent channel and slow credit return
  task automatic test_credit_min();
    tb_result_t r;
    line_addr_t a;
    int unsigned core_weights[7] = '{30, 28, 8, 6, 10, 6, 12};
    int unsigned io_weights[7] = '{0, 0, 6, 4, 0, 0, 0};
    line_addr_t pool[$];
    for (int ag = 0; ag < NumAgents; ag++) tb_top.agent_backpressure(ag, 1, 0, 0);
    tb_top.reset_dut(tb_top.ResetCycles);
    tb_top.wait_ready();
    tb_info("credit_min: one credit per channel, single requests");
    a = fresh_line();
    request(0, ReqReadShared, a, r);
    expect_result("ReadShared with one credit", r, 1, 0, StateE);
    request(PortDma, ReqReadOnce, a, r);
    expect_result("forwarded ReadOnce with one credit", r, 1, 0, StateI);
    store(0, a, r);
    request(1, ReqReadShared, a, r);
    expect_result("forwarded ReadShared with one credit", r, 1, 0, StateS);
    write_unique(PortDebug, a, random_mask(), random_line(), r);
    expect_result("WriteUnique with one credit", r, 0, 1, StateI);
    tb_info("credit_min: slow credit return");
    for (int ag = 0; ag < NumAgents; ag++) tb_top.agent_backpressure(ag, 1, 5, 20);
    a = fresh_line();
    request(2, ReqReadShared, a, r);
    expect_result("ReadShared with slow credits", r, 1, 0, StateE);
    request(3, ReqReadOnce, a, r);
    expect_result("forwarded ReadOnce with slow credits", r, 1, 0, StateI);
    tb_info("credit_min: random traffic");
    for (int t = 0; t < 32; t++) pool.push_back(line_addr_t'(30'h0210_0000 + t * 3));
    fork
      tb_top.agent_random(0, 60, pool, 4, core_weights);
      tb_top.agent_random(1, 60, pool, 4, core_weights);
      tb_top.agent_random(2, 60, pool, 4, core_weights);
      tb_top.agent_random(3, 60, pool, 4, core_weights);
      tb_top.agent_random(PortDma, 30, pool, 8, io_weights);
      tb_top.agent_random(PortDebug, 30, pool, 8, io_weights);
    join
    finish_traffic();
  endtask

  task automatic test_random_mixed();
    int unsigned interval;
    int unsigned ops = 400;
    if ($value$plusargs("scrub_interval=%d", interval)) begin
      tb_info($sformatf("random_mixed: scrub every %0d cycles", interval));
      tb_top.u_apb.write(RegScrubInterval, interval);
    end
    for (int a = 0; a < NumAgents; a++) tb_top.agent_backpressure(a, $urandom_range(1, 8), 0, 0);
    tb_top.reset_dut(tb_top.ResetCycles);
    tb_top.wait_ready();
    void'($value$plusargs("ops=%d", ops));
    random_traffic(ops, ops * 3 / 8, 1);
    tb_top.quiesce(50000);
    tb_top.flush_all();
    tb_top.quiesce(20000);
    tb_top.check_memory_image();
    tb_top.check_records();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_traffic();
    tb_result_t r[4];
    logic [31:0] status;
    longint unsigned init_seen = 0;
    longint unsigned last_zero = 0;
    longint unsigned release_at;
    line_addr_t a[4];

    fork
      random_traffic(100000, 100000, 1);
      tb_top.wait_cycles(3000);
    join_any
    disable fork;
    tb_info("reset_traffic: reset in mid-traffic");
    all_backpressure_off();
    tb_top.reset_dut(8);
    release_at = tb_top.release_cycle;
    for (int i = 0; i < 4; i++) a[i] = fresh_line();
    fork
      // Requests wait for the first credits
      request(0, ReqReadShared, a[0], r[0]);
      request(1, ReqReadUnique, a[1], r[1]);
      request(PortDma, ReqReadOnce, a[2], r[2]);
      write_unique(PortDebug, a[3], random_mask(), random_line(), r[3]);
      begin
        // PREADY low in reset and the synchronizer cycles is checked at the top level
        tb_top.u_apb.read(RegStatus, status);
        while (init_seen == 0) begin
          tb_top.u_apb.read(RegStatus, status);
          if (status[0]) init_seen = tb_top.u_apb.last_done;
          else last_zero = tb_top.u_apb.last_done;
          if (cycle > release_at + 4 * SfClearCycles) begin
            tb_error("reset_traffic: INIT_DONE never set");
            break;
          end
        end
      end
    join
    tb_info($sformatf(
            "reset_traffic: INIT_DONE seen %0d cycles after release, first credit %0d",
            init_seen - release_at,
            tb_top.first_credit - release_at
            ));
    tb_check(init_seen >= release_at + SyncCycles + SfClearCycles,
             "reset_traffic: INIT_DONE before the clear could end");
    tb_check(tb_top.first_credit > last_zero, $sformatf(
             "reset_traffic: credit at %0d while STATUS still read INIT_DONE 0 at %0d",
             tb_top.first_credit,
             last_zero
             ));

    expect_result("first ReadShared after reset", r[0], 1, 0, StateE);
    expect_result("first ReadUnique after reset", r[1], 1, 0, StateE);
    expect_result("first ReadOnce after reset", r[2], 1, 0, StateI);
    expect_result("first WriteUnique after reset", r[3], 0, 1, StateI);
    random_traffic(150, 60, 1);
    tb_top.quiesce(50000);
    tb_top.flush_all();
    tb_top.quiesce(20000);
    tb_top.check_memory_image();
  endtask

  // Random start state of the block
  task automatic check_random_start();
    if ($isunknown(
            {
              tb_top.req_credit,
              tb_top.hrsp_valid,
              tb_top.snp_valid,
              tb_top.pready,
              tb_top.arvalid,
              tb_top.awvalid,
              tb_top.irq
            }
        ))
      tb_error("random_start: outputs unknown before reset, so the random start is not active");
    else tb_info("random_start: outputs known before the first reset");
    check_count++;
  endtask

  task automatic test_random_start();
    tb_top.u_apb.expect_reg(RegId, IdValue, '1, "ID");
    tb_top.u_apb.expect_reg(RegCtrl, 32'h1, '1, "CTRL");
    tb_top.u_apb.expect_reg(RegSnpTimeout, 32'h1000, '1, "SNP_TIMEOUT");
    tb_top.u_apb.expect_reg(RegErrInfo0, 32'h0, '1, "ERR_INFO_0");
    random_traffic(150, 60, 1);
    tb_top.quiesce(50000);
    tb_top.flush_all();
    tb_top.quiesce(20000);
    tb_top.check_memory_image();
    tb_top.check_records();
  endtask

  // Register reset values and access
  task automatic test_reg_reset();
    reg_t regs[$];
    logic [31:0] data;
    logic [ApbAddrW-1:0] holes[$] = '{
        12'h024,
        12'h060,
        12'h0FC,
        12'h118,
        12'h340,
        12'h3FC,
        12'h574,
        12'hFFC
    };
    regs.push_back('{RegId, "ID", IdValue, 32'h0});
    regs.push_back('{RegVersion, "VERSION", VersionValue, 32'h0});
    regs.push_back('{RegCtrl, "CTRL", 32'h1, 32'h1});
    regs.push_back('{RegSnpTimeout, "SNP_TIMEOUT", 32'h1000, 32'hFFFF});
    regs.push_back('{RegScrubInterval, "SCRUB_INTERVAL", 32'h400, 32'hFF_FFFF});
    regs.push_back('{RegMdBaseLo, "MD_BASE_LO", 32'h0, 32'hFFFF_FFC0});
    regs.push_back('{RegMdBaseHi, "MD_BASE_HI", 32'h10, 32'hFF});
    regs.push_back('{RegTreeKeyid, "TREE_KEYID", 32'h0, 32'h3F});
    regs.push_back('{RegIrqEnable, "IRQ_ENABLE", 32'h0, 32'hFFFF});
    regs.push_back('{RegIrqStatus, "IRQ_STATUS", 32'h0, 32'h0});
    regs.push_back('{12'h038, "FLUSH_TIMEOUT", 32'h0010_0000, 32'hFF_FFFF});
    regs.push_back('{12'h03C, "FENCED", 32'h0, 32'h0});
    regs.push_back('{RegKeyidLockLo, "KEYID_LOCK_LO", 32'h0, 32'h0});
    regs.push_back('{RegKeyidLockHi, "KEYID_LOCK_HI", 32'h0, 32'h0});
    regs.push_back('{RegRegionLockLo, "REGION_LOCK_LO", 32'h0, 32'h0});
    regs.push_back('{RegRegionLockHi, "REGION_LOCK_HI", 32'h0, 32'h0});
    regs.push_back('{RegKeyidPolicyLo, "KEYID_POLICY_LO", 32'h0, 32'hFFFF_FFFF});
    regs.push_back('{RegKeyidPolicyHi, "KEYID_POLICY_HI", 32'h0, 32'hFFFF_FFFF});
    for (int w = 0; w < 4; w++)
      regs.push_back('{RegRegionMode0 + 4 * w, $sformatf("REGION_MODE_%0d", w), 32'h0, 32'h0});
    regs.push_back('{12'h110, "REGION_INIT_LO", 32'h0, 32'h0});
    regs.push_back('{12'h114, "REGION_INIT_HI", 32'h0, 32'h0});
    for (int r = 0; r < NumRegions; r++)
      regs.push_back('{12'h200 + 4 * r, $sformatf("EPOCH_%0d", r), 32'h0, 32'h0});
    for (int n = 0; n < 8; n++) begin
      regs.push_back('{12'h300 + 8 * n, $sformatf("ROOT_LO_%0d", n), 32'h0, 32'h0});
      regs.push_back('{12'h304 + 8 * n, $sformatf("ROOT_HI_%0d", n), 32'h0, 32'h0});
    end
    for (int n = 0; n < NumErrRecords; n++) begin
      for (int k = 0; k < 4; k++)
      regs.push_back('{RegErrInfo0 + ErrRecordStride * n + 4 * k, $sformatf("ERR_%0d_%0d", n, k),
                     32'h0, 32'h0});
    end

    tb_info("reg_reset: reset values");
    foreach (regs[i]) tb_top.u_apb.expect_reg(regs[i].addr, regs[i].reset, '1, regs[i].name);
    tb_top.u_apb.expect_reg(RegStatus, 32'h3, '1, "STATUS after the clear, idle");
    tb_top.u_apb.expect_reg(12'h058, 32'h0, '1, "REGION_INIT");
    tb_top.u_apb.expect_reg(12'h05C, 32'h0, '1, "MD_CMD");
    tb_top.u_apb.expect_reg(RegErrOverflow, 32'h0, '1, "ERR_OVERFLOW");
    tb_top.u_apb.expect_reg(RegCeCount, 32'h0, '1, "CE_COUNT");
    tb_check(tb_top.u_apb.last_wait_states == 0, "reg_reset: APB wait states after the clear");

    tb_info("reg_reset: write and read back");
    foreach (regs[i]) begin
      logic [31:0] pattern = $urandom();
      if (regs[i].addr >= RegRegionMode0 && regs[i].addr < RegRegionMode0 + 16) continue;
      tb_top.u_apb.write(regs[i].addr, pattern);
      tb_top.u_apb.expect_reg(regs[i].addr, (pattern & regs[i].rw) | (regs[i].reset & ~regs[i].rw),
                              '1, {regs[i].name, " after a write"});
      tb_check(tb_top.u_apb.last_wait_states == 0, {"reg_reset: wait states on ", regs[i].name});
      tb_top.u_apb.write(regs[i].addr, regs[i].reset);
    end

    tb_info("reg_reset: region modes are read-only and change only by initialization");
    for (int w = 0; w < 4; w++) begin
      logic [31:0] modes = '0;
      for (int i = 0; i < 16; i++) modes[2*i+:2] = 2'($urandom_range(0, 2));
      tb_top.u_apb.write(RegRegionMode0 + 4 * w, modes);
      tb_top.u_apb.expect_reg(RegRegionMode0 + 4 * w, 32'h0, '1, $sformatf(
                              "REGION_MODE_%0d after a write", w));
    end

    tb_info("reg_reset: unlisted addresses answer PSLVERR");
    foreach (holes[i]) begin
      bit slverr;
      tb_top.u_apb.access(1'b0, holes[i], '0, '0, data, slverr);
      tb_check(slverr, $sformatf("reg_reset: read of %h without PSLVERR", holes[i]));
      tb_top.u_apb.access(1'b1, holes[i], 32'hFFFF_FFFF, '1, data, slverr);
      tb_check(slverr, $sformatf("reg_reset: write of %h without PSLVERR", holes[i]));
    end
    foreach (regs[i]) tb_top.u_apb.expect_reg(regs[i].addr, regs[i].reset, '1, regs[i].name);
    tb_check(tb_top.irq === 1'b0, "reg_reset: interrupt high with no record");
    finish_traffic();
  endtask

  // Plaintext streaming reads from four cores
  task automatic test_perf_stream();
    localparam int unsigned LinesPerCore = 1024;
    localparam int unsigned Total = NumCores * LinesPerCore;
    localparam int unsigned Skip = Total / 8;
    longint unsigned t0 = 0;
    longint unsigned t1 = 0;
    int unsigned base_count = tb_top.lines_delivered;
    real rate;
    all_backpressure_off();
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, MaxOutstanding, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    tb_info("perf_stream: four cores stream ReadShared over their own regions");
    fork
      tb_top.core_stream(0, line_addr_t'(30'h0300_0000), LinesPerCore, ReqReadShared);
      tb_top.core_stream(1, line_addr_t'(30'h0310_0000), LinesPerCore, ReqReadShared);
      tb_top.core_stream(2, line_addr_t'(30'h0320_0000), LinesPerCore, ReqReadShared);
      tb_top.core_stream(3, line_addr_t'(30'h0330_0000), LinesPerCore, ReqReadShared);
      begin
        while (tb_top.lines_delivered - base_count < Skip) @(posedge tb_top.clk);
        t0 = cycle;
        while (tb_top.lines_delivered - base_count < Total - Skip) @(posedge tb_top.clk);
        t1 = cycle;
      end
    join
    rate = real'(Total - 2 * Skip) / real'(t1 - t0);
    tb_info($sformatf(
            "perf_stream: %0d lines in %0d cycles, %.3f lines per cycle (target 0.40)",
            Total - 2 * Skip,
            t1 - t0,
            rate
            ));
    tb_check(rate >= 0.40, $sformatf("perf_stream: %.3f lines per cycle is below 0.40", rate));
    finish_traffic();
  endtask

  // Unloaded cache-to-cache forward latency
  task automatic forward_once(input string name, input int unsigned requester, input req_op_e op,
                              input bit dirty, output int unsigned latency);
    tb_result_t r;
    line_addr_t a = fresh_line();
    longint unsigned t_req = 0;
    longint unsigned t_snp = 0;
    longint unsigned t_sd = 0;
    longint unsigned t_cd = 0;
    make_unique(a, 1, dirty);
    tb_top.quiesce(5000);
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    request(requester, op, a, r);
    tb_top.log_enable = 0;
    foreach (tb_top.req_log[i]) begin
      if (t_req == 0 && tb_top.req_log[i].port == requester && tb_top.req_log[i].msg.addr == a)
        t_req = tb_top.req_log[i].t;
    end
    foreach (tb_top.snoop_log[i]) begin
      if (t_snp == 0 && tb_top.snoop_log[i].core == 1 && tb_top.snoop_log[i].addr == a)
        t_snp = tb_top.snoop_log[i].t;
    end
    foreach (tb_top.adat_log[i]) begin
      if (t_sd == 0 && tb_top.adat_log[i].port == 1 && tb_top.adat_log[i].msg.op == AdatSnpData)
        t_sd = tb_top.adat_log[i].t;
    end
    foreach (tb_top.hdat_log[i]) begin
      if (tb_top.hdat_log[i].port == requester && tb_top.hdat_log[i].msg.beat == 1'b1)
        t_cd = tb_top.hdat_log[i].t;
    end
    if (t_req == 0 || t_snp == 0 || t_sd == 0 || t_cd == 0 || !r.got_data) begin
      tb_error($sformatf("perf_fwd %s: forward not observed", name));
      latency = 1000;
      return;
    end
    latency = int'(t_snp - t_req) + int'(t_cd - t_sd);
    tb_info($sformatf(
            "perf_fwd %s: request to snoop %0d, SnpData to last CompData %0d, total %0d",
            name,
            t_snp - t_req,
            t_cd - t_sd,
            latency
            ));
  endtask

  task automatic test_perf_fwd();
    int unsigned worst = 0;
    int unsigned lat;
    all_backpressure_off();
    tb_top.core_snoop_knobs(1, 0, 0, 1);
    forward_once("ReadShared clean", 0, ReqReadShared, 0, lat);
    if (lat > worst) worst = lat;
    forward_once("ReadShared dirty", 2, ReqReadShared, 1, lat);
    if (lat > worst) worst = lat;
    forward_once("ReadUnique clean", 3, ReqReadUnique, 0, lat);
    if (lat > worst) worst = lat;
    forward_once("ReadUnique dirty", 0, ReqReadUnique, 1, lat);
    if (lat > worst) worst = lat;
    forward_once("ReadOnce dirty", PortDma, ReqReadOnce, 1, lat);
    if (lat > worst) worst = lat;
    tb_core_response_first(lat);
    if (lat > worst) worst = lat;
    tb_info($sformatf("perf_fwd: worst forward latency %0d cycles (target 14)", worst));
    tb_check(worst <= 14, $sformatf("perf_fwd: forward latency %0d exceeds 14 cycles", worst));
    finish_traffic();
  endtask

  // The same forward with SnpResp sent ahead of SnpData
  task automatic tb_core_response_first(output int unsigned lat);
    tb_top.core_snoop_knobs(1, 0, 0, 2);
    forward_once("ReadShared dirty, response first", 3, ReqReadShared, 1, lat);
    tb_top.core_snoop_knobs(1, 0, 0, 1);
  endtask

  // Crypto engine model self-test, and the idle engine port
  task automatic test_crypto_model();
    sent_t sent[$];
    cry_rsp_t rsps[$];
    longint unsigned rsp_t[$];
    line_data_t plain = random_line();
    axi_addr_t addr = axi_addr_t'(40'h12_3456_7880);
    logic [CryptoCtrW-1:0] ctr = {24'h1, 64'h0000_0042_0000_0007};
    tb_result_t r;

    tb_top.u_crypto_probe.load_key(6'd1, 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210);
    tb_top.u_crypto_probe.load_key(6'd2, 128'h0F1E_2D3C_4B5A_6978_8796_A5B4_C3D2_E1F0);
    tb_info("crypto_model: 12 back-to-back requests");
    fork
      begin
        cry_req_t q;
        for (int i = 0; i < 12; i++) begin
          sent_t s;
          q.op = cry_op_e'(i % 3);
          q.keyid = (i < 9) ? 6'd1 : 6'd2;
          q.addr = addr + axi_addr_t'((i / 6) * 64);
          q.counter = ctr + CryptoCtrW'(i / 3 % 2);
          q.data = plain;

          // Drive and sample in mid-cycle so that every simulator sees the same order
          @(negedge tb_top.clk);
          tb_top.probe_req_valid = 1'b1;
          tb_top.probe_req = q;
          s.req = q;
          s.t = cycle;
          sent.push_back(s);
        end
        @(negedge tb_top.clk);
        tb_top.probe_req_valid = 1'b0;
      end
      begin
        for (int i = 0; i < 60; i++) begin
          @(negedge tb_top.clk);
          if (tb_top.probe_rsp_valid) begin
            rsps.push_back(tb_top.probe_rsp);
            rsp_t.push_back(cycle);
          end
        end
      end
    join
    tb_check(rsps.size() == sent.size(), $sformatf(
             "crypto_model: %0d responses to %0d requests", rsps.size(), sent.size()));
    foreach (rsps[i]) begin
      if (i >= sent.size()) break;
      tb_check(rsp_t[i] - sent[i].t == CryptoLatency, $sformatf(
               "crypto_model: response %0d after %0d cycles", i, rsp_t[i] - sent[i].t));
    end
    if (rsps.size() >= 12) begin
      // Requests 0..2 use one key, address and counter: encrypt, decrypt, MAC
      tb_check(rsps[0].data != plain, "crypto_model: ciphertext equals plaintext");
      tb_check(rsps[1].data == rsps[0].data, "crypto_model: keystream differs between operations");
      tb_check(rsps[0].mac != rsps[1].mac, "crypto_model: MAC over input and output agree");
      tb_check(rsps[2].data == plain && rsps[2].mac == rsps[1].mac,
               "crypto_model: MAC only differs from decrypt's MAC over the same input");
      tb_check((rsps[0].data ^ rsps[1].data ^ plain) == plain,
               "crypto_model: encrypt is not an involution of decrypt");
      tb_check(rsps[3].data != rsps[0].data, "crypto_model: counter does not change keystream");
      tb_check(rsps[6].data != rsps[0].data, "crypto_model: address does not change keystream");
      tb_check(rsps[9].data != rsps[6].data, "crypto_model: key does not change keystream");
      tb_check(rsps[9].mac != rsps[6].mac, "crypto_model: key does not change the tag");
    end
    begin
      cry_req_t q;
      cry_rsp_t o1;
      cry_rsp_t o2;
      q.op = CryEncrypt;
      q.keyid = 6'd1;
      q.addr = addr;
      q.counter = ctr;
      q.data = plain;
      o1 = tb_top.u_crypto_probe.compute(q);
      q.op = CryDecrypt;
      q.data = o1.data;
      o2 = tb_top.u_crypto_probe.compute(q);
      tb_check(o2.data == plain, "crypto_model: decrypt does not invert encrypt");
      tb_check(o2.mac == o1.mac, "crypto_model: decrypt tag differs from the encrypt tag");
    end

    tb_info("crypto_model: the block's engine port stays idle under traffic");
    random_traffic(60, 20, 0);
    tb_top.quiesce(20000);
    tb_check(tb_top.u_crypto.requests == 0, $sformatf(
             "crypto_model: the block sent %0d engine requests", tb_top.u_crypto.requests));
    finish_traffic();
  endtask

  // Attacker port on plaintext lines: the block returns what memory holds
  task automatic test_attack_plain();
    tb_result_t r;
    line_addr_t a = fresh_line();
    line_addr_t b = fresh_line();
    line_data_t fake = random_line();
    tb_info("attack_plain: replay an older copy of a written line");
    store(0, a, r);
    tb_top.core_flush(0);
    tb_top.u_mem.attack_save(a);
    store(1, a, r);
    tb_top.core_flush(1);
    tb_top.quiesce(2000);
    tb_check(tb_top.u_mem.peek(a) == tb_ref_pkg::latest(a), "attack_plain: write not in memory");
    tb_top.u_mem.attack_replay(a);
    tb_check(tb_top.u_mem.peek(a) != tb_ref_pkg::latest(a), "attack_plain: replay changed nothing");
    tb_ref_pkg::rebase(a, tb_top.u_mem.peek(a));
    request(PortDma, ReqReadOnce, a, r);
    expect_result("ReadOnce of a replayed plaintext line", r, 1, 0, StateI);
    tb_check(r.data == tb_top.u_mem.peek(a), "attack_plain: replayed line not returned");

    tb_info("attack_plain: rewrite a line in memory");
    tb_top.u_mem.attack_rewrite(b, fake);
    tb_ref_pkg::rebase(b, fake);
    request(2, ReqReadShared, b, r);
    expect_result("read of a rewritten plaintext line", r, 1, 0, StateE);
    tb_check(r.data == fake, "attack_plain: rewritten line not returned");
    finish_traffic();
  endtask

  // Each test runs in a process of its own once run() names it
  string selected;
  bit started;
  bit finished;
  string known[$] = '{
      "compack_order",
      "record_overflow",
      "wu_race",
      "smoke",
      "req_states",
      "protocol_err",
      "crossing",
      "cleanunique_lost",
      "readonce_fwd",
      "writeunique",
      "same_line",
      "sf_victim",
      "victim_wb_race",
      "retry_fairness",
      "axi_rd_err_once",
      "axi_rd_err_twice",
      "axi_wr_err_once",
      "axi_wr_err_twice",
      "two_reader_poison",
      "snoop_timeout",
      "sf_correctable",
      "random_mixed",
      "credit_min",
      "reset_traffic",
      "random_start",
      "reg_reset",
      "perf_stream",
      "perf_fwd",
      "crypto_model",
      "attack_plain"
  };

  task automatic run(input string name);
    tb_top.wait_ready();
    if (!(name inside {known})) begin
      tb_error({"unknown test ", name});
      return;
    end
    selected = name;
    started  = 1;
    wait (finished);
  endtask

  initial begin
    wait (started);
    if (selected == "compack_order") begin
      test_compack_order();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "record_overflow") begin
      test_record_overflow();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "wu_race") begin
      test_wu_race();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "smoke") begin
      test_smoke();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "req_states") begin
      test_req_states();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "protocol_err") begin
      test_protocol_err();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "crossing") begin
      test_crossing();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "cleanunique_lost") begin
      test_cleanunique_lost();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "readonce_fwd") begin
      test_readonce_fwd();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "writeunique") begin
      test_writeunique();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "same_line") begin
      test_same_line();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "sf_victim") begin
      test_sf_victim();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "victim_wb_race") begin
      test_victim_wb_race();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "retry_fairness") begin
      test_retry_fairness();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "axi_rd_err_once") begin
      test_axi_rd_err_once();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "axi_rd_err_twice") begin
      test_axi_rd_err_twice();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "axi_wr_err_once") begin
      test_axi_wr_err_once();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "axi_wr_err_twice") begin
      test_axi_wr_err_twice();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "two_reader_poison") begin
      test_two_reader_poison();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "snoop_timeout") begin
      test_snoop_timeout();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "sf_correctable") begin
      test_sf_correctable();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "random_mixed") begin
      test_random_mixed();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "credit_min") begin
      test_credit_min();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "reset_traffic") begin
      test_reset_traffic();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "random_start") begin
      test_random_start();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "reg_reset") begin
      test_reg_reset();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "perf_stream") begin
      test_perf_stream();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "perf_fwd") begin
      test_perf_fwd();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "crypto_model") begin
      test_crypto_model();
      finished = 1;
    end
  end

  initial begin
    wait (started);
    if (selected == "attack_plain") begin
      test_attack_plain();
      finished = 1;
    end
  end


endmodule
