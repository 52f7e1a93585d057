// Coherence decision table

`include "nhn_assert.svh"

module nhn_pipe_decide
  import nhn_pkg::*;
  import nhn_pipe_pkg::*;
(
    input  pipe_src_e    src_i,
    input  req_op_e      op_i,
    input  line_addr_t   addr_i,
    input  keyid_t       keyid_i,
    input  port_idx_t    port_i,
    input  byte_mask_t   mask_i,
    input  repair_info_t repair_i,
    input  repair_kind_e kind_i,
    // MAC mismatch check of the re-encryption sequencer, whether a tracker has marked its line or
    // will mark it, and whether its line's region is locked or initializing
    input  logic         check_i,
    input  logic         marked_i,
    input  logic         closed_i,
    // Way selection on the corrected set. The entry comes without its fenced cores, which
    // lost_i names.
    input  logic         hit_i,
    input  sf_way_t      hit_way_i,
    input  sf_entry_t    entry_i,
    input  core_mask_t   lost_i,
    input  logic         free_i,
    input  sf_way_t      free_way_i,
    input  logic         victim_i,
    input  sf_way_t      victim_way_i,
    input  victim_info_t victim_info_i,
    // Lockdown and ownership
    input  logic         locked_i,
    input  logic         mismatch_i,
    // Cores fenced, which no repair lists
    input  core_mask_t   fenced_i,
    // Region purge way, described by victim_info_i
    input  logic         purge_i,
    input  logic         purge_take_i,
    input  sf_way_t      purge_way_i,
    input  logic         purge_more_i,
    // Table line of the line that a repair of a filter way takes over, of which only the cores,
    // the Unique flag and the owner are used
    input  logic         take_table_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sf_entry_t    table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output decision_t    decision_o
);

  logic       from_core;
  logic       illegal;
  logic       reads_data;
  logic       full_mask;
  core_mask_t requester;
  core_mask_t holders;
  core_mask_t others;
  core_mask_t holder_mask;
  core_idx_t  holder;
  // The mask is rebuilt from the index, so that it names core 0 without holders
  /* verilator lint_off UNUSEDSIGNAL */
  core_mask_t holder_first;
  logic       holder_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       present;
  logic       poisoned;
  logic       unique_hit;
  logic       shared_hit;
  logic       self_unique;
  logic       other_unique;
  sf_entry_t  fresh_entry;
  sf_entry_t  dropped_entry;
  sf_entry_t  repair_entry;
  core_mask_t repair_cores;
  core_mask_t table_only;
  sf_entry_t  taken_entry;
  sf_entry_t  marked_entry;
  sf_entry_t  cleaned_entry;

  // Clear every action, keeping the hit way reported
  function automatic decision_t quiet(decision_t d, logic hit, sf_way_t hit_way);
    decision_t q;
    q              = d;
    q.snp_targets  = '0;
    q.fwd          = 1'b0;
    q.mem_read     = 1'b0;
    q.grant_state  = StateI;
    q.poison       = 1'b0;
    q.err          = 1'b0;
    q.way          = hit_way;
    q.way_valid    = hit;
    q.takes_way    = 1'b0;
    q.no_way       = 1'b0;
    q.need_victim  = 1'b0;
    q.victim       = '0;
    q.wr_valid     = 1'b0;
    q.lock_refused = 1'b0;
    return q;
  endfunction

  assign from_core = is_core_port(port_i);
  // A removal names its core in the repair, every other operation in its port
  always_comb begin
    if (src_i == OpRepair) begin
      requester = repair_i.remove ? core_mask_t'(1) << repair_i.core : '0;
    end else begin
      requester = from_core ? core_mask_t'(1) << port_i[CoreIdxW-1:0] : '0;
    end
  end
  assign full_mask = &mask_i;

  // Reject what a port may not send
  always_comb begin
    case (op_i)
      ReqReadOnce, ReqWriteUnique: illegal = 1'b0;
      ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqWriteBack, ReqEvict: illegal = !from_core;
      default: illegal = 1'b1;
    endcase
  end

  assign reads_data = (op_i == ReqReadShared) || (op_i == ReqReadUnique) ||
      (op_i == ReqCleanUnique) || (op_i == ReqReadOnce);

  // Classify the entry
  assign holders = hit_i ? entry_i.presence : '0;
  assign poisoned = hit_i && entry_i.poison;
  assign present = (holders & requester) != '0;
  assign others = holders & ~requester;
  assign unique_hit = hit_i && entry_i.is_unique && (holders != '0);
  assign shared_hit = hit_i && !entry_i.is_unique && (holders != '0);
  assign self_unique = unique_hit && present;
  assign other_unique = unique_hit && !present;

  nhn_prio_enc #(
      .N(NumCores)
  ) u_holder_pick (
      .req_i   (holders),
      .onehot_o(holder_first),
      .idx_o   (holder),
      .valid_o (holder_any)
  );

  assign holder_mask = core_mask_t'(1) << holder;

  // Build the entries that can be written
  always_comb begin
    fresh_entry            = '0;
    fresh_entry.valid      = 1'b1;
    fresh_entry.is_unique  = 1'b1;
    fresh_entry.presence   = requester;
    fresh_entry.owner      = keyid_i;
    fresh_entry.tag        = line_tag(addr_i);

    // Remove the requester, keeping a poisoned entry without holders
    dropped_entry          = entry_i;
    dropped_entry.presence = others;
    if (others == '0) begin
      dropped_entry.is_unique = 1'b0;
      if (!poisoned) begin
        dropped_entry = '0;
      end
    end

    repair_cores           = repair_i.presence & ~fenced_i;
    repair_entry           = '0;
    repair_entry.valid     = 1'b1;
    repair_entry.is_unique = repair_i.is_unique && (repair_cores != '0);
    repair_entry.presence  = repair_cores;
    repair_entry.owner     = repair_i.owner;
    repair_entry.poison    = 1'b1;
    repair_entry.tag       = line_tag(addr_i);

    // Add the cores of a table line that the repair takes over, which stays Unique only if
    // one side lists nothing
    table_only             = table_i.presence & ~repair_cores;
    taken_entry            = repair_entry;
    taken_entry.presence   = repair_cores | table_i.presence;
    if (table_only != '0) begin
      taken_entry.is_unique = (repair_cores == '0) && table_i.is_unique;
      if (repair_cores == '0) begin
        taken_entry.owner = table_i.owner;
      end
    end

    // Poison the line where it is, or enter it without holders
    marked_entry        = entry_i;
    marked_entry.poison = 1'b1;
    if (!hit_i) begin
      marked_entry        = '0;
      marked_entry.valid  = 1'b1;
      marked_entry.owner  = repair_i.owner;
      marked_entry.tag    = line_tag(addr_i);
      marked_entry.poison = 1'b1;
    end

    // Write back an entry that lost fenced cores, removing it when nothing is left
    cleaned_entry = entry_i;
    if (entry_i.presence == '0 && !entry_i.poison) begin
      cleaned_entry = '0;
    end
  end

  // Decide
  always_comb begin
    decision_t d;
    logic      caching_miss;

    d                = '0;
    d.flow           = FlowRead;
    d.snp_op         = SnpInvalidate;
    d.owner          = unique_hit ? holder : '0;
    d.grant_state    = StateI;
    d.way            = hit_way_i;
    d.way_valid      = hit_i;
    d.holders_before = holders;
    d.unique_before  = hit_i && entry_i.is_unique;
    d.owner_before   = hit_i ? entry_i.owner : '0;
    d.wr_way         = hit_way_i;
    d.wr_entry       = entry_i;
    d.report_cls     = ErrNone;
    caching_miss     = 1'b0;

    // Outcome by filter state
    case (op_i)
      ReqReadShared: begin
        d.grant_state = StateS;
        if (other_unique) begin
          d.snp_op             = SnpShared;
          d.snp_targets        = holder_mask;
          d.fwd                = 1'b1;
          d.wr_valid           = 1'b1;
          d.wr_entry.is_unique = 1'b0;
          d.wr_entry.presence  = holders | requester;
        end else if (shared_hit && (others == '0)) begin
          // Grant E to the only sharer, as on a miss
          d.mem_read           = 1'b1;
          d.grant_state        = StateE;
          d.wr_valid           = 1'b1;
          d.wr_entry.is_unique = 1'b1;
          d.wr_entry.presence  = requester;
          d.wr_entry.owner     = keyid_i;
        end else if (shared_hit) begin
          d.mem_read          = 1'b1;
          d.wr_valid          = 1'b1;
          d.wr_entry.presence = holders | requester;
        end else if (self_unique) begin
          d.mem_read    = 1'b1;
          d.grant_state = StateE;
        end else begin
          caching_miss = 1'b1;
        end
      end
      ReqReadUnique, ReqCleanUnique: begin
        d.grant_state = StateE;
        // Serve a poisoned line as ReadUnique, since a repair can list a core without its copy
        if (op_i == ReqCleanUnique && present && !poisoned) begin
          d.flow = FlowCleanUnique;
          if (shared_hit) begin
            d.snp_targets        = others;
            d.wr_valid           = 1'b1;
            d.wr_entry.is_unique = 1'b1;
            d.wr_entry.presence  = requester;
            d.wr_entry.owner     = keyid_i;
          end
        end else if (other_unique) begin
          d.snp_op            = SnpUnique;
          d.snp_targets       = holder_mask;
          d.fwd               = 1'b1;
          d.wr_valid          = 1'b1;
          d.wr_entry.presence = requester;
          d.wr_entry.owner    = keyid_i;
        end else if (shared_hit) begin
          d.snp_targets        = others;
          d.mem_read           = 1'b1;
          d.wr_valid           = 1'b1;
          d.wr_entry.is_unique = 1'b1;
          d.wr_entry.presence  = requester;
          d.wr_entry.owner     = keyid_i;
        end else if (self_unique) begin
          d.mem_read = 1'b1;
        end else begin
          caching_miss = 1'b1;
        end
      end
      ReqReadOnce: begin
        d.flow = FlowReadOnce;
        if (unique_hit) begin
          d.snp_op      = SnpOnce;
          d.snp_targets = holder_mask;
          d.fwd         = 1'b1;
        end else begin
          d.mem_read = 1'b1;
        end
      end
      ReqWriteUnique: begin
        d.flow     = FlowWriteUnique;
        d.mem_read = !full_mask;
        if (unique_hit) begin
          d.snp_op      = SnpCleanInvalid;
          d.snp_targets = holder_mask;
        end else begin
          d.snp_targets = holders;
        end
        // Keep a poisoned entry without holders when memory stays partly old
        d.wr_valid = hit_i;
        if (poisoned && !full_mask) begin
          d.wr_entry.presence  = '0;
          d.wr_entry.is_unique = 1'b0;
        end else begin
          d.wr_entry = '0;
        end
      end
      ReqWriteBack: begin
        if (self_unique) begin
          d.flow     = FlowWriteBack;
          d.wr_valid = 1'b1;
          d.wr_entry = '0;
        end else begin
          d.flow     = FlowWriteBackLost;
          d.wr_valid = present;
          d.wr_entry = dropped_entry;
        end
      end
      ReqEvict: begin
        d.flow     = FlowEvict;
        d.wr_valid = present;
        d.wr_entry = dropped_entry;
      end
      default: ;
    endcase

    // Allocate a way for a caching miss, reusing an entry without holders in place
    if (caching_miss) begin
      d.flow        = FlowRead;
      d.mem_read    = 1'b1;
      d.grant_state = StateE;
      d.wr_entry    = fresh_entry;
      if (hit_i) begin
        d.wr_valid = 1'b1;
      end else if (free_i) begin
        d.way       = free_way_i;
        d.way_valid = 1'b1;
        d.takes_way = 1'b1;
        d.wr_valid  = 1'b1;
        d.wr_way    = free_way_i;
      end else if (victim_i) begin
        d.way         = victim_way_i;
        d.way_valid   = 1'b1;
        d.takes_way   = 1'b1;
        d.need_victim = 1'b1;
        d.wr_valid    = 1'b1;
        d.wr_way      = victim_way_i;
        d.victim      = victim_info_i;
      end else begin
        d.way_valid = 1'b0;
        d.no_way    = 1'b1;
      end
    end

    // Tell the tracker that memory data for the line is poisoned. A full-mask WriteUnique reads
    // nothing, but it removes the entry, so its tracker keeps the line marked until it writes it.
    d.poison = poisoned && (d.fwd || (op_i == ReqWriteUnique) || (d.flow == FlowWriteBack));

    // Poison a read that would take data from memory for a poisoned entry
    if (reads_data && d.mem_read && !d.fwd && poisoned) begin
      d        = quiet(d, hit_i, hit_way_i);
      d.flow   = FlowPoisonData;
      d.poison = 1'b1;
      // Take a listed requester out now, since the tracker holds the line until its CompAck
      if (present && op_i != ReqReadOnce) begin
        d.wr_valid = 1'b1;
        d.wr_way   = hit_way_i;
        d.wr_entry = dropped_entry;
      end
    end

    // Refuse locked key IDs and regions, then key ID mismatches
    if (locked_i || mismatch_i) begin
      d = quiet(d, hit_i, hit_way_i);
      if (op_i == ReqWriteUnique || op_i == ReqCleanUnique) begin
        d.flow = FlowErrorComp;
        d.err  = 1'b1;
      end else begin
        d.flow   = FlowPoisonData;
        d.poison = 1'b1;
      end
      d.report       = !locked_i;
      d.report_cls   = locked_i ? ErrNone : ErrOwnership;
      d.lock_refused = locked_i;
    end

    // Answer a request the port may not send with an error Comp
    if (illegal) begin
      d            = quiet(d, hit_i, hit_way_i);
      d.flow       = FlowErrorComp;
      d.err        = 1'b1;
      d.report     = 1'b1;
      d.report_cls = ErrProtocol;
    end

    // Write the entry without its fenced cores when a served request leaves it unwritten
    if ((src_i inside {OpPort, OpWake}) && (lost_i != '0) && !d.wr_valid &&
        !(locked_i || mismatch_i || illegal)) begin
      d.wr_valid = 1'b1;
      d.wr_way   = hit_way_i;
      d.wr_entry = cleaned_entry;
    end

    // Maintenance operations only rewrite the set
    case (src_i)
      OpRepair: begin
        d        = quiet(d, 1'b0, '0);
        d.report = 1'b0;
        if (kind_i == RepairMark && check_i) begin
          // Record the mismatch only on a line without a mark, in the filter, the table or a
          // tracker. A line of a locked or initializing region may have lost its mark, so it gets
          // no record.
          d.report     = !poisoned && !marked_i && !closed_i;
          d.report_cls = ErrDataMac;
        end else if (kind_i == RepairMark) begin
          d.wr_valid = 1'b1;
          d.wr_way   = hit_way_i;
          d.wr_entry = marked_entry;
        end else if (kind_i == RepairTable) begin
          d.wr_valid = 1'b1;
          d.wr_way   = hit_way_i;
          d.wr_entry = repair_entry;
        end else if (!repair_i.remove) begin
          d.wr_valid = 1'b1;
          d.wr_way   = repair_i.way;
          d.wr_entry = take_table_i ? taken_entry : repair_entry;
        end else if (hit_i) begin
          d.wr_valid = 1'b1;
          d.wr_way   = hit_way_i;
          d.wr_entry = dropped_entry;
        end
      end
      OpScrub: begin
        d        = quiet(d, 1'b0, '0);
        d.report = 1'b0;
        // Move a purged line to a reserve tracker as a victim and free its way
        if (purge_i) begin
          d.purge_more = purge_more_i;
          if (purge_take_i) begin
            d.way         = purge_way_i;
            d.need_victim = 1'b1;
            d.victim      = victim_info_i;
            d.wr_valid    = 1'b1;
            d.wr_way      = purge_way_i;
            d.wr_entry    = '0;
          end
        end
      end
      default: ;
    endcase

    decision_o = d;
  end

  `NHN_ASSERT_INIT(core_index_fits, NumCores <= (1 << CoreIdxW))

endmodule
