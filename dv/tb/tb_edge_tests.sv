// Merge reads, forwards at the snoop timeout and the poison count

module tb_edge_tests;
  import nhn_pkg::*;
  import tb_pkg::*;

  localparam byte_mask_t MergeMask = 64'h00FF_00FF_00FF_00FF;
  localparam int unsigned SharedTimeout = 120;
  localparam int unsigned UniqueTimeout = 100;
  localparam int unsigned SplitGap = 300;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned SnoopLimit = 2000;

  // Tests of this module
  string known[$] = '{
      "edge_wu_retry_merge",
      "edge_wu_merge_fail",
      "edge_fwd_timeout_shared",
      "edge_fwd_timeout_unique",
      "edge_poison_count"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  int unsigned fresh_count;

  // Plaintext lines of region 0 spread over sets
  function automatic line_addr_t fresh_line();
    fresh_count++;
    return line_addr_t'(30'h00D0_0000) + line_addr_t'(fresh_count * 41);
  endfunction

  function automatic int unsigned rd_count(line_addr_t a);
    return tb_top.u_mem.rd_count.exists(a) ? tb_top.u_mem.rd_count[a] : 0;
  endfunction

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mem.wr_count.exists(a) ? tb_top.u_mem.wr_count[a] : 0;
  endfunction

  function automatic int unsigned snoops_of(int unsigned mark, int unsigned core, line_addr_t a);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++)
    if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].addr == a) n++;
    return n;
  endfunction

  task automatic read_event(input int unsigned e, output logic [31:0] value);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * e), value);
  endtask

  task automatic clear_event(input int unsigned e);
    tb_top.u_apb.write(RegEvt0 + ApbAddrW'(4 * e), 32'h0);
  endtask

  // Print the 64-bit words of a line that differ from the expected ones
  function automatic void show_words(line_data_t seen, line_data_t expected);
    for (int w = 0; w < 8; w++) begin
      if (seen[64*w+:64] != expected[64*w+:64])
        $display("  word %0d: seen %h, expected %h", w, seen[64*w+:64], expected[64*w+:64]);
    end
  endfunction

  // AXI transfers of one watched data line
  bit watching;
  line_addr_t watch_line;
  longint unsigned ar_times[$];
  longint unsigned aw_times[$];
  longint unsigned b_times[$];
  bit write_open[axi_id_t];
  int unsigned reads_in_write;

  function automatic bit watched(axi_addr_t a);
    return a < tb_ref_pkg::md_base && (a >> LineOffsetW) == axi_addr_t'(watch_line);
  endfunction

  // Take B before AR before AW in one cycle, as the AXI checker does
  always @(posedge tb_top.clk) begin
    if (watching) begin
      if (tb_top.bvalid && tb_top.bready && write_open.exists(tb_top.bid)) begin
        b_times.push_back(cycle);
        write_open.delete(tb_top.bid);
      end
      if (tb_top.arvalid && tb_top.arready && watched(tb_top.araddr)) begin
        ar_times.push_back(cycle);
        if (write_open.size() != 0) begin
          reads_in_write++;
          tb_info($sformatf("read of line %h issued while its write waits for BRESP", watch_line));
        end
      end
      if (tb_top.awvalid && tb_top.awready && watched(tb_top.awaddr)) begin
        aw_times.push_back(cycle);
        write_open[tb_top.awid] = 1;
      end
    end
  end

  function automatic string cycles(longint unsigned times[$]);
    string text = "";
    foreach (times[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", times[i])};
    return (text == "") ? "none" : text;
  endfunction

  function automatic void watch(line_addr_t a);
    watch_line = a;
    ar_times.delete();
    aw_times.delete();
    b_times.delete();
    write_open.delete();
    reads_in_write = 0;
    watching = 1;
  endfunction

  // Give line a one reader: cores 1 and 2 share it, then core 2 evicts
  task automatic one_sharer(input string tag, input line_addr_t a);
    tb_result_t r;
    tb_top.u_tests.make_shared(a, '{1, 2});
    tb_top.core_evict(2, a, r);
    tb_check(tb_top.core_state(1, a) == StateS && tb_top.core_state(2, a) == StateI, $sformatf(
             "%s: set-up left cores 1 and 2 in %s and %s, expected S and I",
             tag,
             state_name(
                 tb_top.core_state(1, a)
             ),
             state_name(
                 tb_top.core_state(2, a)
             )
             ));
  endtask

  // A partial WriteUnique whose merge read is answered SLVERR once, with 0xEE in every byte
  task automatic retry_merge_case(input string tag, input bit sharer);
    line_addr_t  a = fresh_line();
    line_data_t  data = random_line();
    line_data_t  old;
    line_data_t  expected;
    tb_result_t  r;
    int unsigned rd0;
    int unsigned wr0;
    int unsigned mark;

    tb_info(
        $sformatf(
        "%s: DMA WriteUnique %h mask %h, first merge read SLVERR with 0xEE data", tag, a, MergeMask
        ));
    if (sharer) one_sharer(tag, a);
    old = tb_ref_pkg::latest(a);
    tb_check(tb_top.u_mem.peek(a) == old, {tag, ": memory does not hold the line before the write"
             });
    expected = merge_line(old, MergeMask, data);
    rd0 = rd_count(a);
    wr0 = wr_count(a);
    mark = tb_top.snoop_log.size();
    watch(a);
    tb_top.u_mem.inject(0, a, AxiSlvErr, 1);
    tb_top.u_tests.write_unique(PortDma, a, MergeMask, data, r);
    tb_top.quiesce(DrainLimit);
    watching = 0;
    tb_info($sformatf(
            "%s: AXI reads at cycles %s, writes at %s, write responses at %s, Comp at %0d",
            tag,
            cycles(
                ar_times
            ),
            cycles(
                aw_times
            ),
            cycles(
                b_times
            ),
            r.t_done
            ));

    tb_check(r.done && r.got_writego && r.got_comp && !r.err, $sformatf(
             "%s: expected WriteGo and Comp without err, got done %0d WriteGo %0d Comp %0d err %0d",
             tag,
             r.done,
             r.got_writego,
             r.got_comp,
             r.err
             ));
    tb_check(rd_count(a) - rd0 == 2, $sformatf(
             "%s: %0d AXI reads of the line, expected 2 (the failed read and its retry)",
             tag,
             rd_count(
                 a
             ) - rd0
             ));
    tb_check(wr_count(a) - wr0 == 1, $sformatf(
             "%s: %0d AXI writes of the line, expected 1", tag, wr_count(a) - wr0));
    tb_check(
        reads_in_write == 0, $sformatf(
        "%s: %0d reads of the line issued while its write waited for BRESP", tag, reads_in_write));
    if (ar_times.size() != 0 && aw_times.size() != 0)
      tb_check(ar_times[$] < aw_times[0], $sformatf(
               "%s: the line was read at cycle %0d, after its write at cycle %0d",
               tag,
               ar_times[$],
               aw_times[0]
               ));
    if (tb_top.u_mem.peek(a) != expected) begin
      tb_error($sformatf("%s: memory does not hold the mask merged over the retried read", tag));
      show_words(tb_top.u_mem.peek(a), expected);
    end else check_count++;
    if (sharer) begin
      tb_check(snoops_of(mark, 1, a) == 1 && tb_top.core_state(1, a) == StateI, $sformatf(
               "%s: the sharer got %0d snoops and holds %s",
               tag,
               snoops_of(
                   mark, 1, a
               ),
               state_name(
                   tb_top.core_state(1, a)
               )
               ));
    end

    // A later ReadOnce returns the merge
    tb_top.agent_req(PortDebug, ReqReadOnce, a, '0, '0, 0, r);
    tb_check(r.done && r.got_data && !r.poison && r.data == expected, $sformatf(
             "%s: later ReadOnce: data %0d poison %0d, merge %0s",
             tag,
             r.got_data,
             r.poison,
             (r.data == expected) ? "returned" : "not returned"
             ));
    if (r.got_data && !r.poison && r.data != expected) show_words(r.data, expected);
  endtask

  task automatic test_wu_retry_merge();
    tb_top.u_mem.err_data = {64{8'hEE}};
    retry_merge_case("edge_wu_retry_merge (no holder)", 0);
    retry_merge_case("edge_wu_retry_merge (one sharer)", 1);
    tb_top.check_records();
    tb_top.u_mem.err_data = {16{32'hBAD0_BAD0}};
    tb_top.u_tests.finish_traffic();
  endtask

  // A partial WriteUnique whose merge read fails twice
  task automatic merge_fail_case(input string tag, input bit sharer);
    line_addr_t  a = fresh_line();
    line_data_t  data = random_line();
    line_data_t  old;
    tb_result_t  r;
    int unsigned rd0;
    int unsigned wr0;
    int unsigned mark;

    tb_info($sformatf("%s: DMA WriteUnique %h mask %h, merge read DECERR twice", tag, a, MergeMask
            ));
    if (sharer) one_sharer(tag, a);
    old = tb_top.u_mem.peek(a);
    rd0 = rd_count(a);
    wr0 = wr_count(a);
    mark = tb_top.snoop_log.size();
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(0, a, AxiDecErr, 2);
    tb_top.u_tests.write_unique(PortDma, a, MergeMask, data, r);
    tb_top.quiesce(DrainLimit);

    tb_check(
        r.done && r.got_comp && r.err, $sformatf(
        "%s: expected Comp with err, got done %0d Comp %0d err %0d", tag, r.done, r.got_comp, r.err
        ));
    tb_check(rd_count(a) - rd0 == 2, $sformatf(
             "%s: %0d AXI reads of the line, expected 2", tag, rd_count(a) - rd0));
    tb_check(wr_count(a) == wr0, $sformatf(
             "%s: %0d AXI writes of the line, expected none", tag, wr_count(a) - wr0));
    if (tb_top.u_mem.peek(a) != old) begin
      tb_error($sformatf("%s: memory changed although the WriteUnique failed", tag));
      show_words(tb_top.u_mem.peek(a), old);
    end else check_count++;
    tb_ref_pkg::expect_record(ErrMemRead, a, tb_top.agent_keyid(PortDma), port_idx_t'(PortDma));
    if (sharer) begin
      tb_check(snoops_of(mark, 1, a) == 1 && tb_top.core_state(1, a) == StateI, $sformatf(
               "%s: the sharer got %0d snoops and holds %s",
               tag,
               snoops_of(
                   mark, 1, a
               ),
               state_name(
                   tb_top.core_state(1, a)
               )
               ));
    end

    // Nothing was written, so a read that gets data gets the old line
    tb_top.agent_req(PortDebug, ReqReadOnce, a, '0, '0, 0, r);
    tb_check(r.done && r.got_data && (r.poison || r.data == old), $sformatf(
             "%s: later ReadOnce: data %0d poison %0d, old line %0s",
             tag,
             r.got_data,
             r.poison,
             (r.data == old) ? "returned" : "not returned"
             ));
    if (r.poison) tb_info($sformatf("%s: the later ReadOnce got poison", tag));
    tb_ref_pkg::poison_allowed.delete(a);
  endtask

  task automatic test_wu_merge_fail();
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrMemRead));
    tb_top.u_mem.err_data = {64{8'hEE}};
    merge_fail_case("edge_wu_merge_fail (no holder)", 0);
    merge_fail_case("edge_wu_merge_fail (one sharer)", 1);
    tb_top.check_records();
    tb_top.u_mem.err_data = {16{32'hBAD0_BAD0}};
    tb_top.u_tests.finish_traffic();
  endtask

  // A forwarding request whose owner answers, SnpResp and both SnpData beats, a given number of
  // cycles after its snoop reached it. Offset is the cycles from the snoop on snp_o to the
  // second SnpData beat on adat_i.
  task automatic late_forward(input int unsigned owner, input int unsigned requester,
                              input req_op_e op, input bit store_after, input line_addr_t a,
                              input snp_op_e snoop, input int unsigned delay, output tb_result_t r,
                              output int offset);
    snp_msg_t sn;
    bit ok;
    longint unsigned t_snoop = 0;
    longint unsigned t_beat = 0;
    tb_top.clear_logs();
    tb_top.u_cex_tests.hand_snoops(owner, 1);
    fork
      begin
        if (store_after) tb_top.core_store(requester, a, r);
        else tb_top.agent_req(requester, op, a, '0, '0, 0, r);
      end
      begin
        tb_top.u_cex_tests.take_snoop(owner, snoop, a, SnoopLimit, sn, ok);
        if (ok) begin
          tb_top.wait_cycles(delay);
          tb_top.u_cex_tests.answer(owner, sn, 1, 1);
        end
      end
    join
    tb_top.u_cex_tests.hand_snoops(owner, 0);
    tb_top.wait_cycles(10);
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].core == owner && tb_top.snoop_log[i].addr == a) begin
        t_snoop = tb_top.snoop_log[i].t;
        break;
      end
    end
    foreach (tb_top.adat_log[i]) begin
      if (tb_top.adat_log[i].port == owner && tb_top.adat_log[i].msg.op == AdatSnpData &&
          tb_top.adat_log[i].msg.beat && tb_top.adat_log[i].msg.trk == sn.trk &&
          tb_top.adat_log[i].msg.gen == sn.gen)
        t_beat = tb_top.adat_log[i].t;
    end
    offset = (t_snoop != 0 && t_beat != 0) ? int'(t_beat - t_snoop) : -1;
  endtask

  // Poisoned beats of the CompData that answered a request, from the home data log
  function automatic void compdata_poison(int unsigned port, output bit beat0, output bit beat1);
    beat0 = 0;
    beat1 = 0;
    foreach (tb_top.hdat_log[i]) begin
      if (tb_top.hdat_log[i].port != port) continue;
      if (tb_top.hdat_log[i].msg.beat) beat1 |= tb_top.hdat_log[i].msg.poison;
      else beat0 |= tb_top.hdat_log[i].msg.poison;
    end
  endfunction

  // Every core that holds a copy must be snooped by a ReadUnique of core 3, and none keeps one
  task automatic check_listed(input string tag, input line_addr_t a);
    int unsigned holders[$];
    int unsigned mark;
    tb_result_t  r;
    for (int c = 0; c < 3; c++) if (tb_top.core_state(c, a) != StateI) holders.push_back(c);
    mark = tb_top.snoop_log.size();
    tb_top.core_store(3, a, r);
    tb_check(r.done, {tag, ": core 3's ReadUnique did not complete"});
    foreach (holders[i]) begin
      tb_check(snoops_of(mark, holders[i], a) != 0, $sformatf(
               "%s: core %0d holds the line but core 3's ReadUnique sent it no snoop (granted %s%0s)",
               tag,
               holders[i],
               state_name(
                   r.state
               ),
               r.poison ? ", poisoned" : ""
               ));
    end
    for (int c = 0; c < 3; c++) begin
      tb_check(tb_top.core_state(c, a) == StateI, $sformatf(
               "%s: core %0d still holds %s after core 3's ReadUnique",
               tag,
               c,
               state_name(
                   tb_top.core_state(c, a)
               )
               ));
    end
  endtask

  // Core 1 holds the line in M, core 2 sends ReadShared, core 1 answers late, core 3 ReadUnique
  task automatic shared_point(input int unsigned delay, inout int unsigned poisoned);
    string tag = $sformatf("edge_fwd_timeout_shared (answer %0d cycles late)", delay);
    line_addr_t a = fresh_line();
    tb_result_t r;
    int offset;
    bit beat0;
    bit beat1;
    tb_top.u_tests.make_unique(a, 1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_ref_pkg::split_poison_allowed[a] = 1;
    late_forward(1, 2, ReqReadShared, 0, a, SnpShared, delay, r, offset);
    compdata_poison(2, beat0, beat1);
    tb_info($sformatf(
            "%s: SnpData beat 1 reached the block %0d cycles after the snoop, CompData poison %0d%0d state %s",
            tag,
            offset,
            beat0,
            beat1,
            state_name(
                r.state
            )
            ));
    tb_check(r.done && r.got_data, {tag, ": no CompData"});
    if (r.poison) begin
      poisoned++;
      tb_check(beat1, {tag, ": beat 0 poisoned but beat 1 not"});
      tb_check(tb_top.core_state(2, a) == StateI, {tag, ": core 2 holds the line after poison"});
    end else begin
      tb_check(r.state == StateS, $sformatf("%s: granted %s, expected S", tag, state_name(r.state)
               ));
    end

    // Wait out the timeout and any late answer, then take the line with a ReadUnique
    tb_top.wait_cycles(2 * SharedTimeout + 50);
    check_listed(tag, a);
    tb_ref_pkg::poison_allowed.delete(a);
    tb_ref_pkg::split_poison_allowed.delete(a);
  endtask

  task automatic test_fwd_timeout_shared();
    int unsigned poisoned = 0;
    tb_top.u_apb.write(RegSnpTimeout, SharedTimeout);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSnpTimeout));
    tb_top.log_enable = 1;
    for (int unsigned delay = 100; delay <= 122; delay++) shared_point(delay, poisoned);
    tb_info($sformatf("edge_fwd_timeout_shared: %0d of 23 reads poisoned", poisoned));
    tb_top.log_enable = 0;
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_top.u_tests.finish_traffic();
  endtask

  // After a late forward the line must come back to memory intact: a WriteBack of a granted M
  // line is accepted, and a later ReadOnce returns what was written
  task automatic writeback_kept(input string tag, input int unsigned core, input line_addr_t a);
    tb_result_t r;
    line_data_t latest;
    tb_top.core_evict(core, a, r);
    tb_check(r.done && r.got_writego, $sformatf(
             "%s: core %0d's WriteBack of its M line got Comp %s without WriteGo, its data is lost",
             tag,
             core,
             state_name(
                 r.state
             )
             ));
    tb_top.quiesce(DrainLimit);
    latest = tb_ref_pkg::latest(a);
    tb_check(tb_top.u_mem.peek(a) == latest, {tag, ": memory does not hold the written-back data"});
    tb_ref_pkg::poison_allowed.delete(a);
    tb_ref_pkg::split_poison_allowed.delete(a);
    tb_top.agent_req(PortDebug, ReqReadOnce, a, '0, '0, 0, r);
    tb_check(r.done && r.got_data && !r.poison && r.data == latest, $sformatf(
             "%s: ReadOnce after the WriteBack: poison %0d, written data %0s",
             tag,
             r.poison,
             (r.data == latest) ? "returned" : "not returned"
             ));
  endtask

  // Give a line a known value again after its data was lost with a poison
  task automatic rewrite(input string tag, input line_addr_t a);
    tb_result_t r;
    tb_top.u_tests.write_unique(PortDma, a, '1, random_line(), r);
    tb_check(r.done && r.got_comp && !r.err, {tag, ": full-mask WriteUnique failed"});
    tb_ref_pkg::poison_allowed.delete(a);
    tb_ref_pkg::split_poison_allowed.delete(a);
    tb_top.agent_req(PortDebug, ReqReadOnce, a, '0, '0, 0, r);
    tb_check(r.done && r.got_data && !r.poison, {tag, ": poison after the full-mask WriteUnique"});
  endtask

  // Core 1 holds the line in M, core 2 stores to it with ReadUnique, core 1 answers late
  task automatic unique_point(input int unsigned delay, inout int unsigned poisoned);
    string tag = $sformatf("edge_fwd_timeout_unique (ReadUnique, answer %0d cycles late)", delay);
    line_addr_t a = fresh_line();
    tb_result_t r;
    int offset;
    bit beat0;
    bit beat1;
    tb_top.u_tests.make_unique(a, 1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_ref_pkg::split_poison_allowed[a] = 1;
    late_forward(1, 2, ReqReadUnique, 1, a, SnpUnique, delay, r, offset);
    compdata_poison(2, beat0, beat1);
    tb_info($sformatf(
            "%s: SnpData beat 1 reached the block %0d cycles after the snoop, CompData poison %0d%0d state %s",
            tag,
            offset,
            beat0,
            beat1,
            state_name(
                r.state
            )
            ));
    tb_check(r.done && r.got_data, {tag, ": no CompData"});
    tb_top.wait_cycles(2 * UniqueTimeout + 50);
    tb_check(tb_top.core_state(1, a) == StateI, {tag, ": core 1 kept the line after SnpUnique"});
    if (r.poison) begin
      poisoned++;
      tb_check(beat1, {tag, ": beat 0 poisoned but beat 1 not"});
      tb_check(tb_top.core_state(2, a) == StateI, {tag, ": core 2 holds the line after poison"});
      rewrite(tag, a);
    end else begin
      tb_check(r.state == StateM, $sformatf(
               "%s: granted %s for dirty forwarded data, expected M", tag, state_name(r.state)));
      tb_check(tb_top.core_state(2, a) == StateM, {tag, ": core 2 does not hold its store in M"});
      writeback_kept(tag, 2, a);
    end
  endtask

  // Core 1 holds the line in M, the DMA agent reads it with ReadOnce, core 1 answers late
  task automatic once_point(input int unsigned delay, inout int unsigned poisoned);
    string tag = $sformatf("edge_fwd_timeout_unique (ReadOnce, answer %0d cycles late)", delay);
    line_addr_t a = fresh_line();
    tb_result_t r;
    int offset;
    bit beat0;
    bit beat1;
    tb_top.u_tests.make_unique(a, 1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_ref_pkg::split_poison_allowed[a] = 1;
    late_forward(1, PortDma, ReqReadOnce, 0, a, SnpOnce, delay, r, offset);
    compdata_poison(PortDma, beat0, beat1);
    tb_info($sformatf(
            "%s: SnpData beat 1 reached the block %0d cycles after the snoop, CompData poison %0d%0d",
            tag,
            offset,
            beat0,
            beat1
            ));
    tb_check(r.done && r.got_data, {tag, ": no CompData"});
    if (r.poison) begin
      poisoned++;
      tb_check(beat1, {tag, ": beat 0 poisoned but beat 1 not"});
    end
    tb_top.wait_cycles(2 * UniqueTimeout + 50);
    tb_check(tb_top.core_state(1, a) == StateM, {tag, ": core 1 lost its M line to SnpOnce"});
    writeback_kept(tag, 1, a);
  endtask

  task automatic test_fwd_timeout_unique();
    int unsigned poisoned = 0;
    tb_top.u_apb.write(RegSnpTimeout, UniqueTimeout);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSnpTimeout));
    tb_top.log_enable = 1;
    for (int unsigned delay = 84; delay <= 104; delay++) unique_point(delay, poisoned);
    tb_info($sformatf("edge_fwd_timeout_unique: %0d of 21 ReadUniques poisoned", poisoned));
    poisoned = 0;
    for (int unsigned delay = 84; delay <= 104; delay++) once_point(delay, poisoned);
    tb_info($sformatf("edge_fwd_timeout_unique: %0d of 21 ReadOnces poisoned", poisoned));
    tb_top.log_enable = 0;
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_top.u_tests.finish_traffic();
  endtask

  // Core 0 answers a SnpShared with SnpData beat 0 at once, and beat 1 and SnpResp a gap later
  task automatic split_answer(input snp_msg_t sn, input int unsigned gap);
    int w = tb_top.gen_core[0].u_bfm.find_way(sn.addr);
    int unsigned s = tb_top.gen_core[0].u_bfm.cache_set(sn.addr);
    line_data_t d = tb_top.gen_core[0].u_bfm.data_of(sn.addr);
    adat_msg_t beat = '0;
    arsp_msg_t rsp = '0;
    tb_check(w >= 0 && tb_top.core_state(0, sn.addr) == StateM,
             "core 0 does not hold the line in M");
    if (w < 0) return;
    tb_top.gen_core[0].u_bfm.set_state(s, w, StateS);
    beat.op = AdatSnpData;
    beat.trk = sn.trk;
    beat.gen = sn.gen;
    beat.valid = 1'b1;
    beat.state = StateS;
    beat.dirty = 1'b1;
    beat.beat = 1'b0;
    beat.data = d[0+:BeatW];
    tb_top.gen_core[0].u_bfm.u_link.adat_q.push_back(beat);
    tb_top.wait_cycles(gap);
    beat.beat = 1'b1;
    beat.data = d[BeatW+:BeatW];
    tb_top.gen_core[0].u_bfm.u_link.adat_q.push_back(beat);
    rsp.op = ArspSnpResp;
    rsp.trk = sn.trk;
    rsp.gen = sn.gen;
    rsp.state = StateS;
    rsp.fwd = 1'b1;
    rsp.dirty = 1'b1;
    tb_top.gen_core[0].u_bfm.u_link.send_arsp(rsp);
  endtask

  // Poisoned lines sent on the home data channel since the logs were cleared
  function automatic int unsigned poisoned_lines();
    int unsigned n = 0;
    bit first[NumPorts];
    foreach (tb_top.hdat_log[i]) begin
      int unsigned p = tb_top.hdat_log[i].port;
      if (!tb_top.hdat_log[i].msg.beat) first[p] = tb_top.hdat_log[i].msg.poison;
      else if (first[p] || tb_top.hdat_log[i].msg.poison) n++;
    end
    return n;
  endfunction

  task automatic expect_poison_count(input string tag, input int unsigned expected);
    logic [31:0] value;
    tb_top.quiesce(DrainLimit);
    tb_top.wait_cycles(4);
    read_event(EvtPoison, value);
    tb_check(poisoned_lines() == expected, $sformatf(
             "%s: %0d poisoned lines seen at the ports, the case needs %0d",
             tag,
             poisoned_lines(),
             expected
             ));
    tb_check(value == expected, $sformatf(
             "%s: EVT_27 (POISON) reads %0d, expected %0d", tag, value, expected));
    tb_info($sformatf("%s: EVT_27 reads %0d", tag, value));
  endtask

  task automatic start_count();
    tb_top.quiesce(DrainLimit);
    tb_top.clear_logs();
    clear_event(EvtPoison);
  endtask

  task automatic test_poison_count();
    string tag;
    line_addr_t a = fresh_line();
    line_addr_t b = fresh_line();
    tb_result_t r;
    snp_msg_t sn;
    bit ok;
    bit beat0;
    bit beat1;

    tb_top.u_apb.write(RegSnpTimeout, UniqueTimeout);
    tb_top.u_apb.write(RegIrqEnable, 32'h0);
    tb_top.log_enable = 1;

    // Poison on the second beat only
    tag = "edge_poison_count (beat 1 poisoned)";
    tb_info($sformatf(
            "%s: core 1 ReadShared %h, core 0 sends SnpData beat 1 and SnpResp %0d cycles after beat 0",
            tag,
            a,
            SplitGap
            ));
    tb_top.u_tests.make_unique(a, 0, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_ref_pkg::split_poison_allowed[a] = 1;
    start_count();
    tb_top.u_cex_tests.hand_snoops(0, 1);
    fork
      tb_top.agent_req(1, ReqReadShared, a, '0, '0, 0, r);
      begin
        tb_top.u_cex_tests.take_snoop(0, SnpShared, a, SnoopLimit, sn, ok);
        if (ok) split_answer(sn, SplitGap);
      end
    join
    tb_top.u_cex_tests.hand_snoops(0, 0);
    compdata_poison(1, beat0, beat1);
    tb_info($sformatf("%s: CompData beat 0 poison %0d, beat 1 poison %0d", tag, beat0, beat1));
    tb_check(r.done && r.got_data && r.poison, {tag, ": CompData not poisoned"});
    expect_poison_count(tag, 1);
    rewrite(tag, a);

    // Poison on both beats
    tag = "edge_poison_count (both beats poisoned)";
    tb_info($sformatf("%s: DMA ReadOnce %h, memory read SLVERR twice", tag, b));
    tb_ref_pkg::poison_allowed[b] = 1;
    tb_top.u_mem.inject(0, b, AxiSlvErr, 2);
    start_count();
    tb_top.agent_req(PortDma, ReqReadOnce, b, '0, '0, 0, r);
    compdata_poison(PortDma, beat0, beat1);
    tb_check(r.done && r.got_data && beat0 && beat1, $sformatf(
             "%s: CompData beat 0 poison %0d, beat 1 poison %0d, expected both", tag, beat0, beat1
             ));
    expect_poison_count(tag, 1);

    // Lines without poison
    tag = "edge_poison_count (no poison)";
    tb_info($sformatf("%s: six reads of fresh lines", tag));
    start_count();
    for (int i = 0; i < 6; i++) begin
      line_addr_t c = fresh_line();
      if (i % 2 == 0) tb_top.agent_req(i % 4, ReqReadShared, c, '0, '0, 0, r);
      else tb_top.agent_req(PortDma, ReqReadOnce, c, '0, '0, 0, r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf("%s: read %0d poisoned", tag, i));
    end
    expect_poison_count(tag, 0);

    tb_top.log_enable = 0;
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_top.u_tests.finish_traffic();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "edge_wu_retry_merge": test_wu_retry_merge();
      "edge_wu_merge_fail": test_wu_merge_fail();
      "edge_fwd_timeout_shared": test_fwd_timeout_shared();
      "edge_fwd_timeout_unique": test_fwd_timeout_unique();
      "edge_poison_count": test_poison_count();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
