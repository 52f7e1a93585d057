// Crypto engine model for the crypto interface test

module cry_engine_model
  import nhn_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     req_valid_i,
    input  cry_req_t req_i,
    output logic     rsp_valid_o,
    output cry_rsp_t rsp_o
);

  localparam int unsigned KeyW = 128;

  logic     [KeyW-1:0] keys    [    NumKeyIds];
  logic                valid_q [CryptoLatency];
  cry_rsp_t            result_q[CryptoLatency];

  function automatic logic [63:0] mix64(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic void load_key(keyid_t keyid, logic [KeyW-1:0] key);
    keys[keyid] = key;
  endfunction

  // Keystream of one line from key, address and counter
  function automatic line_data_t keystream(keyid_t keyid, axi_addr_t addr,
                                           logic [CryptoCtrW-1:0] counter);
    line_data_t stream;
    logic [63:0] seed;
    seed = mix64(keys[keyid][63:0] ^ mix64(keys[keyid][127:64] ^ 64'(addr)));
    seed = mix64(seed ^ counter[63:0]) ^ mix64(64'(counter[CryptoCtrW-1:64]) + 64'h5EED);
    for (int i = 0; i < LineW / 64; i++) begin
      stream[i*64+:64] = mix64(seed + 64'(i) * 64'hA24B_AED4_963E_E407);
    end
    return stream;
  endfunction

  // Tag over key, address, counter and data
  function automatic logic [MacW-1:0] tag(keyid_t keyid, axi_addr_t addr,
                                          logic [CryptoCtrW-1:0] counter, line_data_t data);
    logic [63:0] h;
    h = mix64(keys[keyid][127:64] ^ 64'(addr)) ^ mix64(keys[keyid][63:0] ^ counter[63:0]);
    h = mix64(h ^ 64'(counter[CryptoCtrW-1:64]));
    for (int i = 0; i < LineW / 64; i++) h = mix64(h ^ data[i*64+:64]);
    return h;
  endfunction

  function automatic cry_rsp_t compute(cry_req_t r);
    cry_rsp_t o;
    unique case (r.op)
      CryEncrypt: begin
        o.data = r.data ^ keystream(r.keyid, r.addr, r.counter);
        o.mac  = tag(r.keyid, r.addr, r.counter, o.data);
      end
      CryDecrypt: begin
        o.data = r.data ^ keystream(r.keyid, r.addr, r.counter);
        o.mac  = tag(r.keyid, r.addr, r.counter, r.data);
      end
      default: begin
        o.data = r.data;
        o.mac  = tag(r.keyid, r.addr, r.counter, r.data);
      end
    endcase
    return o;
  endfunction

  // Answer every request CryptoLatency cycles later through a shift register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < CryptoLatency; k++) valid_q[k] <= 1'b0;
    end else begin
      if (req_valid_i && req_i.op == cry_op_e'(2'd3)) begin
        $error("crypto engine: reserved operation");
      end
      valid_q[0] <= req_valid_i;
      if (req_valid_i) result_q[0] <= compute(req_i);
      for (int k = 1; k < CryptoLatency; k++) begin
        valid_q[k]  <= valid_q[k-1];
        result_q[k] <= result_q[k-1];
      end
    end
  end

  assign rsp_valid_o = valid_q[CryptoLatency-1];
  assign rsp_o       = result_q[CryptoLatency-1];

endmodule
