// Crypto engine stand-in with a keyed keystream and tag

module tb_crypto_model
  import nhn_pkg::*;
  import tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     req_valid_i,
    input  cry_req_t req_i,
    output logic     rsp_valid_o,
    output cry_rsp_t rsp_o
);

  localparam int unsigned KeyW = 128;

  typedef struct {
    cry_rsp_t        rsp;
    longint unsigned due;
  } job_t;

  logic [KeyW-1:0] keys[NumKeyIds];
  bit key_loaded[NumKeyIds];
  job_t jobs[$];
  int unsigned requests;
  int unsigned responses;

  function automatic void load_key(keyid_t keyid, logic [KeyW-1:0] key);
    keys[keyid] = key;
    key_loaded[keyid] = 1;
  endfunction

  // Keystream of one line: eight mixed words of key, address, counter and index
  function automatic line_data_t keystream(logic [KeyW-1:0] key, axi_addr_t addr,
                                           logic [CryptoCtrW-1:0] counter);
    line_data_t ks;
    logic [63:0] seed;
    seed = mix64(key[63:0] ^ mix64(key[127:64] ^ 64'(addr)));
    seed = mix64(seed ^ counter[63:0]) ^ mix64(64'(counter[CryptoCtrW-1:64]) + 64'h5EED);
    for (int i = 0; i < LineW / 64; i++)
    ks[i*64+:64] = mix64(seed + 64'(i) * 64'hA24B_AED4_963E_E407);
    return ks;
  endfunction

  // Tag over key, address, counter and data
  function automatic logic [MacW-1:0] tag(logic [KeyW-1:0] key, axi_addr_t addr,
                                          logic [CryptoCtrW-1:0] counter, line_data_t data);
    logic [63:0] h;
    h = mix64(key[127:64] ^ 64'h7A6_0000 ^ 64'(addr)) ^ mix64(key[63:0] ^ counter[63:0]);
    h = mix64(h ^ 64'(counter[CryptoCtrW-1:64]));
    for (int i = 0; i < LineW / 64; i++) h = mix64(h ^ data[i*64+:64]);
    return h;
  endfunction

  function automatic cry_rsp_t compute(cry_req_t r);
    cry_rsp_t o;
    logic [KeyW-1:0] key = keys[r.keyid];
    line_data_t ks = keystream(key, r.addr, r.counter);
    case (r.op)
      CryEncrypt: begin
        o.data = r.data ^ ks;
        o.mac  = tag(key, r.addr, r.counter, o.data);
      end
      CryDecrypt: begin
        o.data = r.data ^ ks;
        o.mac  = tag(key, r.addr, r.counter, r.data);
      end
      default: begin
        o.data = r.data;
        o.mac  = tag(key, r.addr, r.counter, r.data);
      end
    endcase
    return o;
  endfunction

  // Accept one request per cycle and answer in order after the fixed latency
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
      jobs.delete();
    end else begin
      if (req_valid_i) begin
        job_t j;
        if (!key_loaded[req_i.keyid])
          tb_error($sformatf("crypto: request with key ID %0d that holds no key", req_i.keyid));
        tb_check(req_i.op != 2'd3, "crypto: reserved operation");
        j.rsp = compute(req_i);
        j.due = cycle + CryptoLatency - 1;
        jobs.push_back(j);
        requests++;
      end
      if (jobs.size() != 0 && jobs[0].due == cycle) begin
        rsp_valid_o <= 1'b1;
        rsp_o <= jobs.pop_front().rsp;
        responses++;
      end else begin
        rsp_valid_o <= 1'b0;
      end
    end
  end

endmodule
