// Region purge way selection

`include "nhn_assert.svh"

module nhn_pipe_purge
  import nhn_pkg::*;
(
    input  sf_set_entries_t entries_i,
    input  sf_set_t         set_i,
    input  sf_way_mask_t    busy_i,
    input  region_t         region_i,
    output logic            take_o,
    output sf_way_t         way_o,
    output logic            more_o
);

  sf_way_mask_t in_region;
  sf_way_mask_t free_ways;
  sf_way_mask_t first;
  sf_way_mask_t rest;

  // Find the valid ways whose line lies in the region
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      in_region[w] = entries_i[w].valid &&
          (line_region(line_addr_t'({entries_i[w].tag, set_i})) == region_i);
    end
  end

  // Take the lowest way that no tracker holds
  assign free_ways = in_region & ~busy_i;

  nhn_prio_enc #(
      .N(SfWays)
  ) u_take_pick (
      .req_i   (free_ways),
      .onehot_o(first),
      .idx_o   (way_o),
      .valid_o (take_o)
  );

  // Ask for the set again while another region way is left or held
  assign rest   = free_ways & ~first;
  assign more_o = (rest != '0) || ((in_region & busy_i) != '0);

  `NHN_ASSERT_INIT(region_in_tag, RegionW <= SfTagW)

endmodule
