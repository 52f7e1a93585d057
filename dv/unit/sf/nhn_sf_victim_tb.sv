// Way selection testbench

module nhn_sf_victim_tb;
  import nhn_pkg::*;

  localparam int unsigned RandomVectors = 200000;

  sf_set_entries_t entries;
  sf_tag_t         tag;
  sf_way_mask_t    busy;
  sf_way_t         start_way;
  logic            hit;
  sf_way_t         hit_way;
  logic            free;
  sf_way_t         free_way;
  logic            victim;
  sf_way_t         victim_way;

  nhn_sf_victim u_dut (
      .entries_i   (entries),
      .tag_i       (tag),
      .busy_i      (busy),
      .start_way_i (start_way),
      .hit_o       (hit),
      .hit_way_o   (hit_way),
      .free_o      (free),
      .free_way_o  (free_way),
      .victim_o    (victim),
      .victim_way_o(victim_way)
  );

  int unsigned vectors;
  int unsigned hits;
  int unsigned frees;
  int unsigned victims;
  int unsigned wraps;

  task automatic fail(string msg);
    $display("TEST FAILED: %s (vector %0d)", msg, vectors);
    $error("%s", msg);
    $finish;
  endtask

  // Reference search: walk the ways from the start, one at a time
  function automatic int first_way(sf_way_mask_t candidates, int start);
    for (int step = 0; step < SfWays; step++) begin
      int way;
      way = (start + step) % SfWays;
      if (candidates[way]) return way;
    end
    return -1;
  endfunction

  // Apply one vector and compare every output with the reference
  task automatic check_vector();
    sf_way_mask_t tag_match;
    sf_way_mask_t invalid_idle;
    sf_way_mask_t valid_idle;
    int           ref_hit;
    int           ref_free;
    int           ref_victim;

    tag_match    = '0;
    invalid_idle = '0;
    valid_idle   = '0;
    for (int w = 0; w < SfWays; w++) begin
      tag_match[w]    = entries[w].valid && entries[w].tag == tag;
      invalid_idle[w] = !entries[w].valid && !busy[w];
      valid_idle[w]   = entries[w].valid && !busy[w];
    end
    ref_hit = -1;
    for (int w = 0; w < SfWays; w++) if (tag_match[w]) ref_hit = w;
    ref_free   = first_way(invalid_idle, start_way);
    ref_victim = first_way(valid_idle, start_way);

    #1;
    vectors++;
    if (hit !== (ref_hit >= 0)) fail($sformatf("hit %b, expected %0d", hit, ref_hit));
    if (ref_hit >= 0 && hit_way !== sf_way_t'(ref_hit)) begin
      fail($sformatf("hit way %0d, expected %0d", hit_way, ref_hit));
    end
    if (free !== (ref_free >= 0)) fail($sformatf("free %b, expected way %0d", free, ref_free));
    if (ref_free >= 0 && free_way !== sf_way_t'(ref_free)) begin
      fail($sformatf("free way %0d, expected %0d", free_way, ref_free));
    end
    if (victim !== (ref_victim >= 0)) begin
      fail($sformatf("victim %b, expected way %0d", victim, ref_victim));
    end
    if (ref_victim >= 0 && victim_way !== sf_way_t'(ref_victim)) begin
      fail($sformatf("victim way %0d, expected %0d", victim_way, ref_victim));
    end
    hits += ref_hit >= 0;
    frees += ref_free >= 0;
    victims += ref_victim >= 0;
    wraps += (ref_free >= 0 && ref_free < start_way) || (ref_victim >= 0 && ref_victim < start_way);
  endtask

  // Draw a mask with a chosen density, including all and none
  function automatic sf_way_mask_t random_mask();
    case ($urandom % 6)
      0: return '0;
      1: return '1;
      2: return sf_way_mask_t'($urandom) & sf_way_mask_t'($urandom);
      3: return sf_way_mask_t'($urandom) | sf_way_mask_t'($urandom);
      4: return ~(sf_way_mask_t'(1) << ($urandom % SfWays));
      default: return sf_way_mask_t'($urandom);
    endcase
  endfunction

  // Fill a set whose tags come from a small pool, keeping at most one valid match
  task automatic random_vector();
    sf_way_mask_t valid;
    sf_tag_t      pool  [4];
    int           keep;

    foreach (pool[i]) pool[i] = sf_tag_t'($urandom);
    valid = random_mask();
    for (int w = 0; w < SfWays; w++) begin
      entries[w].valid     = valid[w];
      entries[w].is_unique = 1'($urandom);
      entries[w].presence  = core_mask_t'($urandom);
      entries[w].owner     = keyid_t'($urandom);
      entries[w].poison    = 1'($urandom);
      entries[w].tag       = ($urandom % 3 == 0) ? sf_tag_t'($urandom) : pool[$urandom%4];
    end
    tag       = ($urandom % 4 == 0) ? sf_tag_t'($urandom) : pool[$urandom%4];
    busy      = random_mask();
    start_way = sf_way_t'($urandom);

    keep      = -1;
    for (int w = 0; w < SfWays; w++) begin
      if (entries[w].valid && entries[w].tag == tag) begin
        if (keep < 0 && $urandom % 2) keep = w;
        else entries[w].tag = ~tag;
      end
    end
  endtask

  initial begin
    vectors = 0;
    hits    = 0;
    frees   = 0;
    victims = 0;
    wraps   = 0;
    $display("nhn_sf_victim_tb: %0d ways", SfWays);

    $display("victim: one candidate at every way from every start");
    for (int start = 0; start < SfWays; start++) begin
      for (int way = 0; way < SfWays; way++) begin
        for (int kind = 0; kind < 2; kind++) begin
          for (int w = 0; w < SfWays; w++) begin
            entries[w]       = '0;
            entries[w].valid = (kind == 0) ? (w != way) : (w == way);
            entries[w].tag   = sf_tag_t'(w);
          end
          tag       = sf_tag_t'(way);
          busy      = '0;
          start_way = sf_way_t'(start);
          check_vector();
        end
      end
    end

    $display("victim: busy ways are never free or victim");
    for (int start = 0; start < SfWays; start++) begin
      for (int w = 0; w < SfWays; w++) begin
        entries[w]       = '0;
        entries[w].valid = w % 2;
        entries[w].tag   = sf_tag_t'(w + 1);
      end
      tag       = '0;
      busy      = '1;
      start_way = sf_way_t'(start);
      check_vector();
      if (free || victim) fail("busy way returned");
    end

    $display("victim: %0d random vectors", RandomVectors);
    for (int i = 0; i < RandomVectors; i++) begin
      random_vector();
      check_vector();
      if (i % 50000 == 0) $display("victim: vector %0d", i);
    end

    $display("victim: %0d vectors, %0d hits, %0d free, %0d victims, %0d wrapped", vectors, hits,
             frees, victims, wraps);
    if (hits == 0 || frees == 0 || victims == 0 || wraps == 0) fail("a case was never exercised");
    $display("TEST PASSED");
    $finish;
  end

endmodule
