// Memory protection operation table

`include "nhn_assert.svh"

module nhn_mp_optab
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_data_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // New operation, its first counter and its first step
    input  logic                              take_i,
    input  op_t                               take_op_i,
    input  logic                              take_unique_i,
    input  logic                              ctr_load_i,
    input  cry_ctr_t                          take_ctr_i,
    output logic                              free_any_o,
    output op_idx_t                           free_idx_o,
    // Counter serializer
    input  logic                              ctr_rsp_valid_i,
    input  ctr_rsp_t                          ctr_rsp_i,
    input  logic                              mac_take_i,
    input  op_idx_t                           mac_idx_i,
    input  logic                              mac_rsp_valid_i,
    input  mac_rsp_t                          mac_rsp_i,
    // Memory port
    input  logic                              my_rd_take_i,
    input  op_idx_t                           my_rd_idx_i,
    input  logic                              my_wr_take_i,
    input  op_idx_t                           my_wr_idx_i,
    input  logic                              own_rd_done_i,
    input  logic                              own_wr_done_i,
    // Only the slots and error flags of the done events are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              mem_mrd_done_valid_i,
    input  mem_done_t                         mem_mrd_done_i,
    input  logic                              mem_mwr_done_valid_i,
    input  mem_done_t                         mem_mwr_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Line buffer and crypto results
    input  logic                              fetch_take_i,
    input  op_mask_t                          fetch_sel_i,
    input  logic                              cry_take_i,
    input  op_idx_t                           cry_idx_i,
    input  cry_ctr_t                          new_ctr_i,
    input  logic                              dlv_take_i,
    input  op_idx_t                           dlv_idx_i,
    input  logic                              cry_rsp_valid_i,
    // The result data goes to the line buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  cry_client_rsp_t                   cry_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Done events and error reports taken, each with its entry one-hot
    input  logic                              rd_done_take_i,
    input  op_mask_t                          rd_done_sel_i,
    input  logic                              wr_done_take_i,
    input  op_mask_t                          wr_done_sel_i,
    input  logic                              reenc_done_take_i,
    input  op_mask_t                          reenc_done_sel_i,
    input  logic                              err_take_i,
    input  op_mask_t                          err_sel_i,
    // Table contents
    output op_t             [     NumOps-1:0] op_o,
    output cry_ctr_t        [     NumOps-1:0] ctr_o,
    output mac_t            [     NumOps-1:0] mac_o,
    output op_idx_t         [NumTrackers-1:0] slot_op_o,
    output trk_mask_t                         slot_busy_o,
    output trk_mask_t                         rd_owned_o,
    output trk_mask_t                         wr_owned_o,
    // Steps that wait for a shared resource
    output op_mask_t                          mrd_want_o,
    output op_mask_t                          mwr_want_o,
    output op_mask_t                          mac_want_o,
    output op_mask_t                          fetch_want_o,
    output op_mask_t                          reenc_enc_want_o,
    output op_mask_t                          dec_want_o,
    output op_mask_t                          dlv_want_o,
    output op_mask_t                          rd_done_want_o,
    output op_mask_t                          wr_done_want_o,
    output op_mask_t                          reenc_done_want_o,
    output op_mask_t                          err_want_o,
    // Region state, page lock and status
    input  region_mask_t                      region_init_i,
    input  region_mask_t                      region_locked_i,
    input  logic                              lock_page_valid_i,
    input  page_addr_t                        lock_page_i,
    output logic                              lock_page_busy_o,
    // Poison marks of the re-encryption sequencer, of which the key ID and port are not used
    input  logic                              mark_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_mark_t                        mark_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output region_mask_t                      region_busy_o,
    output logic                              empty_o
);

  op_t        [     NumOps-1:0] op_q;
  op_t        [     NumOps-1:0] op_d;
  cry_ctr_t   [     NumOps-1:0] ctr_q;
  mac_t       [     NumOps-1:0] mac_q;
  op_idx_t    [NumTrackers-1:0] slot_op_q;
  trk_mask_t                    slot_busy_q;
  trk_mask_t                    rd_owned_q;
  trk_mask_t                    wr_owned_q;
  op_mask_t                     op_free_q;
  op_mask_t                     free_onehot;
  op_idx_t                      free_idx;
  logic                         free_any;
  op_want_t   [     NumOps-1:0] want_q;

  // Only the slot of a new request is used here
  /* verilator lint_off UNUSEDSIGNAL */
  mem_req_t                     take_req;
  /* verilator lint_on UNUSEDSIGNAL */
  op_idx_t                      ctr_op;
  op_idx_t                      mac_op;
  op_idx_t                      cry_op;
  logic                         dlv_take;
  op_idx_t                      dlv_idx;
  op_mask_t                     blocked_q;
  op_mask_t                     unique_q;
  op_mask_t                     refused_q;
  logic                         mac_take_q;
  op_idx_t                      mac_take_idx_q;
  op_mask_t                     mac_taken;
  op_mask_t                     rd_done_hit;
  op_mask_t                     wr_done_hit;
  op_mask_t                     mac_rsp_hit;
  op_mask_t                     mem_end;

  // Reads hit by a poison mark of the sequencer
  op_mask_t                     mark_hit_q;

  // Page drain
  op_mask_t                     on_page_q;
  op_mask_t                     holds_ctr;
  logic                         lock_seen_q;
  page_addr_t                   lock_seen_page_q;
  logic                         lock_fresh;

  // Take the lowest free entry
  nhn_prio_enc #(
      .N(NumOps)
  ) u_free_pick (
      .req_i   (op_free_q),
      .onehot_o(free_onehot),
      .idx_o   (free_idx),
      .valid_o (free_any)
  );

  assign free_any_o = free_any;
  assign free_idx_o = free_idx;
  assign empty_o = op_free_q == '1;
  assign take_req = '{
          slot: take_op_i.slot,
          addr: line_axi_addr(take_op_i.line),
          keyid: take_op_i.keyid,
          port: take_op_i.port,
          unique_wr: take_unique_i
      };

  // Steps that wait for a shared resource, kept in flops taken from the next
  // state so that every pick starts from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_free_q <= '1;
      want_q    <= '0;
    end else begin
      for (int i = 0; i < NumOps; i++) begin
        op_free_q[i] <= op_d[i].phase == PhFree;
        want_q[i]    <= op_wants(op_d[i]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumOps; i++) begin
      mrd_want_o[i]        = want_q[i].mrd;
      mwr_want_o[i]        = want_q[i].mwr;
      mac_want_o[i]        = want_q[i].mac && !mac_taken[i];
      fetch_want_o[i]      = want_q[i].fetch;
      dec_want_o[i]        = want_q[i].dec;
      reenc_enc_want_o[i]  = want_q[i].reenc_enc;
      dlv_want_o[i]        = want_q[i].dlv;
      rd_done_want_o[i]    = want_q[i].rd_done;
      wr_done_want_o[i]    = want_q[i].wr_done;
      reenc_done_want_o[i] = want_q[i].reenc_done;
      err_want_o[i]        = want_q[i].err;
    end
  end

  // Next state of every operation
  assign ctr_op   = op_idx_t'(ctr_rsp_i.tag);
  assign dlv_take = dlv_take_i;
  assign dlv_idx  = dlv_idx_i;
  assign mac_op   = op_idx_t'(mac_rsp_i.tag);
  assign cry_op   = op_idx_t'(cry_rsp_i.tag);

  // Drop a write whose region was locked or began initializing after it was
  // taken, such as the overflowing write and the line operations of a page
  // whose region is initialized during its re-encryption. The region state
  // of every entry is registered, so that a crypto result reads its own
  // entry's flag, and the cycle of delay only lets a write under the old
  // epoch through.
  // A WriteUnique's write dropped for a lock fails instead, as at its take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
      unique_q  <= '0;
      refused_q <= '0;
    end else begin
      for (int i = 0; i < NumOps; i++) begin
        blocked_q[i] <= region_init_i[line_region(
            op_q[i].line
        )] || region_locked_i[line_region(
            op_q[i].line
        )];
        refused_q[i] <= unique_q[i] && !region_init_i[line_region(op_q[i].line)];
        if (free_onehot[i]) begin
          unique_q[i] <= take_unique_i;
        end
      end
    end
  end

  // Apply a MAC take to the table a cycle late, which keeps the
  // serializer's ready off the operation steps. The entry leaves the want
  // mask at once, and no answer can come back that early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_take_q     <= 1'b0;
      mac_take_idx_q <= '0;
    end else begin
      mac_take_q     <= mac_take_i;
      mac_take_idx_q <= mac_idx_i;
    end
  end

  // Match the memory port's done events and the serializer's MAC answers
  // against each entry's own fields, not through the slot map
  always_comb begin
    for (int i = 0; i < NumOps; i++) begin
      logic mem_wait;
      mem_wait = (op_q[i].phase == PhMem) && op_q[i].mem_busy;
      mac_taken[i] = mac_take_q && (mac_take_idx_q == op_idx_t'(i));
      rd_done_hit[i] = mem_mrd_done_valid_i && mem_wait && !op_q[i].write &&
          (op_q[i].slot == mem_mrd_done_i.slot);
      wr_done_hit[i] = mem_mwr_done_valid_i && mem_wait && op_q[i].write &&
          (op_q[i].slot == mem_mwr_done_i.slot);
      mac_rsp_hit[i] = mac_rsp_valid_i && (mac_op == op_idx_t'(i));
    end
  end

  // End a memory step in the cycle of its last answer. The step has nothing
  // left to issue then, so no take of this cycle enters the decision.
  always_comb begin
    for (int i = 0; i < NumOps; i++) begin
      mem_end[i] = (op_q[i].phase == PhMem) && !op_q[i].mem_todo && !op_q[i].mac_todo &&
          (!op_q[i].mem_busy || rd_done_hit[i] || wr_done_hit[i]) &&
          (!op_q[i].mac_busy || mac_rsp_hit[i]);
    end
  end

  always_comb begin
    op_d = op_q;
    for (int i = 0; i < NumOps; i++) begin
      op_idx_t idx;
      logic    mac_mismatch;
      idx = op_idx_t'(i);
      mac_mismatch = op_q[i].integrity && !cry_rsp_i.mac_ok && !op_q[i].done_mp_fail;

      // Poison a read of a marked line that still waits for its counter. Such
      // a read was taken before its page was locked, and its line has been
      // marked because its re-encryption failed on AXI, so its memory data is
      // not valid under the counter that it will get.
      if (mark_hit_q[i] && op_q[i].phase == PhCtr && !op_q[i].write && !op_q[i].reenc) begin
        op_d[i].poisoned = 1'b1;
      end

      // Take each event in the phase that waits for it, which builds one
      // select by phase instead of a chain of every event
      case (op_q[i].phase)
        // New request. The lowest free entry takes the request's contents in
        // every cycle and leaves its free phase only when the request is
        // taken, so that the take decision reaches the phase bits alone.
        PhFree: begin
          if (free_onehot[i]) begin
            op_d[i] = take_op_i;
            if (!take_i) begin
              op_d[i].phase = PhFree;
            end
          end
        end

        // Counter
        PhCtr: begin
          if (ctr_rsp_valid_i && ctr_op == idx) begin
            if (op_q[i].write) begin
              if (ctr_rsp_i.fail || ctr_rsp_i.overflow) begin
                op_d[i].phase        = PhDone;
                op_d[i].done_err     = 1'b1;
                op_d[i].done_mp_fail = 1'b1;
                op_d[i].err_todo     = !ctr_rsp_i.fail;
                op_d[i].err_cls      = ErrMemWrite;
              end else begin
                op_d[i].phase = PhFetch;
              end
            end else if (ctr_rsp_i.fail || ctr_rsp_i.zero) begin
              op_d[i].phase        = PhBeat0;
              op_d[i].zero         = 1'b1;
              op_d[i].done_err     = ctr_rsp_i.fail;
              op_d[i].done_mp_fail = ctr_rsp_i.fail;
            end else begin
              op_d[i].phase    = PhMem;
              op_d[i].mem_todo = 1'b1;
              op_d[i].mac_todo = op_q[i].integrity && !op_d[i].poisoned;
            end
          end
        end

        // Memory access and data MAC
        PhMem: begin
          if (my_rd_take_i && my_rd_idx_i == idx) begin
            op_d[i].mem_todo = 1'b0;
            op_d[i].mem_busy = 1'b1;
          end
          if (my_wr_take_i && my_wr_idx_i == idx) begin
            op_d[i].mem_todo = 1'b0;
            op_d[i].mem_busy = 1'b1;
          end
          if (rd_done_hit[i]) begin
            op_d[i].mem_busy = 1'b0;
            if (mem_mrd_done_i.err) begin
              op_d[i].done_err   = 1'b1;
              op_d[i].done_wfail = mem_mrd_done_i.wfail;
            end
          end
          if (wr_done_hit[i]) begin
            op_d[i].mem_busy = 1'b0;
            if (mem_mwr_done_i.err) begin
              op_d[i].done_err = 1'b1;
            end
          end
          if (mac_taken[i]) begin
            op_d[i].mac_todo = 1'b0;
            op_d[i].mac_busy = 1'b1;
          end
          if (mac_rsp_hit[i]) begin
            op_d[i].mac_busy = 1'b0;
            if (mac_rsp_i.fail) begin
              op_d[i].done_mp_fail = 1'b1;
            end
          end

          // End of the memory step, in the cycle of its last answer. A
          // memory error of a tracker's operation goes to the tracker to
          // record, a metadata failure has been recorded already. A line
          // operation records its own memory errors, except a read refused
          // for a failed write, whose record exists.
          if (mem_end[i]) begin
            if (op_q[i].reenc) begin
              if (op_q[i].write || op_d[i].done_err) begin
                op_d[i].phase    = PhDone;
                op_d[i].err_todo = op_d[i].done_err && !op_d[i].done_wfail;
                op_d[i].err_cls  = op_q[i].write ? ErrMemWrite : ErrMemRead;
              end else begin
                op_d[i].phase = PhDecrypt;
              end
            end else begin
              // A write whose data reached memory completes even when its
              // MAC write failed in a region locked or initializing by now,
              // because no read of that region is served before its next
              // initialization
              if (op_q[i].write && blocked_q[i]) begin
                op_d[i].done_mp_fail = 1'b0;
              end
              op_d[i].done_mp_fail = op_d[i].done_mp_fail && !op_d[i].done_err;
              op_d[i].done_err     = op_d[i].done_err || op_d[i].done_mp_fail;
              if (op_q[i].write) begin
                op_d[i].phase = PhDone;
              end else if (op_d[i].done_err) begin
                op_d[i].phase = PhBeat0;
                op_d[i].zero  = 1'b1;
              end else begin
                op_d[i].phase = PhDecrypt;
              end
            end
          end
        end

        // Plaintext fetch and crypto
        PhFetch: begin
          if (fetch_take_i && fetch_sel_i[i]) begin
            op_d[i].phase = PhEncrypt;
          end
        end
        PhEncrypt, PhDecrypt: begin
          if (cry_take_i && cry_idx_i == idx) begin
            op_d[i].phase = PhCry;
          end
        end
        PhCry: begin
          if (cry_rsp_valid_i && cry_op == idx) begin
            if (op_q[i].reenc && !op_q[i].write) begin
              // Decrypted: a MAC mismatch is reported with the done instead of
              // recorded here, unless the MAC itself could not be read, and
              // the line is encrypted again either way, straight from the
              // result bank
              op_d[i].phase         = PhEncrypt;
              op_d[i].write         = 1'b1;
              op_d[i].done_mp_fail  = op_q[i].done_mp_fail || mac_mismatch;
              op_d[i].done_mismatch = mac_mismatch;
            end else if (op_q[i].write && blocked_q[i]) begin
              op_d[i].phase        = PhDone;
              op_d[i].done_err     = refused_q[i];
              op_d[i].done_mp_fail = refused_q[i];
            end else if (op_q[i].write) begin
              op_d[i].phase    = PhMem;
              op_d[i].mem_todo = 1'b1;
              op_d[i].mac_todo = op_q[i].integrity;
            end else if (op_q[i].integrity && !cry_rsp_i.mac_ok) begin
              op_d[i].phase        = PhBeat0;
              op_d[i].zero         = 1'b1;
              op_d[i].done_err     = 1'b1;
              op_d[i].done_mp_fail = 1'b1;
              op_d[i].err_todo     = 1'b1;
              op_d[i].err_cls      = ErrDataMac;
            end else begin
              op_d[i].phase = PhBeat0;
            end
          end
        end

        // Beats and done
        PhBeat0, PhBeat1: begin
          if (dlv_take && dlv_idx == idx) begin
            op_d[i].phase = (op_q[i].phase == PhBeat0) ? PhBeat1 : PhDone;
          end
        end
        PhDone: begin
          if ((rd_done_take_i && rd_done_sel_i[i]) || (wr_done_take_i && wr_done_sel_i[i]) ||
              (reenc_done_take_i && reenc_done_sel_i[i])) begin
            op_d[i].phase = (op_q[i].err_todo && !(err_take_i && err_sel_i[i])) ? PhErr : PhFree;
          end
        end
        PhErr: begin
          if (err_take_i && err_sel_i[i]) begin
            op_d[i].phase = PhFree;
          end
        end
        default: ;
      endcase

      // Error report taken, in any phase that holds one
      if (err_take_i && err_sel_i[i]) begin
        op_d[i].err_todo = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= op_d;
    end
  end

  // Counters and MACs of each operation. A line operation starts with its
  // old counter and takes its new one when its decrypt request leaves. The
  // old counter is loaded into the lowest free entry whether or not the
  // operation is taken, which keeps the take decision off these enables.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumOps; i++) begin
      if (ctr_rsp_valid_i && ctr_op == op_idx_t'(i)) begin
        ctr_q[i] <= ctr_rsp_i.ctr;
      end else if (cry_take_i && cry_idx_i == op_idx_t'(i) && op_q[i].reenc &&
                   op_q[i].phase == PhDecrypt) begin
        ctr_q[i] <= new_ctr_i;
      end else if (ctr_load_i && free_onehot[i]) begin
        ctr_q[i] <= take_ctr_i;
      end
      if (mac_rsp_valid_i && mac_op == op_idx_t'(i) && !op_q[i].write) begin
        mac_q[i] <= mac_rsp_i.mac;
      end else if (cry_rsp_valid_i && cry_op == op_idx_t'(i) && op_q[i].write) begin
        mac_q[i] <= cry_rsp_i.mac ^ {MacW{op_q[i].reenc && op_q[i].done_mp_fail}};
      end
    end
  end

  // Slot map and the slots whose memory traffic we own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_op_q   <= '0;
      slot_busy_q <= '0;
      rd_owned_q  <= '0;
      wr_owned_q  <= '0;
    end else begin
      for (int i = 0; i < NumOps; i++) begin
        if (op_q[i].phase != PhFree && op_d[i].phase == PhFree) begin
          slot_busy_q[op_q[i].slot] <= 1'b0;
        end
      end
      if (take_i) begin
        slot_op_q[take_req.slot]   <= free_idx;
        slot_busy_q[take_req.slot] <= 1'b1;
      end
      if (my_rd_take_i) rd_owned_q[op_q[my_rd_idx_i].slot] <= 1'b1;
      if (own_rd_done_i) rd_owned_q[mem_mrd_done_i.slot] <= 1'b0;
      if (my_wr_take_i) wr_owned_q[op_q[my_wr_idx_i].slot] <= 1'b1;
      if (own_wr_done_i) wr_owned_q[mem_mwr_done_i.slot] <= 1'b0;
    end
  end

  assign op_o        = op_q;
  assign ctr_o       = ctr_q;
  assign mac_o       = mac_q;
  assign slot_op_o   = slot_op_q;
  assign slot_busy_o = slot_busy_q;
  assign rd_owned_o  = rd_owned_q;
  assign wr_owned_o  = wr_owned_q;

  // Regions with an encrypted operation in flight
  always_comb begin
    region_busy_o = '0;
    for (int i = 0; i < NumOps; i++) begin
      if (op_q[i].phase != PhFree && !op_q[i].discard) begin
        region_busy_o[line_region(op_q[i].line)] = 1'b1;
      end
    end
  end

  // Page drain. The page compare is registered, so it is stale in the first
  // cycle of a lock, and busy is then reported regardless. An entry taken
  // in the cycle before has no counter yet, so its stale compare is unused.
  always_comb begin
    holds_ctr = '0;
    for (int i = 0; i < NumOps; i++) begin
      holds_ctr[i] = !op_q[i].reenc && !op_q[i].discard && (op_q[i].phase != PhFree) &&
          (op_q[i].phase != PhCtr) && (op_q[i].phase != PhErr);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_page_q        <= '0;
      lock_seen_q      <= 1'b0;
      lock_seen_page_q <= '0;
    end else begin
      for (int i = 0; i < NumOps; i++) begin
        on_page_q[i] <= line_page(op_q[i].line) == lock_page_i;
      end
      lock_seen_q      <= lock_page_valid_i;
      lock_seen_page_q <= lock_page_i;
    end
  end

  assign lock_fresh = !lock_seen_q || (lock_seen_page_q != lock_page_i);

  // Compare the sequencer's poison marks with every waiting read's line,
  // registered. The mark stays valid until the pipeline takes it, and the
  // unlock that releases the counters of the page's waiting reads waits for
  // its done, so the hit is in time. Only an entry that already waits for its
  // counter is compared, because a free entry keeps the line of its last
  // operation and can take a read of another line in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_hit_q <= '0;
    end else begin
      for (int i = 0; i < NumOps; i++) begin
        mark_hit_q[i] <= mark_valid_i && !mark_i.check && (op_q[i].phase == PhCtr) &&
            !op_q[i].write && !op_q[i].reenc && (op_q[i].line == mark_i.addr);
      end
    end
  end
  assign lock_page_busy_o = lock_page_valid_i && (lock_fresh || ((on_page_q & holds_ctr) != '0));

  // No slot owned twice, and every answer for an operation that waits for it
  `NHN_ASSERT(slot_taken_once, take_i |-> !slot_busy_q[take_req.slot], clk_i, rst_ni)
  `NHN_ASSERT(take_into_free, take_i |-> free_any_o, clk_i, rst_ni)
  `NHN_ASSERT(slot_read_or_write, (rd_owned_q & wr_owned_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(owned_slot_busy, ((rd_owned_q | wr_owned_q) & ~slot_busy_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(my_read_slot_free, my_rd_take_i |-> !rd_owned_q[op_q[my_rd_idx_i].slot], clk_i,
              rst_ni)
  `NHN_ASSERT(my_write_slot_free, my_wr_take_i |-> !wr_owned_q[op_q[my_wr_idx_i].slot], clk_i,
              rst_ni)
  `NHN_ASSERT(ctr_rsp_expected, ctr_rsp_valid_i |-> op_q[ctr_op].phase == PhCtr, clk_i, rst_ni)
  `NHN_ASSERT(ctr_rsp_not_reenc, ctr_rsp_valid_i |-> !op_q[ctr_op].reenc, clk_i, rst_ni)
  `NHN_ASSERT(ctr_rsp_overflow_on_write,
              ctr_rsp_valid_i && ctr_rsp_i.overflow |-> op_q[ctr_op].write, clk_i, rst_ni)
  `NHN_ASSERT(mac_rsp_expected, mac_rsp_valid_i |-> op_q[mac_op].mac_busy, clk_i, rst_ni)
  `NHN_ASSERT(own_rd_done_matched, own_rd_done_i == (rd_done_hit != '0), clk_i, rst_ni)
  `NHN_ASSERT(own_wr_done_matched, own_wr_done_i == (wr_done_hit != '0), clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_rd_done_hit, rd_done_hit, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_wr_done_hit, wr_done_hit, clk_i, rst_ni)
  `NHN_ASSERT(mac_tag_in_range, mac_rsp_valid_i |-> 32'(mac_rsp_i.tag) < NumOps, clk_i, rst_ni)
  `NHN_ASSERT(ctr_tag_in_range, ctr_rsp_valid_i |-> 32'(ctr_rsp_i.tag) < NumOps, clk_i, rst_ni)
  `NHN_ASSERT(cry_tag_in_range, cry_rsp_valid_i |-> 32'(cry_rsp_i.tag) < NumOps, clk_i, rst_ni)
  for (genvar e = 0; e < NumOps; e++) begin : g_want_check
    `NHN_ASSERT(reenc_done_recorded, reenc_done_take_i && reenc_done_sel_i[e] |-> !op_q[e].err_todo,
                clk_i, rst_ni)
    `NHN_ASSERT(mark_finds_read_waiting,
                mark_hit_q[e] && op_q[e].phase != PhFree && !op_q[e].reenc && !op_q[e].write &&
                    !op_q[e].discard |-> op_q[e].phase inside {PhCtr, PhErr},
                clk_i, rst_ni)
    `NHN_ASSERT(reenc_encrypt_unrecorded,
                op_q[e].reenc && op_q[e].phase == PhEncrypt |-> !op_q[e].err_todo, clk_i, rst_ni)
    `NHN_ASSERT(poisoned_read_unchecked,
                op_q[e].phase != PhFree && op_q[e].poisoned |->
                    !op_q[e].write && !op_q[e].reenc && !op_q[e].mac_todo && !op_q[e].mac_busy &&
                    !op_q[e].err_todo,
                clk_i, rst_ni)
    `NHN_ASSERT(mem_end_without_takes,
                mem_end[e] == (op_q[e].phase == PhMem && !op_d[e].mem_todo && !op_d[e].mem_busy &&
                               !op_d[e].mac_todo && !op_d[e].mac_busy),
                clk_i, rst_ni)
    `NHN_ASSERT(wants_current, want_q[e] == op_wants(op_q[e]
                ) && op_free_q[e] == (op_q[e].phase == PhFree), clk_i, rst_ni)
  end


endmodule
