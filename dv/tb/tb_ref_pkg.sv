// Transaction-level reference model

package tb_ref_pkg;
  import nhn_pkg::*;
  import tb_pkg::*;

  // Every value a line has held, oldest first
  typedef struct {
    line_data_t      data;
    longint unsigned start;
  } version_t;

  // WriteUnique between its request and its Comp
  typedef struct {
    int unsigned agent;
    txn_id_t     txn;
    byte_mask_t  mask;
    line_data_t  data;
    bit          committed;
    bit          bresp_seen;
  } write_unique_t;

  localparam int unsigned VersionDepth = 64;

  version_t versions[line_addr_t][$];
  cache_state_e core_state[NumCores][line_addr_t];
  int unsigned invalidating[line_addr_t];
  write_unique_t write_uniques[line_addr_t][$];

  // Lines whose reads may return poison, and lines whose reads must
  bit poison_allowed[line_addr_t];
  bit poison_required[line_addr_t];

  // Expected error records and overflow count
  tb_record_t records[$];
  int unsigned record_overflow;

  // Statistics
  int unsigned reads_checked;
  int unsigned stores_done;
  int unsigned mem_writes_seen;

  function automatic void touch(line_addr_t addr);
    version_t v;
    if (versions.exists(addr)) return;
    v.data  = init_line(addr);
    v.start = 0;
    versions[addr].push_back(v);
  endfunction

  function automatic line_data_t latest(line_addr_t addr);
    touch(addr);
    return versions[addr][versions[addr].size()-1].data;
  endfunction

  function automatic void push_version(line_addr_t addr, line_data_t data);
    version_t v;
    touch(addr);
    v.data  = data;
    v.start = cycle;
    versions[addr].push_back(v);
    if (versions[addr].size() > VersionDepth) void'(versions[addr].pop_front());
  endfunction

  // Replace the history of a line by what memory holds
  function automatic void rebase(line_addr_t addr, line_data_t data);
    version_t v;
    v.data  = data;
    v.start = cycle;
    versions[addr].delete();
    versions[addr].push_back(v);
  endfunction

  function automatic cache_state_e state_of(int unsigned core, line_addr_t addr);
    if (core_state[core].exists(addr)) return core_state[core][addr];
    return StateI;
  endfunction

  // Record a core's new state and check one writer or many readers
  function automatic void core_set(int unsigned core, line_addr_t addr, cache_state_e state);
    if (state == StateI) core_state[core].delete(addr);
    else core_state[core][addr] = state;
    if (state == StateI) return;
    for (int unsigned other = 0; other < NumCores; other++) begin
      cache_state_e os;
      if (other == core) continue;
      os = state_of(other, addr);
      check_count++;
      if ((state inside {StateE, StateM} && os != StateI) ||
          (state == StateS && os inside {StateE, StateM})) begin
        tb_error($sformatf(
                 "line %h: core %0d enters %s while core %0d holds %s",
                 addr,
                 core,
                 state_name(
                     state
                 ),
                 other,
                 state_name(
                     os
                 )
                 ));
      end
    end
  endfunction

  // Check that a line read between t_issue and now carries a value the line held then
  function automatic bit read_matches(line_addr_t addr, line_data_t data, longint unsigned t_issue);
    int n;
    touch(addr);
    n = versions[addr].size();
    for (int i = n - 1; i >= 0; i--) begin
      if (i < n - 1 && versions[addr][i+1].start < t_issue) break;
      if (versions[addr][i].data == data) return 1;
    end
    return 0;
  endfunction

  // Check read data delivered to an agent
  function automatic void check_read(int unsigned agent, req_op_e op, line_addr_t addr,
                                     line_data_t data, cache_state_e state, bit poison,
                                     longint unsigned t_issue);
    reads_checked++;
    if (poison) begin
      tb_check(data == '0, $sformatf(
               "agent %0d %s %h: poisoned data is not zero", agent, op_name(op), addr));
      tb_check(
          state == StateI, $sformatf(
          "agent %0d %s %h: poison granted state %s", agent, op_name(op), addr, state_name(state)));
      tb_check(poison_allowed.exists(addr) || poison_required.exists(addr), $sformatf(
               "agent %0d %s %h: unexpected poison", agent, op_name(op), addr));
      return;
    end
    tb_check(!poison_required.exists(addr), $sformatf(
             "agent %0d %s %h: data returned where poison is required", agent, op_name(op), addr));
    if (!read_matches(addr, data, t_issue)) begin
      tb_error(
          $sformatf(
          "agent %0d %s %h: stale or wrong data (issued at %0d)", agent, op_name(op), addr, t_issue
          ));
      $display("  seen     %h", data);
      $display("  expected %h", latest(addr));
    end else check_count++;
  endfunction

  // Check the data a core holds with write permission
  function automatic void check_owned(int unsigned core, line_addr_t addr, line_data_t data,
                                      string what);
    if (data != latest(addr)) begin
      tb_error($sformatf("core %0d line %h: %s holds data that is not the latest", core, addr, what
               ));
      $display("  seen     %h", data);
      $display("  expected %h", latest(addr));
    end else check_count++;
  endfunction

  // Check a shared copy unless a write to the line is in flight
  function automatic void check_shared(int unsigned core, line_addr_t addr, line_data_t data);
    if (invalidating.exists(addr) && invalidating[addr] != 0) return;
    if (data != latest(addr))
      tb_error($sformatf("core %0d line %h: stale shared copy", core, addr));
    else check_count++;
  endfunction

  // A core writes a line it holds in E or M
  function automatic void core_store(int unsigned core, line_addr_t addr, line_data_t old_data,
                                     line_data_t new_data);
    cache_state_e s = state_of(core, addr);
    tb_check(s inside {StateE, StateM}, $sformatf(
             "core %0d stores to %h in state %s", core, addr, state_name(s)));
    check_owned(core, addr, old_data, "a store");
    push_version(addr, new_data);
    stores_done++;
  endfunction

  function automatic void inval_begin(line_addr_t addr);
    if (!invalidating.exists(addr)) invalidating[addr] = 0;
    invalidating[addr]++;
  endfunction

  function automatic void inval_end(line_addr_t addr);
    if (invalidating.exists(addr) && invalidating[addr] != 0) invalidating[addr]--;
  endfunction

  function automatic void wu_issue(int unsigned agent, txn_id_t txn, line_addr_t addr,
                                   byte_mask_t mask, line_data_t data);
    write_unique_t w;
    w.agent = agent;
    w.txn = txn;
    w.mask = mask;
    w.data = data;
    w.committed = 0;
    w.bresp_seen = 0;
    touch(addr);
    write_uniques[addr].push_back(w);
    inval_begin(addr);
  endfunction

  // Close a WriteUnique at its Comp
  function automatic void wu_done(int unsigned agent, txn_id_t txn, line_addr_t addr, bit err);
    int idx = -1;
    if (write_uniques.exists(addr)) begin
      for (int i = 0; i < write_uniques[addr].size(); i++) begin
        if (write_uniques[addr][i].agent == agent && write_uniques[addr][i].txn == txn) idx = i;
      end
    end
    if (idx < 0) begin
      tb_error($sformatf("agent %0d WriteUnique %h: Comp for an unknown write", agent, addr));
      return;
    end
    tb_debug($sformatf(
             "reference: WriteUnique of agent %0d txn %0d to %h completed", agent, txn, addr));
    if (!err) begin
      tb_check(write_uniques[addr][idx].committed, $sformatf(
               "agent %0d WriteUnique %h: Comp before its memory write", agent, addr));
      tb_check(write_uniques[addr][idx].bresp_seen, $sformatf(
               "agent %0d WriteUnique %h: Comp before the write response", agent, addr));
    end else begin
      tb_check(poison_allowed.exists(addr), $sformatf(
               "agent %0d WriteUnique %h: unexpected error Comp", agent, addr));
    end
    write_uniques[addr].delete(idx);
    inval_end(addr);
  endfunction

  // A write reached memory: a WriteUnique merge or the current value
  function automatic void mem_write(line_addr_t addr, line_data_t data);
    line_data_t base = latest(addr);
    mem_writes_seen++;
    if (write_uniques.exists(addr)) begin
      for (int i = 0; i < write_uniques[addr].size(); i++) begin
        if (!write_uniques[addr][i].committed && merge_line(
                base, write_uniques[addr][i].mask, write_uniques[addr][i].data
            ) == data) begin
          write_uniques[addr][i].committed = 1;
          tb_debug($sformatf(
                   "reference: WriteUnique of agent %0d txn %0d to %h reached memory",
                   write_uniques[addr][i].agent,
                   write_uniques[addr][i].txn,
                   addr
                   ));
          if (data != base) push_version(addr, data);
          poison_required.delete(addr);
          check_count++;
          return;
        end
      end
    end
    if (data == base) begin
      check_count++;
      return;
    end
    tb_error($sformatf("memory write of line %h with data the line never held", addr));
    $display("  written  %h", data);
    $display("  latest   %h", base);
  endfunction

  function automatic void mem_bresp(line_addr_t addr);
    if (!write_uniques.exists(addr)) return;
    for (int i = 0; i < write_uniques[addr].size(); i++) begin
      if (write_uniques[addr][i].committed) write_uniques[addr][i].bresp_seen = 1;
    end
  endfunction

  // Add an error the block must record
  function automatic void expect_record(err_class_e cls, line_addr_t addr, keyid_t keyid,
                                        port_idx_t port, bit check_id = 1);
    tb_record_t r;
    foreach (records[i]) begin
      if (records[i].cls == cls && records[i].addr == addr) begin
        records[i].count++;
        return;
      end
    end
    if (records.size() >= NumErrRecords) begin
      record_overflow++;
      return;
    end
    r.cls = cls;
    r.addr = addr;
    r.keyid = keyid;
    r.port = port;
    r.count = 1;
    r.check_id = check_id;
    records.push_back(r);
  endfunction

  function automatic void clear_record(err_class_e cls, line_addr_t addr);
    foreach (records[i]) begin
      if (records[i].cls == cls && records[i].addr == addr) begin
        records.delete(i);
        return;
      end
    end
  endfunction

  // Forget every agent's state after a reset of the block and its agents
  function automatic void reset_model();
    for (int unsigned c = 0; c < NumCores; c++) core_state[c].delete();
    invalidating.delete();
    write_uniques.delete();
    poison_allowed.delete();
    poison_required.delete();
    records.delete();
    record_overflow = 0;
  endfunction

endpackage
