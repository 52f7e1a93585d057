// Serializer page lock

`include "nhn_assert.svh"

module nhn_ser_lock
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_ser_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  epoch_t      [NumRegions-1:0] epoch_i,
    // Counter requests of the data path
    input  logic                         port_valid_i,
    input  ctr_req_t                     port_req_i,
    input  logic                         port_open_i,
    output logic                         port_held_o,
    output logic                         port_park_o,
    // MAC requests of the data path, whose first on the locked page starts
    // the fetch of the page's other MAC lines
    input  logic                         mac_valid_i,
    input  line_addr_t                   mac_line_i,
    // Parked and deferred requests, sent again after the unlock
    output logic                         park_go_o,
    output ctr_req_t                     park_req_o,
    input  logic                         park_issue_i,
    output logic                         defer_go_o,
    output md_tag_t                      defer_tag_o,
    output logic                         defer_load_o,
    output md_tag_t                      defer_look_tag_o,
    input  line_addr_t                   defer_line_i,
    input  logic                         defer_issue_i,
    output logic                         defer_push_o,
    // Metadata operations of the lock
    output logic                         int_valid_o,
    output md_req_t                      int_req_o,
    input  logic                         int_issue_i,
    input  md_tag_t                      issue_tag_i,
    input  logic                         int_rsp_valid_i,
    input  md_tag_t                      int_rsp_tag_i,
    input  line_data_t                   int_rsp_data_i,
    input  logic                         int_rsp_fail_i,
    output logic                         rekey_rsp_o,
    // Counter answers of the metadata and of the lock
    input  logic                         answer_valid_i,
    input  ser_answer_t                  answer_i,
    output logic                         answer_plain_o,
    output logic                         lock_answer_valid_o,
    output ctr_rsp_t                     lock_answer_o,
    // Page lock
    output logic                         page_lock_valid_o,
    output page_addr_t                   page_lock_page_o,
    // Sequencer trackers from the supply
    input  logic                         seq_avail_i,
    input  trk_idx_t                     seq_idx_i,
    output logic                         seq_take_o,
    output trk_mask_t                    seq_release_o,
    output logic                         seq_active_o,
    // Re-encryption line operations of the data path
    input  logic                         lock_page_busy_i,
    output logic                         reenc_req_valid_o,
    output reenc_req_t                   reenc_req_o,
    input  logic                         reenc_req_ready_i,
    input  logic                         reenc_done_valid_i,
    input  reenc_done_t                  reenc_done_i,
    // Write done events of the data path, by operation
    input  logic                         write_done_valid_i,
    input  mp_tag_t                      write_done_tag_i,
    // Poison marks and MAC mismatch checks into the pipeline
    output logic                         mark_valid_o,
    output line_mark_t                   mark_o,
    input  logic                         mark_ready_i,
    input  logic                         mark_done_i,
    output logic                         reenc_event_o,
    output logic                         idle_o
);

  // Every data path operation holds one tracker, so neither queue can hold
  // more than the trackers
  localparam int unsigned ParkDepth = NumTrackers;
  localparam int unsigned DeferDepth = NumTrackers;
  localparam int unsigned ParkCountW = $clog2(ParkDepth + 1);
  localparam int unsigned DeferIdxW = $clog2(DeferDepth);
  localparam int unsigned MacLinesPerPage = LinesPerPage >> MdWordW;
  localparam int unsigned MajorHalfW = MajorW / 2;

  typedef logic [LinesPerPage-1:0] line_mask_t;
  typedef logic [MacLinesPerPage-1:0] mac_mask_t;
  typedef logic [$clog2(MacLinesPerPage)-1:0] mac_idx_t;
  typedef logic [(1 << MdTagW)-1:0] tag_mask_t;

  // Counter operation on the locked page, kept until the rekey. It is sent
  // to the metadata after the rekey, or, when the metadata had already
  // answered it before the lock (done), answered from the rekeyed values: a
  // read, or an increment that found its minor at zero. zero and fail belong
  // to a done operation.
  typedef struct packed {
    ctr_op_e    op;
    page_line_t idx;
    keyid_t     keyid;
    port_idx_t  port;
    mp_tag_t    up_tag;
    logic       done;
    logic       zero;
    logic       fail;
  } park_op_t;

  typedef enum logic [2:0] {
    LockIdle    = 3'd0,
    LockRead    = 3'd1,
    LockRun     = 3'd2,
    LockRekey   = 3'd3,
    LockRelease = 3'd4
  } lock_state_e;

  // Lock state
  lock_state_e                  state_q;
  logic                         lock_q;
  page_addr_t                   page_q;
  mp_tag_t                      held_tag_q;
  port_idx_t                    held_port_q;
  major_t                       major_q;
  major_t                       major_next_q;
  logic        [  MajorHalfW:0] major_low_q;
  logic                         fail_q;
  line_mask_t                   skip_q;
  epoch_t                       epoch;
  region_t                      region;
  logic                         leaf_todo_q;
  logic                         kid_todo_q;
  logic                         rekey_todo_q;
  logic                         leaf_back_q;
  logic                         kid_back_q;
  md_tag_t                      leaf_tag_q;
  logic                         hold_q;
  logic                         hold_d;
  logic                         held_write_q;

  // MAC lines of the page to fetch ahead of the line operations, and the
  // tags of those fetches, whose answers are dropped
  logic                         fetch_armed_q;
  logic                         fetch_start;
  mac_mask_t                    fetch_todo_q;
  mac_mask_t                    fetch_onehot;
  mac_idx_t                     fetch_idx;
  logic                         fetch_any;
  logic                         fetch_valid;
  logic                         fetch_issue;
  logic                         fetch_rsp;
  logic                         own_issue;
  tag_mask_t                    fetch_tags_q;

  // Answers sorted for the lock
  logic                         ans_locked;
  logic                         ans_overflow;
  logic                         ans_retry;
  logic                         answer_plain;
  logic                         lock_start;
  logic                         rsp_leaf;
  logic                         rsp_kid;
  logic                         rsp_rekey;
  logic                         go;
  logic                         seq_finish;
  logic                         held_answer;
  logic                         held_fail;
  logic                         drain_ok;

  // Park queue
  logic                         early_push;
  logic                         early_redo;
  logic                         park_push;
  logic                         park_push_ready;
  park_op_t                     park_push_data;
  logic                         park_any;
  logic                         park_more;
  logic                         park_head_valid_q;
  park_op_t                     park_head_q;
  logic                         park_pop;
  logic                         park_answer;
  logic                         queue_valid;
  park_op_t                     queue_head;
  logic                         queue_pop;
  logic        [ParkCountW-1:0] queue_count;

  // Deferred increments by serializer tag, the scan of those on the locked
  // page, and the head that is sent again, kept in flops
  logic                         defer_push;
  logic                         defer_any;
  logic                         head_valid_q;
  md_tag_t                      head_tag_q;
  logic                         head_load;
  md_tag_t                      look_tag_q;
  logic                         look_head_q;
  logic                         scan_live_q;
  md_tag_t                      defer_q           [DeferDepth];
  logic        [DeferDepth-1:0] defer_valid_q;
  logic        [ DeferIdxW-1:0] defer_wr_q;
  logic        [ DeferIdxW-1:0] defer_rd_q;
  logic        [ DeferIdxW-1:0] defer_idx;
  logic        [ DeferIdxW-1:0] scan_q;
  logic        [ DeferIdxW-1:0] scan_end_q;
  logic                         scan_done;
  logic                         scan_hit;
  logic                         retry_busy_q;
  md_tag_t                      retry_tag_q;

  // Hold requests of the data path on the locked page. Until the operations
  // sent before the lock have been answered and parked, they wait, so that
  // the park queue keeps the order of arrival. An increment whose key ID
  // update has gone is never held.
  assign port_held_o = port_valid_i && hold_q && line_page(
      port_req_i.line
  ) == page_q && !port_open_i;
  assign port_park_o = port_held_o && state_q != LockRead;

  // Offer parked requests after the unlock, then deferred increments one at a time
  assign park_go_o = park_head_valid_q && !lock_q && !park_head_q.done;
  assign park_req_o = '{
          op: park_head_q.op,
          line: {page_q, park_head_q.idx},
          keyid: park_head_q.keyid,
          port: park_head_q.port,
          tag: park_head_q.up_tag
      };
  assign defer_go_o = head_valid_q && !lock_q && !held_write_q && !park_any && !retry_busy_q;

  // Read the leaf and the key ID line, and later rekey the leaf
  assign region = line_region({page_q, page_line_t'(0)});
  assign epoch = epoch_i[region];

  always_comb begin
    int_req_o = '0;
    int_req_o.tag = issue_tag_i;
    int_req_o.region = region;
    int_req_o.line = md_leaf_line(page_q);
    if (state_q == LockRekey) begin
      int_req_o.op = MdOpRekeyLeaf;
    end else begin
      int_req_o.op = MdOpRead;
      if (!own_issue) begin
        int_req_o.line = md_dmac_line({page_q, fetch_idx, MdWordW'(0)});
      end else if (!leaf_todo_q) begin
        int_req_o.line = md_kid_line(page_q);
      end
    end
  end

  assign own_issue = state_q == LockRead && (leaf_todo_q || kid_todo_q) ||
      state_q == LockRekey && rekey_todo_q;
  assign fetch_valid = fetch_any && (state_q == LockRead || state_q == LockRun);
  assign int_valid_o = own_issue || fetch_valid;
  assign fetch_issue = int_issue_i && !own_issue;

  // Fetch the page's other MAC lines once the data path asks for its first
  // MAC on the page, which only lines of an integrity region do. The later
  // rounds of line operations then find them cached.
  assign fetch_start = fetch_armed_q && mac_valid_i && lock_q && line_page(mac_line_i) == page_q;

  nhn_prio_enc #(
      .N(MacLinesPerPage)
  ) u_fetch_pick (
      .req_i   (fetch_todo_q),
      .onehot_o(fetch_onehot),
      .idx_o   (fetch_idx),
      .valid_o (fetch_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_armed_q <= 1'b0;
      fetch_todo_q  <= '0;
      fetch_tags_q  <= '0;
    end else begin
      if (lock_start) begin
        fetch_armed_q <= 1'b1;
      end else if (fetch_start || state_q != LockRead && state_q != LockRun) begin
        fetch_armed_q <= 1'b0;
      end
      if (fetch_start) begin
        fetch_todo_q <= ~(mac_mask_t'(1) << mac_line_i[PageLineW-1:MdWordW]);
      end else if (state_q == LockRekey) begin
        fetch_todo_q <= '0;
      end else if (fetch_issue) begin
        fetch_todo_q <= fetch_todo_q & ~fetch_onehot;
      end
      if (fetch_issue) fetch_tags_q[issue_tag_i] <= 1'b1;
      if (fetch_rsp) fetch_tags_q[int_rsp_tag_i] <= 1'b0;
    end
  end

  // Sort each counter answer. An answer on the locked page was sent before
  // the lock and is parked, an overflow locks its page or, while another
  // page is locked or earlier overflows wait, is deferred, and every other
  // answer goes out.
  assign ans_locked = lock_q && line_page(answer_i.line) == page_q;
  assign ans_overflow = answer_i.overflow && !ans_locked;
  assign ans_retry = retry_busy_q && answer_i.tag == retry_tag_q;
  assign answer_plain = answer_valid_i && !ans_locked && !ans_overflow;
  assign lock_start = answer_valid_i && ans_overflow && !lock_q && !held_write_q && !park_any &&
      (ans_retry || !defer_any && !retry_busy_q);
  assign defer_push = answer_valid_i && ans_overflow && !lock_start;
  assign answer_plain_o = answer_plain;

  // An increment sent before the lock has changed the leaf and the key ID
  // line already, so its line is not re-encrypted. One whose minor was not
  // zero is sent again after the rekey, which sets that minor to one, so that
  // it ends at two as if it had waited behind the overflow.
  assign early_push = answer_valid_i && ans_locked;
  assign early_redo = answer_i.incr && !answer_i.fail &&
      (answer_i.overflow || answer_i.minor != minor_t'(1));
  assign park_push = early_push || port_park_o;

  always_comb begin
    if (early_push) begin
      park_push_data = '{
          op: answer_i.incr ? CtrIncr : CtrRead,
          idx: line_in_page(answer_i.line),
          keyid: answer_i.keyid,
          port: answer_i.port,
          up_tag: answer_i.up_tag,
          done: !early_redo,
          zero: answer_i.zero,
          fail: answer_i.fail
      };
    end else begin
      park_push_data = '{
          op: port_req_i.op,
          idx: line_in_page(port_req_i.line),
          keyid: port_req_i.keyid,
          port: port_req_i.port,
          up_tag: port_req_i.tag,
          done: 1'b0,
          zero: 1'b0,
          fail: 1'b0
      };
    end
  end

  nhn_fifo #(
      .Width($bits(park_op_t)),
      .Depth(ParkDepth)
  ) u_park_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(park_push),
      .push_data_i (park_push_data),
      .push_ready_o(park_push_ready),
      .pop_valid_o (queue_valid),
      .pop_data_o  (queue_head),
      .pop_ready_i (queue_pop),
      .count_o     (queue_count)
  );

  // Keep the head of the park queue in flops, so that the release of a
  // parked operation does not start at the queue's read mux. The head is
  // refilled only while it is empty, which keeps the release and the answer
  // decode off the queue's pointers and count. Parked operations drain a
  // cycle slower each, after the unlock.
  assign queue_pop = queue_valid && !park_head_valid_q;
  assign park_any  = park_head_valid_q || queue_valid;
  assign park_more = queue_count > ParkCountW'(1) || queue_valid && park_head_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_head_valid_q <= 1'b0;
    end else if (!park_head_valid_q) begin
      park_head_valid_q <= queue_valid;
    end else if (park_pop) begin
      park_head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) park_head_q <= queue_head;
  end

  // Keep deferred increments in arrival order. Each keeps its serializer tag
  // busy, and the serializer's tables under that tag hold the operation.
  assign defer_push_o = defer_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_valid_q <= '0;
      defer_wr_q    <= '0;
      defer_rd_q    <= '0;
    end else begin
      if (defer_push) begin
        defer_valid_q[defer_wr_q] <= 1'b1;
        defer_wr_q <= defer_wr_q + DeferIdxW'(1);
      end
      if (defer_issue_i) begin
        defer_valid_q[defer_rd_q] <= 1'b0;
        defer_rd_q <= defer_rd_q + DeferIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (defer_push) defer_q[defer_wr_q] <= answer_i.tag;
  end

  // Read the head while unlocked and the scanned entry while locked, into a
  // register whose tag the serializer looks up in its tables in the next
  // cycle. Deferred increments leave the queue only while no page is locked.
  assign defer_any = defer_valid_q[defer_rd_q];
  assign defer_idx = lock_q ? scan_q : defer_rd_q;
  assign defer_look_tag_o = look_tag_q;

  always_ff @(posedge clk_i) begin
    look_tag_q <= defer_q[defer_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_head_q <= 1'b0;
      scan_live_q <= 1'b0;
    end else begin
      look_head_q <= !lock_q && defer_any && !defer_issue_i;
      scan_live_q <= state_q == LockRead && !scan_done;
    end
  end

  // Copy the head into flops, and the serializer its operation, before it
  // may go. The release then starts from flops instead of two table reads in
  // a row. The head stays until it is sent, because entries leave only then
  // and its tag stays busy.
  assign head_load = look_head_q && !head_valid_q;
  assign defer_load_o = head_load;
  assign defer_tag_o = head_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_tag_q   <= '0;
    end else begin
      if (head_load) begin
        head_valid_q <= 1'b1;
        head_tag_q   <= look_tag_q;
      end else if (defer_issue_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Scan the increments deferred before the lock, one a cycle, for lines of
  // the locked page. Their key ID updates have changed its key ID line, so
  // their lines must not be re-encrypted. Those deferred later are of other
  // pages, because an overflow on the locked page is parked. Each entry is
  // compared a cycle after it is read.
  assign scan_done = scan_q == scan_end_q;
  assign scan_hit = scan_live_q && line_page(defer_line_i) == page_q;

  // Sort the lock's own metadata answers
  assign fetch_rsp = int_rsp_valid_i && fetch_tags_q[int_rsp_tag_i];
  assign rsp_leaf = int_rsp_valid_i && !fetch_rsp && state_q == LockRead && !leaf_back_q &&
      int_rsp_tag_i == leaf_tag_q;
  assign rsp_kid = int_rsp_valid_i && !fetch_rsp && state_q == LockRead && !rsp_leaf;
  assign rsp_rekey = int_rsp_valid_i && !fetch_rsp && state_q == LockRekey;
  assign rekey_rsp_o = rsp_rekey;

  // Start the sequencer once both reads are back. Every operation on the
  // leaf that was sent before the lock has been answered by then, because
  // the metadata answers one line's operations in order, so skip_q lists
  // every line of the page whose increment reached the metadata before the
  // lock, or is deferred.
  assign go = state_q == LockRead && leaf_back_q && kid_back_q && scan_done && !scan_live_q;

  // Answer the held increment after the rekey, or fail it when the page
  // could not be read
  assign held_answer = rsp_rekey || state_q == LockRekey && fail_q && !answer_plain;
  assign held_fail = fail_q || rsp_rekey && int_rsp_fail_i;

  // Release the parked operations in order after the held answer. A done
  // one is answered in a cycle without a metadata answer.
  assign drain_ok = state_q == LockRelease || !lock_q;
  assign park_answer = park_head_valid_q && park_head_q.done && drain_ok && !answer_plain &&
      !held_answer;
  assign park_pop = park_answer || park_issue_i;

  // Keep whether requests of the page are held in a flop, off the paths from
  // the lock and the park queue to the serializer's issue
  assign hold_d = (lock_q && state_q != LockRelease) || lock_start || park_push ||
      park_more || (park_any && !park_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LockIdle;
      lock_q       <= 1'b0;
      page_q       <= '0;
      fail_q       <= 1'b0;
      skip_q       <= '0;
      leaf_todo_q  <= 1'b0;
      kid_todo_q   <= 1'b0;
      rekey_todo_q <= 1'b0;
      leaf_back_q  <= 1'b0;
      kid_back_q   <= 1'b0;
      leaf_tag_q   <= '0;
      retry_busy_q <= 1'b0;
      retry_tag_q  <= '0;
      scan_q       <= '0;
      scan_end_q   <= '0;
    end else begin
      case (state_q)
        LockIdle: begin
          if (lock_start) begin
            state_q     <= LockRead;
            lock_q      <= 1'b1;
            page_q      <= line_page(answer_i.line);
            fail_q      <= 1'b0;
            skip_q      <= LinesPerPage'(1) << line_in_page(answer_i.line);
            leaf_todo_q <= 1'b1;
            kid_todo_q  <= 1'b1;
            leaf_back_q <= 1'b0;
            kid_back_q  <= 1'b0;
            scan_q      <= defer_rd_q;
            scan_end_q  <= defer_wr_q;
          end
        end
        LockRead: begin
          if (int_issue_i && own_issue) begin
            if (leaf_todo_q) begin
              leaf_todo_q <= 1'b0;
              leaf_tag_q  <= issue_tag_i;
            end else begin
              kid_todo_q <= 1'b0;
            end
          end
          if (rsp_leaf) leaf_back_q <= 1'b1;
          if (rsp_kid) kid_back_q <= 1'b1;
          if ((rsp_leaf || rsp_kid) && int_rsp_fail_i) fail_q <= 1'b1;
          if (!scan_done) scan_q <= scan_q + DeferIdxW'(1);
          if (scan_hit) skip_q[line_in_page(defer_line_i)] <= 1'b1;
          if (early_push && answer_i.incr) begin
            skip_q[line_in_page(answer_i.line)] <= 1'b1;
          end
          if (go) state_q <= LockRun;
        end
        LockRun: begin
          if (seq_finish) begin
            state_q      <= LockRekey;
            rekey_todo_q <= !fail_q;
          end
        end
        LockRekey: begin
          if (int_issue_i && own_issue) rekey_todo_q <= 1'b0;
          if (held_answer) begin
            state_q <= LockRelease;
            fail_q  <= held_fail;
          end
        end
        default: begin
          state_q <= LockIdle;
          lock_q  <= 1'b0;
        end
      endcase

      if (defer_issue_i) begin
        retry_busy_q <= 1'b1;
        retry_tag_q  <= issue_tag_i;
      end else if (answer_valid_i && ans_retry) begin
        retry_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lock_start) begin
      held_tag_q  <= answer_i.up_tag;
      held_port_q <= answer_i.port;
      major_q     <= answer_i.major;
    end
  end

  // Raise the major over the two cycles after the lock starts, the low half
  // first and its carry into the high half next, off the answer's path. The
  // lock answers nothing before the rekey, and the sequencer, which takes
  // both values, sends nothing before the page's reads are back.
  always_ff @(posedge clk_i) begin
    major_low_q <= {1'b0, major_q[MajorHalfW-1:0]} + (MajorHalfW + 1)'(1);
    major_next_q <= {
      major_q[MajorW-1:MajorHalfW] + (MajorW - MajorHalfW)'(major_low_q[MajorHalfW]),
      major_low_q[MajorHalfW-1:0]
    };
  end

  // Keep the page locked until the overflowing write is done, which is its
  // write response, so that a second overflow starts only after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_write_q <= 1'b0;
    end else if (held_answer) begin
      held_write_q <= 1'b1;
    end else if (write_done_valid_i && write_done_tag_i == held_tag_q) begin
      held_write_q <= 1'b0;
    end
  end

  assign page_lock_valid_o = lock_q || held_write_q;
  assign page_lock_page_o = page_q;

  // Answers of the lock: the held increment, then done parked operations
  assign lock_answer_valid_o = held_answer || park_answer;

  always_comb begin
    if (held_answer) begin
      lock_answer_o = '{
          tag: held_tag_q,
          ctr: data_ctr(epoch, major_next_q, minor_t'(1)),
          zero: 1'b0,
          fail: held_fail,
          overflow: 1'b0
      };
    end else begin
      lock_answer_o = '{
          tag: park_head_q.up_tag,
          ctr: data_ctr(epoch, major_next_q, park_head_q.zero ? minor_t'(0) : minor_t'(1)),
          zero: park_head_q.zero,
          fail: park_head_q.fail || fail_q,
          overflow: 1'b0
      };
    end
  end

  nhn_reenc_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (lock_start),
      .leaf_valid_i      (rsp_leaf),
      .kid_valid_i       (rsp_kid),
      .line_i            (int_rsp_data_i),
      .major_i           (major_q),
      .major_next_i      (major_next_q),
      .go_i              (go),
      .go_page_i         (page_q),
      .go_skip_i         (fail_q ? '1 : skip_q),
      .go_epoch_i        (epoch),
      .go_port_i         (held_port_q),
      .finish_o          (seq_finish),
      .end_i             (state_q == LockRelease),
      .seq_avail_i       (seq_avail_i),
      .seq_idx_i         (seq_idx_i),
      .seq_take_o        (seq_take_o),
      .seq_release_o     (seq_release_o),
      .seq_active_o      (seq_active_o),
      .lock_page_busy_i  (lock_page_busy_i),
      .reenc_req_valid_o (reenc_req_valid_o),
      .reenc_req_o       (reenc_req_o),
      .reenc_req_ready_i (reenc_req_ready_i),
      .reenc_done_valid_i(reenc_done_valid_i),
      .reenc_done_i      (reenc_done_i),
      .mark_valid_o      (mark_valid_o),
      .mark_o            (mark_o),
      .mark_ready_i      (mark_ready_i),
      .mark_done_i       (mark_done_i),
      .reenc_event_o     (reenc_event_o)
  );

  assign idle_o = state_q == LockIdle && !held_write_q && !park_any && !defer_any &&
      !retry_busy_q && fetch_tags_q == '0;

  `NHN_ASSERT(lock_with_state, lock_q == (state_q != LockIdle), clk_i, rst_ni)
  `NHN_ASSERT(held_write_after_rekey, held_write_q |-> state_q == LockRelease || !lock_q, clk_i,
              rst_ni)
  `NHN_ASSERT(held_write_done_later,
              held_answer |-> !write_done_valid_i || write_done_tag_i != held_tag_q, clk_i, rst_ni)
  `NHN_ASSERT(own_ops_while_locked, int_rsp_valid_i && !fetch_rsp |-> lock_q, clk_i, rst_ni)
  `NHN_ASSERT(hold_matches, hold_q == (lock_q || park_any), clk_i, rst_ni)
  `NHN_ASSERT(fetch_while_locked, fetch_issue |-> lock_q && state_q != LockRekey, clk_i, rst_ni)
  `NHN_ASSERT(own_op_expected, int_issue_i |-> int_valid_o, clk_i, rst_ni)
  `NHN_ASSERT(park_push_fits, park_push |-> park_push_ready, clk_i, rst_ni)
  `NHN_ASSERT(park_one_source, !(early_push && port_park_o), clk_i, rst_ni)
  `NHN_ASSERT(park_issue_offered, park_issue_i |-> park_go_o, clk_i, rst_ni)
  `NHN_ASSERT(defer_issue_offered, defer_issue_i |-> defer_go_o, clk_i, rst_ni)
  `NHN_ASSERT(defer_head_kept, head_valid_q |-> defer_any && head_tag_q == defer_q[defer_rd_q],
              clk_i, rst_ni)
  `NHN_ASSERT(defer_push_fits, defer_push |-> !defer_valid_q[defer_wr_q], clk_i, rst_ni)
  `NHN_ASSERT(scan_not_full, lock_start |-> !defer_valid_q[defer_wr_q], clk_i, rst_ni)
  `NHN_ASSERT(scan_entries_kept, state_q == LockRead && !scan_done |-> defer_valid_q[scan_q],
              clk_i, rst_ni)
  `NHN_ASSERT(page_queue_fits,
              queue_count + ParkCountW'(park_head_valid_q) < ParkCountW'(LinesPerPage), clk_i,
              rst_ni)
  `NHN_ASSERT(park_pop_from_head, park_pop |-> park_head_valid_q, clk_i, rst_ni)
  `NHN_ASSERT(early_only_before_go, early_push |-> state_q == LockRead, clk_i, rst_ni)
  `NHN_ASSERT(finish_while_running, seq_finish |-> state_q == LockRun, clk_i, rst_ni)
  `NHN_ASSERT(major_raised_at_go, go |-> major_next_q == major_q + major_t'(1), clk_i, rst_ni)
  `NHN_ASSERT(active_with_lock, seq_active_o |-> lock_q, clk_i, rst_ni)
  `NHN_ASSERT(leaf_major_kept, rsp_leaf && !int_rsp_fail_i |-> leaf_major(int_rsp_data_i
                               ) == major_q, clk_i, rst_ni)
  `NHN_ASSERT(major_raised, lock_answer_valid_o |-> major_next_q == major_q + major_t'(1), clk_i,
              rst_ni)
  `NHN_ASSERT(one_lock_answer, !(held_answer && park_answer), clk_i, rst_ni)
  `NHN_ASSERT(lock_answer_alone, lock_answer_valid_o |-> !answer_plain, clk_i, rst_ni)

endmodule
