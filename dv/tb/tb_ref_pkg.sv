// Transaction-level reference model

package tb_ref_pkg;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  // Every value a line has held, oldest first, with the key ID that wrote it
  typedef struct {
    line_data_t      data;
    longint unsigned start;
    keyid_t          keyid;
    bit              key_known;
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

  // Lines whose forward may meet its snoop timeout between the two beats, so that a read of them
  // can get beat 0 with data and a poisoned beat 1
  bit split_poison_allowed[line_addr_t];

  // Lines whose memory data is not valid, after a data write that failed twice on AXI or a
  // re-encryption that could not rewrite them. A partial WriteUnique merges over bytes that
  // the model cannot give, so only its masked bytes are compared, and the line stays poisoned.
  bit merge_unknown[line_addr_t];

  // Fenced cores: their copies no longer count, and they may be answered with poison or err
  bit core_fenced[NumCores];

  // Lines whose valid filter entry holds the poison flag, as a test set them up. A set that
  // holds one had it when it was last written, so its poison flag is set.
  bit sf_poisoned[line_addr_t];

  // Expected error records and overflow count
  tb_record_t records[$];
  int unsigned record_overflow;

  // Statistics
  int unsigned reads_checked;
  int unsigned stores_done;
  int unsigned mem_writes_seen;

  // What DRAM holds for a written line of an encrypted region
  typedef struct {
    keyid_t          keyid;
    minor_t          minor;
    cry_ctr_t        ctr;
    line_data_t      plain;
    line_data_t      cipher;
    mac_t            mac;
    longint unsigned t;
  } mp_line_t;

  // One encryption seen by the engine model
  typedef struct {
    keyid_t     keyid;
    cry_ctr_t   ctr;
    line_data_t plain;
    line_data_t cipher;
    mac_t       mac;
  } enc_rec_t;

  localparam int unsigned EncLogDepth = 16;

  // Region modes, locks and epochs as software set them
  region_mode_e mp_mode[NumRegions];
  bit mp_initializing[NumRegions];
  bit mp_locked[NumRegions];
  epoch_t mp_epoch[NumRegions];
  bit mp_crypto_expected;

  // Keys, metadata placement and each agent's key ID
  cipher_key_t mp_keys[NumKeyIds];
  bit mp_key_valid[NumKeyIds];
  axi_addr_t md_base = MdBaseReset;
  keyid_t tree_keyid;
  keyid_t agent_key[NumAgents];
  bit agent_key_known[NumAgents];

  // DRAM state of encrypted lines, and recent encryptions by engine address
  mp_line_t mp_lines[line_addr_t];
  enc_rec_t enc_log[axi_addr_t][$];
  int unsigned md_writes_seen;
  int unsigned enc_writes_seen;

  // MAC-only operations by address, and the counters under which each leaf counter line and
  // node has been written to DRAM since the last reset
  typedef struct {
    keyid_t     keyid;
    cry_ctr_t   ctr;
    line_data_t data;
    mac_t       mac;
  } mac_rec_t;

  mac_rec_t mac_log[axi_addr_t][$];
  bit md_written[axi_addr_t][cry_ctr_t];
  int unsigned cross_reads_checked;

  // Every key ID, address and counter triple encrypted since the last reset
  typedef logic [KeyIdW+AxiAddrW+CryptoCtrW-1:0] triple_t;
  bit enc_triples[triple_t];
  int unsigned triples_checked;

  // Page re-encryption: the major counter of each page, the page whose lines are being
  // re-encrypted, and the lines that the sequence has written so far. A line whose data MAC
  // fails may be written with any plaintext, and a line whose AXI access fails twice is not
  // written at all; a test names both kinds before the sequence.
  major_t mp_major[page_addr_t];
  bit reenc_busy[page_addr_t];
  bit reenc_written[line_addr_t];
  bit reenc_mac_fail[line_addr_t];
  bit reenc_not_written[line_addr_t];
  bit reenc_left_out[line_addr_t];
  int unsigned reenc_pages_done;
  int unsigned reenc_lines_written;

  // Overflowing write of the last re-encryption, and when its write response came back
  line_addr_t reenc_last_line;
  bit reenc_bresp_armed;
  longint unsigned reenc_write_t;
  longint unsigned reenc_bresp_t;
  longint unsigned reenc_line_t;

  function automatic bit mp_encrypted(line_addr_t addr);
    return mp_mode[line_region(addr)] inside {ModeEncrypt, ModeIntegrity};
  endfunction

  function automatic bit mp_integrity(line_addr_t addr);
    return mp_mode[line_region(addr)] == ModeIntegrity;
  endfunction

  // A line of an encrypted region reads as zeros until its first write
  function automatic void touch(line_addr_t addr);
    version_t v;
    if (versions.exists(addr)) return;
    v.data = mp_encrypted(addr) ? '0 : init_line(addr);
    v.start = 0;
    v.keyid = '0;
    v.key_known = 0;
    versions[addr].push_back(v);
  endfunction

  function automatic version_t latest_version(line_addr_t addr);
    touch(addr);
    return versions[addr][versions[addr].size()-1];
  endfunction

  function automatic line_data_t latest(line_addr_t addr);
    touch(addr);
    return versions[addr][versions[addr].size()-1].data;
  endfunction

  function automatic void push_version(line_addr_t addr, line_data_t data, keyid_t keyid = '0,
                                       bit key_known = 0);
    version_t v;
    touch(addr);
    v.data = data;
    v.start = cycle;
    v.keyid = keyid;
    v.key_known = key_known;
    versions[addr].push_back(v);
    if (versions[addr].size() > VersionDepth) void'(versions[addr].pop_front());
  endfunction

  // Replace the history of a line by what memory holds
  function automatic void rebase(line_addr_t addr, line_data_t data);
    version_t v;
    v.data = data;
    v.start = cycle;
    v.keyid = '0;
    v.key_known = 0;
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
      if (other == core || core_fenced[other]) continue;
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

  // Engine address of a data line
  function automatic axi_addr_t mp_data_addr(line_addr_t addr);
    return line_axi_addr(addr);
  endfunction

  function automatic major_t mp_page_major(page_addr_t page);
    return mp_major.exists(page) ? mp_major[page] : '0;
  endfunction

  // Counter of a line's next write, below the overflow
  function automatic cry_ctr_t mp_next_ctr(line_addr_t addr);
    minor_t minor = mp_lines.exists(addr) ? mp_lines[addr].minor : '0;
    return data_ctr(
        mp_epoch[line_region(addr)], mp_page_major(line_page(addr)), minor + minor_t'(1)
    );
  endfunction

  // Counter of every line that a re-encryption of the line's page writes
  function automatic cry_ctr_t mp_reenc_ctr(line_addr_t addr);
    return data_ctr(mp_epoch[line_region(addr)], mp_page_major(line_page(addr)) + major_t'(1),
                    minor_t'(1));
  endfunction

  function automatic minor_t mp_minor(line_addr_t addr);
    return mp_lines.exists(addr) ? mp_lines[addr].minor : '0;
  endfunction

  // What a key ID reads from DRAM for a line that another key ID wrote
  function automatic line_data_t mp_cross_data(line_addr_t addr, keyid_t keyid);
    mp_line_t m = mp_lines[addr];
    return m.cipher ^ cipher_keystream(mp_keys[keyid], mp_data_addr(addr), m.ctr);
  endfunction

  // The line's value in DRAM was written under another key ID than the reader's
  function automatic bit mp_cross(line_addr_t addr, keyid_t keyid);
    version_t v;
    if (!mp_encrypted(addr) || !mp_lines.exists(addr) || mp_lines[addr].keyid == keyid) return 0;
    v = latest_version(addr);
    return !v.key_known || v.keyid != keyid;
  endfunction

  // Value a key ID sees: the latest value, or DRAM read under its own key
  function automatic line_data_t mp_view(line_addr_t addr, keyid_t keyid, bit known);
    version_t v = latest_version(addr);
    if (known && mp_cross(addr, keyid)) return mp_cross_data(addr, keyid);
    return v.data;
  endfunction

  // Another core caches the line under a different key ID
  function automatic bit mp_other_owner(int unsigned agent, line_addr_t addr, keyid_t keyid);
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (c == agent || !agent_key_known[c]) continue;
      if (core_state[c].exists(addr) && agent_key[c] != keyid) return 1;
    end
    return 0;
  endfunction

  // Why memory protection must poison a read by this agent, or an empty string
  function automatic string mp_poison_reason(int unsigned agent, line_addr_t addr);
    region_t r = line_region(addr);
    keyid_t  k = agent_key[agent];
    if (mp_initializing[r]) return "region initializing";
    if (mp_locked[r]) return "region locked";
    if (!mp_encrypted(addr)) return "";
    if (!agent_key_known[agent]) return "";
    if (mp_other_owner(agent, addr, k)) return "line cached under another key ID";
    if (mp_integrity(addr) && mp_cross(addr, k)) return "data MAC of another key ID";
    return "";
  endfunction

  function automatic void log_mac(keyid_t keyid, axi_addr_t addr, cry_ctr_t ctr, line_data_t data,
                                  mac_t mac);
    mac_rec_t m;
    m.keyid = keyid;
    m.ctr   = ctr;
    m.data  = data;
    m.mac   = mac;
    mac_log[addr].push_back(m);
    if (mac_log[addr].size() > EncLogDepth) void'(mac_log[addr].pop_front());
  endfunction

  // AXI addresses below the metadata are data lines
  function automatic bit data_line(axi_addr_t a, output line_addr_t line);
    line = a[PhysAddrW-1:LineOffsetW];
    return a < md_base;
  endfunction

  // A leaf counter line, key ID line or node reaches DRAM: it was MACed under TREE_KEYID, and a
  // leaf counter line or node never twice under one counter
  function automatic void md_write(axi_addr_t a, line_data_t data);
    longint unsigned line = (longint'(a) - longint'(md_base)) >> LineOffsetW;
    bit is_leaf = line >= longint'(MdLeafBase) && line < longint'(MdLmacBase);
    bit is_kid = line >= longint'(MdKidBase) && line < longint'(MdNodeBase[1]);
    bit is_node = line >= longint'(MdNodeBase[1]) && line < longint'(MdEnd);
    string kind = is_leaf ? "leaf counter line" : (is_kid ? "key ID line" : "node");
    line_data_t body = data;
    mac_rec_t m;
    bit found = 0;
    md_writes_seen++;
    if (!(is_leaf || is_kid || is_node)) return;
    if (!is_leaf) body[LineW-1-:MacW] = '0;
    if (mac_log.exists(a)) begin
      for (int i = mac_log[a].size() - 1; i >= 0; i--) begin
        if (mac_log[a][i].data == body && (is_leaf || mac_log[a][i].mac == line_mac(data))) begin
          m = mac_log[a][i];
          found = 1;
          break;
        end
      end
    end
    if (!found) begin
      tb_error($sformatf("%s %h written to DRAM without a MAC operation over its contents", kind, a
               ));
      return;
    end
    tb_check(m.keyid == tree_keyid, $sformatf(
             "%s %h MACed under key ID %0d, TREE_KEYID is %0d", kind, a, m.keyid, tree_keyid));
    if (is_kid) return;
    if (md_written.exists(a) && md_written[a].exists(m.ctr))
      tb_error($sformatf("%s %h written to DRAM twice with a MAC under counter %h", kind, a, m.ctr
               ));
    else check_count++;
    md_written[a][m.ctr] = 1;
  endfunction

  // Engine model: remember recent encryptions of each address
  function automatic void log_encryption(keyid_t keyid, axi_addr_t addr, cry_ctr_t ctr,
                                         line_data_t plain, line_data_t cipher, mac_t mac);
    enc_rec_t e;
    triple_t  t = {keyid, addr, ctr};
    if (enc_triples.exists(t))
      tb_error($sformatf(
               "reference: key ID %0d address %h counter %h encrypted twice since the reset",
               keyid,
               addr,
               ctr
               ));
    else check_count++;
    enc_triples[t] = 1;
    triples_checked++;
    e.keyid = keyid;
    e.ctr = ctr;
    e.plain = plain;
    e.cipher = cipher;
    e.mac = mac;
    enc_log[addr].push_back(e);
    if (enc_log[addr].size() > EncLogDepth) void'(enc_log[addr].pop_front());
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

  // The same for the first beat of a line alone
  function automatic bit beat0_matches(line_addr_t addr, beat_t data, longint unsigned t_issue);
    int n;
    touch(addr);
    n = versions[addr].size();
    for (int i = n - 1; i >= 0; i--) begin
      if (i < n - 1 && versions[addr][i+1].start < t_issue) break;
      if (versions[addr][i].data[0+:BeatW] == data) return 1;
    end
    return 0;
  endfunction

  // Lines left out of a re-encryption whose own write has not reached memory, outside locked
  // regions; each is reported
  function automatic int unsigned reenc_left_out_open();
    int unsigned n = 0;
    foreach (reenc_left_out[addr]) begin
      if (mp_locked[line_region(addr)]) continue;
      tb_error($sformatf(
               "line %h was left out of a re-encryption and its own write never came", addr));
      n++;
    end
    return n;
  endfunction

  function automatic bit fenced_agent(int unsigned agent);
    return agent < NumCores && core_fenced[agent];
  endfunction

  // The recovery clear that reads an uncorrectable entry of a set locks every region when a core
  // is fenced or the set's poison flag is set. A lost mark keeps the flag until the clear, so
  // the flag at the fault is the flag at the clear.
  function automatic bit clear_locks_all(sf_set_t set);
    foreach (core_fenced[c]) if (core_fenced[c]) return 1;
    foreach (sf_poisoned[addr]) if (line_set(addr) == set) return 1;
    return 0;
  endfunction

  function automatic void lock_all_regions();
    foreach (mp_locked[r]) mp_locked[r] = 1;
  endfunction

  // Check read data delivered to an agent
  function automatic void check_read(int unsigned agent, req_op_e op, line_addr_t addr,
                                     line_data_t data, cache_state_e state, bit poison,
                                     longint unsigned t_issue);
    string  mp_reason = mp_poison_reason(agent, addr);
    keyid_t keyid = agent_key[agent];
    reads_checked++;
    tb_check(!reenc_left_out.exists(addr) || poison, $sformatf(
             "agent %0d %s %h: read before the write that replaces the line left out of its re-encryption",
             agent,
             op_name(
                 op
             ),
             addr
             ));
    if (poison && split_poison_allowed.exists(addr) && data[0+:BeatW] != '0) begin
      tb_check(data[BeatW+:BeatW] == '0, $sformatf(
               "agent %0d %s %h: poisoned beat 1 is not zero", agent, op_name(op), addr));
      tb_check(beat0_matches(addr, data[0+:BeatW], t_issue), $sformatf(
               "agent %0d %s %h: beat 0 before a poisoned beat 1 is stale or wrong",
               agent,
               op_name(
                   op
               ),
               addr
               ));
      return;
    end
    if (poison) begin
      tb_check(data == '0, $sformatf(
               "agent %0d %s %h: poisoned data is not zero", agent, op_name(op), addr));
      tb_check(
          state == StateI, $sformatf(
          "agent %0d %s %h: poison granted state %s", agent, op_name(op), addr, state_name(state)));
      tb_check(poison_allowed.exists(addr) || poison_required.exists(addr
               ) || mp_reason != "" || fenced_agent(agent), $sformatf(
               "agent %0d %s %h: unexpected poison", agent, op_name(op), addr));
      return;
    end
    tb_check(!poison_required.exists(addr), $sformatf(
             "agent %0d %s %h: data returned where poison is required", agent, op_name(op), addr));
    if (mp_reason != "") begin
      tb_error($sformatf(
               "agent %0d %s %h: data returned where poison is required (%s)",
               agent,
               op_name(
                   op
               ),
               addr,
               mp_reason
               ));
      return;
    end

    // A key ID reads another key ID's line of an encrypt-only region through its own key
    if (agent_key_known[agent] && mp_cross(addr, keyid)) begin
      cross_reads_checked++;
      if (data != mp_cross_data(addr, keyid)) begin
        tb_error($sformatf(
                 "agent %0d %s %h: key ID %0d read of key ID %0d's line is not its decryption",
                 agent,
                 op_name(
                     op
                 ),
                 addr,
                 keyid,
                 mp_lines[addr].keyid
                 ));
        $display("  seen     %h", data);
        $display("  expected %h", mp_cross_data(addr, keyid));
      end else check_count++;
      return;
    end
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
    line_data_t expected = mp_view(addr, agent_key[core], agent_key_known[core]);
    if (data != expected) begin
      tb_error($sformatf("core %0d line %h: %s holds data that is not the latest", core, addr, what
               ));
      $display("  seen     %h", data);
      $display("  expected %h", expected);
    end else check_count++;
  endfunction

  // Check a shared copy unless a write to the line is in flight
  function automatic void check_shared(int unsigned core, line_addr_t addr, line_data_t data);
    if (invalidating.exists(addr) && invalidating[addr] != 0) return;
    if (data != mp_view(addr, agent_key[core], agent_key_known[core]))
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
    push_version(addr, new_data, agent_key[core], agent_key_known[core]);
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
      tb_check(poison_allowed.exists(addr) || fenced_agent(agent), $sformatf(
               "agent %0d WriteUnique %h: unexpected error Comp", agent, addr));
    end
    write_uniques[addr].delete(idx);
    inval_end(addr);
  endfunction

  // A write reached memory: a WriteUnique merge or the current value. For an encrypted line
  // the plaintext is compared, and the key ID must be the one that wrote the value.
  function automatic void mem_write_as(line_addr_t addr, line_data_t data, keyid_t keyid,
                                       bit encrypted);
    version_t   v = latest_version(addr);
    line_data_t base = encrypted ? mp_view(addr, keyid, 1) : v.data;
    mem_writes_seen++;
    if (write_uniques.exists(addr)) begin
      for (int i = 0; i < write_uniques[addr].size(); i++) begin
        int unsigned agent = write_uniques[addr][i].agent;
        line_data_t  wbase = base;
        if (encrypted && agent_key_known[agent]) wbase = mp_view(addr, agent_key[agent], 1);
        if (merge_unknown.exists(addr)) wbase = data;
        if (!write_uniques[addr][i].committed && merge_line(
                wbase, write_uniques[addr][i].mask, write_uniques[addr][i].data
            ) == data) begin
          write_uniques[addr][i].committed = 1;
          tb_debug($sformatf(
                   "reference: WriteUnique of agent %0d txn %0d to %h reached memory",
                   agent,
                   write_uniques[addr][i].txn,
                   addr
                   ));
          if (encrypted && agent_key_known[agent])
            tb_check(keyid == agent_key[agent], $sformatf(
                     "line %h: WriteUnique of key ID %0d encrypted under key ID %0d",
                     addr,
                     agent_key[agent],
                     keyid
                     ));
          if (data != v.data || (encrypted && (!v.key_known || v.keyid != keyid)))
            push_version(addr, data, agent_key[agent], agent_key_known[agent]);
          if (!merge_unknown.exists(addr) || write_uniques[addr][i].mask == '1) begin
            poison_required.delete(addr);
            merge_unknown.delete(addr);
          end
          check_count++;
          return;
        end
      end
    end
    if (data == base) begin
      if (encrypted && v.key_known)
        tb_check(keyid == v.keyid, $sformatf(
                 "line %h: written under key ID %0d, but key ID %0d wrote its value",
                 addr,
                 keyid,
                 v.keyid
                 ));
      check_count++;
      return;
    end
    tb_error($sformatf("memory write of line %h with data the line never held", addr));
    $display("  written  %h", data);
    $display("  latest   %h", base);
  endfunction

  function automatic void mem_write(line_addr_t addr, line_data_t data);
    mem_write_as(addr, data, '0, 0);
  endfunction

  // A data write of the line failed twice on AXI. Memory keeps the older line, so the line
  // reads as poison, and in an encrypted region the write has taken its increment, which the
  // engine saw as an encryption under the line's next counter.
  function automatic void write_failed(line_addr_t addr);
    axi_addr_t a = mp_data_addr(addr);
    cry_ctr_t ctr;
    bit found = 0;
    poison_required[addr] = 1;
    merge_unknown[addr]   = 1;
    if (!mp_encrypted(addr)) return;
    ctr = mp_next_ctr(addr);
    if (enc_log.exists(a)) begin
      for (int i = enc_log[a].size() - 1; i >= 0; i--) begin
        if (enc_log[a][i].ctr != ctr) continue;
        if (!mp_lines.exists(addr)) begin
          mp_line_t m;
          m.keyid = enc_log[a][i].keyid;
          m.plain = enc_log[a][i].plain;
          m.cipher = enc_log[a][i].cipher;
          m.mac = enc_log[a][i].mac;
          m.minor = '0;
          m.t = cycle;
          mp_lines[addr] = m;
        end
        mp_lines[addr].minor++;
        mp_lines[addr].ctr = ctr;
        found = 1;
        break;
      end
    end
    tb_check(found, $sformatf(
             "line %h: the failed write has no encryption under counter %h", addr, ctr));
  endfunction

  // Another line of the page is at minor 127
  function automatic bit reenc_other_at_max(line_addr_t addr);
    page_addr_t page = line_page(addr);
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l = {page, page_line_t'(i)};
      if (l != addr && mp_lines.exists(l) && mp_lines[l].minor == MinorMax) return 1;
    end
    return 0;
  endfunction

  // The sequence writes a line of the page under re-encryption: same key ID and plaintext as
  // DRAM held, new counter (major + 1, 1)
  function automatic void reenc_line_write(line_addr_t addr, line_data_t data, enc_rec_t e);
    axi_addr_t  a = mp_data_addr(addr);
    page_addr_t page = line_page(addr);
    mp_line_t   m = mp_lines[addr];
    tb_check(reenc_other_at_max(addr), $sformatf(
             "line %h re-encrypted, but no other line of page %h is at minor 127", addr, page));
    tb_check(!reenc_written.exists(addr), $sformatf("line %h re-encrypted twice", addr));
    tb_check(!reenc_not_written.exists(addr), $sformatf(
             "line %h re-encrypted although its AXI access was to fail twice", addr));
    tb_check(
        e.keyid == m.keyid, $sformatf(
        "line %h re-encrypted under key ID %0d, its writer's key ID is %0d", addr, e.keyid, m.keyid
        ));
    if (!reenc_mac_fail.exists(addr))
      tb_check(e.plain == m.plain, $sformatf(
               "line %h re-encrypted with a plaintext that DRAM did not hold", addr));
    reenc_busy[page] = 1;
    reenc_written[addr] = 1;
    reenc_lines_written++;
    reenc_line_t = cycle;
    mem_writes_seen++;
    m.ctr = e.ctr;
    m.plain = e.plain;
    m.cipher = e.plain ^ cipher_keystream(mp_keys[e.keyid], a, e.ctr);
    m.mac = cipher_tag(mp_keys[e.keyid], a, e.ctr, m.cipher);
    m.t = cycle;
    tb_check(m.cipher == data, $sformatf(
             "line %h: re-encrypted DRAM holds %h..., the model's encryption gives %h...",
             addr,
             data[63:0],
             m.cipher[63:0]
             ));
    mp_lines[addr] = m;
    tb_debug($sformatf("reference: line %h re-encrypted with counter %h", addr, e.ctr));
  endfunction

  // The overflowing write reached memory: every other line of the page whose minor was not 0
  // must have been re-encrypted, and the leaf now holds major + 1 with those minors at 1. A line
  // whose own write waits behind the overflowing write may be left out, and that write must then
  // replace it with (major + 1, 2) before the line is read.
  function automatic void reenc_finish(page_addr_t page, line_addr_t overflow_line);
    int unsigned lines = 0;
    int unsigned left_out = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l = {page, page_line_t'(i)};
      if (l == overflow_line || !mp_lines.exists(l) || mp_lines[l].minor == '0) continue;
      lines++;
      if (!reenc_written.exists(l) && !reenc_not_written.exists(l)) begin
        reenc_left_out[l] = 1;
        left_out++;
        tb_info($sformatf("reference: line %h left out of the re-encryption of page %h", l, page));
      end
      mp_lines[l].minor = minor_t'(1);
      reenc_written.delete(l);
      reenc_not_written.delete(l);
      reenc_mac_fail.delete(l);
    end
    mp_major[page] = mp_page_major(page) + major_t'(1);
    reenc_busy.delete(page);
    reenc_pages_done++;
    reenc_last_line = overflow_line;
    reenc_bresp_armed = 1;
    reenc_write_t = cycle;
    tb_info($sformatf(
            "reference: page %h re-encrypted (%0d other lines, %0d left out), major counter now %0d",
            page,
            lines,
            left_out,
            mp_major[page]
            ));
  endfunction

  // A data write of an encrypted region: find the encryption behind it, check its counter
  // and plaintext, and record what DRAM now holds. A write of a line at minor 127 ends a
  // re-encryption of its page.
  function automatic void mp_data_write(line_addr_t addr, line_data_t data);
    axi_addr_t a = mp_data_addr(addr);
    region_t r = line_region(addr);
    page_addr_t page = line_page(addr);
    minor_t minor = mp_minor(addr);
    bit overflow = minor == MinorMax;
    cry_ctr_t reenc_ctr = mp_reenc_ctr(addr);
    cry_ctr_t expected_ctr = overflow ? reenc_ctr : mp_next_ctr(addr);
    enc_rec_t e;
    mp_line_t m;
    bit found = 0;
    enc_writes_seen++;
    if (mp_locked[r]) tb_error($sformatf("data write of line %h in locked region %0d", addr, r));
    if (enc_log.exists(a)) begin
      for (int i = enc_log[a].size() - 1; i >= 0; i--) begin
        if (enc_log[a][i].cipher == data) begin
          e = enc_log[a][i];
          found = 1;
          break;
        end
      end
    end
    if (!found) begin
      tb_error(
          $sformatf(
          "encrypted line %h written with data that no encryption of its address produced", addr));
      if (data == latest(addr)) $display("  the write holds the plaintext");
      return;
    end

    // Re-encryption of a written line. A second line at minor 127 is re-encrypted like any other,
    // and told from the overflowing write by its unchanged plaintext and key ID.
    if (minor != '0 && e.ctr == reenc_ctr && (!overflow || (e.plain == mp_lines[addr].plain &&
                                                            e.keyid == mp_lines[addr].keyid &&
                                                            reenc_other_at_max(
            addr
        )))) begin
      reenc_line_write(addr, data, e);
      return;
    end
    if (reenc_busy.exists(page) && !overflow)
      tb_error($sformatf(
               "line %h written with counter %h while its page is re-encrypted", addr, e.ctr));
    tb_check(e.ctr == expected_ctr, $sformatf(
             "line %h written with counter %h, expected %h (epoch %0d, major %0d, minor %0d)",
             addr,
             e.ctr,
             expected_ctr,
             mp_epoch[r],
             expected_ctr[MinorW+:MajorW],
             expected_ctr[MinorW-1:0]
             ));
    if (overflow) reenc_finish(page, addr);
    reenc_left_out.delete(addr);
    mem_write_as(addr, e.plain, e.keyid, 1);
    m.keyid = e.keyid;
    m.minor = overflow ? minor_t'(1) : minor + minor_t'(1);
    m.ctr = expected_ctr;
    m.plain = e.plain;
    m.cipher = e.plain ^ cipher_keystream(mp_keys[e.keyid], a, expected_ctr);
    m.mac = cipher_tag(mp_keys[e.keyid], a, expected_ctr, m.cipher);
    m.t = cycle;
    tb_check(m.cipher == data, $sformatf(
             "line %h: DRAM holds %h..., the model's encryption gives %h...",
             addr,
             data[63:0],
             m.cipher[63:0]
             ));
    mp_lines[addr] = m;
  endfunction

  // Every write the memory accepted, by AXI address
  function automatic void mem_write_axi(axi_addr_t a, line_data_t data);
    longint unsigned md_lo = longint'(md_base);
    longint unsigned md_hi = md_lo + (longint'(MdEnd) << LineOffsetW);
    line_addr_t addr;
    if (longint'(a) >= md_lo && longint'(a) < md_hi) begin
      md_write(a, data);
      return;
    end
    if (a[AxiAddrW-1:PhysAddrW] != '0) begin
      tb_error($sformatf("memory write at %h, outside data lines and metadata", a));
      return;
    end
    addr = a[PhysAddrW-1:LineOffsetW];
    if (mp_encrypted(addr)) begin
      mp_data_write(addr, data);
      return;
    end
    if (mp_locked[line_region(addr)])
      tb_error($sformatf("data write of line %h in locked region %0d", addr, line_region(addr)));
    mem_write(addr, data);
  endfunction

  function automatic void mem_bresp(line_addr_t addr);
    if (reenc_bresp_armed && addr == reenc_last_line) begin
      reenc_bresp_t = cycle;
      reenc_bresp_armed = 0;
    end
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
    r.count_at_least = 0;
    records.push_back(r);
  endfunction

  // A record whose count may be higher, because requests that meet on one failing
  // metadata line can each report it
  function automatic void expect_record_at_least(err_class_e cls, line_addr_t addr, keyid_t keyid,
                                                 port_idx_t port);
    expect_record(cls, addr, keyid, port);
    foreach (records[i])
    if (records[i].cls == cls && records[i].addr == addr) records[i].count_at_least = 1;
  endfunction

  function automatic void clear_record(err_class_e cls, line_addr_t addr);
    foreach (records[i]) begin
      if (records[i].cls == cls && records[i].addr == addr) begin
        records.delete(i);
        return;
      end
    end
  endfunction

  // Forget the counters and re-encryption state of a region's pages
  function automatic void reenc_forget_region(region_t r);
    page_addr_t pages[$];
    line_addr_t lines[$];
    foreach (mp_major[page]) if (page[PageAddrW-1-:RegionW] == r) pages.push_back(page);
    foreach (reenc_busy[page]) if (page[PageAddrW-1-:RegionW] == r) pages.push_back(page);
    foreach (pages[i]) begin
      mp_major.delete(pages[i]);
      reenc_busy.delete(pages[i]);
    end
    foreach (reenc_written[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (reenc_mac_fail[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (reenc_not_written[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (reenc_left_out[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (lines[i]) begin
      reenc_written.delete(lines[i]);
      reenc_mac_fail.delete(lines[i]);
      reenc_not_written.delete(lines[i]);
      reenc_left_out.delete(lines[i]);
    end
    if (reenc_bresp_armed && line_region(reenc_last_line) == r) reenc_bresp_armed = 0;
  endfunction

  // Region initialization finished: new mode and epoch, and every line of the region reads as
  // zeros (encrypted) or as DRAM holds it (plaintext, rebased by the caller)
  function automatic void mp_region_done(region_t r, region_mode_e mode);
    line_addr_t lines[$];
    mp_mode[r] = mode;
    mp_initializing[r] = 0;
    mp_locked[r] = 0;
    if (mp_epoch[r] != EpochMax) mp_epoch[r]++;
    foreach (mp_lines[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (lines[i]) mp_lines.delete(lines[i]);
    lines.delete();
    foreach (versions[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (lines[i]) versions.delete(lines[i]);
    lines.delete();
    foreach (sf_poisoned[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (lines[i]) sf_poisoned.delete(lines[i]);
    lines.delete();
    foreach (merge_unknown[addr]) if (line_region(addr) == r) lines.push_back(addr);
    foreach (lines[i]) merge_unknown.delete(lines[i]);
    reenc_forget_region(r);
  endfunction


  // Lines of a region that the model tracks
  function automatic void region_lines(region_t r, ref line_addr_t lines[$]);
    lines.delete();
    foreach (versions[addr]) if (line_region(addr) == r) lines.push_back(addr);
  endfunction

  // Forget every agent's state after a reset of the block and its agents
  function automatic void reset_model();
    for (int unsigned c = 0; c < NumCores; c++) core_state[c].delete();
    invalidating.delete();
    write_uniques.delete();
    poison_allowed.delete();
    split_poison_allowed.delete();
    poison_required.delete();
    merge_unknown.delete();
    foreach (core_fenced[c]) core_fenced[c] = 0;
    sf_poisoned.delete();
    records.delete();
    record_overflow = 0;
    for (int r = 0; r < NumRegions; r++) begin
      mp_mode[r] = ModePlain;
      mp_initializing[r] = 0;
      mp_locked[r] = 0;
      mp_epoch[r] = '0;
    end
    mp_lines.delete();
    md_written.delete();
    enc_triples.delete();
    mp_major.delete();
    reenc_busy.delete();
    reenc_written.delete();
    reenc_mac_fail.delete();
    reenc_not_written.delete();
    reenc_left_out.delete();
    reenc_bresp_armed = 0;
    mp_crypto_expected = 0;
    md_base = MdBaseReset;
    tree_keyid = '0;
  endfunction

endpackage
