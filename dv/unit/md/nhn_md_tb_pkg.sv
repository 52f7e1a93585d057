// Metadata subsystem testbench helpers

package nhn_md_tb_pkg;

  import nhn_pkg::*;
  import nhn_mp_pkg::*;

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 33);
    x = x * 64'hFF51_AFD7_ED55_8CCD;
    x = x ^ (x >> 33);
    x = x * 64'hC4CE_B9FE_1A85_EC53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  // Keyed tag of the crypto engine stand-in
  function automatic mac_t model_mac(keyid_t keyid, axi_addr_t addr, cry_ctr_t counter,
                                     line_data_t data);
    logic [63:0] h;
    h = mix64(64'(keyid) ^ 64'h6A09_E667_F3BC_C908);
    h = mix64(h ^ 64'(addr));
    h = mix64(h ^ counter[63:0]);
    h = mix64(h ^ 64'(counter[CryptoCtrW-1:64]));
    for (int i = 0; i < LineW / 64; i++) h = mix64(h ^ data[i*64+:64]);
    return h;
  endfunction

  // Contents of a metadata line that was never written
  function automatic line_data_t garbage_line(md_line_t line);
    line_data_t data;
    for (int i = 0; i < LineW / 64; i++) data[i*64+:64] = mix64(64'(line) * 64'd977 + 64'(i));
    return data;
  endfunction

  // Expected key ID version of a leaf
  function automatic logic [KidVersionW-1:0] model_version(line_data_t leaf);
    logic [MinorSumW-1:0] sum;
    sum = '0;
    for (int i = 0; i < LinesPerPage; i++) sum += MinorSumW'(leaf[MajorW+MinorW*i+:MinorW]);
    return {leaf[KidMajorW-1:0], sum};
  endfunction

endpackage
