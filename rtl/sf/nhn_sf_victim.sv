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

  sf_way_mask_t       match;
  sf_way_mask_t       free_cand;
  sf_way_mask_t       victim_cand;
  sf_way_mask_t       from_start;
  sf_way_mask_t [3:0] search;
  // Only the indices and valid flags of the searches are used
  /* verilator lint_off UNUSEDSIGNAL */
  sf_way_mask_t [3:0] search_first;
  /* verilator lint_on UNUSEDSIGNAL */
  sf_way_t      [3:0] search_way;
  logic         [3:0] search_any;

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

  // Take the first candidate at or after the start way, wrapping to the lowest. The start
  // mask comes from a register, so no rotation or add follows the candidates.
  assign search = {victim_cand, victim_cand & from_start, free_cand, free_cand & from_start};

  for (genvar k = 0; k < 4; k++) begin : g_search
    nhn_prio_enc #(
        .N(SfWays)
    ) u_pick (
        .req_i   (search[k]),
        .onehot_o(search_first[k]),
        .idx_o   (search_way[k]),
        .valid_o (search_any[k])
    );
  end

  assign free_o = search_any[1];
  assign free_way_o = search_any[0] ? search_way[0] : search_any[1] ? search_way[1] : start_way_i;
  assign victim_o = search_any[3];
  assign victim_way_o = search_any[2] ? search_way[2] : search_any[3] ? search_way[3] : start_way_i;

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
