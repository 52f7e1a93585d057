// Snoop filter way selection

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
endmodule
