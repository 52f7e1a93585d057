// Core agent with a small MESI cache

module tb_core_bfm
  import nhn_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned CoreIndex = 0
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
    input  logic      snp_valid_i,
    input  snp_msg_t  snp_i,
    output logic      snp_credit_o,
    input  logic      hrsp_valid_i,
    input  hrsp_msg_t hrsp_i,
    output logic      hrsp_credit_o,
    input  logic      hdat_valid_i,
    input  hdat_msg_t hdat_i,
    output logic      hdat_credit_o
);

  localparam int unsigned CacheSets = 8;
  localparam int unsigned CacheWays = 4;
  localparam int unsigned CacheLines = CacheSets * CacheWays;

  typedef struct {
    cache_state_e state;
    bit           pend;
    line_addr_t   addr;
    line_data_t   data;
  } cache_line_t;

  typedef struct {
    line_data_t data;
    bit         taken;
  } wb_entry_t;

  typedef struct {
    req_op_e         op;
    line_addr_t      addr;
    keyid_t          keyid;
    byte_mask_t      mask;
    line_data_t      wdata;
    bit              raw;
    bit              store_after;
    bit              got_writego;
    int unsigned     beats;
    line_data_t      rdata;
    bit              poison;
    cache_state_e    state;
    longint unsigned t_issue;
  } txn_t;

  typedef struct {
    snp_msg_t        msg;
    longint unsigned ready;
  } snoop_job_t;

  tb_link_bfm #(
      .PortIndex(CoreIndex),
      .HasSnoop (1'b1)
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
      .snp_valid_i  (snp_valid_i),
      .snp_i        (snp_i),
      .snp_credit_o (snp_credit_o),
      .hrsp_valid_i (hrsp_valid_i),
      .hrsp_i       (hrsp_i),
      .hrsp_credit_o(hrsp_credit_o),
      .hdat_valid_i (hdat_valid_i),
      .hdat_i       (hdat_i),
      .hdat_credit_o(hdat_credit_o)
  );

  // Cache, writeback buffer and outstanding requests
  cache_line_t cache[CacheSets][CacheWays];
  wb_entry_t wb_buf[line_addr_t];
  bit evict_out[line_addr_t];
  txn_id_t line_txn[line_addr_t];
  txn_t txns[txn_id_t];
  tb_result_t results[txn_id_t];
  bit waited[txn_id_t];
  txn_id_t next_txn;
  snoop_job_t snoop_jobs[$];

  // Knobs
  int unsigned max_outstanding;
  keyid_t keyid;
  bit random_keyid;
  int unsigned snp_delay_max;
  int unsigned snp_order;
  bit snp_stall;
  int unsigned drop_snoops;
  int unsigned drop_percent;
  bit drop_once_per_tracker;
  int unsigned late_snoop_cycles;
  bit flushing;
  bit flush_done_hold;

  // Statistics
  int unsigned issued[8];
  int unsigned snoops_seen;
  int unsigned snoops_dropped;
  line_addr_t dropped_lines[$];
  snp_msg_t dropped_snoops[$];
  bit lost_trackers[trk_idx_t];
  int unsigned lines_filled;
  int unsigned poisons_seen;
  int unsigned errors_seen;

  // Cache flushes ordered by the home node
  int unsigned flushes_seen;
  int unsigned flush_done_sent;
  int unsigned flush_writebacks;
  int unsigned flush_evicts;
  int unsigned flush_drops;
  longint unsigned flush_t;
  longint unsigned flush_done_t;

  int unsigned seed_base;

  initial begin
    seed_base = $urandom() ^ (32'(CoreIndex + 1) * 32'h9E37_79B9);
    max_outstanding = 8;
    next_txn = '0;
    keyid = keyid_t'(CoreIndex + 1);
    random_keyid = 0;
    snp_delay_max = 0;
    snp_order = 0;
    snp_stall = 0;
    drop_snoops = 0;
    drop_percent = 0;
    drop_once_per_tracker = 0;
    late_snoop_cycles = 0;
    flushing = 0;
    flush_done_hold = 0;
    flushes_seen = 0;
    flush_done_sent = 0;
    flush_writebacks = 0;
    flush_evicts = 0;
    flush_drops = 0;
    flush_t = 0;
    flush_done_t = 0;
  end

  function automatic int unsigned cache_set(line_addr_t addr);
    return int'(addr[2:0] ^ addr[5:3] ^ addr[SfSetW+:3]);
  endfunction

  // Find the way that holds or awaits a line, or -1
  function automatic int find_way(line_addr_t addr);
    int unsigned s = cache_set(addr);
    for (int w = 0; w < CacheWays; w++) begin
      if ((cache[s][w].state != StateI || cache[s][w].pend) && cache[s][w].addr == addr) return w;
    end
    return -1;
  endfunction

  function automatic cache_state_e state_of(line_addr_t addr);
    int w = find_way(addr);
    if (w < 0) return StateI;
    return cache[cache_set(addr)][w].state;
  endfunction

  function automatic line_data_t data_of(line_addr_t addr);
    int w = find_way(addr);
    if (w < 0) return '0;
    return cache[cache_set(addr)][w].data;
  endfunction

  function automatic bit line_busy(line_addr_t addr);
    return line_txn.exists(addr) || wb_buf.exists(addr) || evict_out.exists(addr);
  endfunction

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
    foreach (snoop_jobs[i])
    $display(
        "    snoop %s %h trk %0d waiting",
        snp_name(
            snoop_jobs[i].msg.op
        ),
        snoop_jobs[i].msg.addr,
        snoop_jobs[i].msg.trk
    );
    u_link.dump();
  endfunction

  function automatic int unsigned outstanding();
    return txns.size();
  endfunction

  function automatic int unsigned valid_lines();
    int unsigned n = 0;
    for (int s = 0; s < CacheSets; s++)
    for (int w = 0; w < CacheWays; w++) if (cache[s][w].state != StateI) n++;
    return n;
  endfunction

  function automatic bit idle();
    return txns.size() == 0 && snoop_jobs.size() == 0 && u_link.idle();
  endfunction

  function automatic void set_state(int unsigned s, int w, cache_state_e st);
    cache[s][w].state = st;
    tb_ref_pkg::core_set(CoreIndex, cache[s][w].addr, st);
  endfunction

  function automatic txn_id_t alloc_txn();
    for (int i = 0; i < 256; i++) begin
      txn_id_t id = next_txn;
      next_txn++;
      if (!txns.exists(id) && !results.exists(id) && !waited.exists(id)) return id;
    end
    tb_error($sformatf("core %0d: no free transaction ID", CoreIndex));
    return '0;
  endfunction

  // Put a request on the link
  function automatic txn_id_t send(req_op_e op, line_addr_t addr, byte_mask_t mask,
                                   line_data_t data, bit raw, bit store_after);
    txn_t t;
    req_msg_t m;
    txn_id_t id = alloc_txn();
    t.op = op;
    t.addr = addr;
    t.keyid = random_keyid ? keyid_t'($urandom()) : keyid;
    t.mask = mask;
    t.wdata = data;
    t.raw = raw;
    t.store_after = store_after;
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
    m.keyid = t.keyid;
    m.txn_id = id;
    m.granted = 1'b0;
    m.mask = mask;
    u_link.send_req(m);
    issued[op]++;
    if (op inside {ReqReadUnique, ReqCleanUnique}) tb_ref_pkg::inval_begin(addr);
    if (op == ReqWriteUnique) tb_ref_pkg::wu_issue(CoreIndex, id, addr, mask, data);
    tb_debug($sformatf("core %0d: send %s %h txn %0d", CoreIndex, op_name(op), addr, id));
    return id;
  endfunction

  // Give up a cached line with WriteBack or Evict
  function automatic txn_id_t give_up(int unsigned s, int w);
    line_addr_t addr = cache[s][w].addr;
    req_op_e op = ReqEvict;
    line_data_t d = '0;
    if (cache[s][w].state == StateM) begin
      wb_entry_t e;
      e.data = cache[s][w].data;
      e.taken = 0;
      wb_buf[addr] = e;
      op = ReqWriteBack;
      d = e.data;
    end else begin
      evict_out[addr] = 1;
    end
    set_state(s, w, StateI);
    return send(op, addr, '0, d, 0, 0);
  endfunction

  // Issue a request if the cache and the line allow it now
  // Issue a request if the cache and the line allow it now. Every path ends in one call of
  // send, which keeps the code that the simulators generate small.
  function automatic bit try_issue(req_op_e op, line_addr_t addr, byte_mask_t mask,
                                   line_data_t data, bit raw, bit store_after, output txn_id_t id);
    int w;
    int victim = -1;
    int unsigned s = cache_set(addr);
    if (!rst_ni || flushing) return 0;
    if (line_busy(addr)) return 0;
    if (outstanding() + 2 > max_outstanding) return 0;
    if (u_link.retried_unsent() >= MaxOutstanding) return 0;
    w = find_way(addr);
    if (raw) begin
      if (op == ReqWriteBack) begin
        wb_entry_t e;
        e.data = invalid_line(addr);
        e.taken = 1;
        wb_buf[addr] = e;
      end
      store_after = 0;
    end else begin
      case (op)
        ReqReadShared, ReqReadUnique: begin
          int victim_ways[$];
          if (w >= 0) return 0;
          for (int i = 0; i < CacheWays; i++) begin
            if (cache[s][i].state == StateI && !cache[s][i].pend) begin
              w = i;
              break;
            end
          end
          if (w < 0) begin
            for (int i = 0; i < CacheWays; i++) begin
              if (!cache[s][i].pend && !line_busy(cache[s][i].addr)) victim_ways.push_back(i);
            end
            if (victim_ways.size() == 0) return 0;
            w = victim_ways[$urandom_range(0, victim_ways.size()-1)];
            victim = w;
          end
        end
        ReqCleanUnique: begin
          if (w < 0 || cache[s][w].state != StateS || cache[s][w].pend) return 0;
        end
        ReqReadOnce, ReqWriteUnique: begin
          if (w >= 0) return 0;
          store_after = 0;
        end
        ReqWriteBack, ReqEvict: begin
          if (w < 0 || cache[s][w].pend || cache[s][w].state == StateI) return 0;
          victim = w;
        end
        default: return 0;
      endcase
    end

    // Give up the victim or the line itself
    if (victim >= 0) id = give_up(s, victim);
    if (!raw && op inside {ReqWriteBack, ReqEvict}) return 1;

    // Reserve the way for a fill
    if (!raw && op inside {ReqReadShared, ReqReadUnique}) begin
      cache[s][w].addr  = addr;
      cache[s][w].state = StateI;
    end
    if (!raw && op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique}) cache[s][w].pend = 1;
    id = send(op, addr, mask, data, raw, store_after);
    return 1;
  endfunction

  // Write random bytes into a line held in E or M
  function automatic void store_line(line_addr_t addr);
    int w = find_way(addr);
    int unsigned s = cache_set(addr);
    line_data_t old_data;
    line_data_t new_data;
    if (w < 0 || !(cache[s][w].state inside {StateE, StateM})) begin
      tb_error($sformatf("core %0d: store to %h without write permission", CoreIndex, addr));
      return;
    end
    old_data = cache[s][w].data;
    new_data = merge_line(old_data, random_mask(), random_line());
    tb_ref_pkg::core_store(CoreIndex, addr, old_data, new_data);
    cache[s][w].data = new_data;
    if (cache[s][w].state != StateM) set_state(s, w, StateM);
  endfunction

  // Check the data of a cache hit
  function automatic void check_hit(line_addr_t addr);
    int w = find_way(addr);
    int unsigned s = cache_set(addr);
    if (w < 0 || cache[s][w].state == StateI) return;
    if (cache[s][w].state == StateS) tb_ref_pkg::check_shared(CoreIndex, addr, cache[s][w].data);
    else tb_ref_pkg::check_owned(CoreIndex, addr, cache[s][w].data, "a load");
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
    if (t.op inside {ReqReadUnique, ReqCleanUnique}) tb_ref_pkg::inval_end(t.addr);
    txns.delete(id);
    if (line_txn.exists(t.addr) && line_txn[t.addr] == id) line_txn.delete(t.addr);
    u_link.txn_closed(id);
    if (err) errors_seen++;
  endfunction

  function automatic void send_comp_ack(trk_idx_t trk);
    arsp_msg_t a;
    a = '0;
    a.op = ArspCompAck;
    a.trk = trk;
    u_link.send_arsp(a);
  endfunction

  // Free the way that waited for a fill which brought nothing to cache
  function automatic void drop_fill(line_addr_t addr);
    int w = find_way(addr);
    int unsigned s = cache_set(addr);
    if (w < 0) return;
    if (cache[s][w].state != StateI) set_state(s, w, StateI);
    cache[s][w].pend = 0;
  endfunction

  // Handle Comp and WriteGo
  function automatic void take_hrsp(hrsp_msg_t m);
    txn_t  t;
    string who;
    if (!txns.exists(m.txn_id)) begin
      tb_error($sformatf(
               "core %0d: %0s for unknown txn %0d",
               CoreIndex,
               (m.op == HrspComp) ? "Comp" : "WriteGo",
               m.txn_id
               ));
      return;
    end
    t   = txns[m.txn_id];
    who = $sformatf("core %0d %s %h", CoreIndex, op_name(t.op), t.addr);
    tb_debug($sformatf("%s: %0s trk %0d", who, (m.op == HrspWriteGo) ? "WriteGo" : "Comp", m.trk));
    if (m.op == HrspWriteGo) begin
      case (t.op)
        ReqWriteUnique: begin
          tb_check(!t.got_writego, {who, ": second WriteGo"});
          txns[m.txn_id].got_writego = 1;
          u_link.send_line(AdatWriteData, m.trk, '0, 1'b1, StateI, 1'b0, t.wdata);
        end
        ReqWriteBack: begin
          bit valid = wb_buf.exists(t.addr) && !wb_buf[t.addr].taken;
          line_data_t d = valid ? wb_buf[t.addr].data : invalid_line(t.addr);
          txns[m.txn_id].got_writego = 1;
          u_link.send_line(AdatWriteData, m.trk, '0, valid, StateI, 1'b0, d);
          wb_buf.delete(t.addr);
          finish(m.txn_id, 0, 0, 0);
        end
        default: tb_error({who, ": unexpected WriteGo"});
      endcase
      return;
    end

    // Comp
    tb_debug($sformatf("%s: Comp %s err %0d", who, state_name(m.state), m.err));
    if (m.err) begin
      tb_check(tb_ref_pkg::poison_allowed.exists(t.addr) || tb_ref_pkg::core_fenced[CoreIndex], {
               who, ": unexpected error Comp"});
      if (t.op == ReqWriteUnique) tb_ref_pkg::wu_done(CoreIndex, m.txn_id, t.addr, 1'b1);
      if (t.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique}) begin
        if (!t.raw) drop_fill(t.addr);
        send_comp_ack(m.trk);
      end
      if (t.op == ReqWriteBack) wb_buf.delete(t.addr);
      if (t.op == ReqEvict) evict_out.delete(t.addr);
      txns[m.txn_id].state = m.state;
      finish(m.txn_id, 0, 1, 1);
      return;
    end
    txns[m.txn_id].state = m.state;
    case (t.op)
      ReqWriteUnique: begin
        tb_check(t.got_writego, {who, ": Comp before WriteGo"});
        tb_ref_pkg::wu_done(CoreIndex, m.txn_id, t.addr, 1'b0);
        finish(m.txn_id, 0, 1, 0);
      end
      ReqWriteBack: begin
        tb_check(m.state == StateI, {who, ": Comp state is not I"});
        wb_buf.delete(t.addr);
        finish(m.txn_id, 0, 1, 0);
      end
      ReqEvict: begin
        tb_check(m.state == StateI, {who, ": Comp state is not I"});
        evict_out.delete(t.addr);
        finish(m.txn_id, 0, 1, 0);
      end
      ReqCleanUnique: begin
        int w = find_way(t.addr);
        int unsigned s = cache_set(t.addr);
        tb_check(m.state == StateE, {who, ": Comp grants ", state_name(m.state), " not E"});
        if (!t.raw) begin
          if (w < 0 || cache[s][w].state != StateS) begin
            tb_error({who, ": Comp without data although the line was lost to a snoop"});
            drop_fill(t.addr);
          end else begin
            cache[s][w].pend = 0;
            set_state(s, w, StateE);
            tb_ref_pkg::check_owned(CoreIndex, t.addr, cache[s][w].data, "CleanUnique");
            if (t.store_after) store_line(t.addr);
          end
        end
        send_comp_ack(m.trk);
        finish(m.txn_id, 0, 1, 0);
      end
      default: begin
        tb_error({who, ": Comp without data"});
        if (t.op inside {ReqReadShared, ReqReadUnique}) begin
          if (!t.raw) drop_fill(t.addr);
          send_comp_ack(m.trk);
        end
        finish(m.txn_id, 0, 1, 0);
      end
    endcase
  endfunction

  function automatic bit grant_legal(req_op_e op, cache_state_e s);
    case (op)
      ReqReadShared: return s inside {StateS, StateE};
      ReqReadUnique, ReqCleanUnique: return s inside {StateE, StateM};
      ReqReadOnce: return s == StateI;
      default: return 0;
    endcase
  endfunction

  // Handle one CompData beat
  function automatic void take_hdat(hdat_msg_t m);
    txn_t t;
    string who;
    int w;
    int unsigned s;
    if (!txns.exists(m.txn_id)) begin
      tb_error($sformatf("core %0d: CompData for unknown txn %0d", CoreIndex, m.txn_id));
      return;
    end
    t   = txns[m.txn_id];
    who = $sformatf("core %0d %s %h", CoreIndex, op_name(t.op), t.addr);
    // A fenced core's reserved opcode is refused with poisoned CompData
    if (!(t.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqReadOnce}) &&
        !(t.op == ReqReserved && t.raw)) begin
      tb_error({who, ": unexpected CompData"});
      return;
    end
    if (m.beat == 1'b0) txns[m.txn_id].state = m.state;
    txns[m.txn_id].rdata[m.beat*BeatW+:BeatW] = m.data;
    if (m.poison) txns[m.txn_id].poison = 1;
    txns[m.txn_id].beats++;
    if (txns[m.txn_id].beats < BeatsPerLine) return;

    // Whole line received
    t = txns[m.txn_id];
    tb_debug($sformatf("%s: CompData %s poison %0d", who, state_name(t.state), t.poison));
    tb_ref_pkg::check_read(CoreIndex, t.op, t.addr, t.rdata, t.state, t.poison, t.t_issue);
    if (t.poison) poisons_seen++;
    else tb_check(grant_legal(t.op, t.state), {who, ": granted state ", state_name(t.state)});
    if (t.op != ReqReadOnce && !t.raw) begin
      w = find_way(t.addr);
      s = cache_set(t.addr);
      if (w < 0) begin
        tb_error({who, ": fill without a reserved way"});
      end else if (t.poison || t.state == StateI) begin
        drop_fill(t.addr);
      end else begin
        cache[s][w].data = t.rdata;
        cache[s][w].pend = 0;
        set_state(s, w, t.state);
        lines_filled++;
        if (t.state inside {StateE, StateM})
          tb_ref_pkg::check_owned(CoreIndex, t.addr, t.rdata, "a fill");
        if (t.store_after && t.state inside {StateE, StateM}) store_line(t.addr);
      end
    end
    if (!(t.op inside {ReqReadOnce, ReqReserved})) send_comp_ack(m.trk);
    finish(m.txn_id, 1, 0, 0);
  endfunction

  // Answer one snoop
  function automatic void answer_snoop(snp_msg_t sn);
    int w;
    int unsigned s;
    bit held;
    bit in_wb;
    bit dirty;
    cache_state_e st;
    cache_state_e final_state;
    line_data_t d;
    arsp_msg_t r;
    bit send_data;

    snoops_seen++;

    // A flush is never lost: the home node has no timeout for it
    if (sn.op == SnpFlushAll) begin
      automatic snp_msg_t flush = sn;
      automatic int unsigned epoch = reset_epoch;
      tb_check(sn.addr == '0 && sn.trk == '0 && sn.gen == '0, $sformatf(
               "core %0d: SnpFlushAll with address %h, tracker %0d, generation %0d, expected zero",
               CoreIndex,
               sn.addr,
               sn.trk,
               sn.gen
               ));
      flush_invalidate();
      fork
        flush_done_after(flush, epoch);
      join_none
      return;
    end
    if (drop_snoops != 0) begin
      drop_snoops--;
      snoops_dropped++;
      dropped_lines.push_back(sn.addr);
      dropped_snoops.push_back(sn);
      lost_trackers[sn.trk] = 1;
      tb_info($sformatf("core %0d: drops %s %h", CoreIndex, snp_name(sn.op), sn.addr));
      return;
    end

    // Lose a share of the snoops for good, with the option of one snoop per tracker at most
    if (drop_percent != 0 && !(drop_once_per_tracker && lost_trackers.exists(
            sn.trk
        )) && $urandom_range(
            0, 99
        ) < drop_percent) begin
      snoops_dropped++;
      dropped_lines.push_back(sn.addr);
      dropped_snoops.push_back(sn);
      lost_trackers[sn.trk] = 1;
      tb_debug($sformatf("core %0d: loses %s %h", CoreIndex, snp_name(sn.op), sn.addr));
      return;
    end

    w = find_way(sn.addr);
    s = cache_set(sn.addr);
    held = 0;
    in_wb = 0;
    st = StateI;
    if (w >= 0 && cache[s][w].state != StateI) begin
      held = 1;
      st = cache[s][w].state;
      d = cache[s][w].data;
    end else if (wb_buf.exists(sn.addr) && !wb_buf[sn.addr].taken) begin
      held = 1;
      in_wb = 1;
      st = StateM;
      d = wb_buf[sn.addr].data;
    end
    dirty = (st == StateM);
    send_data = 0;
    final_state = StateI;
    if (held) begin
      case (sn.op)
        SnpShared: begin
          final_state = StateS;
          send_data   = 1;
        end
        SnpUnique: begin
          final_state = StateI;
          send_data   = 1;
        end
        SnpOnce: begin
          final_state = st;
          send_data   = 1;
        end
        SnpInvalidate: begin
          final_state = StateI;
          if (dirty)
            tb_error($sformatf("core %0d: SnpInvalidate for dirty line %h", CoreIndex, sn.addr));
        end
        SnpCleanInvalid: begin
          final_state = StateI;
          send_data   = dirty;
        end
        default: tb_error($sformatf("core %0d: unknown snoop %0d", CoreIndex, sn.op));
      endcase
      if (in_wb) begin
        if (sn.op != SnpOnce) wb_buf[sn.addr].taken = 1;
      end else if (final_state != st) begin
        set_state(s, w, final_state);
      end
    end
    tb_debug($sformatf(
             "core %0d: %s %h held %0d %s -> %s",
             CoreIndex,
             snp_name(
                 sn.op
             ),
             sn.addr,
             held,
             state_name(
                 st
             ),
             state_name(
                 final_state
             )
             ));

    r = '0;
    r.op = ArspSnpResp;
    r.trk = sn.trk;
    r.gen = sn.gen;
    r.state = held ? final_state : StateI;
    r.fwd = send_data;
    r.dirty = send_data & dirty;
    if (send_data && (snp_order == 1 || (snp_order == 0 && $urandom_range(0, 1)))) begin
      u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, final_state, dirty, d);
      u_link.send_arsp(r);
    end else begin
      u_link.send_arsp(r);
      if (send_data) u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, final_state, dirty, d);
    end
  endfunction

  // Invalidate every line at once: a dirty line leaves with WriteBack and a clean one with
  // Evict, but a clean line whose own CleanUnique is outstanding is dropped without an Evict,
  // so that request finds the core absent and is served as ReadUnique
  function automatic void flush_invalidate();
    int unsigned wbs = 0;
    int unsigned evicts = 0;
    int unsigned drops = 0;
    flushes_seen++;
    flush_t = cycle;
    for (int s = 0; s < CacheSets; s++) begin
      for (int w = 0; w < CacheWays; w++) begin
        if (cache[s][w].state == StateI) continue;
        if (cache[s][w].pend) begin
          set_state(s, w, StateI);
          drops++;
          continue;
        end
        if (cache[s][w].state == StateM) wbs++;
        else evicts++;
        void'(give_up(s, w));
      end
    end
    flush_writebacks += wbs;
    flush_evicts += evicts;
    flush_drops += drops;
    tb_info($sformatf(
            "core %0d: SnpFlushAll, %0d WriteBacks, %0d Evicts, %0d clean lines dropped",
            CoreIndex,
            wbs,
            evicts,
            drops
            ));
  endfunction

  // FlushDone that no SnpFlushAll asked for
  function automatic void send_flush_done();
    arsp_msg_t r = '0;
    r.op = ArspFlushDone;
    u_link.send_arsp(r);
  endfunction

  // A WriteBack or Evict of this core is still open, or its WriteData has not left
  function automatic bit flush_open();
    foreach (txns[id]) if (txns[id].op inside {ReqWriteBack, ReqEvict}) return 1;
    foreach (u_link.adat_q[i]) if (u_link.adat_q[i].op == AdatWriteData) return 1;
    return 0;
  endfunction

  // Send FlushDone once every WriteBack has its Comp, or its WriteGo and its WriteData has
  // gone out, and every Evict has its Comp
  task automatic flush_done_after(snp_msg_t sn, int unsigned epoch);
    arsp_msg_t r;
    while (flush_open() || flush_done_hold) begin
      @(posedge clk_i);
      if (reset_epoch != epoch) return;
    end
    r = '0;
    r.op = ArspFlushDone;
    r.trk = sn.trk;
    r.gen = sn.gen;
    u_link.send_arsp(r);
    flush_done_sent++;
    flush_done_t = cycle;
    tb_info($sformatf("core %0d: FlushDone", CoreIndex));
  endtask

  // Process what the link received
  bit seeded_1;

  always @(posedge clk_i or negedge rst_ni) begin
    // Give every process of every instance a stream of its own
    if (!seeded_1) begin
      process::self().srandom(seed_base + 1);
      seeded_1 = 1;
    end
    if (!rst_ni) begin
      for (int s = 0; s < CacheSets; s++)
      for (int w = 0; w < CacheWays; w++) begin
        cache[s][w].state = StateI;
        cache[s][w].pend  = 0;
        cache[s][w].addr  = '0;
        cache[s][w].data  = '0;
      end
      wb_buf.delete();
      evict_out.delete();
      line_txn.delete();
      txns.delete();
      snoop_jobs.delete();
      flushing = 0;
    end else begin
      while (u_link.hrsp_app.size() != 0) take_hrsp(u_link.hrsp_app.pop_front().msg);
      while (u_link.hdat_app.size() != 0) take_hdat(u_link.hdat_app.pop_front().msg);
      while (u_link.snp_app.size() != 0) begin
        snoop_job_t j;
        longint unsigned prev;
        j.msg = u_link.snp_app.pop_front().msg;
        prev = (snoop_jobs.size() != 0) ? snoop_jobs[$].ready : 0;
        j.ready = cycle + $urandom_range(0, snp_delay_max) + late_snoop_cycles;
        late_snoop_cycles = 0;
        if (j.ready < prev) j.ready = prev;
        snoop_jobs.push_back(j);
      end
      while (!snp_stall && snoop_jobs.size() != 0 && snoop_jobs[0].ready <= cycle)
      answer_snoop(snoop_jobs.pop_front().msg);
    end
  end

  // Blocking request: issue when allowed, then wait for its outcome
  task automatic req(input req_op_e op, input line_addr_t addr, input byte_mask_t mask,
                     input line_data_t data, input bit raw, output tb_result_t res);
    txn_id_t id;
    int unsigned epoch = reset_epoch;
    res = empty_result(op, addr);
    while (!try_issue(
        op, addr, mask, data, raw, 0, id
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

  // Obtain write permission if needed and store
  task automatic store(input line_addr_t addr, output tb_result_t res);
    cache_state_e st;
    txn_id_t id;
    int unsigned epoch = reset_epoch;
    res = empty_result(ReqReadShared, addr);
    forever begin
      st = state_of(addr);
      if (!line_busy(addr) && st inside {StateE, StateM}) begin
        store_line(addr);
        res.done  = 1;
        res.state = StateM;
        return;
      end
      if (!line_busy(
              addr
          ) && (st == StateS || find_way(
              addr
          ) < 0) && try_issue(
              (st == StateS) ? ReqCleanUnique : ReqReadUnique, addr, '0, '0, 0, 1, id
          ))
        break;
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

  // Load: a hit is checked, a miss is filled with ReadShared
  task automatic load(input line_addr_t addr, output tb_result_t res);
    res = empty_result(ReqReadShared, addr);
    if (!line_busy(addr) && state_of(addr) != StateI) begin
      check_hit(addr);
      res.done  = 1;
      res.state = state_of(addr);
      res.data  = data_of(addr);
      return;
    end
    req(ReqReadShared, addr, '0, '0, 0, res);
  endtask

  // Give up one line and wait until it is gone
  task automatic evict(input line_addr_t addr, output tb_result_t res);
    cache_state_e st = state_of(addr);
    res = empty_result(ReqReadShared, addr);
    if (st == StateI) begin
      res.done = 1;
      return;
    end
    req((st == StateM) ? ReqWriteBack : ReqEvict, addr, '0, '0, 0, res);
  endtask

  // Empty the cache
  task automatic flush();
    int unsigned epoch = reset_epoch;
    forever begin
      bit any = 0;
      for (int s = 0; s < CacheSets; s++)
      for (int w = 0; w < CacheWays; w++) begin
        txn_id_t id;
        if (cache[s][w].state != StateI && !cache[s][w].pend && !line_busy(
                cache[s][w].addr
            ) && outstanding() + 2 <= max_outstanding) begin
          void'(give_up(s, w));
        end
        if (cache[s][w].state != StateI || cache[s][w].pend) any = 1;
      end
      if (!any && txns.size() == 0) break;
      @(posedge clk_i);
      if (reset_epoch != epoch) return;
    end
  endtask

  // Read consecutive lines as fast as the outstanding limit allows
  task automatic stream(input line_addr_t base, input int unsigned lines, input req_op_e op);
    int unsigned epoch = reset_epoch;
    for (int unsigned n = 0; n < lines; n++) begin
      txn_id_t id;
      while (!try_issue(
          op, base + line_addr_t'(n), '0, '0, 0, 0, id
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

  // Random traffic over a pool of lines
  task automatic run_random(input int unsigned ops, input line_addr_t pool[$],
                            input int unsigned gap_max, input int unsigned weights[7]);
    int unsigned epoch = reset_epoch;
    int unsigned total = 0;
    foreach (weights[i]) total += weights[i];
    for (int unsigned n = 0; n < ops; n++) begin
      line_addr_t addr;
      int unsigned pick;
      int unsigned kind;
      cache_state_e st;
      txn_id_t id;
      while (outstanding() + 2 > max_outstanding) begin
        @(posedge clk_i);
        if (reset_epoch != epoch) return;
      end
      addr = pool[$urandom_range(0, pool.size()-1)];
      pick = $urandom_range(0, total - 1);
      kind = 0;
      while (pick >= weights[kind]) begin
        pick -= weights[kind];
        kind++;
      end
      st = state_of(addr);
      if (!line_busy(addr)) begin
        bit issue = 1;
        bit store_after = 0;
        req_op_e op = ReqReadShared;
        byte_mask_t mask = '0;
        line_data_t data = '0;
        case (kind)
          0: begin
            issue = (st == StateI);
            if (!issue) check_hit(addr);
          end
          1: begin
            issue = !(st inside {StateE, StateM});
            if (!issue) store_line(addr);
            op = (st == StateS) ? ReqCleanUnique : ReqReadUnique;
            store_after = 1;
          end
          2: op = ReqReadOnce;
          3: begin
            op   = ReqWriteUnique;
            mask = random_mask();
            data = random_line();
          end
          4: begin
            op = ReqEvict;
            issue = (st != StateI);
          end
          5: op = ReqReadUnique;
          default: issue = 0;
        endcase
        if (issue) void'(try_issue(op, addr, mask, data, 0, store_after, id));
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
      CmdReq:   req(c.op, c.addr, c.mask, c.data, c.raw, r);
      CmdStore: store(c.addr, r);
      CmdLoad:  load(c.addr, r);
      CmdEvict: evict(c.addr, r);
      CmdFlush: begin
        flush();
        r.done = 1;
      end
      CmdStream: begin
        stream(c.addr, c.count, c.op);
        r.done = 1;
      end
      CmdRandom: begin
        run_random(c.count, cmd_pool, c.gap, c.weights);
        r.done = 1;
      end
      default:  tb_error($sformatf("agent: command %0d not supported", c.kind));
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
