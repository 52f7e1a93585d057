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
  localparam region_t RegionPlain = 6'd0;
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam keyid_t MergeKey = 6'd21;

  // Tests of this module
  string known[$] = '{
      "edge_wu_retry_merge",
      "edge_wu_merge_fail",
      "edge_fwd_timeout_shared",
      "edge_fwd_timeout_unique",
      "edge_poison_count",
      "edge_wu_retry_merge_ports",
      "edge_wu_merge_fail_ports",
      "edge_fwd_timeout_clean",
      "edge_fwd_timeout_wu_dirty",
      "edge_fwd_timeout_resp_first",
      "edge_poison_ports"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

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

  // The sharer of one_sharer got one snoop and holds nothing
  function automatic void sharer_snooped(string tag, int unsigned mark, line_addr_t a);
    int unsigned snoops = tb_top.u_to_tests.snoops_of(mark, 1, a);
    tb_check(snoops == 1 && tb_top.core_state(1, a) == StateI, $sformatf(
             "%s: the sharer got %0d snoops and holds %s",
             tag,
             snoops,
             state_name(
                 tb_top.core_state(1, a)
             )
             ));
  endfunction

  typedef enum int unsigned {
    HolderNone,
    HolderSharer,
    HolderClean
  } holder_e;

  function automatic string holder_name(holder_e holder);
    case (holder)
      HolderSharer: return "one sharer";
      HolderClean: return "clean Unique holder";
      default: return "no holder";
    endcase
  endfunction

  function automatic string port_name(int unsigned port);
    return (port == PortDma) ? "DMA" : (port == PortDebug) ? "debug" : $sformatf("core %0d", port);
  endfunction

  // A partial WriteUnique whose merge read gets one or two AXI errors, with 0xEE in every byte
  // of an error beat. After one error the retried read is merged and written, after two the
  // WriteUnique gets Comp with err, writes nothing and leaves a memory read record.
  task automatic merge_case(input string tag, input int unsigned port, input holder_e holder,
                            input int unsigned errors, input line_addr_t a);
    bit          plain = tb_ref_pkg::mp_mode[line_region(a)] == ModePlain;
    int unsigned reader = (port == PortDma) ? PortDebug : PortDma;
    line_data_t  data = random_line();
    line_data_t  old;
    line_data_t  old_memory;
    line_data_t  expected;
    tb_result_t  r;
    int unsigned rd0;
    int unsigned wr0;
    int unsigned mark;

    tb_info($sformatf(
            "%s: %s WriteUnique %h mask %h, %0d merge read %s with 0xEE data",
            tag,
            port_name(
                port
            ),
            a,
            MergeMask,
            errors,
            (errors == 1) ? "error" : "errors"
            ));
    if (holder == HolderSharer) one_sharer(tag, a);
    if (holder == HolderClean) tb_top.u_tests.make_unique(a, 1, 0);
    old = tb_ref_pkg::latest(a);
    old_memory = tb_top.u_mem.peek(a);
    if (plain)
      tb_check(old_memory == old, {tag, ": memory does not hold the line before the write"});
    expected = merge_line(old, MergeMask, data);
    rd0 = tb_top.u_tests.rd_count(a);
    wr0 = tb_top.u_tests.wr_count(a);
    mark = tb_top.snoop_log.size();
    if (errors > 1) tb_ref_pkg::poison_allowed[a] = 1;
    watch(a);
    tb_top.u_mem.inject(0, a, (errors == 1) ? AxiSlvErr : AxiDecErr, errors);
    tb_top.u_tests.write_unique(port, a, MergeMask, data, r);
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
    tb_check(
        reads_in_write == 0, $sformatf(
        "%s: %0d reads of the line issued while its write waited for BRESP", tag, reads_in_write));
    if (holder != HolderNone) sharer_snooped(tag, mark, a);

    if (errors == 1) begin
      tb_check(r.done && r.got_writego && r.got_comp && !r.err, $sformatf(
               "%s: expected WriteGo and Comp without err, got done %0d WriteGo %0d Comp %0d err %0d",
               tag,
               r.done,
               r.got_writego,
               r.got_comp,
               r.err
               ));
      tb_check(tb_top.u_tests.rd_count(a) - rd0 == 2, $sformatf(
               "%s: %0d AXI reads of the line, expected 2 (the failed read and its retry)",
               tag,
               tb_top.u_tests.rd_count(
                   a
               ) - rd0
               ));
      tb_check(tb_top.u_tests.wr_count(a) - wr0 == 1, $sformatf(
               "%s: %0d AXI writes of the line, expected 1", tag, tb_top.u_tests.wr_count(a) - wr0
               ));
      if (ar_times.size() != 0 && aw_times.size() != 0)
        tb_check(ar_times[$] < aw_times[0], $sformatf(
                 "%s: the line was read at cycle %0d, after its write at cycle %0d",
                 tag,
                 ar_times[$],
                 aw_times[0]
                 ));
      if (plain && tb_top.u_mem.peek(a) != expected) begin
        tb_error($sformatf("%s: memory does not hold the mask merged over the retried read", tag));
        show_words(tb_top.u_mem.peek(a), expected);
      end else if (plain) check_count++;

      // A later ReadOnce returns the merge
      tb_top.agent_req(reader, ReqReadOnce, a, '0, '0, 0, r);
      tb_check(r.done && r.got_data && !r.poison && r.data == expected, $sformatf(
               "%s: later ReadOnce: data %0d poison %0d, merge %0s",
               tag,
               r.got_data,
               r.poison,
               (r.data == expected) ? "returned" : "not returned"
               ));
      if (r.got_data && !r.poison && r.data != expected) show_words(r.data, expected);
    end else begin
      tb_check(r.done && r.got_comp && r.err, $sformatf(
               "%s: expected Comp with err, got done %0d Comp %0d err %0d",
               tag,
               r.done,
               r.got_comp,
               r.err
               ));
      tb_check(tb_top.u_tests.rd_count(a) - rd0 == 2, $sformatf(
               "%s: %0d AXI reads of the line, expected 2", tag, tb_top.u_tests.rd_count(a) - rd0));
      tb_check(
          tb_top.u_tests.wr_count(a) == wr0, $sformatf(
          "%s: %0d AXI writes of the line, expected none", tag, tb_top.u_tests.wr_count(a) - wr0));
      if (tb_top.u_mem.peek(a) != old_memory) begin
        tb_error($sformatf("%s: memory changed although the WriteUnique failed", tag));
        show_words(tb_top.u_mem.peek(a), old_memory);
      end else check_count++;
      tb_ref_pkg::expect_record(ErrMemRead, a, tb_top.agent_keyid(port), port_idx_t'(port));

      // Nothing was written, so a read that gets data gets the old line
      tb_top.agent_req(reader, ReqReadOnce, a, '0, '0, 0, r);
      tb_check(r.done && r.got_data && (r.poison || r.data == old), $sformatf(
               "%s: later ReadOnce: data %0d poison %0d, old line %0s",
               tag,
               r.got_data,
               r.poison,
               (r.data == old) ? "returned" : "not returned"
               ));
      if (r.got_data && !r.poison && r.data != old) show_words(r.data, old);
      if (r.poison) tb_info($sformatf("%s: the later ReadOnce got poison", tag));
      tb_ref_pkg::poison_allowed.delete(a);
    end
  endtask

  // The DMA agent's partial WriteUniques to plaintext lines with no holder and with one sharer
  task automatic plain_merges(input string name, input int unsigned errors);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrMemRead));
    tb_top.u_mem.err_data = {64{8'hEE}};
    merge_case({name, " (no holder)"}, PortDma, HolderNone, errors,
               tb_top.u_fence_tests.fresh_line());
    merge_case({name, " (one sharer)"}, PortDma, HolderSharer, errors,
               tb_top.u_fence_tests.fresh_line());
    tb_top.check_records();
    tb_top.u_mem.err_data = {16{32'hBAD0_BAD0}};
    tb_top.u_tests.finish_traffic();
  endtask

  // Merge reads with one or two errors from both non-caching ports, with no holder and with a
  // clean Unique holder, in a plaintext, an encrypt-only and an integrity region
  task automatic merge_matrix(input string name, input int unsigned errors);
    region_t regions[3] = '{RegionPlain, RegionEnc, RegionInt};
    int unsigned ports[2] = '{PortDma, PortDebug};
    holder_e holders[2] = '{HolderNone, HolderClean};
    tb_top.u_mp_tests.mp_start(MergeKey);
    tb_top.u_mp_tests.init_region(RegionEnc, ModeEncrypt);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrMemRead));
    tb_top.u_mem.err_data = {64{8'hEE}};
    foreach (regions[i]) begin
      foreach (ports[j]) begin
        foreach (holders[k]) begin
          line_addr_t a = (regions[i] == RegionPlain) ? tb_top.u_fence_tests.fresh_line() :
              tb_top.u_mp_tests.fresh_line(
              regions[i]
          );
          // Write the line first, because a line of a newly initialized encrypted region reads
          // as zeros without a memory read
          if (regions[i] != RegionPlain) begin
            tb_top.u_mp_tests.write_line(0, a);
            tb_top.u_mp_tests.settle(DrainLimit);
          end
          merge_case($sformatf(
                     "%s (%s region, %s port, %s)",
                     name,
                     tb_top.u_mp_tests.mode_name(
                         tb_ref_pkg::mp_mode[line_region(a)]
                     ),
                     port_name(
                         ports[j]
                     ),
                     holder_name(
                         holders[k]
                     )
                     ), ports[j], holders[k], errors, a);
        end
      end
    end
    tb_top.check_records();
    tb_top.u_mem.err_data = {16{32'hBAD0_BAD0}};
    tb_top.u_mp_tests.finish_traffic();
  endtask

  // Short snoop timeout and logs on for a test, and back to the default after it
  task automatic begin_logged(input int unsigned timeout, input logic [31:0] irq);
    tb_top.u_apb.write(RegSnpTimeout, timeout);
    tb_top.u_apb.write(RegIrqEnable, irq);
    tb_top.log_enable = 1;
  endtask

  task automatic end_logged();
    tb_top.log_enable = 0;
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_top.u_tests.finish_traffic();
  endtask

  // Answer a forwarding snoop with its SnpResp at once and its SnpData a delay later
  task automatic resp_then_data(input int unsigned owner, input snp_msg_t sn,
                                input int unsigned delay);
    line_data_t d = core_line(owner, sn.addr);
    bit dirty = tb_top.core_state(owner, sn.addr) == StateM;
    cache_state_e final_state;
    tb_top.u_cex_tests.answer(owner, sn, 1, 0);
    final_state = tb_top.core_state(owner, sn.addr);
    tb_top.wait_cycles(delay);
    case (owner)
      0:
      tb_top.gen_core[0].u_bfm.u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, final_state,
                                                dirty, d);
      1:
      tb_top.gen_core[1].u_bfm.u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, final_state,
                                                dirty, d);
      2:
      tb_top.gen_core[2].u_bfm.u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, final_state,
                                                dirty, d);
      default:
      tb_top.gen_core[3].u_bfm.u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, final_state,
                                                dirty, d);
    endcase
  endtask

  function automatic line_data_t core_line(int unsigned core, line_addr_t a);
    case (core)
      0: return tb_top.gen_core[0].u_bfm.data_of(a);
      1: return tb_top.gen_core[1].u_bfm.data_of(a);
      2: return tb_top.gen_core[2].u_bfm.data_of(a);
      default: return tb_top.gen_core[3].u_bfm.data_of(a);
    endcase
  endfunction

  // A forwarding request whose owner answers, SnpResp and both SnpData beats, a given number of
  // cycles after its snoop reached it. Offset is the cycles from the snoop on snp_o to the
  // second SnpData beat on adat_i.
  task automatic late_forward(input int unsigned owner, input int unsigned requester,
                              input req_op_e op, input bit store_after, input line_addr_t a,
                              input snp_op_e snoop, input byte_mask_t mask, input line_data_t wdata,
                              input int unsigned delay, output tb_result_t r, output int offset,
                              input bit resp_first = 0);
    snp_msg_t sn;
    bit ok;
    longint unsigned t_snoop = 0;
    longint unsigned t_beat = 0;
    tb_top.clear_logs();
    tb_top.u_cex_tests.hand_snoops(owner, 1);
    fork
      begin
        if (store_after) tb_top.core_store(requester, a, r);
        else tb_top.agent_req(requester, op, a, mask, wdata, 0, r);
      end
      begin
        tb_top.u_cex_tests.take_snoop(owner, snoop, a, SnoopLimit, sn, ok);
        if (ok && resp_first) resp_then_data(owner, sn, delay);
        else if (ok) begin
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
      tb_check(tb_top.u_to_tests.snoops_of(mark, holders[i], a) != 0, $sformatf(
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

  // Core 1 holds a fresh line in M (or E) and answers the forwarding snoop of a requester late
  // (SnpData and SnpResp together, or SnpResp at once and SnpData late).
  // A poisoned answer is counted and must be poisoned on its second beat.
  task automatic forward_point(
      input string tag, input int unsigned requester, input req_op_e op, input bit store_after,
      input snp_op_e snoop, input int unsigned delay, output line_addr_t a, output tb_result_t r,
      inout int unsigned poisoned, input bit dirty = 1, input bit resp_first = 0);
    int offset;
    bit beat0;
    bit beat1;
    a = tb_top.u_fence_tests.fresh_line();
    tb_top.u_tests.make_unique(a, 1, dirty);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_ref_pkg::split_poison_allowed[a] = 1;
    late_forward(1, requester, op, store_after, a, snoop, '0, '0, delay, r, offset, resp_first);
    compdata_poison(requester, beat0, beat1);
    tb_info($sformatf(
            "%s: SnpData beat 1 reached the block %0d cycles after the snoop, CompData poison %0d%0d state %s err %0d",
            tag,
            offset,
            beat0,
            beat1,
            state_name(
                r.state
            ),
            r.err
            ));
    tb_check(r.done && r.got_data, {tag, ": no CompData"});
    if (r.poison) begin
      poisoned++;
      tb_check(beat1, {tag, ": beat 0 poisoned but beat 1 not"});
    end
  endtask

  // Core 1 holds the line in M, core 2 sends ReadShared, core 1 answers late, core 3 ReadUnique
  task automatic shared_point(input int unsigned delay, inout int unsigned poisoned);
    string tag = $sformatf("edge_fwd_timeout_shared (answer %0d cycles late)", delay);
    line_addr_t a;
    tb_result_t r;
    forward_point(tag, 2, ReqReadShared, 0, SnpShared, delay, a, r, poisoned);
    if (r.poison) begin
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
    begin_logged(SharedTimeout, 32'(1 << ErrSnpTimeout));
    for (int unsigned delay = 100; delay <= 122; delay++) shared_point(delay, poisoned);
    tb_info($sformatf("edge_fwd_timeout_shared: %0d of 23 reads poisoned", poisoned));
    end_logged();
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
    line_addr_t a;
    tb_result_t r;
    forward_point(tag, 2, ReqReadUnique, 1, SnpUnique, delay, a, r, poisoned);
    tb_top.wait_cycles(2 * UniqueTimeout + 50);
    tb_check(tb_top.core_state(1, a) == StateI, {tag, ": core 1 kept the line after SnpUnique"});
    if (r.poison) begin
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
    line_addr_t a;
    tb_result_t r;
    forward_point(tag, PortDma, ReqReadOnce, 0, SnpOnce, delay, a, r, poisoned);
    tb_top.wait_cycles(2 * UniqueTimeout + 50);
    tb_check(tb_top.core_state(1, a) == StateM, {tag, ": core 1 lost its M line to SnpOnce"});
    writeback_kept(tag, 1, a);
  endtask

  task automatic test_fwd_timeout_unique();
    int unsigned poisoned = 0;
    begin_logged(UniqueTimeout, 32'(1 << ErrSnpTimeout));
    for (int unsigned delay = 84; delay <= 104; delay++) unique_point(delay, poisoned);
    tb_info($sformatf("edge_fwd_timeout_unique: %0d of 21 ReadUniques poisoned", poisoned));
    poisoned = 0;
    for (int unsigned delay = 84; delay <= 104; delay++) once_point(delay, poisoned);
    tb_info($sformatf("edge_fwd_timeout_unique: %0d of 21 ReadOnces poisoned", poisoned));
    end_logged();
  endtask

  // Core 0 answers a forwarding snoop with SnpData beat 0 at once, and beat 1 and SnpResp a gap later
  task automatic split_answer(input snp_msg_t sn, input int unsigned gap,
                              input cache_state_e final_state = StateS);
    int w = tb_top.gen_core[0].u_bfm.find_way(sn.addr);
    int unsigned s = tb_top.gen_core[0].u_bfm.cache_set(sn.addr);
    line_data_t d = tb_top.gen_core[0].u_bfm.data_of(sn.addr);
    adat_msg_t beat = '0;
    arsp_msg_t rsp = '0;
    tb_check(w >= 0 && tb_top.core_state(0, sn.addr) == StateM,
             "core 0 does not hold the line in M");
    if (w < 0) return;
    tb_top.gen_core[0].u_bfm.set_state(s, w, final_state);
    beat.op = AdatSnpData;
    beat.trk = sn.trk;
    beat.gen = sn.gen;
    beat.valid = 1'b1;
    beat.state = final_state;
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
    rsp.state = final_state;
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
    tb_top.u_to_tests.read_event(EvtPoison, value);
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
    line_addr_t a = tb_top.u_fence_tests.fresh_line();
    line_addr_t b = tb_top.u_fence_tests.fresh_line();
    tb_result_t r;
    snp_msg_t sn;
    bit ok;
    bit beat0;
    bit beat1;

    begin_logged(UniqueTimeout, 32'h0);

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
      line_addr_t c = tb_top.u_fence_tests.fresh_line();
      if (i % 2 == 0) tb_top.agent_req(i % 4, ReqReadShared, c, '0, '0, 0, r);
      else tb_top.agent_req(PortDma, ReqReadOnce, c, '0, '0, 0, r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf("%s: read %0d poisoned", tag, i));
    end
    expect_poison_count(tag, 0);

    end_logged();
  endtask

  // Timeout cycles swept by the forwarding tests, from about ten before the edge to a few after
  localparam int unsigned SweepFirst = 83;
  localparam int unsigned SweepLast = 99;

  // An owner forwards to a ReadShared, a ReadUnique and a ReadOnce near the timeout. After each,
  // a requester that got poison holds nothing, and core 3's ReadUnique finds every copy.
  task automatic sweep_point(input string name, input req_op_e op, input bit dirty,
                             input bit resp_first, input int unsigned delay,
                             inout int unsigned poisoned);
    string tag = $sformatf("%s (%s, answer %0d cycles late)", name, op_name(op), delay);
    int unsigned requester = (op == ReqReadOnce) ? PortDma : 2;
    snp_op_e snoop = (op == ReqReadShared) ? SnpShared : (op == ReqReadUnique) ? SnpUnique : SnpOnce;
    cache_state_e granted = (op == ReqReadShared) ? StateS :
        (op == ReqReadUnique) ? (dirty ? StateM : StateE) : StateI;
    line_addr_t a;
    tb_result_t r;
    forward_point(tag, requester, op, op == ReqReadUnique, snoop, delay, a, r, poisoned, dirty,
                  resp_first);
    if (r.poison && requester != PortDma) begin
      tb_check(tb_top.core_state(requester, a) == StateI, $sformatf(
               "%s: core %0d holds %s after poison",
               tag,
               requester,
               state_name(
                   tb_top.core_state(requester, a)
               )
               ));
    end else if (!r.poison) begin
      tb_check(r.state == granted, $sformatf(
               "%s: granted %s, expected %s", tag, state_name(r.state), state_name(granted)));
    end
    tb_top.wait_cycles(2 * UniqueTimeout + 50);
    check_listed(tag, a);

    // Dirty data dropped at the timeout is lost, so give the line a known value again
    if (dirty && r.poison) rewrite(tag, a);
    tb_ref_pkg::poison_allowed.delete(a);
    tb_ref_pkg::split_poison_allowed.delete(a);
  endtask

  task automatic forward_sweep(input string name, input bit dirty, input bit resp_first);
    req_op_e ops[3] = '{ReqReadShared, ReqReadUnique, ReqReadOnce};
    begin_logged(UniqueTimeout, 32'(1 << ErrSnpTimeout));
    foreach (ops[i]) begin
      int unsigned poisoned = 0;
      for (int unsigned delay = SweepFirst; delay <= SweepLast; delay++)
      sweep_point(name, ops[i], dirty, resp_first, delay, poisoned);
      tb_info(
          $sformatf(
          "%s: %0d of %0d %ss poisoned", name, poisoned, SweepLast - SweepFirst + 1, op_name(ops[i])
          ));
    end
    end_logged();
  endtask

  // A partial WriteUnique whose Unique holder has the line dirty answers SnpCleanInvalid near
  // the timeout. Either the dirty data counts as arrived and the merge over it is written with
  // Comp, or Comp carries err, nothing is written and the line reads back poisoned.
  task automatic wu_dirty_point(input int unsigned port, input int unsigned delay,
                                inout int unsigned failed);
    string tag = $sformatf(
        "edge_fwd_timeout_wu_dirty (%s port, answer %0d cycles late)", port_name(port), delay
    );
    int unsigned reader = (port == PortDma) ? PortDebug : PortDma;
    line_data_t wdata = random_line();
    line_data_t dirty_data;
    line_data_t old_memory;
    line_data_t expected;
    line_addr_t a;
    tb_result_t r;
    tb_result_t rr;
    int unsigned wr0;
    int unsigned unused = 0;

    // Set up the dirty holder first so that its data is known before the WriteUnique
    a = tb_top.u_fence_tests.fresh_line();
    tb_top.u_tests.make_unique(a, 1, 1);
    dirty_data = tb_ref_pkg::latest(a);
    old_memory = tb_top.u_mem.peek(a);
    expected = merge_line(dirty_data, MergeMask, wdata);
    wr0 = tb_top.u_tests.wr_count(a);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_ref_pkg::split_poison_allowed[a] = 1;
    begin
      int offset;
      late_forward(1, port, ReqWriteUnique, 0, a, SnpCleanInvalid, MergeMask, wdata, delay, r,
                   offset);
      tb_info($sformatf(
              "%s: SnpData beat 1 reached the block %0d cycles after the snoop, Comp err %0d",
              tag,
              offset,
              r.err
              ));
    end
    tb_check(r.done && r.got_comp, {tag, ": no Comp"});
    tb_top.wait_cycles(2 * UniqueTimeout + 50);
    tb_top.quiesce(DrainLimit);
    tb_check(tb_top.core_state(1, a) == StateI, $sformatf(
             "%s: core 1 holds %s after SnpCleanInvalid", tag, state_name(tb_top.core_state(1, a))
             ));
    if (!r.err) begin
      tb_check(tb_top.u_tests.wr_count(a) - wr0 == 1, $sformatf(
               "%s: Comp without err but %0d AXI writes of the line, expected 1",
               tag,
               tb_top.u_tests.wr_count(
                   a
               ) - wr0
               ));
      if (tb_top.u_mem.peek(a) != expected) begin
        tb_error(
            $sformatf(
            "%s: Comp without err but memory does not hold the mask merged over the dirty data", tag
            ));
        show_words(tb_top.u_mem.peek(a), expected);
      end else check_count++;
      tb_top.agent_req(reader, ReqReadOnce, a, '0, '0, 0, rr);
      tb_check(rr.done && rr.got_data && !rr.poison && rr.data == expected, $sformatf(
               "%s: later ReadOnce: poison %0d, merge %0s",
               tag,
               rr.poison,
               (rr.data == expected) ? "returned" : "not returned"
               ));
    end else begin
      failed++;
      tb_check(
          tb_top.u_tests.wr_count(a) == wr0, $sformatf(
          "%s: Comp with err but %0d AXI writes of the line", tag, tb_top.u_tests.wr_count(a) - wr0
          ));
      if (tb_top.u_mem.peek(a) != old_memory) begin
        tb_error($sformatf("%s: Comp with err but memory changed", tag));
        show_words(tb_top.u_mem.peek(a), old_memory);
      end else check_count++;

      // Memory holds data older than the lost dirty copy, so the line must read poisoned
      tb_top.agent_req(reader, ReqReadOnce, a, '0, '0, 0, rr);
      tb_check(
          rr.done && rr.got_data && rr.poison, $sformatf(
          "%s: ReadOnce after the failed WriteUnique: poison %0d, expected poison", tag, rr.poison
          ));
    end
    check_listed(tag, a);
    rewrite(tag, a);
  endtask

  task automatic test_fwd_timeout_wu_dirty();
    int unsigned ports[2] = '{PortDma, PortDebug};
    begin_logged(UniqueTimeout, 32'(1 << ErrSnpTimeout));
    foreach (ports[i]) begin
      int unsigned failed = 0;
      for (int unsigned delay = SweepFirst; delay <= SweepLast; delay++)
      wu_dirty_point(ports[i], delay, failed);
      tb_info($sformatf(
              "edge_fwd_timeout_wu_dirty: %0d of %0d %s WriteUniques got err",
              failed,
              SweepLast - SweepFirst + 1,
              port_name(
                  ports[i]
              )
              ));
    end
    end_logged();
  endtask

  // Read a line and check that its CompData is poisoned
  task automatic poisoned_read(input string tag, input int unsigned port, input req_op_e op,
                               input line_addr_t a);
    tb_result_t r;
    if (op == ReqReadUnique) tb_top.core_store(port, a, r);
    else tb_top.agent_req(port, op, a, '0, '0, 0, r);
    tb_check(r.done && r.got_data && r.poison, $sformatf(
             "%s: %s of %h from the %s port: data %0d poison %0d, expected poison",
             tag,
             op_name(
                 op
             ),
             a,
             port_name(
                 port
             ),
             r.got_data,
             r.poison
             ));
  endtask

  // POISON counts each poisoned line once, whichever beats carry the poison, on every port
  task automatic test_poison_ports();
    string tag;
    int unsigned requesters[4] = '{1, 2, 3, PortDma};
    line_addr_t split_lines[4];
    tb_result_t r;
    snp_msg_t sn;
    bit ok;

    begin_logged(UniqueTimeout, 32'h0);

    // Poison on the second beat only, one line per requester
    tag = "edge_poison_ports (beat 1 poisoned)";
    tb_info($sformatf("%s: cores 1 to 3 ReadShared and DMA ReadOnce, core 0 answers split", tag));
    start_count();
    foreach (requesters[i]) begin
      line_addr_t a = tb_top.u_fence_tests.fresh_line();
      bit once = requesters[i] == PortDma;
      bit beat0;
      bit beat1;
      split_lines[i] = a;
      tb_top.u_tests.make_unique(a, 0, 1);
      tb_ref_pkg::poison_allowed[a] = 1;
      tb_ref_pkg::split_poison_allowed[a] = 1;
      tb_top.u_cex_tests.hand_snoops(0, 1);
      fork
        tb_top.agent_req(requesters[i], once ? ReqReadOnce : ReqReadShared, a, '0, '0, 0, r);
        begin
          tb_top.u_cex_tests.take_snoop(0, once ? SnpOnce : SnpShared, a, SnoopLimit, sn, ok);
          if (ok) split_answer(sn, SplitGap, once ? StateM : StateS);
        end
      join
      tb_top.u_cex_tests.hand_snoops(0, 0);
      tb_top.quiesce(DrainLimit);
      tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(requesters[i]),
                                port_idx_t'(requesters[i]));
      tb_check(r.done && r.got_data && r.poison, $sformatf(
               "%s: %s CompData not poisoned", tag, port_name(requesters[i])));
      if (!once)
        tb_check(tb_top.core_state(requesters[i], a) == StateI, $sformatf(
                 "%s: core %0d holds the line after poison", tag, requesters[i]));
    end
    expect_poison_count(tag, 4);

    foreach (split_lines[i]) rewrite(tag, split_lines[i]);

    // Poison on both beats: lines whose WriteBack failed twice, read from memory
    tag = "edge_poison_ports (both beats, failed writes)";
    tb_info($sformatf("%s: two WriteBacks of core 0 get SLVERR twice, then four reads", tag));
    for (int i = 0; i < 2; i++) begin
      line_addr_t a = tb_top.u_fence_tests.fresh_line();
      split_lines[i] = a;
      tb_top.u_tests.make_unique(a, 0, 1);
      tb_ref_pkg::poison_allowed[a] = 1;
      tb_top.u_mem.inject(1, a, AxiSlvErr, 2);
      tb_top.core_evict(0, a, r);
      tb_top.quiesce(DrainLimit);
      tb_ref_pkg::expect_record(ErrMemWrite, a, tb_top.agent_keyid(0), port_idx_t'(0));
    end
    start_count();
    poisoned_read(tag, PortDebug, ReqReadOnce, split_lines[0]);
    poisoned_read(tag, 2, ReqReadShared, split_lines[0]);
    poisoned_read(tag, PortDma, ReqReadOnce, split_lines[1]);
    poisoned_read(tag, 3, ReqReadUnique, split_lines[1]);
    expect_poison_count(tag, 4);
    for (int i = 0; i < 2; i++) rewrite(tag, split_lines[i]);

    // Poison on both beats: memory reads that fail twice
    tag = "edge_poison_ports (both beats, AXI errors)";
    tb_info($sformatf("%s: SLVERR twice on reads from four ports", tag));
    start_count();
    for (int i = 0; i < 4; i++) begin
      int unsigned ports[4] = '{PortDebug, PortDma, 1, 3};
      line_addr_t a = tb_top.u_fence_tests.fresh_line();
      tb_ref_pkg::poison_allowed[a] = 1;
      tb_top.u_mem.inject(0, a, AxiSlvErr, 2);
      poisoned_read(tag, ports[i], (i < 2) ? ReqReadOnce : ReqReadShared, a);
      tb_ref_pkg::expect_record(ErrMemRead, a, tb_top.agent_keyid(ports[i]), port_idx_t'(ports[i]));
    end
    expect_poison_count(tag, 4);
    tb_top.check_records();

    end_logged();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "edge_wu_retry_merge": plain_merges("edge_wu_retry_merge", 1);
      "edge_wu_merge_fail": plain_merges("edge_wu_merge_fail", 2);
      "edge_fwd_timeout_shared": test_fwd_timeout_shared();
      "edge_fwd_timeout_unique": test_fwd_timeout_unique();
      "edge_poison_count": test_poison_count();
      "edge_wu_retry_merge_ports": merge_matrix("edge_wu_retry_merge_ports", 1);
      "edge_wu_merge_fail_ports": merge_matrix("edge_wu_merge_fail_ports", 2);
      "edge_fwd_timeout_clean": forward_sweep("edge_fwd_timeout_clean", 0, 0);
      "edge_fwd_timeout_resp_first": forward_sweep("edge_fwd_timeout_resp_first", 1, 1);
      "edge_fwd_timeout_wu_dirty": test_fwd_timeout_wu_dirty();
      "edge_poison_ports": test_poison_ports();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
