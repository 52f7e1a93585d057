// Snoop filter way selection

`include "nhn_assert.svh"

module nhn_sf_victim
  import nhn_pkg::*;
(
    input  sf_set_entries_t entries_i,
    input  sf_tag_t         tag_i,
    input  sf_way_mask_t    busy_i,
    input  sf_way_t         start_way_i,
    output logic            hit_o,
    output sf_way_t         hit_way_o,
    output logic            free_o,
    output sf_way_t         free_way_o,
    output logic            victim_o,
    output sf_way_t         victim_way_o
);

  // Index of the lowest set bit
  function automatic sf_way_t lowest_way(sf_way_mask_t mask);
    sf_way_t way;
    way = '0;
    for (int w = SfWays - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = sf_way_t'(w);
      end
    end
    return way;
  endfunction

  // First candidate at or after the start way, wrapping to the lowest. The
  // start mask comes from a register, so no rotation or add follows the
  // candidates.
  function automatic sf_way_t first_from_start(sf_way_mask_t cand, sf_way_mask_t from_start,
                                               sf_way_t start);
    if ((cand & from_start) != '0) begin
      return lowest_way(cand & from_start);
    end else if (cand != '0) begin
      return lowest_way(cand);
    end
    return start;
  endfunction

  sf_way_mask_t match;
  sf_way_mask_t free_cand;
  sf_way_mask_t victim_cand;
  sf_way_mask_t from_start;

  // Classify every way
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      match[w]       = entries_i[w].valid && (entries_i[w].tag == tag_i);
      free_cand[w]   = !entries_i[w].valid && !busy_i[w];
      victim_cand[w] = entries_i[w].valid && !busy_i[w];
    end
  end

  // Encode the single hit
  always_comb begin
    hit_way_o = '0;
    for (int w = 0; w < SfWays; w++) begin
      if (match[w]) begin
        hit_way_o = hit_way_o | sf_way_t'(w);
      end
    end
  end

  assign hit_o = |match;

  // Search upward from the start way with wrap-around
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      from_start[w] = sf_way_t'(w) >= start_way_i;
    end
  end

  assign free_o       = |free_cand;
  assign free_way_o   = first_from_start(free_cand, from_start, start_way_i);
  assign victim_o     = |victim_cand;
  assign victim_way_o = first_from_start(victim_cand, from_start, start_way_i);

  // Let the way index wrap at the set size
  `NHN_ASSERT_INIT(WaysPow2, SfWays == (1 << SfWayW))

`ifndef SYNTHESIS
`ifndef NHN_NO_ASSERT
  // Check only settled known inputs, because stage C carries unknown data when empty
  always_comb begin
    if (!$isunknown(match)) begin
      HitOneHot :
      assert final ($onehot0(match))
      else $error("%m: HitOneHot");
    end
    if (!$isunknown({entries_i, tag_i, busy_i, start_way_i})) begin
      OutputsKnown :
      assert final (!$isunknown({hit_o, hit_way_o, free_o, free_way_o, victim_o, victim_way_o}))
      else $error("%m: OutputsKnown");
    end
  end
`endif
`endif

endmodule
