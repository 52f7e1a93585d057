// Directed and random tests of the metadata subsystem

page_addr_t pages[$];

// Pages in a few regions, some of them on one leaf set so that lines evict
function automatic void pick_pages(int unsigned count, int unsigned collide);
  pages.delete();
  for (int i = 0; i < count; i++) begin
    int unsigned rest;
    rest = $urandom_range(18'h3FFFF);
    if (i < collide) rest = (rest & ~32'hF) | 32'h5;
    pages.push_back(page_of(region_t'(3 + i % 3), rest));
  end
endfunction

task automatic read_pages(bit kid);
  foreach (pages[i]) begin
    send(0, MdOpRead, md_leaf_line(pages[i]));
    if (kid && !no_kid) send(0, MdOpRead, md_kid_line(pages[i]));
  end
  drain();
endtask

task automatic test_lazy();
  pick_pages(24, 8);
  read_pages(1'b1);
  if (mem_reads != 0) fail($sformatf("%0d memory reads for never-written pages", mem_reads));
  expect_no_reports();
endtask

task automatic test_incr();
  pick_pages(40, 16);
  for (int n = 0; n < 800; n++) begin
    int unsigned p;
    p = $urandom_range(pages.size() - 1);
    write_line(pages[p], page_line_t'($urandom_range(63)), keyid_t'($urandom));
    if ($urandom_range(7) == 0)
      send(0, MdOpRead, md_leaf_line(pages[$urandom_range(pages.size()-1)]));
  end
  drain();
  $display("TB: read back after %0d writes", mem_writes);
  read_pages(1'b1);
  clean_invalidate();
  $display("TB: read back from memory");
  read_pages(1'b1);
  expect_no_reports();
endtask

task automatic test_b2b();
  page_addr_t page;
  page = page_of(region_t'(7), 18'h123);

  // Back-to-back increments of one minor, past its maximum
  send(0, MdOpSetKeyId, md_kid_line(page), 6'd9, 64'd3);
  for (int n = 0; n < 130; n++) send(0, MdOpIncrMinor, md_leaf_line(page), 6'd9);
  drain();

  // Same-cycle operations on both clients, on the leaf and the key ID line
  for (int n = 0; n < 20; n++) begin
    fork
      send(0, MdOpIncrMinor, md_leaf_line(page), page_line_t'(n));
      send(1, MdOpSetKeyId, md_kid_line(page), page_line_t'(n), md_word_t'(n));
    join
  end
  drain();
  clean_invalidate();
  send(0, MdOpRead, md_leaf_line(page));
  send(0, MdOpRead, md_kid_line(page));
  drain();
  expect_no_reports();
endtask

task automatic test_kidmac();
  pick_pages(16, 4);
  foreach (pages[i]) begin
    for (int j = 0; j < 4; j++)
    write_line(pages[i], page_line_t'($urandom_range(63)), keyid_t'($urandom));
    send(0, MdOpSetWord, md_dmac_line({pages[i], 6'd8}), page_line_t'(i % 8), {$urandom, $urandom});
  end
  drain();
  foreach (pages[i]) send(0, MdOpRead, md_dmac_line({pages[i], 6'd8}));
  read_pages(1'b1);
  clean_invalidate();
  foreach (pages[i]) send(0, MdOpRead, md_dmac_line({pages[i], 6'd8}));
  read_pages(1'b1);
  expect_no_reports();
endtask

// Change one stored bit of a line in memory
task automatic flip_memory(md_line_t line, int unsigned bit_index);
  line_data_t d;
  d = mem_line(line);
  d[bit_index] = !d[bit_index];
  mem[line] = d;
endtask

task automatic expect_fail_read(md_line_t line);
  expect_fail_all = 1'b1;
  send(0, MdOpRead, line);
  drain();
  expect_fail_all = 1'b0;
endtask

task automatic test_attack();
  page_addr_t victim[4];
  for (int i = 0; i < 4; i++) begin
    victim[i] = page_of(region_t'(10 + i), 18'h2A00 + 18'(i));
    for (int j = 0; j < 3; j++) write_line(victim[i], page_line_t'(j), keyid_t'(j + 1));
  end
  drain();
  clean_invalidate();

  // Leaf, level-1 node, key ID line and leaf MAC line
  flip_memory(md_leaf_line(victim[0]), 70);
  flip_memory(md_node_line(tree_level_t'(1), victim[1]), 3);
  flip_memory(md_kid_line(victim[2]), 6);
  flip_memory(md_lmac_line(victim[3]), 64 * int'(victim[3][2:0]) + 1);

  expect_fail_read(md_leaf_line(victim[0]));
  expect_reports(ErrTreeMac, 1, md_first_data(md_leaf_line(victim[0])), 1'b1);
  expect_fail_read(md_leaf_line(victim[1]));
  expect_reports(ErrTreeMac, 1, md_first_data(md_node_line(tree_level_t'(1), victim[1])), 1'b1);
  expect_fail_read(md_kid_line(victim[2]));
  expect_reports(ErrTreeMac, 1, md_first_data(md_kid_line(victim[2])), 1'b1);
  expect_fail_read(md_leaf_line(victim[3]));
  expect_reports(ErrTreeMac, 1, md_first_data(md_leaf_line(victim[3])), 1'b1);
  for (int i = 0; i < 4; i++) begin
    if (!region_locked[10+i]) fail($sformatf("region %0d not locked", 10 + i));
  end
  if (region_locked[9] || region_locked[14]) fail("a region without a fault was locked");
endtask

task automatic test_replay();
  page_addr_t page;
  line_data_t old_leaf;
  line_data_t old_lmac;
  page = page_of(region_t'(20), 18'h77);
  for (int j = 0; j < 5; j++) write_line(page, page_line_t'(j), 6'd4);
  drain();
  clean_invalidate();
  old_leaf = mem_line(md_leaf_line(page));
  old_lmac = mem_line(md_lmac_line(page));
  for (int j = 0; j < 5; j++) write_line(page, page_line_t'(j), 6'd4);
  drain();
  clean_invalidate();
  mem[md_leaf_line(page)] = old_leaf;
  mem[md_lmac_line(page)] = old_lmac;
  expect_fail_read(md_leaf_line(page));
  expect_reports(ErrTreeMac, 1, md_first_data(md_leaf_line(page)), 1'b1);
  if (!region_locked[20]) fail("region 20 not locked after a replay");
endtask

task automatic test_late_bresp();
  wr_latency_max = 600;
  pick_pages(30, 16);
  for (int n = 0; n < 500; n++) begin
    write_line(pages[$urandom_range(pages.size()-1)], page_line_t'($urandom_range(63)),
               keyid_t'($urandom));
  end
  read_pages(1'b1);
  clean_invalidate();
  wr_latency_max = 30;
  read_pages(1'b1);
  expect_no_reports();
endtask

// Flip stored bits of the cache arrays
task automatic flip_data(md_set_t set, md_way_t way, int unsigned word, int unsigned bit_index);
  // Let the RAM model apply each flip before the next one
  u_dut.u_pipe.u_data_ram.flip_bit({set, way}, word * MdWordCodeW + bit_index);
  #1;
endtask

task automatic flip_tag(md_set_t set, md_way_t way, int unsigned bit_index);
  u_dut.u_pipe.u_tag_ram.flip_bit(set, int'(way) * MdTagCodeW + bit_index);
  #1;
endtask

task automatic test_secded();
  page_addr_t page;
  md_set_t set;
  int unsigned reads_before;
  page = page_of(region_t'(30), 18'h1000);
  set  = md_line_set(md_leaf_line(page));
  for (int j = 0; j < 4; j++) write_line(page, page_line_t'(j), 6'd2);
  drain();
  clean_invalidate();
  send(0, MdOpRead, md_leaf_line(page));
  send(0, MdOpRead, md_kid_line(page));
  drain();

  // Single flips in every way of the set: corrected and reported
  for (int w = 0; w < MdWays; w++) flip_data(set, md_way_t'(w), 2, 5);
  send(0, MdOpRead, md_leaf_line(page));
  send(0, MdOpRead, md_kid_line(page));
  drain();
  expect_reports(ErrCorrectable, 1, '0, 1'b0);

  // Double flips in a clean line: dropped and fetched again
  reads_before = mem_reads;
  for (int w = 0; w < MdWays; w++) begin
    flip_data(set, md_way_t'(w), 1, 3);
    flip_data(set, md_way_t'(w), 1, 9);
  end
  send(0, MdOpRead, md_leaf_line(page));
  drain();
  if (mem_reads == reads_before) fail("uncorrectable clean line was not fetched again");
  if (region_locked[30]) fail("uncorrectable clean line locked its region");

  // Single tag flip: corrected, and reported at address zero even for a way
  // that holds no line
  reports.delete();
  for (int w = 0; w < MdWays; w++) flip_tag(set, md_way_t'(w), 4);
  send(0, MdOpRead, md_leaf_line(page));
  drain();
  expect_reports(ErrCorrectable, 1, '0, 1'b1);
  foreach (reports[i]) begin
    if (reports[i].addr != '0) fail($sformatf("tag error reported at %h", reports[i].addr));
  end

  // Double flip in a dirty line: fail and lock its region
  reports.delete();
  write_line(page, 6'd7, 6'd2);
  drain();
  for (int w = 0; w < MdWays; w++) begin
    flip_data(set, md_way_t'(w), 0, 3);
    flip_data(set, md_way_t'(w), 0, 4);
  end
  expect_fail_read(md_leaf_line(page));
  expect_reports(ErrMdUncorrectable, 1, '0, 1'b0);
  if (!region_locked[30]) fail("uncorrectable dirty line did not lock its region");

  // Double tag flip: every encrypted region locked, at address zero
  reports.delete();
  flip_tag(set ^ md_set_t'(1), md_way_t'(0), 2);
  flip_tag(set ^ md_set_t'(1), md_way_t'(0), 7);
  expect_fail_all = 1'b1;
  send(0, MdOpRead, md_leaf_line(page_addr_t'(page ^ page_addr_t'(1))));
  drain();
  expect_fail_all = 1'b0;
  expect_reports(ErrMdUncorrectable, 1, '0, 1'b1);
  if ((region_locked & region_encrypted) != region_encrypted)
    fail("uncorrectable tag did not lock every encrypted region");
  if ((region_locked & ~region_encrypted) != '0)
    fail($sformatf(
         "uncorrectable tag locked plaintext regions %h", region_locked & ~region_encrypted));
endtask

// Double tag flip in another way of a cached line's set: the access that
// finds it hits its own way, and still fails under the lockdown it raises
task automatic test_tag_hit();
  page_addr_t  page;
  md_set_t     set;
  int unsigned reads_before;
  page = page_of(region_t'(31), 18'h0777);
  set  = md_line_set(md_leaf_line(page));
  for (int j = 0; j < 4; j++) write_line(page, page_line_t'(j), 6'd6);
  drain();
  clean_invalidate();
  send(0, MdOpRead, md_leaf_line(page));
  drain();
  expect_no_reports();

  // Flip the last way, which the line installed in an emptied set leaves free
  $display("TB: read of a clean line beside an uncorrectable tag");
  reads_before = mem_reads;
  flip_tag(set, md_way_t'(MdWays - 1), 5);
  flip_tag(set, md_way_t'(MdWays - 1), 6);
  expect_fail_read(md_leaf_line(page));
  if (mem_reads != reads_before) fail("the read did not find its line in the cache");
  expect_reports(ErrMdUncorrectable, 1, '0, 1'b1);
  if ((region_locked & region_encrypted) != region_encrypted)
    fail("uncorrectable tag did not lock every encrypted region");
endtask

// Accesses that enter the pipeline right behind the one that finds an
// uncorrectable tag hit sound lines of other sets, and must fail under its
// lockdown, while an access just ahead of it is served
task automatic test_tag_lost();
  page_addr_t ys          [8];
  page_addr_t px;
  md_set_t    sx;
  bit         clash;
  line_data_t leaf_before;
  for (int i = 0; i < 8; i++) begin
    ys[i] = page_of(region_t'(20 + i), 18'h0400 + 18'(i * 37));
    write_line(ys[i], 6'd1, 6'd4);
  end
  drain();
  foreach (ys[i]) send(0, MdOpRead, md_leaf_line(ys[i]));
  drain();
  expect_no_reports();

  // Flip two bits of a tag in a set that none of the cached leaves uses
  px = page_of(region_t'(28), 18'h2222);
  do begin
    px = page_addr_t'(px + 1);
    sx = md_line_set(md_leaf_line(px));
    clash = 1'b0;
    foreach (ys[i]) if (md_line_set(md_leaf_line(ys[i])) == sx) clash = 1'b1;
  end while (clash);
  flip_tag(sx, md_way_t'(MdWays - 1), 3);
  flip_tag(sx, md_way_t'(MdWays - 1), 8);
  reports.delete();

  $display("TB: hits behind an access that finds an uncorrectable tag");
  expect_fail_all = 1'b0;
  send(0, MdOpRead, md_leaf_line(ys[0]));
  expect_fail_all = 1'b1;
  send(0, MdOpRead, md_leaf_line(px));
  for (int i = 1; i < 8; i++) begin
    if (i == 3) send(0, MdOpIncrMinor, md_leaf_line(ys[i]), 6'd1);
    else send(0, MdOpRead, md_leaf_line(ys[i]));
  end
  expect_fail_all = 1'b0;
  drain();
  expect_reports(ErrMdUncorrectable, 1, '0, 1'b1);
  if (reports.size() != 1) fail($sformatf("%0d reports for one lost tag", reports.size()));
  if ((region_locked & region_encrypted) != region_encrypted)
    fail("uncorrectable tag did not lock every encrypted region");

  // Unlock the regions and read back the leaf whose increment failed, which
  // the model left unchanged
  lock_clear = region_encrypted;
  repeat (2) @(posedge clk);
  lock_clear = '0;
  reports.delete();
  send(0, MdOpRead, md_leaf_line(ys[3]));
  drain();
  expect_no_reports();
endtask

// Reads of key ID lines whose leaves are not cached: each miss walks to its
// leaf, and the leaf to its leaf MAC word and its parent node
task automatic test_kid_burst();
  pick_pages(12, 0);
  foreach (pages[i]) write_line(pages[i], page_line_t'(i), keyid_t'(i + 1));
  drain();
  clean_invalidate();
  $display("TB: %0d key ID line reads, none of their leaves cached", pages.size());
  foreach (pages[i]) send(0, MdOpRead, md_kid_line(pages[i]));
  drain();
  read_pages(1'b1);
  expect_no_reports();
endtask

task automatic test_random();
  pick_pages(48, 12);
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < 500; n++) begin
      int unsigned p;
      p = $urandom_range(pages.size() - 1);
      case ($urandom_range(
          9
      ))
        0, 1: send(0, MdOpRead, md_leaf_line(pages[p]));
        2: if (!no_kid) send(0, MdOpRead, md_kid_line(pages[p]));
        3:
        send(0, MdOpSetWord, md_dmac_line({pages[p], 6'(n)}), page_line_t'(n % 8), {
             $urandom, $urandom});
        4: send(0, MdOpRead, md_dmac_line({pages[p], 6'(n)}));
        default: write_line(pages[p], page_line_t'($urandom_range(63)), keyid_t'($urandom));
      endcase
      if ($urandom_range(15) == 0) repeat ($urandom_range(30)) @(posedge clk);
    end
    drain();
    read_pages(1'b1);
    if (round != 2) clean_invalidate();
  end
  expect_no_reports();
endtask

task automatic test_region();
  page_addr_t page;
  page = page_of(region_t'(40), 18'h55);
  for (int j = 0; j < 4; j++) write_line(page, page_line_t'(j), 6'd1);
  drain();

  // Initialize the region again: drop its lines, new epoch, zero node
  send(1, MdOpInvRegion, '0, '0, '0, region_t'(40));
  drain();
  epoch[40] = epoch[40] + 1;
  send(1, MdOpZeroNode, '0, '0, '0, region_t'(40));
  drain();
  foreach (model[line]) begin
    if (md_line_kind(line) != MdKindNode && md_line_region(line) == region_t'(40)) begin
      model.delete(line);
    end
  end
  send(0, MdOpRead, md_leaf_line(page));
  send(0, MdOpRead, md_kid_line(page));
  drain();
  for (int j = 0; j < 4; j++) write_line(page, page_line_t'(j), 6'd1);
  drain();
  clean_invalidate();
  send(0, MdOpRead, md_leaf_line(page));
  send(0, MdOpRead, md_kid_line(page));
  drain();
  expect_no_reports();
endtask

// A locked region is initialized: its zero node must be installed although
// the lock clears only after it
task automatic test_region_locked();
  page_addr_t page;
  page = page_of(region_t'(41), 18'h1234);
  for (int j = 0; j < 4; j++) write_line(page, page_line_t'(j), 6'd2);
  drain();
  clean_invalidate();

  // Lock the region and initialize it again
  lock_set[41] = 1'b1;
  repeat (2) @(posedge clk);
  lock_set[41] = 1'b0;
  send(1, MdOpInvRegion, '0, '0, '0, region_t'(41));
  drain();
  epoch[41] = epoch[41] + 1;
  send(1, MdOpZeroNode, '0, '0, '0, region_t'(41));
  drain();
  lock_clear[41] = 1'b1;
  repeat (2) @(posedge clk);
  lock_clear[41] = 1'b0;
  foreach (model[line]) begin
    if (md_line_kind(line) != MdKindNode && md_line_region(line) == region_t'(41)) begin
      model.delete(line);
    end
  end

  // Read the page before and after the metadata reaches DRAM
  send(0, MdOpRead, md_leaf_line(page));
  send(0, MdOpRead, md_kid_line(page));
  drain();
  for (int j = 0; j < 4; j++) write_line(page, page_line_t'(j), 6'd3);
  drain();
  clean_invalidate();
  send(0, MdOpRead, md_leaf_line(page));
  send(0, MdOpRead, md_kid_line(page));
  drain();
  expect_no_reports();
endtask

// Back-to-back accesses to one set: reads that follow reads ahead of them,
// and a clean line found uncorrectable under a burst of reads
task automatic test_set_burst();
  page_addr_t  page;
  md_set_t     set;
  int unsigned reads_before;
  page = page_of(region_t'(12), 18'h2222);
  set  = md_line_set(md_leaf_line(page));
  for (int j = 0; j < 4; j++) write_line(page, page_line_t'(j), 6'd5);
  drain();
  clean_invalidate();

  // Reads of one line: the first misses and the rest park or hit
  $display("TB: read burst on one line");
  for (int n = 0; n < 32; n++) send(0, MdOpRead, md_leaf_line(page));
  drain();

  // Reads mixed with writes, and reads of another page's leaf on the same
  // set from the other client. The two clients never share a line.
  $display("TB: reads and writes on one set");
  for (int n = 0; n < 48; n++) begin
    fork
      if (n % 6 == 5) write_line(page, page_line_t'(n), keyid_t'(n));
      else send(0, MdOpRead, md_leaf_line(page));
      send(1, MdOpRead, md_leaf_line(page_addr_t'(page + page_addr_t'(MdSets))));
    join
  end
  drain();

  // Clean line dropped under a burst of reads, then fetched again
  $display("TB: uncorrectable clean line under a read burst");
  clean_invalidate();
  send(0, MdOpRead, md_leaf_line(page));
  drain();
  reads_before = mem_reads;
  for (int w = 0; w < MdWays; w++) begin
    flip_data(set, md_way_t'(w), 3, 1);
    flip_data(set, md_way_t'(w), 3, 6);
  end
  for (int n = 0; n < 12; n++) send(0, MdOpRead, md_leaf_line(page));
  drain();
  if (mem_reads == reads_before) fail("uncorrectable clean line was not fetched again");
  expect_reports(ErrMdUncorrectable, 1, '0, 1'b0);
  if (region_locked[12]) fail("uncorrectable clean line locked its region");
endtask

// Dirty key ID lines on consecutive sets whose leaves were evicted before
// them, because a dirty leaf with a cached parent is the preferred victim.
// Their level-1 nodes and leaf MAC lines sit on other sets and stay cached.
// The sweep's write-back of each key ID line fetches its leaf, and the leaf
// reads its MAC, while the sweep holds MSHRs of its own.
task automatic test_clean_refetch();
  pages.delete();
  for (int r = 0; r < MdWays - 1; r++) begin
    for (int s = 0; s < MdWays; s++) begin
      pages.push_back(page_of(region_t'(4 + 2 * r), 18'((4 + r % 4) * MdSets + s)));
    end
  end
  foreach (pages[i]) write_line(pages[i], page_line_t'(i), keyid_t'(i + 1));
  drain();

  // Replace the last dirty leaf of each set by a clean one, which the sweep drops
  for (int s = 0; s < MdWays; s++) send(0, MdOpRead, md_leaf_line(page_of(region_t'(40), 18'(s))));
  drain();

  $display("TB: clean-and-invalidate after %0d pages on %0d sets", pages.size(), MdWays);
  clean_invalidate();
  foreach (pages[i]) check_kid_in_memory(pages[i]);
  read_pages(1'b1);
  expect_no_reports();
endtask

// Two flips in every word of the data array while every cached line is clean:
// each line is dropped and fetched again, its parents too
task automatic test_clean_all();
  int unsigned reads_before;
  pick_pages(24, 8);
  foreach (pages[i]) for (int j = 0; j < 4; j++) write_line(pages[i], page_line_t'(j), 6'd9);
  drain();
  clean_invalidate();
  read_pages(1'b1);
  reports.delete();
  reads_before = mem_reads;

  $display("TB: two flips in every data word");
  for (int s = 0; s < MdSets; s++) begin
    for (int w = 0; w < MdWays; w++) begin
      for (int i = 0; i < MdWordsPerLine; i++) begin
        flip_data(md_set_t'(s), md_way_t'(w), i, 2);
        flip_data(md_set_t'(s), md_way_t'(w), i, 11);
      end
    end
  end
  read_pages(1'b1);
  if (mem_reads == reads_before) fail("uncorrectable clean lines were not fetched again");
  if (failed_responses != 0) fail($sformatf("%0d failed responses", failed_responses));
  if (region_locked != '0) fail($sformatf("clean lines locked regions %h", region_locked));
  expect_reports(ErrMdUncorrectable, 1, '0, 1'b0);
  foreach (reports[i]) begin
    if (reports[i].cls != ErrMdUncorrectable)
      fail($sformatf("report of class %0d", reports[i].cls));
  end
endtask

// A key ID line in memory must carry the MAC of its model contents under the
// version of its leaf in the model. Run after a clean-and-invalidate.
task automatic check_kid_in_memory(page_addr_t page);
  md_line_t                     kid;
  line_data_t                   leaf;
  line_data_t                   body;
  logic       [KidVersionW-1:0] version;
  cry_ctr_t                     counter;
  mac_t                         mac;
  kid     = md_kid_line(page);
  leaf    = model_line(md_leaf_line(page));
  version = model_version(leaf);
  if (mem_line(md_leaf_line(page)) != leaf && model.exists(md_leaf_line(page))) begin
    fail($sformatf("leaf of page %h in memory differs from the model", page));
  end
  if (!mem.exists(kid)) begin
    if (version != '0) fail($sformatf("key ID line of page %h never written back", page));
    return;
  end
  body = mem[kid];
  body[LineW-1-:MacW] = '0;
  counter = cry_ctr_t'({epoch[md_line_region(kid)], version});
  mac = model_mac(TreeKeyId, md_base + (axi_addr_t'(kid) << LineOffsetW), counter, body);
  if (mem[kid][LineW-1-:MacW] != mac) begin
    fail($sformatf("key ID line of page %h in memory has a MAC under another version", page));
  end
  if (body != model_line(kid)) fail($sformatf("key ID line of page %h in memory differs", page));
endtask

task automatic rekey(page_addr_t page);
  send(0, MdOpRekeyLeaf, md_leaf_line(page));
endtask

// Leaf rekeys with the leaf and its key ID line cached, in memory only, never
// written, and in flight with writes to the same page
task automatic test_rekey();
  page_addr_t p[6];
  for (int i = 0; i < 6; i++) p[i] = page_of(region_t'(14 + i % 2), 18'h0400 + 18'(i * 37));

  $display("TB: rekey of a page held in memory only");
  for (int j = 0; j < 6; j++) write_line(p[0], page_line_t'(j * 5), keyid_t'(j + 1));
  drain();
  clean_invalidate();
  rekey(p[0]);
  drain();

  $display("TB: rekey of a cached leaf");
  for (int j = 0; j < 5; j++) write_line(p[1], page_line_t'(j), 6'd7);
  drain();
  clean_invalidate();
  send(0, MdOpRead, md_leaf_line(p[1]));
  drain();
  rekey(p[1]);

  $display("TB: rekey of a cached key ID line");
  write_line(p[2], 6'd63, 6'd12);
  drain();
  clean_invalidate();
  send(0, MdOpRead, md_kid_line(p[2]));
  drain();
  rekey(p[2]);

  $display("TB: rekey of a page never written");
  rekey(p[3]);

  $display("TB: rekeys between writes of one page");
  for (int n = 0; n < 6; n++) begin
    write_line(p[4], page_line_t'(n * 3), keyid_t'(n));
    rekey(p[4]);
    write_line(p[4], page_line_t'(n * 3 + 1), keyid_t'(n + 20));
  end
  rekey(p[5]);
  rekey(p[5]);
  drain();

  $display("TB: read back after the rekeys");
  for (int i = 0; i < 6; i++) begin
    send(0, MdOpRead, md_leaf_line(p[i]));
    send(0, MdOpRead, md_kid_line(p[i]));
  end
  drain();
  clean_invalidate();
  for (int i = 0; i < 6; i++) check_kid_in_memory(p[i]);

  $display("TB: fetch from memory, key ID line first on odd pages");
  for (int i = 0; i < 6; i++) begin
    if (i % 2 == 1) send(0, MdOpRead, md_kid_line(p[i]));
    send(0, MdOpRead, md_leaf_line(p[i]));
    if (i % 2 == 0) send(0, MdOpRead, md_kid_line(p[i]));
  end
  drain();

  $display("TB: writes and a second rekey after the fetch");
  for (int i = 0; i < 6; i++) begin
    write_line(p[i], 6'd9, 6'd3);
    rekey(p[i]);
  end
  drain();
  clean_invalidate();
  for (int i = 0; i < 6; i++) check_kid_in_memory(p[i]);
  read_pages_of(p);
  expect_no_reports();
endtask

task automatic read_pages_of(page_addr_t list[6]);
  foreach (list[i]) begin
    send(0, MdOpRead, md_kid_line(list[i]));
    send(0, MdOpRead, md_leaf_line(list[i]));
  end
  drain();
endtask

// Rekeys mixed with writes, reads and evictions of crowded sets, then every
// key ID line checked in memory
task automatic test_rekey_random();
  pick_pages(40, 16);
  if ($test$plusargs("slow_bresp")) wr_latency_max = 400;
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < 400; n++) begin
      int unsigned p;
      p = $urandom_range(pages.size() - 1);
      case ($urandom_range(
          11
      ))
        0: send(0, MdOpRead, md_leaf_line(pages[p]));
        1: send(0, MdOpRead, md_kid_line(pages[p]));
        2, 3: rekey(pages[p]);
        4:
        send(0, MdOpSetWord, md_dmac_line({pages[p], 6'(n)}), page_line_t'(n % 8), {
             $urandom, $urandom});
        default: write_line(pages[p], page_line_t'($urandom_range(63)), keyid_t'($urandom));
      endcase
      if ($urandom_range(15) == 0) repeat ($urandom_range(30)) @(posedge clk);
    end
    drain();
    read_pages(1'b1);
    clean_invalidate();
    $display("TB: round %0d, key ID lines in memory", round);
    foreach (pages[i]) check_kid_in_memory(pages[i]);
  end
  read_pages(1'b1);
  expect_no_reports();
endtask

// Back-to-back read-modify-writes on one cached line: one answer per cycle,
// over both clients, with the given number of bubbles
task automatic expect_rate(string what, int unsigned count, int unsigned bubbles);
  longint unsigned first;
  longint unsigned last;
  int unsigned     answers;
  answers = rsp_cycles[0].size() + rsp_cycles[1].size();
  first   = '1;
  last    = 0;
  for (int c = 0; c < NumMdClients; c++) begin
    foreach (rsp_cycles[c][i]) begin
      if (rsp_cycles[c][i] < first) first = rsp_cycles[c][i];
      if (rsp_cycles[c][i] > last) last = rsp_cycles[c][i];
    end
    rsp_cycles[c].delete();
  end
  $display("TB: %0d back-to-back %s answered over %0d cycles", answers, what, last - first + 1);
  if (answers != count) fail($sformatf("%0d answers, expected %0d", answers, count));
  if (last - first + 1 > longint'(count + bubbles)) begin
    fail($sformatf("%s slower than one per cycle", what));
  end
endtask

task automatic clear_rsp_cycles();
  for (int c = 0; c < NumMdClients; c++) rsp_cycles[c].delete();
endtask

task automatic test_rmw_rate();
  localparam int unsigned Count = 48;
  page_addr_t page;
  md_line_t   dmac;
  page = page_of(region_t'(9), 18'h345);
  dmac = md_dmac_line({page, 6'd0});
  write_line(page, 6'd0, 6'd1);
  send(0, MdOpSetWord, dmac, 6'd0, 64'd5);
  send(0, MdOpRead, md_kid_line(page));
  drain();
  clear_rsp_cycles();

  for (int n = 0; n < Count; n++) send(0, MdOpIncrMinor, md_leaf_line(page), page_line_t'(n));
  drain();
  expect_rate("increments", Count, 0);
  for (int n = 0; n < Count; n++) send(0, MdOpSetWord, dmac, page_line_t'(n % 8), 64'(n));
  drain();
  expect_rate("word writes", Count, 0);
  for (int n = 0; n < Count; n++) send(1, MdOpSetKeyId, md_kid_line(page), page_line_t'(n), 64'(n));
  drain();
  expect_rate("key ID updates", Count, 0);
  for (int n = 0; n < Count; n++) send(0, MdOpRekeyLeaf, md_leaf_line(page));
  drain();
  clear_rsp_cycles();

  // Reads and increments of the leaf mixed with the other client's key ID
  // updates, which take no pins
  for (int n = 0; n < Count; n++) begin
    fork
      if (n % 3 == 0) send(0, MdOpRead, md_leaf_line(page));
      else send(0, MdOpIncrMinor, md_leaf_line(page), page_line_t'(n));
      send(1, MdOpSetKeyId, md_kid_line(page), page_line_t'(n), md_word_t'(n));
    join
  end
  drain();
  expect_rate("mixed reads, increments and key ID updates", 2 * Count, 0);

  // A burst whose first increment makes the line dirty. The key ID line is
  // made dirty first, so that it is written back under the final version.
  clean_invalidate();
  send(1, MdOpSetKeyId, md_kid_line(page), 6'd0, 64'd1);
  send(0, MdOpRead, md_leaf_line(page));
  drain();
  clear_rsp_cycles();
  for (int n = 0; n < Count; n++) send(0, MdOpIncrMinor, md_leaf_line(page), page_line_t'(n + 1));
  drain();
  expect_rate("increments of a clean line", Count, 1);
  read_pages_of('{page, page, page, page, page, page});
  clean_invalidate();
  check_kid_in_memory(page);
  read_pages_of('{page, page, page, page, page, page});
  expect_no_reports();
endtask

// Reads of lines whose write-back waits for a slow write response: they are
// answered from the MSHR, while writes to the same lines wait
task automatic test_writeback_read();
  page_addr_t crowd[$];
  wr_latency_max = 300;
  for (int i = 0; i < 2 * MdWays; i++) begin
    crowd.push_back(page_of(region_t'(22 + i % 2), 18'h0700 + 18'(i * MdSets)));
  end
  for (int round = 0; round < 4; round++) begin
    foreach (crowd[i]) begin
      write_line(crowd[i], page_line_t'(round), keyid_t'(i));
      send(0, MdOpRead, md_leaf_line(crowd[i]));
      if (i >= 2) send(0, MdOpRead, md_leaf_line(crowd[i-2]));
      if (i >= 4) write_line(crowd[i-4], page_line_t'(round + 8), keyid_t'(i));
    end
  end
  drain();
  $display("TB: %0d answers while their line was being written", answered_under_writeback);
  if (answered_under_writeback == 0) fail("no read was answered from a line under write-back");
  wr_latency_max = 30;
  clean_invalidate();
  foreach (crowd[i]) check_kid_in_memory(crowd[i]);
  foreach (crowd[i]) begin
    send(0, MdOpRead, md_leaf_line(crowd[i]));
    send(0, MdOpRead, md_kid_line(crowd[i]));
  end
  drain();
  expect_no_reports();
endtask

// A full set of dirty leaves, half of them with their parent cached: a client
// install evicts one of that half first
task automatic test_victim_tier();
  localparam int unsigned Groups = MdSets / TreeArity;
  page_addr_t  with_parent   [4];
  page_addr_t  without_parent[4];
  page_addr_t  newcomer;
  int unsigned first_write;

  // Leaves of set 5. Their parents' indexes differ in the parent hash.
  for (int i = 0; i < 4; i++) begin
    with_parent[i]    = page_of(region_t'(3), 8 * Groups * 16 * i + 5);
    without_parent[i] = page_of(region_t'(3), 8 * Groups * (16 * i + 1) + 5);
  end
  newcomer = page_of(region_t'(3), 8 * Groups * 16 * 4 + 5);

  $display("TB: eight dirty leaves in set %0d", md_line_set(md_leaf_line(newcomer)));
  foreach (without_parent[i]) send(0, MdOpIncrMinor, md_leaf_line(without_parent[i]), 6'd1);
  drain();
  foreach (with_parent[i]) send(0, MdOpIncrMinor, md_leaf_line(with_parent[i]), 6'd2);
  drain();

  $display("TB: drop the parents of half of them with dirty MAC lines of set %0d", Groups);
  for (int j = 0; j < MdWays; j++) begin
    send(0, MdOpSetWord, md_dmac_line(line_addr_t'((MdSets * j + Groups) * MdWordsPerLine)), '0,
         64'(j));
  end
  drain();

  first_write = written_lines.size();
  send(0, MdOpRead, md_leaf_line(newcomer));
  drain();
  for (int i = first_write; i < written_lines.size(); i++) begin
    if (md_line_kind(written_lines[i]) == MdKindLeaf) begin
      bit ok;
      ok = 1'b0;
      foreach (with_parent[p]) if (written_lines[i] == md_leaf_line(with_parent[p])) ok = 1'b1;
      $display("TB: first leaf written back %h, parent cached %0d", written_lines[i], ok);
      if (!ok) fail("the victim was not a dirty leaf whose parent is cached");
      break;
    end
    if (i == written_lines.size() - 1) fail("no leaf was written back");
  end
  if (first_write == written_lines.size()) fail("nothing was written back");

  clean_invalidate();
  foreach (with_parent[i]) send(0, MdOpRead, md_leaf_line(with_parent[i]));
  foreach (without_parent[i]) send(0, MdOpRead, md_leaf_line(without_parent[i]));
  drain();
  expect_no_reports();
endtask

// Tree lines of a page in memory, placed by the specification's address
// table: each MAC matches its line under the parent counter held in memory,
// or under the root counter for level 7
localparam logic [27:0] SpecLeafBase = 28'h800_0000;
localparam logic [27:0] SpecLmacBase = 28'h900_0000;
localparam logic [27:0] SpecNodeBase[1:7] = '{
    28'hA20_0000,
    28'hA40_0000,
    28'hA44_0000,
    28'hA44_8000,
    28'hA44_9000,
    28'hA44_9200,
    28'hA44_9240
};

function automatic md_line_t spec_node(int unsigned level, page_addr_t page);
  return md_line_t'(SpecNodeBase[level] + 28'(page >> (3 * level)));
endfunction

function automatic logic [55:0] spec_parent_ctr(int unsigned level, page_addr_t page);
  line_data_t  parent;
  int unsigned slot;
  parent = mem_line(spec_node(level + 1, page));
  slot   = (page >> (3 * level)) & 7;
  return parent[56*slot+:56];
endfunction

task automatic check_tree_in_memory(page_addr_t page);
  region_t    region;
  md_line_t   line;
  line_data_t body;
  cry_ctr_t   counter;
  mac_t       stored;
  region = region_t'(page >> 18);

  // Leaf, MACed in its leaf MAC word under the level-1 counter
  line = md_line_t'(SpecLeafBase + 28'(page));
  body = mem_line(line);
  stored = mem_line(md_line_t'(SpecLmacBase + 28'(page >> 3))) [64*(page&7)+:64];
  counter = cry_ctr_t'({epoch[region], 16'h0, spec_parent_ctr(0, page)});
  if (!mem.exists(line)) fail($sformatf("leaf of page %h not in memory", page));
  if (stored != model_mac(TreeKeyId, md_base + (axi_addr_t'(line) << LineOffsetW), counter, body))
    fail($sformatf("leaf of page %h does not verify in memory", page));

  // Nodes of levels 1 to 7
  for (int k = 1; k <= 7; k++) begin
    line = spec_node(k, page);
    body = mem_line(line);
    stored = body[LineW-1-:MacW];
    body[LineW-1-:MacW] = '0;
    if (k < 7) counter = cry_ctr_t'({epoch[region], 16'h0, spec_parent_ctr(k, page)});
    else counter = cry_ctr_t'({32'h0, root[region>>3]});
    if (!mem.exists(line))
      fail($sformatf("level-%0d node %h of page %h not in memory", k, line, page));
    else if (stored != model_mac(
            TreeKeyId, md_base + (axi_addr_t'(line) << LineOffsetW), counter, body
        )) begin
      fail($sformatf("level-%0d node %h of page %h does not verify in memory", k, line, page));
    end
  end
endtask

// Page 0 of region 0 and of region 8 reach the first node of every level,
// whose parent is the first node of the level above
task automatic test_page_zero();
  page_addr_t first[3];
  first[0] = page_of(region_t'(0), 0);
  first[1] = page_of(region_t'(8), 0);
  first[2] = page_of(region_t'(0), 18'h3FFFF);
  for (int round = 0; round < 2; round++) begin
    $display("TB: round %0d, writes to the first pages", round);
    foreach (first[i])
    for (int j = 0; j < 3; j++) write_line(first[i], page_line_t'(j + round), 6'd7);
    drain();
    clean_invalidate();
    foreach (first[i]) begin
      check_tree_in_memory(first[i]);
      check_kid_in_memory(first[i]);
    end
    $display("TB: walk from each page up to the root");
    foreach (first[i]) begin
      send(0, MdOpRead, md_leaf_line(first[i]));
      drain();
      send(0, MdOpRead, md_kid_line(first[i]));
      drain();
    end
  end
  expect_no_reports();
endtask

// Cold walks: the reads of every missing level overlap, and a level read
// ahead whose parent counter turns out zero is taken as zero
task automatic test_cold_walk();
  page_addr_t  written;
  page_addr_t  fresh;
  int unsigned reads_before;
  written = page_of(region_t'(5), 18'h12345);
  fresh   = page_of(region_t'(5), 18'h12345 ^ 18'h08000);
  for (int j = 0; j < 4; j++) write_line(written, page_line_t'(j), 6'd3);
  drain();
  clean_invalidate();

  $display("TB: cold walk of a written page");
  rd_latency_max = 60;
  rd_jobs_peak   = 0;
  send(0, MdOpRead, md_leaf_line(written));
  drain();
  $display("TB: up to %0d metadata reads in flight", rd_jobs_peak);
  if (rd_jobs_peak < 4) fail("the reads of the cold walk did not overlap");

  $display("TB: cold walk of a page never written, in a written region");
  clean_invalidate();
  reads_before = mem_reads;
  send(0, MdOpRead, md_leaf_line(fresh));
  send(0, MdOpRead, md_kid_line(fresh));
  drain();
  $display("TB: %0d metadata reads", mem_reads - reads_before);
  if (!(md_leaf_line(fresh) inside {read_lines})) fail("the fresh leaf was not read ahead");
  rd_latency_max = 30;
  for (int j = 0; j < 4; j++) write_line(fresh, page_line_t'(j), 6'd4);
  drain();
  clean_invalidate();
  check_tree_in_memory(written);
  check_tree_in_memory(fresh);
  check_kid_in_memory(fresh);
  send(0, MdOpRead, md_leaf_line(fresh));
  send(0, MdOpRead, md_leaf_line(written));
  drain();

  // A region initialized again reads nothing from memory, although its
  // level-7 node was written back for a neighbouring region
  $display("TB: cold walk in a region just initialized");
  send(1, MdOpInvRegion, '0, '0, '0, region_t'(4));
  drain();
  epoch[4] = epoch[4] + 1;
  send(1, MdOpZeroNode, '0, '0, '0, region_t'(4));
  drain();
  reads_before = mem_reads;
  send(0, MdOpRead, md_leaf_line(page_of(region_t'(4), 18'h12345)));
  send(0, MdOpRead, md_kid_line(page_of(region_t'(4), 18'h12345)));
  drain();
  if (mem_reads != reads_before) begin
    fail($sformatf("%0d metadata reads in a region just initialized", mem_reads - reads_before));
  end
  expect_no_reports();
endtask

task automatic run_test(string name);
  case (name)
    "lazy": test_lazy();
    "incr": test_incr();
    "b2b": test_b2b();
    "kidmac": test_kidmac();
    "attack": test_attack();
    "replay": test_replay();
    "late_bresp": test_late_bresp();
    "secded": test_secded();
    "tag_hit": test_tag_hit();
    "tag_lost": test_tag_lost();
    "kid_burst": test_kid_burst();
    "clean_all": test_clean_all();
    "clean_refetch": test_clean_refetch();
    "set_burst": test_set_burst();
    "random": test_random();
    "region": test_region();
    "region_locked": test_region_locked();
    "rekey": test_rekey();
    "rekey_random": test_rekey_random();
    "rmw_rate": test_rmw_rate();
    "writeback_read": test_writeback_read();
    "victim_tier": test_victim_tier();
    "page_zero": test_page_zero();
    "cold_walk": test_cold_walk();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
