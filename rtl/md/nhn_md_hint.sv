// Metadata cache parent hints

`include "nhn_assert.svh"

module nhn_md_hint
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Clear every hint, or those whose parent left the cache
    input  logic         clear_i,
    input  logic         left_i,
    input  set_group_t   left_group_i,
    input  parent_hash_t left_hash_i,
    // Hint of an installed way
    input  logic         install_i,
    input  md_set_t      set_i,
    input  md_way_t      way_i,
    input  logic         seen_i,
    input  parent_hash_t child_hash_i,
    // Hints of a set
    input  md_set_t      read_set_i,
    output md_way_mask_t seen_o
);

  md_way_mask_t seen_q[MdSets];
  parent_hash_t hash_q[MdSets] [MdWays];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < MdSets; s++) seen_q[s] <= '0;
    end else begin
      for (int s = 0; s < MdSets; s++) begin
        if (clear_i) begin
          seen_q[s] <= '0;
        end else if (left_i && set_group_t'(s >> TreeSlotW) == left_group_i) begin
          for (int w = 0; w < MdWays; w++) begin
            if (hash_q[s][w] == left_hash_i) seen_q[s][w] <= 1'b0;
          end
        end
      end
      if (install_i) seen_q[set_i][way_i] <= seen_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_i) hash_q[set_i][way_i] <= child_hash_i;
  end

  assign seen_o = seen_q[read_set_i];

endmodule
