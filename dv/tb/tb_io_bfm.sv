// I/O coherent agent without a cache (DMA and debug port)

module tb_io_bfm
  import nhn_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned PortIndex = PortDma
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output logic      req_valid_o,
    output req_msg_t  req_o,
    input  logic      req_credit_i,
    output logic      arsp_valid_o,
    output arsp_msg_t arsp_o,
    input  logic      arsp_credit_i,
    output logic      adat_valid_o,
    output adat_msg_t adat_o,
    input  logic      adat_credit_i,
    input  logic      hrsp_valid_i,
    input  hrsp_msg_t hrsp_i,
    output logic      hrsp_credit_o,
    input  logic      hdat_valid_i,
    input  hdat_msg_t hdat_i,
    output logic      hdat_credit_o
);

  typedef struct {
    req_op_e         op;
    line_addr_t      addr;
    byte_mask_t      mask;
    line_data_t      wdata;
    bit              got_writego;
    int unsigned     beats;
    line_data_t      rdata;
    bit              poison;
    cache_state_e    state;
    longint unsigned t_issue;
  } txn_t;

  logic unused_snp_credit;

  tb_link_bfm #(
      .PortIndex(PortIndex),
      .HasSnoop (1'b0)
  ) u_link (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_o  (req_valid_o),
      .req_o        (req_o),
      .req_credit_i (req_credit_i),
      .arsp_valid_o (arsp_valid_o),
      .arsp_o       (arsp_o),
      .arsp_credit_i(arsp_credit_i),
      .adat_valid_o (adat_valid_o),
      .adat_o       (adat_o),
      .adat_credit_i(adat_credit_i),
      .snp_valid_i  (1'b0),
      .snp_i        ('0),
      .snp_credit_o (unused_snp_credit),
      .hrsp_valid_i (hrsp_valid_i),
      .hrsp_i       (hrsp_i),
      .hrsp_credit_o(hrsp_credit_o),
      .hdat_valid_i (hdat_valid_i),
      .hdat_i       (hdat_i),
      .hdat_credit_o(hdat_credit_o)
  );

  txn_t txns[txn_id_t];
  tb_result_t results[txn_id_t];
  bit waited[txn_id_t];
  txn_id_t line_txn[line_addr_t];
  txn_id_t next_txn;

  int unsigned max_outstanding;
  keyid_t keyid;
  bit random_keyid;
  int unsigned issued[8];
  int unsigned poisons_seen;
  int unsigned errors_seen;

  int unsigned seed_base;

  initial begin
    seed_base = $urandom() ^ (32'(PortIndex + 1) * 32'h9E37_79B9);
    max_outstanding = 8;
    next_txn = '0;
    keyid = keyid_t'(PortIndex + 1);
    random_keyid = 0;
  end

  function automatic void dump();
    foreach (txns[id])
    $display(
        "    txn %0d: %s %h issued at %0d, WriteGo %0d, beats %0d",
        id,
        op_name(
            txns[id].op
        ),
        txns[id].addr,
        txns[id].t_issue,
        txns[id].got_writego,
        txns[id].beats
    );
    u_link.dump();
  endfunction

  function automatic int unsigned outstanding();
    return txns.size();
  endfunction

  function automatic bit idle();
    return txns.size() == 0 && u_link.idle();
  endfunction

  function automatic bit legal_op(req_op_e op);
    return op inside {ReqReadOnce, ReqWriteUnique};
  endfunction

  function automatic txn_id_t alloc_txn();
    for (int i = 0; i < 256; i++) begin
      txn_id_t id = next_txn;
      next_txn++;
      if (!txns.exists(id) && !results.exists(id) && !waited.exists(id)) return id;
    end
    tb_error($sformatf("port %0d: no free transaction ID", PortIndex));
    return '0;
  endfunction

  function automatic bit try_issue(req_op_e op, line_addr_t addr, byte_mask_t mask,
                                   line_data_t data, output txn_id_t id);
    txn_t t;
    req_msg_t m;
    if (!rst_ni || line_txn.exists(addr) || outstanding() >= max_outstanding) return 0;
    if (u_link.retried_unsent() >= MaxOutstanding) return 0;
    id = alloc_txn();
    t.op = op;
    t.addr = addr;
    t.mask = mask;
    t.wdata = data;
    t.got_writego = 0;
    t.beats = 0;
    t.rdata = '0;
    t.poison = 0;
    t.state = StateI;
    t.t_issue = cycle;
    txns[id] = t;
    line_txn[addr] = id;
    m.op = op;
    m.addr = addr;
    m.keyid = random_keyid ? keyid_t'($urandom()) : keyid;
    m.txn_id = id;
    m.granted = 1'b0;
    m.mask = mask;
    u_link.send_req(m);
    issued[op]++;
    if (op == ReqWriteUnique) tb_ref_pkg::wu_issue(PortIndex, id, addr, mask, data);
    tb_debug($sformatf("port %0d: send %s %h txn %0d", PortIndex, op_name(op), addr, id));
    return 1;
  endfunction

  function automatic void finish(txn_id_t id, bit got_data, bit got_comp, bit err);
    txn_t t = txns[id];
    tb_result_t r;
    r.op = t.op;
    r.addr = t.addr;
    r.done = 1;
    r.aborted = 0;
    r.got_data = got_data;
    r.got_comp = got_comp;
    r.got_writego = t.got_writego;
    r.state = t.state;
    r.poison = t.poison;
    r.err = err;
    r.data = t.rdata;
    r.t_issue = t.t_issue;
    r.t_done = cycle;
    r.retries = 0;
    if (waited.exists(id)) results[id] = r;
    txns.delete(id);
    line_txn.delete(t.addr);
    u_link.txn_closed(id);
    if (err) errors_seen++;
  endfunction

  function automatic void take_hrsp(hrsp_msg_t m);
    txn_t  t;
    string who;
    if (!txns.exists(m.txn_id)) begin
      tb_error($sformatf("port %0d: response for unknown txn %0d", PortIndex, m.txn_id));
      return;
    end
    t   = txns[m.txn_id];
    who = $sformatf("port %0d %s %h", PortIndex, op_name(t.op), t.addr);
    tb_debug($sformatf("%s: %0s trk %0d", who, (m.op == HrspWriteGo) ? "WriteGo" : "Comp", m.trk));
    if (m.op == HrspWriteGo) begin
      if (t.op != ReqWriteUnique || t.got_writego) begin
        tb_error({who, ": unexpected WriteGo"});
        return;
      end
      txns[m.txn_id].got_writego = 1;
      u_link.send_line(AdatWriteData, m.trk, '0, 1'b1, StateI, 1'b0, t.wdata);
      return;
    end
    txns[m.txn_id].state = m.state;
    if (!legal_op(t.op)) begin
      tb_check(m.err, {who, ": request a port may not send completed without error"});
      finish(m.txn_id, 0, 1, m.err);
      return;
    end
    if (t.op == ReqWriteUnique) begin
      if (!m.err) tb_check(t.got_writego, {who, ": Comp before WriteGo"});
      tb_ref_pkg::wu_done(PortIndex, m.txn_id, t.addr, m.err);
      finish(m.txn_id, 0, 1, m.err);
      return;
    end
    tb_check(m.err && tb_ref_pkg::poison_allowed.exists(t.addr), {who, ": unexpected Comp"});
    finish(m.txn_id, 0, 1, m.err);
  endfunction

  function automatic void take_hdat(hdat_msg_t m);
    txn_t t;
    if (!txns.exists(m.txn_id)) begin
      tb_error($sformatf("port %0d: CompData for unknown txn %0d", PortIndex, m.txn_id));
      return;
    end
    t = txns[m.txn_id];
    if (t.op != ReqReadOnce) begin
      tb_error($sformatf("port %0d %s %h: unexpected CompData", PortIndex, op_name(t.op), t.addr));
      return;
    end
    if (m.beat == 1'b0) txns[m.txn_id].state = m.state;
    txns[m.txn_id].rdata[m.beat*BeatW+:BeatW] = m.data;
    if (m.poison) txns[m.txn_id].poison = 1;
    txns[m.txn_id].beats++;
    if (txns[m.txn_id].beats < BeatsPerLine) return;
    t = txns[m.txn_id];
    tb_ref_pkg::check_read(PortIndex, t.op, t.addr, t.rdata, t.state, t.poison, t.t_issue);
    if (t.poison) poisons_seen++;
    else
      tb_check(t.state == StateI, $sformatf(
               "port %0d ReadOnce %h: granted %s", PortIndex, t.addr, state_name(t.state)));
    finish(m.txn_id, 1, 0, 0);
  endfunction

  bit seeded_1;

  always @(posedge clk_i or negedge rst_ni) begin
    // Give every process of every instance a stream of its own
    if (!seeded_1) begin
      process::self().srandom(seed_base + 1);
      seeded_1 = 1;
    end
    if (!rst_ni) begin
      txns.delete();
      line_txn.delete();
    end else begin
      while (u_link.hrsp_app.size() != 0) take_hrsp(u_link.hrsp_app.pop_front().msg);
      while (u_link.hdat_app.size() != 0) take_hdat(u_link.hdat_app.pop_front().msg);
    end
  end

  task automatic req(input req_op_e op, input line_addr_t addr, input byte_mask_t mask,
                     input line_data_t data, input bit raw, output tb_result_t res);
    txn_id_t id;
    int unsigned epoch = reset_epoch;
    res = empty_result(op, addr);
    while (!try_issue(
        op, addr, mask, data, id
    )) begin
      @(posedge clk_i);
      if (reset_epoch != epoch) begin
        res.aborted = 1;
        return;
      end
    end
    waited[id] = 1;
    while (!results.exists(
        id
    )) begin
      @(posedge clk_i);
      if (reset_epoch != epoch) begin
        waited.delete(id);
        res.aborted = 1;
        return;
      end
    end
    res = results[id];
    results.delete(id);
    waited.delete(id);
  endtask

  // Random ReadOnce and WriteUnique over a pool of lines
  task automatic run_random(input int unsigned ops, input line_addr_t pool[$],
                            input int unsigned gap_max, input int unsigned weights[7]);
    int unsigned epoch = reset_epoch;
    for (int unsigned n = 0; n < ops; n++) begin
      line_addr_t addr;
      txn_id_t id;
      while (outstanding() >= max_outstanding) begin
        @(posedge clk_i);
        if (reset_epoch != epoch) return;
      end
      addr = pool[$urandom_range(0, pool.size()-1)];
      if ($urandom_range(0, weights[2] + weights[3] - 1) < weights[2]) begin
        void'(try_issue(ReqReadOnce, addr, '0, '0, id));
      end else begin
        byte_mask_t mask = random_mask();
        line_data_t data = random_line();
        void'(try_issue(ReqWriteUnique, addr, mask, data, id));
      end
      repeat ($urandom_range(
          0, gap_max
      )) begin
        @(posedge clk_i);
        if (reset_epoch != epoch) return;
      end
    end
    while (txns.size() != 0) begin
      @(posedge clk_i);
      if (reset_epoch != epoch) return;
    end
  endtask

  // Commands from the tests, each run in a thread of its own
  tb_cmd_t cmd_q[$];
  tb_result_t cmd_results[int unsigned];
  int unsigned cmd_count;
  line_addr_t cmd_pool[$];

  function automatic int unsigned post(tb_cmd_t c);
    c.id = cmd_count;
    cmd_count++;
    cmd_q.push_back(c);
    return c.id;
  endfunction

  function automatic bit cmd_finished(int unsigned id);
    return cmd_results.exists(id);
  endfunction

  function automatic tb_result_t cmd_result(int unsigned id);
    tb_result_t r = cmd_results[id];
    cmd_results.delete(id);
    return r;
  endfunction

  function automatic void set_pool(line_addr_t pool[$]);
    cmd_pool = pool;
  endfunction

  task automatic run_cmd(tb_cmd_t c);
    tb_result_t r = empty_result(c.op, c.addr);
    case (c.kind)
      CmdReq:  req(c.op, c.addr, c.mask, c.data, c.raw, r);
      CmdRandom: begin
        run_random(c.count, cmd_pool, c.gap, c.weights);
        r.done = 1;
      end
      default: tb_error($sformatf("agent: command %0d not supported", c.kind));
    endcase
    cmd_results[c.id] = r;
  endtask

  initial begin
    cmd_count = 0;
    #0 process::self().srandom(seed_base + 100);
    forever begin
      @(posedge clk_i);
      while (cmd_q.size() != 0) begin
        automatic tb_cmd_t c = cmd_q.pop_front();
        fork
          run_cmd(c);
        join_none
      end
    end
  end

endmodule
