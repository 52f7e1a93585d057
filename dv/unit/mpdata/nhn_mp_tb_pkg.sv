// Memory protection unit testbench helpers

package nhn_mp_tb_pkg;

  import nhn_pkg::*;
  import nhn_mp_pkg::*;

  // Mixing step of the stand-in cipher and of test patterns
  function automatic logic [63:0] mix(logic [63:0] x);
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  // Key of each key ID, fixed for the whole run
  function automatic logic [63:0] key_of(keyid_t keyid);
    return mix(64'h4B45_5900_0000_0000 + 64'(keyid));
  endfunction

  // Keystream of one line
  function automatic line_data_t keystream(keyid_t keyid, axi_addr_t addr, cry_ctr_t ctr);
    line_data_t ks;
    logic [63:0] seed;
    seed = mix(key_of(keyid) ^ mix(64'(addr)));
    seed = mix(seed ^ ctr[63:0]) ^ mix(64'(ctr[CryptoCtrW-1:64]) + 64'h5EED);
    for (int i = 0; i < LineW / 64; i++) begin
      ks[i*64+:64] = mix(seed + 64'(i) * 64'hA24B_AED4_963E_E407);
    end
    return ks;
  endfunction

  // MAC over a ciphertext line
  function automatic mac_t data_tag(keyid_t keyid, axi_addr_t addr, cry_ctr_t ctr,
                                    line_data_t cipher);
    logic [63:0] h;
    h = mix(key_of(keyid) ^ 64'h7A6 ^ 64'(addr)) ^ mix(ctr[63:0]);
    h = mix(h ^ 64'(ctr[CryptoCtrW-1:64]));
    for (int i = 0; i < LineW / 64; i++) begin
      h = mix(h ^ cipher[i*64+:64]);
    end
    return h;
  endfunction

  // Contents of a line that was never written
  function automatic line_data_t init_line(line_addr_t line);
    line_data_t data;
    for (int i = 0; i < LineW / 64; i++) begin
      data[i*64+:64] = mix(64'(line) * 64'd8 + 64'(i) + 64'h1A17);
    end
    return data;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int i = 0; i < LineW / 32; i++) begin
      data[i*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic line_addr_t make_line(region_t region, int unsigned page, int unsigned index);
    line_addr_t line;
    line = '0;
    line[LineAddrW-1-:RegionW] = region;
    line[PageLineW+:16] = 16'(page);
    line[PageLineW-1:0] = page_line_t'(index);
    return line;
  endfunction

endpackage
