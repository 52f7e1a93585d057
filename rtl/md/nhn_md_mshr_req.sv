// Metadata MSHR memory and crypto requests

`include "nhn_assert.svh"

module nhn_md_mshr_req
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Configuration
    input  keyid_t                           tree_keyid_i,
    input  epoch_t          [NumRegions-1:0] epoch_i,
    // Entries
    input  mshr_mask_t                       want_rd_i,
    input  mshr_mask_t                       want_wr_i,
    input  mshr_mask_t                       want_cry_i,
    input  mshr_mask_t                       verify_i,
    input  md_kind_e                         kind_i        [NumMdMshrs],
    input  mshr_mask_t                       top_i,
    input  md_links_t       [NumMdMshrs-1:0] links_i,
    input  line_data_t      [NumMdMshrs-1:0] data_i,
    input  walk_value_t     [NumMdMshrs-1:0] ctr_i,
    input  mac_t            [NumMdMshrs-1:0] mac_i,
    input  region_t         [NumMdMshrs-1:0] region_i,
    // Requests taken
    output logic                             rd_load_o,
    output md_mshr_t                         rd_idx_o,
    output logic                             wr_load_o,
    output md_mshr_t                         wr_idx_o,
    output logic                             cry_load_o,
    output md_mshr_t                         cry_idx_o,
    // Memory port
    output logic                             rd_req_valid_o,
    output mem_req_t                         rd_req_o,
    input  logic                             rd_req_ready_i,
    output logic                             wr_req_valid_o,
    output mem_req_t                         wr_req_o,
    input  logic                             wr_req_ready_i,
    input  logic                             buf_rd_valid_i,
    input  buf_rd_req_t                      buf_rd_i,
    output beat_t                            buf_rd_data_o,
    // Crypto client
    output logic                             cry_valid_o,
    output cry_client_req_t                  cry_o,
    input  logic                             cry_ready_i
);

  // Memory reads
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t rd_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       rd_any;

  nhn_rr_arb #(
      .N(NumMdMshrs)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_rd_i),
      .advance_i(rd_load_o),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_idx_o),
      .valid_o  (rd_any)
  );

  assign rd_load_o = rd_any && (!rd_req_valid_o || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      rd_req_o       <= '0;
    end else if (rd_load_o) begin
      rd_req_valid_o <= 1'b1;
      rd_req_o <= '{
          slot: trk_idx_t'(rd_idx_o),
          addr: links_i[rd_idx_o].addr,
          keyid: tree_keyid_i,
          port: '0,
          unique_wr: 1'b0
      };
    end else if (rd_req_ready_i) begin
      rd_req_valid_o <= 1'b0;
    end
  end

  // Memory writes
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t wr_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       wr_any;

  nhn_rr_arb #(
      .N(NumMdMshrs)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_wr_i),
      .advance_i(wr_load_o),
      .gnt_o    (wr_gnt),
      .gnt_idx_o(wr_idx_o),
      .valid_o  (wr_any)
  );

  assign wr_load_o = wr_any && (!wr_req_valid_o || wr_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_valid_o <= 1'b0;
      wr_req_o       <= '0;
    end else if (wr_load_o) begin
      wr_req_valid_o <= 1'b1;
      wr_req_o <= '{
          slot: trk_idx_t'(wr_idx_o),
          addr: links_i[wr_idx_o].addr,
          keyid: tree_keyid_i,
          port: '0,
          unique_wr: 1'b0
      };
    end else if (wr_req_ready_i) begin
      wr_req_valid_o <= 1'b0;
    end
  end

  // The memory port reads write-back beats with a fixed one-cycle latency
  always_ff @(posedge clk_i) begin
    if (buf_rd_valid_i) begin
      buf_rd_data_o <= data_i[md_mshr_t'(buf_rd_i.slot)][buf_rd_i.beat*BeatW+:BeatW];
    end
  end

  // Crypto requests: verify a fetched line or MAC a write-back
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t      cry_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            cry_any;
  cry_client_req_t cry_next;

  nhn_rr_arb #(
      .N(NumMdMshrs)
  ) u_cry_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_cry_i),
      .advance_i(cry_load_o),
      .gnt_o    (cry_gnt),
      .gnt_idx_o(cry_idx_o),
      .valid_o  (cry_any)
  );

  assign cry_load_o = cry_any && (!cry_valid_o || cry_ready_i);

  always_comb begin
    line_data_t data;
    md_kind_e   kind;
    cry_ctr_t   counter;
    data = data_i[cry_idx_o];
    kind = kind_i[cry_idx_o];
    if (kind == MdKindKeyId) begin
      counter = kid_ctr(epoch_i[region_i[cry_idx_o]], ctr_i[cry_idx_o]);
    end else if (top_i[cry_idx_o]) begin
      counter = node_ctr_root(node_ctr_t'(ctr_i[cry_idx_o]));
    end else begin
      counter = node_ctr_region(epoch_i[region_i[cry_idx_o]], node_ctr_t'(ctr_i[cry_idx_o]));
    end
    if (kind != MdKindLeaf) data[LineW-1-:MacW] = '0;
    cry_next = '{
        req: '{
            op: CryMac,
            keyid: tree_keyid_i,
            addr: links_i[cry_idx_o].addr,
            counter: counter,
            data: data
        },
        tag: cry_tag_t'(cry_idx_o),
        check: verify_i[cry_idx_o],
        expect_mac: (kind == MdKindLeaf) ? mac_i[cry_idx_o] : line_mac(data_i[cry_idx_o])
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cry_valid_o <= 1'b0;
      cry_o       <= '0;
    end else if (cry_load_o) begin
      cry_valid_o <= 1'b1;
      cry_o       <= cry_next;
    end else if (cry_ready_i) begin
      cry_valid_o <= 1'b0;
    end
  end

  `NHN_ASSERT_HANDSHAKE(rd_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(wr_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(cry_stable, cry_valid_o, cry_ready_i, cry_o, clk_i, rst_ni)

endmodule
