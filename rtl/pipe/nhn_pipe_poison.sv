// Table of poisoned lines

`include "nhn_assert.svh"

module nhn_pipe_poison
  import nhn_pkg::*;
  import nhn_pipe_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Lookup in E, answered in C
    input  line_addr_t                    lookup_addr_i,
    output logic                          hit_o,
    output poison_idx_t                   slot_o,
    output sf_entry_t                     entry_o,
    // Write from D
    input  logic                          wr_en_i,
    input  logic                          wr_new_i,
    input  poison_idx_t                   wr_slot_i,
    input  line_addr_t                    wr_addr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sf_entry_t                     wr_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Lines of a purged set that list cores, found in R and answered in E
    input  sf_set_t                       scan_set_i,
    input  region_t                       scan_region_i,
    output logic                          scan_hit_o,
    output logic                          scan_more_o,
    output poison_idx_t                   scan_slot_o,
    output victim_info_t                  scan_line_o,
    // Clear of a purged set, and of the line it takes as a victim
    input  logic                          clear_i,
    input  sf_set_t                       clear_set_i,
    input  region_t                       clear_region_i,
    input  logic                          take_i,
    input  poison_idx_t                   take_slot_i,
    // Line moved into the filter way that a repair writes, at the slot of the write
    input  logic                          drop_i,
    // Every line in use, and the lockdown of a line that finds the table full
    output logic                          full_o,
    output logic         [NumRegions-1:0] region_lock_o
);

  typedef struct packed {
    logic       is_unique;
    core_mask_t presence;
    keyid_t     owner;
    logic       poison;
    line_addr_t addr;
  } poison_line_t;

  logic         [PoisonEntries-1:0] valid_q;
  poison_line_t [PoisonEntries-1:0] line_q;
  logic                             hit_q;
  poison_idx_t                      slot_q;
  logic                             lock_q;
  region_t                          lock_region_q;

  logic         [PoisonEntries-1:0] match;
  logic         [PoisonEntries-1:0] cleared;
  logic         [PoisonEntries-1:0] held_cores;
  logic         [PoisonEntries-1:0] scan_match;
  logic         [PoisonEntries-1:0] scan_first;
  poison_idx_t                      scan_slot;
  logic                             scan_any;
  logic                             scan_hit_q;
  logic                             scan_more_q;
  poison_idx_t                      scan_slot_q;
  // Only the index of the free entry is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [PoisonEntries-1:0] free_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             free;
  poison_idx_t                      free_slot;
  logic                             keep;
  logic                             write;
  poison_idx_t                      write_slot;
  logic                             overflow;

  // Compare every entry with the line in E
  always_comb begin
    for (int e = 0; e < PoisonEntries; e++) begin
      match[e] = valid_q[e] && (line_q[e].addr == lookup_addr_i);
    end
  end

  // Read the entry that hit, as a filter entry
  always_comb begin
    entry_o           = '0;
    entry_o.valid     = hit_q;
    entry_o.is_unique = line_q[slot_q].is_unique;
    entry_o.presence  = line_q[slot_q].presence;
    entry_o.owner     = line_q[slot_q].owner;
    entry_o.poison    = line_q[slot_q].poison;
    entry_o.tag       = line_tag(line_q[slot_q].addr);
  end

  assign hit_o  = hit_q;
  assign slot_o = slot_q;

  // Find the first free entry
  nhn_prio_enc #(
      .N(PoisonEntries)
  ) u_free_pick (
      .req_i   (~valid_q),
      .onehot_o(free_onehot),
      .idx_o   (free_slot),
      .valid_o (free)
  );

  // Keep a line while it is poisoned or lists a core
  assign keep = wr_entry_i.valid && (wr_entry_i.poison || (wr_entry_i.presence != '0));
  assign write = wr_en_i && (!wr_new_i || (keep && free));
  assign write_slot = wr_new_i ? free_slot : wr_slot_i;
  assign overflow = wr_en_i && wr_new_i && keep && !free;
  assign full_o = !free;

  // Find the region's lines of a purged set. Those that list cores are taken as victims one
  // per visit, and the others are cleared with their marks.
  always_comb begin
    for (int e = 0; e < PoisonEntries; e++) begin
      held_cores[e] = line_q[e].presence != '0;
      scan_match[e] = valid_q[e] && held_cores[e] && (line_set(line_q[e].addr) == scan_set_i) &&
          (line_region(line_q[e].addr) == scan_region_i);
    end
  end

  nhn_prio_enc #(
      .N(PoisonEntries)
  ) u_scan_pick (
      .req_i   (scan_match),
      .onehot_o(scan_first),
      .idx_o   (scan_slot),
      .valid_o (scan_any)
  );

  always_comb begin
    for (int e = 0; e < PoisonEntries; e++) begin
      cleared[e] = valid_q[e] &&
          ((clear_i && !held_cores[e] && (line_set(line_q[e].addr) == clear_set_i) &&
            (line_region(line_q[e].addr) == clear_region_i)) ||
           (take_i && (take_slot_i == poison_idx_t'(e))) ||
           (drop_i && (wr_slot_i == poison_idx_t'(e))));
    end
  end

  // Describe the scanned line as a victim
  always_comb begin
    scan_line_o           = '0;
    scan_line_o.addr      = line_q[scan_slot_q].addr;
    scan_line_o.holders   = line_q[scan_slot_q].presence;
    scan_line_o.is_unique = line_q[scan_slot_q].is_unique;
    scan_line_o.owner     = line_q[scan_slot_q].owner;
    scan_line_o.poison    = line_q[scan_slot_q].poison;
  end

  assign scan_hit_o  = scan_hit_q;
  assign scan_more_o = scan_more_q;
  assign scan_slot_o = scan_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      line_q <= '0;
      hit_q <= 1'b0;
      slot_q <= '0;
      scan_hit_q <= 1'b0;
      scan_more_q <= 1'b0;
      scan_slot_q <= '0;
      lock_q <= 1'b0;
      lock_region_q <= '0;
    end else begin
      valid_q <= valid_q & ~cleared;
      if (write) begin
        valid_q[write_slot]          <= keep;
        line_q[write_slot].is_unique <= wr_entry_i.is_unique;
        line_q[write_slot].presence  <= wr_entry_i.presence;
        line_q[write_slot].owner     <= wr_entry_i.owner;
        line_q[write_slot].poison    <= wr_entry_i.poison;
        line_q[write_slot].addr      <= wr_addr_i;
      end

      hit_q  <= match != '0;
      slot_q <= '0;
      for (int e = 0; e < PoisonEntries; e++) begin
        if (match[e]) begin
          slot_q <= poison_idx_t'(e);
        end
      end

      scan_hit_q <= scan_any;
      scan_more_q <= (scan_match & ~scan_first) != '0;
      scan_slot_q <= scan_slot;

      lock_q <= overflow;
      if (overflow) begin
        lock_region_q <= line_region(wr_addr_i);
      end
    end
  end

  // Decode the locked region after the flops, which keeps the decode off the path from D
  always_comb begin
    region_lock_o = '0;
    region_lock_o[lock_region_q] = lock_q;
  end

  `NHN_ASSERT_ONEHOT0(one_line_match, match, clk_i, rst_ni)
  `NHN_ASSERT(update_valid_entry,
              wr_en_i && !wr_new_i |-> valid_q[wr_slot_i] && line_q[wr_slot_i].addr == wr_addr_i,
              clk_i, rst_ni)
`ifndef SYNTHESIS
  logic [PoisonEntries-1:0] wr_match;

  always_comb begin
    for (int e = 0; e < PoisonEntries; e++) begin
      wr_match[e] = valid_q[e] && (line_q[e].addr == wr_addr_i);
    end
  end
`endif

  `NHN_ASSERT(new_line_absent, wr_en_i && wr_new_i |-> wr_match == '0, clk_i, rst_ni)
  `NHN_ASSERT(no_write_while_clear, clear_i || take_i |-> !wr_en_i, clk_i, rst_ni)
  `NHN_ASSERT(take_listed_line, take_i |-> valid_q[take_slot_i] && held_cores[take_slot_i], clk_i,
              rst_ni)
  `NHN_ASSERT(drop_valid_line,
              drop_i |-> !wr_en_i && valid_q[wr_slot_i] && line_q[wr_slot_i].addr == wr_addr_i,
              clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(control_known, {hit_o, region_lock_o}, clk_i, rst_ni)

endmodule
