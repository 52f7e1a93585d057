// Request pipeline reference outcomes

package nhn_pipe_ref_pkg;

  import nhn_pkg::*;

  // Outcome of a request that becomes the active tracker of its line
  typedef struct {
    flow_e flow;
    core_mask_t   targets;
    snp_op_e      snp_op;
    bit           fwd;
    core_idx_t    holder;
    bit           mem_read;
    cache_state_e grant;
    bit           poison;
    bit           err;
    bit           needs_way;
    bit           writes;
    sf_entry_t    entry;
    bit           report;
    err_class_e   report_cls;
    bit           lock_refused;
  } ref_outcome_t;

  // Line's entry as the request finds it
  typedef struct {
    bit        found;
    sf_entry_t entry;
  } ref_line_t;

  function automatic bit is_core(port_idx_t port);
    return int'(port) < NumCores;
  endfunction

  function automatic core_mask_t core_bit(port_idx_t port);
    return is_core(port) ? core_mask_t'(1 << port) : core_mask_t'(0);
  endfunction

  function automatic core_idx_t only_core(core_mask_t mask);
    for (int c = 0; c < NumCores; c++) begin
      if (mask[c]) return core_idx_t'(c);
    end
    return '0;
  endfunction

  function automatic sf_entry_t new_unique(req_info_t req);
    sf_entry_t entry;
    entry           = '0;
    entry.valid     = 1'b1;
    entry.is_unique = 1'b1;
    entry.presence  = core_bit(req.port);
    entry.owner     = req.keyid;
    entry.tag       = line_tag(req.addr);
    return entry;
  endfunction

  // Entry after a core leaves it: removed when no core and no poison is left
  function automatic sf_entry_t without_core(sf_entry_t entry, port_idx_t port);
    sf_entry_t left;
    left          = entry;
    left.presence = entry.presence & ~core_bit(port);
    if (left.presence == '0) begin
      left.is_unique = 1'b0;
      if (!entry.poison) left = '0;
    end
    return left;
  endfunction

  // A poisoned line read from memory returns poison with nothing else done
  function automatic ref_outcome_t poisoned_read(ref_outcome_t base);
    ref_outcome_t out;
    out          = base;
    out.flow     = FlowPoisonData;
    out.poison   = 1'b1;
    out.mem_read = 1'b0;
    out.grant    = StateI;
    out.targets  = '0;
    out.writes   = 1'b0;
    return out;
  endfunction

  // Miss, or an entry that lists no core: memory, grant E, entry Unique {R}
  function automatic ref_outcome_t caching_miss(ref_outcome_t base, req_info_t req,
                                                ref_line_t line);
    ref_outcome_t out;
    out = base;
    if (line.found && line.entry.poison) return poisoned_read(out);
    out.flow      = FlowRead;
    out.mem_read  = 1'b1;
    out.grant     = StateE;
    out.writes    = 1'b1;
    out.entry     = new_unique(req);
    out.needs_way = !line.found;
    return out;
  endfunction

  // Decide a request on its line's entry
  function automatic ref_outcome_t decide(req_info_t req, ref_line_t line, bit keyid_locked,
                                          bit region_locked, region_mode_e mode);
    ref_outcome_t out;
    core_mask_t   me;
    core_mask_t   cores;
    bit           held_unique;
    bit           held_shared;
    bit           mine;
    bit           poisoned;
    bit           full;
    bit           may_send;

    me = core_bit(req.port);
    cores = line.found ? line.entry.presence : '0;
    held_unique = line.found && line.entry.is_unique && cores != '0;
    held_shared = line.found && !line.entry.is_unique && cores != '0;
    mine = (cores & me) != '0;
    poisoned = line.found && line.entry.poison;
    full = &req.mask;

    out = '{
        flow : FlowRead,
        targets: '0,
        snp_op: SnpInvalidate,
        fwd: 1'b0,
        holder: only_core(cores),
        mem_read: 1'b0,
        grant: StateI,
        poison: 1'b0,
        err: 1'b0,
        needs_way: 1'b0,
        writes: 1'b0,
        entry: line.entry,
        report: 1'b0,
        report_cls: ErrNone,
        lock_refused: 1'b0
    };

    // Requests a port may not send
    case (req.op)
      ReqReadOnce, ReqWriteUnique: may_send = 1'b1;
      ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqWriteBack, ReqEvict:
      may_send = is_core(req.port);
      default: may_send = 1'b0;
    endcase
    if (!may_send) begin
      out.flow       = FlowErrorComp;
      out.err        = 1'b1;
      out.report     = 1'b1;
      out.report_cls = ErrProtocol;
      return out;
    end

    // Locked key ID or region, and a foreign owner in an encrypted region
    if (req.op != ReqWriteBack && req.op != ReqEvict) begin
      bit locked;
      bit foreign;
      locked  = keyid_locked || region_locked;
      foreign = cores != '0 && mode != ModePlain && line.entry.owner != req.keyid;
      if (locked || foreign) begin
        if (req.op == ReqWriteUnique || req.op == ReqCleanUnique) begin
          out.flow = FlowErrorComp;
          out.err  = 1'b1;
        end else begin
          out.flow   = FlowPoisonData;
          out.poison = 1'b1;
        end
        if (!locked) begin
          out.report     = 1'b1;
          out.report_cls = ErrOwnership;
        end
        out.lock_refused = locked;
        return out;
      end
    end

    case (req.op)
      ReqReadShared: begin
        if (held_unique && !mine) begin
          out.targets         = cores;
          out.snp_op          = SnpShared;
          out.fwd             = 1'b1;
          out.grant           = StateS;
          out.poison          = poisoned;
          out.writes          = 1'b1;
          out.entry.is_unique = 1'b0;
          out.entry.presence  = cores | me;
        end else if (held_unique) begin
          out.mem_read = 1'b1;
          out.grant    = StateE;
          if (poisoned) out = poisoned_read(out);
        end else if (held_shared && cores == me) begin
          out.mem_read        = 1'b1;
          out.grant           = StateE;
          out.writes          = 1'b1;
          out.entry.is_unique = 1'b1;
          out.entry.presence  = me;
          out.entry.owner     = req.keyid;
          if (poisoned) out = poisoned_read(out);
        end else if (held_shared) begin
          out.mem_read       = 1'b1;
          out.grant          = StateS;
          out.writes         = 1'b1;
          out.entry.presence = cores | me;
          if (poisoned) out = poisoned_read(out);
        end else begin
          out = caching_miss(out, req, line);
        end
      end

      ReqReadUnique, ReqCleanUnique: begin
        out.grant = StateE;
        // A poisoned line is served as ReadUnique whatever the presence says
        if (req.op == ReqCleanUnique && mine && !poisoned) begin
          out.flow = FlowCleanUnique;
          if (held_shared) begin
            out.targets         = cores & ~me;
            out.writes          = 1'b1;
            out.entry.is_unique = 1'b1;
            out.entry.presence  = me;
            out.entry.owner     = req.keyid;
          end
        end else if (held_unique && !mine) begin
          out.targets        = cores;
          out.snp_op         = SnpUnique;
          out.fwd            = 1'b1;
          out.poison         = poisoned;
          out.writes         = 1'b1;
          out.entry.presence = me;
          out.entry.owner    = req.keyid;
        end else if (held_unique) begin
          out.mem_read = 1'b1;
          if (poisoned) out = poisoned_read(out);
        end else if (held_shared) begin
          out.targets         = cores & ~me;
          out.mem_read        = 1'b1;
          out.writes          = 1'b1;
          out.entry.is_unique = 1'b1;
          out.entry.presence  = me;
          out.entry.owner     = req.keyid;
          if (poisoned) out = poisoned_read(out);
        end else begin
          out = caching_miss(out, req, line);
        end
      end

      ReqReadOnce: begin
        out.flow = FlowReadOnce;
        if (held_unique) begin
          out.targets = cores;
          out.snp_op  = SnpOnce;
          out.fwd     = 1'b1;
          out.poison  = poisoned;
        end else begin
          out.mem_read = 1'b1;
          if (poisoned) out = poisoned_read(out);
        end
      end

      ReqWriteUnique: begin
        out.flow     = FlowWriteUnique;
        out.mem_read = !full;
        out.targets  = cores;
        out.snp_op   = held_unique ? SnpCleanInvalid : SnpInvalidate;
        out.poison   = poisoned;
        out.writes   = line.found;
        if (poisoned && !full) begin
          out.entry.presence  = '0;
          out.entry.is_unique = 1'b0;
        end else begin
          out.entry = '0;
        end
      end

      ReqWriteBack: begin
        // The tracker restores the mark if the WriteData comes without valid data
        if (held_unique && mine) begin
          out.flow   = FlowWriteBack;
          out.poison = poisoned;
          out.writes = 1'b1;
          out.entry  = '0;
        end else begin
          out.flow   = FlowWriteBackLost;
          out.writes = mine;
          out.entry  = without_core(line.entry, req.port);
        end
      end

      ReqEvict: begin
        out.flow   = FlowEvict;
        out.writes = mine;
        out.entry  = without_core(line.entry, req.port);
      end

      default: ;
    endcase

    // A caching read that gets poison leaves the entry it was listed in
    if (out.flow == FlowPoisonData && req.op != ReqReadOnce && mine) begin
      out.writes = 1'b1;
      out.entry  = without_core(line.entry, req.port);
    end
    return out;
  endfunction

  // A fenced core listed in an entry counts as a core that lost the line without answering. A
  // Unique holder among them may hold dirty data, so the line is poisoned.
  function automatic sf_entry_t without_fenced(sf_entry_t entry, core_mask_t fenced);
    sf_entry_t kept;
    kept          = entry;
    kept.presence = entry.presence & ~fenced;
    if (entry.is_unique && (entry.presence & fenced) != '0) kept.poison = 1'b1;
    if (kept.presence == '0) kept.is_unique = 1'b0;
    return kept;
  endfunction

  // A MAC mismatch check of the re-encryption sequencer reports a line that is not poisoned, as
  // the decision reads its entry or table line, unless its region is locked or initializing. A
  // line whose tracker has a mark pending or done counts as poisoned.
  function automatic bit check_reports_line(ref_line_t line, core_mask_t fenced, bit region_locked,
                                            bit marked);
    if (region_locked || marked) return 1'b0;
    if (!line.found) return 1'b1;
    return !without_fenced(line.entry, fenced).poison;
  endfunction

  // An entry left with no core and no poison is removed
  function automatic sf_entry_t cleaned(sf_entry_t entry);
    if (entry.valid && entry.presence == '0 && !entry.poison) return '0;
    return entry;
  endfunction

  // Fences read at the decision take their cores out of the written entry. The kept cores of a
  // Unique entry were read a cycle earlier, so a Unique entry keeps its flag.
  function automatic sf_entry_t written_without(sf_entry_t entry, core_mask_t fenced);
    sf_entry_t kept;
    kept = entry;
    if ((entry.presence & fenced) == '0) return entry;
    kept.presence = entry.presence & ~fenced;
    if (entry.is_unique) kept.poison = 1'b1;
    else if (kept.presence == '0 && !entry.poison) kept = '0;
    return kept;
  endfunction

  // Answer of a fenced core's request, with nothing else done
  function automatic ref_outcome_t fenced_outcome(req_info_t req);
    ref_outcome_t out;
    out            = '{default: 0};
    out.flow       = FlowPoisonData;
    out.grant      = StateI;
    out.report_cls = ErrNone;
    case (req.op)
      ReqCleanUnique, ReqWriteUnique: begin
        out.flow = FlowErrorComp;
        out.err  = 1'b1;
      end
      ReqWriteBack: begin
        out.flow = FlowFlushWriteBack;
        out.err  = 1'b1;
      end
      ReqEvict: out.flow = FlowEvict;
      default:  out.poison = 1'b1;
    endcase
    return out;
  endfunction

  // Decide with the fences of the listed cores read one cycle before the requester's own. A
  // request that is served, not refused, writes its entry without the fenced cores.
  function automatic ref_outcome_t decide_fenced(req_info_t req, ref_line_t line, bit keyid_locked,
                                                 bit region_locked, region_mode_e mode,
                                                 core_mask_t entry_fenced, core_mask_t fenced);
    ref_outcome_t out;
    ref_line_t    kept;
    core_mask_t   lost;
    bit           refused;
    if ((core_bit(req.port) & fenced) != '0) return fenced_outcome(req);
    kept       = line;
    lost       = line.found ? line.entry.presence & entry_fenced : '0;
    kept.entry = line.found ? without_fenced(line.entry, entry_fenced) : line.entry;
    out        = decide(req, kept, keyid_locked, region_locked, mode);
    refused    = out.lock_refused || out.report_cls inside {ErrOwnership, ErrProtocol};
    if (!out.writes && lost != '0 && !refused) begin
      out.writes = 1'b1;
      out.entry  = cleaned(kept.entry);
    end
    if (out.writes) out.entry = written_without(out.entry, fenced);
    return out;
  endfunction

  // Compare two entries, ignoring the contents of invalid ones
  function automatic bit same_entry(sf_entry_t a, sf_entry_t b);
    return (a.valid == b.valid) && (!a.valid || a == b);
  endfunction

  function automatic string entry_text(sf_entry_t e);
    if (!e.valid) return "invalid";
    return $sformatf(
        "%s{%b} owner %0d%s tag %h",
        e.is_unique ? "Unique" : "Shared",
        e.presence,
        e.owner,
        e.poison ? " poisoned" : "",
        e.tag
    );
  endfunction

endpackage
