// Metadata cache set sweeps

`include "nhn_assert.svh"

module nhn_md_seq
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Region operations from the clients
    input  logic                    req_valid_i,
    input  md_op_e                  req_op_i,
    input  region_t                 req_region_i,
    input  md_tag_t                 req_tag_i,
    input  md_dst_e                 req_dst_i,
    output logic                    req_ready_o,
    // Issue
    output logic                    op_valid_o,
    output md_op_t                  op_o,
    output logic                    urgent_o,
    output logic                    hold_clients_o,
    input  logic                    op_ready_i,
    // Progress
    input  logic                    sweep_found_i,
    input  logic    [PipeDepth-1:0] busy_valid_i,
    input  logic    [    MdMshrW:0] mshr_free_i
);

  typedef enum logic [2:0] {
    SqClear,
    SqIdle,
    SqSweep,
    SqWait,
    SqDone
  } seq_state_e;

  seq_state_e state_q;
  md_set_t    set_q;
  logic       clean_q;
  logic       found_q;
  region_t    region_q;
  md_tag_t    tag_q;
  md_dst_e    dst_q;
  logic       last_set;
  logic       settled;

  assign last_set = set_q == md_set_t'(MdSets - 1);
  assign settled = busy_valid_i == '0 && !op_valid_o && 32'(mshr_free_i) == NumMdMshrs;

  assign req_ready_o = state_q == SqIdle;
  assign hold_clients_o = state_q != SqIdle;
  assign urgent_o = state_q == SqClear;

  always_comb begin
    op_valid_o  = state_q == SqClear || state_q == SqSweep || state_q == SqDone;
    op_o        = '0;
    op_o.pop    = (state_q == SqClear) ? PopClear : (state_q == SqDone) ? PopDone : PopSweep;
    op_o.line   = md_line_t'(set_q);
    op_o.region = region_q;
    op_o.clean  = clean_q;
    op_o.tag    = tag_q;
    op_o.dst    = dst_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= SqClear;
      set_q    <= '0;
      clean_q  <= 1'b0;
      found_q  <= 1'b0;
      region_q <= '0;
      tag_q    <= '0;
      dst_q    <= DstSer;
    end else begin
      if (sweep_found_i || 32'(mshr_free_i) != NumMdMshrs) found_q <= 1'b1;
      case (state_q)
        SqClear: begin
          if (op_ready_i) begin
            set_q <= set_q + md_set_t'(1);
            if (last_set) state_q <= SqIdle;
          end
        end
        SqIdle: begin
          if (req_valid_i) begin
            state_q  <= SqSweep;
            set_q    <= '0;
            clean_q  <= req_op_i == MdOpCleanInv;
            found_q  <= 1'b0;
            region_q <= req_region_i;
            tag_q    <= req_tag_i;
            dst_q    <= req_dst_i;
          end
        end
        SqSweep: begin
          if (op_ready_i) begin
            set_q <= set_q + md_set_t'(1);
            if (last_set) state_q <= clean_q ? SqWait : SqDone;
          end
        end
        SqWait: begin
          // Repeat the pass until one finds nothing and no walk ran meanwhile
          if (settled && !sweep_found_i) begin
            found_q <= 1'b0;
            state_q <= found_q ? SqSweep : SqDone;
          end
        end
        SqDone: begin
          if (op_ready_i) state_q <= SqIdle;
        end
        default: state_q <= SqIdle;
      endcase
    end
  end

  `NHN_ASSERT(region_ops_only,
              req_valid_i && req_ready_o |-> req_op_i == MdOpInvRegion || req_op_i == MdOpCleanInv,
              clk_i, rst_ni)

endmodule
