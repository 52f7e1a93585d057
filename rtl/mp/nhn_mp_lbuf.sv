// Memory protection line buffer, beats, buffer reads and crypto requests

`include "nhn_assert.svh"

module nhn_mp_lbuf
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_data_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Operation table
    input  op_t             [     NumOps-1:0] op_i,
    input  cry_ctr_t        [     NumOps-1:0] ctr_i,
    input  mac_t            [     NumOps-1:0] mac_i,
    input  op_mask_t                          fetch_want_i,
    input  op_mask_t                          reenc_enc_want_i,
    input  op_mask_t                          dec_want_i,
    input  op_mask_t                          dlv_want_i,
    input  trk_mask_t                         rd_owned_i,
    input  trk_mask_t                         wr_owned_i,
    input  op_idx_t         [NumTrackers-1:0] slot_op_i,
    // New counters of line operations, read out with their decrypt
    input  logic                              new_ctr_we_i,
    input  op_idx_t                           new_ctr_idx_i,
    input  cry_ctr_t                          new_ctr_i,
    output cry_ctr_t                          new_ctr_o,
    // Steps taken
    output logic                              fetch_take_o,
    output op_mask_t                          fetch_sel_o,
    output logic                              cry_take_o,
    output op_idx_t                           cry_idx_o,
    output logic                              dlv_take_o,
    output op_idx_t                           dlv_idx_o,
    // Read beats from the memory port and to the trackers
    input  logic                              mem_mrd_beat_valid_i,
    input  mem_rd_beat_t                      mem_mrd_beat_i,
    output logic                              mem_mrd_beat_ready_o,
    output logic                              mrd_beat_valid_o,
    output mem_rd_beat_t                      mrd_beat_o,
    input  logic                              mrd_beat_ready_i,
    // Buffer reads from the memory port and to the trackers' data buffer
    input  logic                              mem_buf_rd_valid_i,
    input  buf_rd_req_t                       mem_buf_rd_i,
    output logic                              mem_buf_rd_ready_o,
    output beat_t                             mem_buf_rd_data_o,
    output logic                              buf_rd_valid_o,
    output buf_rd_req_t                       buf_rd_o,
    input  logic                              buf_rd_ready_i,
    input  beat_t                             buf_rd_data_i,
    // Crypto client
    output logic                              cry_valid_o,
    output cry_client_req_t                   cry_o,
    input  logic                              cry_ready_i,
    input  logic                              cry_rsp_valid_i,
    input  op_idx_t                           cry_rsp_op_i,
    input  line_data_t                        cry_rsp_data_i,
    // Status
    output logic                              idle_o
);

  // Line buffer: ciphertext from memory, and crypto results, one bank per beat
  // each
  logic       [BeatsPerLine-1:0]                   in_we;
  beat_t      [BeatsPerLine-1:0]                   in_rdata;
  logic       [BeatsPerLine-1:0]                   out_re;
  op_idx_t    [BeatsPerLine-1:0]                   out_raddr;
  beat_t      [BeatsPerLine-1:0]                   out_rdata;

  // Memory beats
  logic                                            own_beat;
  logic                                            pt_beat;

  // Delivery to the trackers
  logic                                            show_q;
  op_idx_t                                         show_idx_q;
  trk_idx_t                                        show_slot_q;
  logic                                            show_beat_q;
  logic                                            show_zero_q;
  logic                                            show_ram_q;
  beat_t      [BeatsPerLine-1:0]                   show_data_q;
  logic                                            show_take;
  logic                                            show_last;
  op_mask_t                                        dlv_req;
  op_mask_t                                        dlv_zero_mask;
  logic                                            dlv_any;
  op_idx_t                                         dlv_idx;
  logic                                            dlv_zero;
  logic                                            dlv_room;
  logic                                            dlv_can;
  logic                                            dlv_start;
  logic                                            dlv_rd;
  logic                                            favor_dlv_q;

  // Memory port buffer reads served from the line buffer
  logic                                            serve_req;
  logic                                            serve_yield;
  logic       [BeatsPerLine-1:0]                   serve_gnt;
  logic                                            serve_q;
  logic                                            serve_beat_q;

  // Plaintext fetch from the trackers' data buffer into a ring of staging
  // lines, which are loaded, fetched and encrypted in order
  logic       [  StageLines-1:0]                   stg_valid_q;
  logic       [  StageLines-1:0]                   stg_asked_q;
  op_idx_t    [  StageLines-1:0]                   stg_idx_q;
  logic       [  StageLines-1:0][BeatsPerLine-1:0] stg_have_q;
  beat_t      [  StageLines-1:0][BeatsPerLine-1:0] stg_data_q;
  stage_ptr_t                                      stg_load_ptr_q;
  stage_ptr_t                                      stg_ask_ptr_q;
  stage_ptr_t                                      stg_cry_ptr_q;
  logic                                            stg_beat_q;
  logic                                            stg_load;
  logic                                            stg_free;
  logic                                            fetch_any;
  op_idx_t                                         fetch_idx;
  logic                                            fetch_req;
  logic                                            pt_rd;
  logic                                            sel_fetch;
  logic                                            fetch_fire;
  logic                                            pt_fire;
  logic                                            rd_lock_q;
  logic                                            rd_lock_fetch_q;
  logic                                            favor_fetch_q;
  logic                                            land_q;
  stage_ptr_t                                      land_ptr_q;
  logic                                            land_beat_q;

  // Crypto requests. A line operation's encrypt reads its plaintext from
  // the result banks as it starts, shows the bank output in the next cycle
  // and a copy of it after that, so the banks stay free for other reads.
  logic                                            cry_show_q;
  logic                                            cry_dec_q;
  logic                                            cry_reenc_q;
  cry_src_e                                        cry_src_q;
  logic                                            cry_stg;
  op_idx_t                                         cry_idx_q;
  logic                                            cry_fire;
  logic                                            cry_room;
  logic                                            cry_load;
  logic                                            stg_ready;
  logic                                            enc_ready;
  op_mask_t                                        dec_req;
  logic                                            dec_any;
  op_idx_t                                         dec_idx;
  op_mask_t                                        reenc_req;
  logic                                            reenc_any;
  op_idx_t                                         reenc_idx;
  logic                                            reenc_first;
  logic                                            reenc_port;
  logic                                            reenc_pref;
  logic                                            reenc_fresh_q;
  beat_t      [BeatsPerLine-1:0]                   reenc_data_q;
  logic                                            choose_dec;
  logic                                            choose_reenc;
  logic                                            choose_stg;
  logic                                            cry_start_dec;
  logic                                            cry_start_reenc;
  logic                                            cry_start_enc;
  logic                                            favor_enc_q;
  logic                                            favor_stg_q;
  logic                                            favor_reenc_q;

  // The entries shown to the trackers and to the engine, one-hot, which the
  // next picks leave out without decoding an index
  op_mask_t                                        dlv_gnt;
  op_mask_t                                        dec_gnt;
  op_mask_t                                        reenc_gnt;
  op_mask_t                                        show_mask_q;
  op_mask_t                                        cry_mask_q;
  op_mask_t                                        fetch_gnt;

  // The fetch, decrypt and encrypt picks need no flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            fetch_flag;
  logic                                            dec_flag;
  logic                                            reenc_flag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write memory beats of owned slots into the ciphertext banks
  assign own_beat = mem_mrd_beat_valid_i && rd_owned_i[mem_mrd_beat_i.slot];
  assign pt_beat = mem_mrd_beat_valid_i && !own_beat;
  assign mem_mrd_beat_ready_o = own_beat || (!show_q && mrd_beat_ready_i);

  // Show our beat or pass the memory port's. A line is read from both banks
  // at once and shown from the RAM output in the next cycle, which also
  // copies it into a register for the rest of its delivery. The slot is
  // taken into a register when the line starts, so that a shown beat reaches
  // the trackers from flops and not through the operation table's mux.
  assign mrd_beat_valid_o = show_q || pt_beat;
  always_comb begin
    if (show_q) begin
      mrd_beat_o.slot = show_slot_q;
      mrd_beat_o.beat = show_beat_q;
      if (show_zero_q) begin
        mrd_beat_o.data = '0;
      end else if (show_ram_q) begin
        mrd_beat_o.data = out_rdata[show_beat_q];
      end else begin
        mrd_beat_o.data = show_data_q[show_beat_q];
      end
    end else begin
      mrd_beat_o = mem_mrd_beat_i;
    end
  end
  assign show_take = show_q && mrd_beat_ready_i;
  assign show_last = show_take && show_beat_q;

  // Pick the next line to deliver, with its zero flag taken beside the index
  assign dlv_req   = dlv_want_i & ~show_mask_q;
  for (genvar e = 0; e < NumOps; e++) begin : g_zero
    assign dlv_zero_mask[e] = op_i[e].zero;
  end

  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_dlv_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (dlv_req),
      .valid_o (dlv_any),
      .idx_o   (dlv_idx),
      .onehot_o(dlv_gnt),
      .flag_i  (dlv_zero_mask),
      .flag_o  (dlv_zero),
      .take_i  (dlv_start)
  );


  // Start a line when the output is free next cycle. A memory port beat that
  // waits behind our line goes next, so neither side starves.
  assign dlv_room = show_q ? (show_last && !pt_beat) : (!pt_beat || mrd_beat_ready_i);
  assign dlv_can = dlv_any && dlv_room;
  assign dlv_start = dlv_can && (dlv_zero || ((serve_gnt == '0) && !reenc_first));
  assign dlv_rd = dlv_start && !dlv_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      show_q      <= 1'b0;
      show_mask_q <= '0;
      show_idx_q  <= '0;
      show_slot_q <= '0;
      show_beat_q <= 1'b0;
      show_zero_q <= 1'b0;
      show_ram_q  <= 1'b0;
    end else begin
      show_ram_q <= dlv_rd;
      if (dlv_start) begin
        show_q      <= 1'b1;
        show_mask_q <= dlv_gnt;
        show_idx_q  <= dlv_idx;
        show_slot_q <= op_i[dlv_idx].slot;
        show_beat_q <= 1'b0;
        show_zero_q <= dlv_zero;
      end else if (show_last) begin
        show_q      <= 1'b0;
        show_mask_q <= '0;
      end else if (show_take) begin
        show_beat_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (show_ram_q) begin
      show_data_q <= out_rdata;
    end
  end

  assign dlv_take_o  = show_take;
  assign dlv_idx_o   = show_idx_q;

  // Serve the memory port's reads of owned slots from the result banks. A
  // delivery that lost to them goes first next time.
  assign serve_req   = mem_buf_rd_valid_i && wr_owned_i[mem_buf_rd_i.slot];
  assign serve_yield = (favor_dlv_q && dlv_can && !dlv_zero) || reenc_first;
  for (genvar b = 0; b < BeatsPerLine; b++) begin : g_serve
    assign serve_gnt[b] = serve_req && (mem_buf_rd_i.beat == 1'(b)) && !serve_yield;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serve_q      <= 1'b0;
      serve_beat_q <= 1'b0;
      favor_dlv_q  <= 1'b0;
    end else begin
      serve_q <= serve_gnt != '0;
      if (dlv_rd) begin
        favor_dlv_q <= 1'b0;
      end else if (dlv_can && !dlv_zero) begin
        favor_dlv_q <= 1'b1;
      end
      if (serve_gnt != '0) begin
        serve_beat_q <= mem_buf_rd_i.beat;
      end
    end
  end

  assign mem_buf_rd_data_o = serve_q ? out_rdata[serve_beat_q] : buf_rd_data_i;

  // Load the staging line with the next write's plaintext
  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_fetch_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (fetch_want_i),
      .valid_o (fetch_any),
      .idx_o   (fetch_idx),
      .onehot_o(fetch_gnt),
      .flag_i  ('0),
      .flag_o  (fetch_flag),
      .take_i  (stg_load)
  );

  assign stg_load       = fetch_any && !stg_valid_q[stg_load_ptr_q];
  assign fetch_take_o   = stg_load;
  assign fetch_sel_o    = fetch_gnt;

  // Share the trackers' buffer read port with the memory port, keeping a
  // request that was shown and not taken
  assign fetch_req      = stg_valid_q[stg_ask_ptr_q] && !stg_asked_q[stg_ask_ptr_q];
  assign pt_rd          = mem_buf_rd_valid_i && !wr_owned_i[mem_buf_rd_i.slot];
  assign sel_fetch      = rd_lock_q ? rd_lock_fetch_q : (fetch_req && (!pt_rd || favor_fetch_q));

  assign buf_rd_valid_o = sel_fetch || pt_rd;
  always_comb begin
    if (sel_fetch) begin
      buf_rd_o = '{slot: op_i[stg_idx_q[stg_ask_ptr_q]].slot, beat: stg_beat_q};
    end else begin
      buf_rd_o = mem_buf_rd_i;
    end
  end

  assign fetch_fire = sel_fetch && buf_rd_ready_i;
  assign pt_fire = !sel_fetch && pt_rd && buf_rd_ready_i;
  assign mem_buf_rd_ready_o = serve_req ? (serve_gnt != '0) : (!sel_fetch && buf_rd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lock_q       <= 1'b0;
      rd_lock_fetch_q <= 1'b0;
      favor_fetch_q   <= 1'b0;
      land_q          <= 1'b0;
      land_ptr_q      <= '0;
      land_beat_q     <= 1'b0;
    end else begin
      rd_lock_q       <= buf_rd_valid_o && !buf_rd_ready_i;
      rd_lock_fetch_q <= sel_fetch;
      if (fetch_fire) begin
        favor_fetch_q <= 1'b0;
      end else if (pt_fire && fetch_req) begin
        favor_fetch_q <= 1'b1;
      end
      land_q <= fetch_fire;
      if (fetch_fire) begin
        land_ptr_q  <= stg_ask_ptr_q;
        land_beat_q <= stg_beat_q;
      end
    end
  end

  // Staging ring state. An entry is freed when its encrypt request leaves.
  assign stg_free = cry_fire && cry_stg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_valid_q    <= '0;
      stg_asked_q    <= '0;
      stg_idx_q      <= '0;
      stg_have_q     <= '0;
      stg_load_ptr_q <= '0;
      stg_ask_ptr_q  <= '0;
      stg_cry_ptr_q  <= '0;
      stg_beat_q     <= 1'b0;
    end else begin
      if (stg_free) begin
        stg_valid_q[stg_cry_ptr_q] <= 1'b0;
        stg_cry_ptr_q <= stg_cry_ptr_q + stage_ptr_t'(1);
      end
      if (stg_load) begin
        stg_valid_q[stg_load_ptr_q] <= 1'b1;
        stg_asked_q[stg_load_ptr_q] <= 1'b0;
        stg_idx_q[stg_load_ptr_q] <= fetch_idx;
        stg_have_q[stg_load_ptr_q] <= '0;
        stg_load_ptr_q <= stg_load_ptr_q + stage_ptr_t'(1);
      end
      if (fetch_fire) begin
        stg_beat_q <= !stg_beat_q;
        if (stg_beat_q) begin
          stg_asked_q[stg_ask_ptr_q] <= 1'b1;
          stg_ask_ptr_q <= stg_ask_ptr_q + stage_ptr_t'(1);
        end
      end
      if (land_q) begin
        stg_have_q[land_ptr_q][land_beat_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_q) begin
      stg_data_q[land_ptr_q][land_beat_q] <= buf_rd_data_i;
    end
  end

  // Pick a decrypt from the line buffer, a line operation's encrypt from the
  // result banks or the staged encrypt
  assign dec_req = dec_want_i & ~cry_mask_q;

  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_dec_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (dec_req),
      .valid_o (dec_any),
      .idx_o   (dec_idx),
      .onehot_o(dec_gnt),
      .flag_i  ('0),
      .flag_o  (dec_flag),
      .take_i  (cry_start_dec)
  );

  assign reenc_req = reenc_enc_want_i & ~cry_mask_q;

  nhn_mp_pick #(
      .N   (NumOps),
      .Hold(1'b0)
  ) u_reenc_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (reenc_req),
      .valid_o (reenc_any),
      .idx_o   (reenc_idx),
      .onehot_o(reenc_gnt),
      .flag_i  ('0),
      .flag_o  (reenc_flag),
      .take_i  (cry_start_reenc)
  );

  // A line operation's encrypt reads the result banks in a cycle that the
  // memory port and the delivery leave free, or first after it lost once
  assign reenc_first = reenc_any && favor_reenc_q;
  assign reenc_port = reenc_first || ((serve_gnt == '0) && !dlv_rd);

  // Choose the next request from registered state alone. The engine's ready
  // and the result bank port only enable the load, to keep the memory port
  // and the engine off the request select.
  assign cry_stg = !cry_dec_q && !cry_reenc_q;
  assign cry_fire = cry_show_q && cry_ready_i;
  assign cry_room = !cry_show_q || cry_ready_i;
  assign stg_ready = stg_valid_q[stg_cry_ptr_q] && (stg_have_q[stg_cry_ptr_q] == '1) &&
      !(cry_show_q && cry_stg);
  assign reenc_pref = reenc_any && (!stg_ready || !favor_stg_q);
  assign enc_ready = stg_ready || reenc_pref;
  assign choose_dec = dec_any && (!enc_ready || !favor_enc_q);
  assign choose_reenc = !choose_dec && reenc_pref && reenc_port;
  assign choose_stg = !choose_dec && !reenc_pref && stg_ready;
  assign cry_load = cry_room && (choose_dec || choose_reenc || choose_stg);
  assign cry_start_dec = cry_room && choose_dec;
  assign cry_start_reenc = cry_room && choose_reenc;
  assign cry_start_enc = cry_room && choose_stg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cry_show_q    <= 1'b0;
      cry_dec_q     <= 1'b0;
      cry_reenc_q   <= 1'b0;
      cry_src_q     <= CrySrcCipher;
      reenc_fresh_q <= 1'b0;
      cry_mask_q    <= '0;
      cry_idx_q     <= '0;
      favor_enc_q   <= 1'b0;
      favor_stg_q   <= 1'b0;
      favor_reenc_q <= 1'b0;
    end else begin
      reenc_fresh_q <= cry_start_reenc;
      if (cry_load) begin
        cry_show_q  <= 1'b1;
        cry_dec_q   <= choose_dec;
        cry_reenc_q <= !choose_dec && reenc_pref;
        cry_src_q   <= choose_dec ? CrySrcCipher : (reenc_pref ? CrySrcResult : CrySrcStage);
        cry_mask_q  <= choose_dec ? dec_gnt : (reenc_pref ? reenc_gnt : '0);
        cry_idx_q   <= choose_dec ? dec_idx : (reenc_pref ? reenc_idx : stg_idx_q[stg_cry_ptr_q]);
      end else if (cry_fire) begin
        cry_show_q  <= 1'b0;
        cry_reenc_q <= 1'b0;
        cry_mask_q  <= '0;
      end else if (cry_src_q == CrySrcResult) begin
        cry_src_q <= CrySrcCopy;
      end
      if (cry_start_dec) begin
        favor_enc_q <= 1'b1;
      end else if (cry_start_enc || cry_start_reenc) begin
        favor_enc_q <= 1'b0;
      end
      if (cry_start_enc) begin
        favor_stg_q <= 1'b0;
      end else if (cry_start_reenc && stg_ready) begin
        favor_stg_q <= 1'b1;
      end
      if (cry_start_reenc) begin
        favor_reenc_q <= 1'b0;
      end else if (reenc_pref && !reenc_port) begin
        favor_reenc_q <= 1'b1;
      end
    end
  end

  assign cry_valid_o = cry_show_q;
  always_comb begin
    cry_o             = '0;
    cry_o.req.op      = cry_dec_q ? CryDecrypt : CryEncrypt;
    cry_o.req.keyid   = op_i[cry_idx_q].keyid;
    cry_o.req.addr    = line_axi_addr(op_i[cry_idx_q].line);
    cry_o.req.counter = ctr_i[cry_idx_q];
    // Select the data by a register of its own, which keeps the 512 select
    // loads off the flops that the next request's choice starts from
    case (cry_src_q)
      CrySrcCipher: cry_o.req.data = in_rdata;
      CrySrcResult: cry_o.req.data = out_rdata;
      CrySrcCopy:   cry_o.req.data = reenc_data_q;
      default:      cry_o.req.data = stg_data_q[stg_cry_ptr_q];
    endcase
    cry_o.tag        = cry_tag_t'(cry_idx_q);
    cry_o.check      = cry_dec_q && op_i[cry_idx_q].integrity && !op_i[cry_idx_q].poisoned;
    cry_o.expect_mac = mac_i[cry_idx_q];
  end

  always_ff @(posedge clk_i) begin
    if (reenc_fresh_q) begin
      reenc_data_q <= out_rdata;
    end
  end

  assign cry_take_o = cry_fire;
  assign cry_idx_o  = cry_idx_q;

  // Line buffer banks. The ciphertext banks keep their read output while a
  // decrypt request waits, because nothing else reads them.
  for (genvar b = 0; b < BeatsPerLine; b++) begin : g_bank
    assign in_we[b] = own_beat && (mem_mrd_beat_i.beat == 1'(b));

    nhn_ram_1r1w #(
        .Depth(NumOps),
        .Width(BeatW)
    ) u_in (
        .clk_i    (clk_i),
        .wr_en_i  (in_we[b]),
        .wr_addr_i(slot_op_i[mem_mrd_beat_i.slot]),
        .wr_data_i(mem_mrd_beat_i.data),
        .rd_en_i  (cry_start_dec),
        .rd_addr_i(dec_idx),
        .rd_data_o(in_rdata[b])
    );

    assign out_re[b] = serve_gnt[b] || dlv_rd || choose_reenc;
    assign out_raddr[b] = serve_gnt[b] ? slot_op_i[mem_buf_rd_i.slot] :
        (dlv_rd ? dlv_idx : reenc_idx);

    nhn_ram_1r1w #(
        .Depth(NumOps),
        .Width(BeatW)
    ) u_out (
        .clk_i    (clk_i),
        .wr_en_i  (cry_rsp_valid_i),
        .wr_addr_i(cry_rsp_op_i),
        .wr_data_i(cry_rsp_data_i[b*BeatW+:BeatW]),
        .rd_en_i  (out_re[b]),
        .rd_addr_i(out_raddr[b]),
        .rd_data_o(out_rdata[b])
    );
  end

  // New counter of each line operation
  nhn_ram_1r1w #(
      .Depth(NumOps),
      .Width(CryptoCtrW)
  ) u_new_ctr (
      .clk_i    (clk_i),
      .wr_en_i  (new_ctr_we_i),
      .wr_addr_i(new_ctr_idx_i),
      .wr_data_i(new_ctr_i),
      .rd_en_i  (cry_start_dec),
      .rd_addr_i(dec_idx),
      .rd_data_o(new_ctr_o)
  );

  assign idle_o = !show_q && !cry_show_q && (stg_valid_q == '0) && !serve_q && !land_q;

  // Handshakes toward the trackers, the memory port and the crypto interface
  `NHN_ASSERT_HANDSHAKE(mrd_beat_hold, mrd_beat_valid_o, mrd_beat_ready_i, mrd_beat_o, clk_i,
                        rst_ni)
  `NHN_ASSERT_HANDSHAKE(buf_rd_hold, buf_rd_valid_o, buf_rd_ready_i, buf_rd_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(cry_hold_req, cry_valid_o, cry_ready_i, cry_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mem_beat_hold, mem_mrd_beat_valid_i, mem_mrd_beat_ready_o, mem_mrd_beat_i,
                        clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mem_buf_rd_hold, mem_buf_rd_valid_i, mem_buf_rd_ready_o, mem_buf_rd_i,
                        clk_i, rst_ni)

  // Result room is the operation's own line buffer entry
  `NHN_ASSERT(crypto_room_reserved,
              cry_fire |-> op_i[cry_idx_q].phase == (cry_dec_q ? PhDecrypt : PhEncrypt), clk_i,
              rst_ni)
  `NHN_ASSERT(crypto_result_expected, cry_rsp_valid_i |-> op_i[cry_rsp_op_i].phase == PhCry, clk_i,
              rst_ni)

  // Beats and buffer reads reach only the operation that owns the slot
  `NHN_ASSERT(
      own_beat_for_read,
      own_beat |-> op_i[slot_op_i[mem_mrd_beat_i.slot]].phase == PhMem && !op_i[slot_op_i[mem_mrd_beat_i.slot]].write,
      clk_i, rst_ni)
  `NHN_ASSERT(
      serve_for_write,
      serve_req |-> op_i[slot_op_i[mem_buf_rd_i.slot]].phase == PhMem && op_i[slot_op_i[mem_buf_rd_i.slot]].write,
      clk_i, rst_ni)
  `NHN_ASSERT(shown_beat_pending,
              show_q |-> op_i[show_idx_q].phase == (show_beat_q ? PhBeat1 : PhBeat0), clk_i, rst_ni)
  `NHN_ASSERT(shown_slot_current, show_q |-> show_slot_q == op_i[show_idx_q].slot, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_read_per_bank, {dlv_rd, serve_gnt[0]}, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_read_per_bank1, {dlv_rd, serve_gnt[1]}, clk_i, rst_ni)
  `NHN_ASSERT(landing_while_staged, land_q |-> stg_valid_q[land_ptr_q], clk_i, rst_ni)
  `NHN_ASSERT(
      staged_crypto_current,
      cry_show_q && cry_stg |-> stg_valid_q[stg_cry_ptr_q] && cry_idx_q == stg_idx_q[stg_cry_ptr_q],
      clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_result_read, {dlv_rd, choose_reenc, serve_gnt != '0}, clk_i, rst_ni)
  for (genvar e = 0; e < StageLines; e++) begin : g_stage_check
    `NHN_ASSERT(staged_write_pending, stg_valid_q[e] |-> op_i[stg_idx_q[e]].phase == PhEncrypt,
                clk_i, rst_ni)
    `NHN_ASSERT(staged_not_reenc, stg_valid_q[e] |-> !op_i[stg_idx_q[e]].reenc, clk_i, rst_ni)
  end
  `NHN_ASSERT(stage_order, stg_valid_q[stg_ask_ptr_q] || stg_ask_ptr_q == stg_load_ptr_q, clk_i,
              rst_ni)
  `NHN_ASSERT(reenc_shown_is_reenc, cry_show_q && cry_reenc_q |-> op_i[cry_idx_q].reenc, clk_i,
              rst_ni)
  `NHN_ASSERT(reenc_fresh_shown, reenc_fresh_q |-> cry_show_q && cry_reenc_q, clk_i, rst_ni)
  `NHN_ASSERT(
      crypto_source_matches,
      cry_show_q |-> cry_src_q == (cry_dec_q ? CrySrcCipher : (!cry_reenc_q ? CrySrcStage : (reenc_fresh_q ? CrySrcResult : CrySrcCopy))),
      clk_i, rst_ni)
  `NHN_ASSERT(show_mask_matches, show_mask_q == (show_q ? op_mask_t'(1) << show_idx_q : '0), clk_i,
              rst_ni)
  `NHN_ASSERT(cry_mask_matches,
              cry_mask_q == (cry_show_q && !cry_stg ? op_mask_t'(1) << cry_idx_q : '0), clk_i,
              rst_ni)
  `NHN_ASSERT_KNOWN(valid_known, {mrd_beat_valid_o, buf_rd_valid_o, cry_valid_o}, clk_i, rst_ni)

endmodule
