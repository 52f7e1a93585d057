// Memory protection requests to the memory port

`include "nhn_assert.svh"

module nhn_mp_mreq
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_data_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Trackers' requests and whether their region is plaintext
    input  logic                   mrd_req_valid_i,
    input  mem_req_t               mrd_req_i,
    input  logic                   rd_plain_i,
    input  logic                   mwr_req_valid_i,
    input  mem_req_t               mwr_req_i,
    input  logic                   wr_plain_i,
    output logic                   rd_pass_o,
    output logic                   wr_pass_o,
    output logic                   pt_rd_ready_o,
    output logic                   pt_wr_ready_o,
    // Our own reads and writes
    input  op_t       [NumOps-1:0] op_i,
    input  op_mask_t               mrd_want_i,
    input  op_mask_t               mwr_want_i,
    output logic                   my_rd_take_o,
    output op_idx_t                my_rd_idx_o,
    output logic                   my_wr_take_o,
    output op_idx_t                my_wr_idx_o,
    // Memory port
    output logic                   mem_mrd_req_valid_o,
    output mem_req_t               mem_mrd_req_o,
    input  logic                   mem_mrd_req_ready_i,
    output logic                   mem_mwr_req_valid_o,
    output mem_req_t               mem_mwr_req_o,
    input  logic                   mem_mwr_req_ready_i,
    // Done events of the memory port, ours and the trackers'
    input  trk_mask_t              rd_owned_i,
    input  trk_mask_t              wr_owned_i,

    // Only the slots of the done events are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      mem_mrd_done_valid_i,
    input  mem_done_t mem_mrd_done_i,
    input  logic      mem_mwr_done_valid_i,
    input  mem_done_t mem_mwr_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      own_rd_done_o,
    output logic      own_wr_done_o,
    output logic      pt_rd_done_o,
    output logic      pt_wr_done_o
);

  logic     rd_pass;
  logic     wr_pass;
  logic     pt_rd;
  logic     pt_wr;
  logic     my_rd_valid;
  op_idx_t  my_rd_idx;
  logic     my_wr_valid;
  op_idx_t  my_wr_idx;
  logic     sel_my_rd;
  logic     sel_my_wr;
  logic     rd_lock_q;
  logic     rd_lock_mine_q;
  logic     wr_lock_q;
  logic     wr_lock_mine_q;
  logic     rd_favor_mine_q;
  logic     wr_favor_mine_q;

  // Only the index outputs of the picks are used
  /* verilator lint_off UNUSEDSIGNAL */
  op_mask_t my_rd_gnt;
  op_mask_t my_wr_gnt;
  logic     my_rd_flag;
  logic     my_wr_flag;
  /* verilator lint_on UNUSEDSIGNAL */

  // A plaintext request shown to the memory port stays plaintext until taken
  assign rd_pass = rd_plain_i || (rd_lock_q && !rd_lock_mine_q);
  assign wr_pass = wr_plain_i || (wr_lock_q && !wr_lock_mine_q);
  assign pt_rd   = mrd_req_valid_i && rd_pass;
  assign pt_wr   = mwr_req_valid_i && wr_pass;

  // Pick one read and one write of our own
  nhn_mp_pick #(
      .N(NumOps)
  ) u_mrd_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (mrd_want_i),
      .valid_o (my_rd_valid),
      .idx_o   (my_rd_idx),
      .onehot_o(my_rd_gnt),
      .flag_i  ('0),
      .flag_o  (my_rd_flag),
      .take_i  (my_rd_take_o)
  );

  nhn_mp_pick #(
      .N(NumOps)
  ) u_mwr_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (mwr_want_i),
      .valid_o (my_wr_valid),
      .idx_o   (my_wr_idx),
      .onehot_o(my_wr_gnt),
      .flag_i  ('0),
      .flag_o  (my_wr_flag),
      .take_i  (my_wr_take_o)
  );

  // Choose between the trackers' plaintext request and one of our own
  assign sel_my_rd = rd_lock_q ? rd_lock_mine_q : (my_rd_valid && (!pt_rd || rd_favor_mine_q));
  assign sel_my_wr = wr_lock_q ? wr_lock_mine_q : (my_wr_valid && (!pt_wr || wr_favor_mine_q));

  assign mem_mrd_req_valid_o = sel_my_rd || pt_rd;
  assign mem_mwr_req_valid_o = sel_my_wr || pt_wr;
  always_comb begin
    if (sel_my_rd) begin
      mem_mrd_req_o = '{
          slot: op_i[my_rd_idx].slot,
          addr: line_axi_addr(op_i[my_rd_idx].line),
          keyid: op_i[my_rd_idx].keyid,
          port: op_i[my_rd_idx].port,
          unique_wr: 1'b0
      };
    end else begin
      mem_mrd_req_o = mrd_req_i;
    end
    if (sel_my_wr) begin
      mem_mwr_req_o = '{
          slot: op_i[my_wr_idx].slot,
          addr: line_axi_addr(op_i[my_wr_idx].line),
          keyid: op_i[my_wr_idx].keyid,
          port: op_i[my_wr_idx].port,
          unique_wr: 1'b0
      };
    end else begin
      mem_mwr_req_o = mwr_req_i;
    end
  end

  assign my_rd_take_o  = sel_my_rd && mem_mrd_req_ready_i;
  assign my_wr_take_o  = sel_my_wr && mem_mwr_req_ready_i;
  assign my_rd_idx_o   = my_rd_idx;
  assign my_wr_idx_o   = my_wr_idx;
  assign rd_pass_o     = rd_pass;
  assign wr_pass_o     = wr_pass;
  assign pt_rd_ready_o = !sel_my_rd && mem_mrd_req_ready_i;
  assign pt_wr_ready_o = !sel_my_wr && mem_mwr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lock_q       <= 1'b0;
      rd_lock_mine_q  <= 1'b0;
      wr_lock_q       <= 1'b0;
      wr_lock_mine_q  <= 1'b0;
      rd_favor_mine_q <= 1'b0;
      wr_favor_mine_q <= 1'b0;
    end else begin
      rd_lock_q      <= mem_mrd_req_valid_o && !mem_mrd_req_ready_i;
      rd_lock_mine_q <= sel_my_rd;
      wr_lock_q      <= mem_mwr_req_valid_o && !mem_mwr_req_ready_i;
      wr_lock_mine_q <= sel_my_wr;
      if (my_rd_take_o) begin
        rd_favor_mine_q <= 1'b0;
      end else if (my_rd_valid && pt_rd && mem_mrd_req_ready_i) begin
        rd_favor_mine_q <= 1'b1;
      end
      if (my_wr_take_o) begin
        wr_favor_mine_q <= 1'b0;
      end else if (my_wr_valid && pt_wr && mem_mwr_req_ready_i) begin
        wr_favor_mine_q <= 1'b1;
      end
    end
  end

  // Separate memory port done events of our slots from the rest
  assign own_rd_done_o = mem_mrd_done_valid_i && rd_owned_i[mem_mrd_done_i.slot];
  assign own_wr_done_o = mem_mwr_done_valid_i && wr_owned_i[mem_mwr_done_i.slot];
  assign pt_rd_done_o  = mem_mrd_done_valid_i && !own_rd_done_o;
  assign pt_wr_done_o  = mem_mwr_done_valid_i && !own_wr_done_o;

  `NHN_ASSERT_HANDSHAKE(mem_mrd_req_hold, mem_mrd_req_valid_o, mem_mrd_req_ready_i, mem_mrd_req_o,
                        clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mem_mwr_req_hold, mem_mwr_req_valid_o, mem_mwr_req_ready_i, mem_mwr_req_o,
                        clk_i, rst_ni)
  `NHN_ASSERT(held_read_ours, rd_lock_q && rd_lock_mine_q |-> my_rd_valid, clk_i, rst_ni)
  `NHN_ASSERT(held_write_ours, wr_lock_q && wr_lock_mine_q |-> my_wr_valid, clk_i, rst_ni)
  `NHN_ASSERT(read_lock_after_stall, rd_lock_q |-> $past
                                     (mem_mrd_req_valid_o && !mem_mrd_req_ready_i), clk_i, rst_ni)
  `NHN_ASSERT(write_lock_after_stall, wr_lock_q |-> $past
                                      (mem_mwr_req_valid_o && !mem_mwr_req_ready_i), clk_i, rst_ni)

endmodule
