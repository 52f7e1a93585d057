// Crypto engine stand-in with a keyed keystream and tag

module tb_crypto_model
  import nhn_pkg::*;
  import tb_pkg::*;
#(
    // Log encryptions for the reference model and fail on a repeated counter
    parameter bit Audit = 1'b1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     req_valid_i,
    input  cry_req_t req_i,
    output logic     rsp_valid_o,
    output cry_rsp_t rsp_o
);

  localparam int unsigned KeyW = CipherKeyW;

  typedef struct {
    cry_rsp_t        rsp;
    longint unsigned due;
  } job_t;

  // Key value, address and counter of one encryption
  typedef logic [KeyW+AxiAddrW+CryptoCtrW-1:0] triple_t;

  typedef struct {
    keyid_t          keyid;
    longint unsigned t;
  } use_t;

  // An answer that a test raises in a chosen cycle, without a request
  bit   stray_now;
  logic rsp_valid_q;

  assign rsp_valid_o = rsp_valid_q || stray_now;

  logic [KeyW-1:0] keys[NumKeyIds];
  bit key_loaded[NumKeyIds];
  job_t jobs[$];
  use_t used[triple_t];
  int unsigned requests;
  int unsigned responses;
  int unsigned encryptions;
  int unsigned op_count[4];

  // Answers with no request behind them, sent one a cycle while no real answer is due, as an
  // engine that the reset did not reach sends those of requests cut off by the reset
  int unsigned stray_answers;
  int unsigned stray_sent;

  function automatic void load_key(keyid_t keyid, logic [KeyW-1:0] key);
    keys[keyid] = key;
    key_loaded[keyid] = 1;
  endfunction

  function automatic line_data_t keystream(logic [KeyW-1:0] key, axi_addr_t addr,
                                           logic [CryptoCtrW-1:0] counter);
    return cipher_keystream(key, addr, counter);
  endfunction

  function automatic logic [MacW-1:0] tag(logic [KeyW-1:0] key, axi_addr_t addr,
                                          logic [CryptoCtrW-1:0] counter, line_data_t data);
    return cipher_tag(key, addr, counter, data);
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

  // Refuse a second encryption under one key, address and counter
  function automatic void audit_encryption(cry_req_t r, cry_rsp_t o);
    triple_t t = {keys[r.keyid], r.addr, r.counter};
    encryptions++;
    if (used.exists(t)) begin
      tb_error($sformatf(
               "crypto: key ID %0d address %h counter %h encrypted twice (first at cycle %0d, key ID %0d)",
               r.keyid,
               r.addr,
               r.counter,
               used[t].t,
               used[t].keyid
               ));
    end else begin
      use_t u;
      u.keyid = r.keyid;
      u.t = cycle;
      used[t] = u;
      check_count++;
    end
    tb_ref_pkg::log_encryption(r.keyid, r.addr, r.counter, r.data, o.data, o.mac);
  endfunction

  // Accept one request per cycle and answer in order after the fixed latency
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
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
        op_count[req_i.op]++;
        if (Audit && req_i.op == CryEncrypt) audit_encryption(req_i, j.rsp);
        if (Audit && req_i.op == CryMac)
          tb_ref_pkg::log_mac(req_i.keyid, req_i.addr, req_i.counter, req_i.data, j.rsp.mac);
      end
      if (jobs.size() != 0 && jobs[0].due == cycle) begin
        rsp_valid_q <= 1'b1;
        rsp_o <= jobs.pop_front().rsp;
        responses++;
      end else if (stray_answers != 0) begin
        rsp_valid_q <= 1'b1;
        rsp_o.data  <= {(LineW / 32) {32'hA5C3_0F96}};
        rsp_o.mac   <= 64'h5A3C_F069_5A3C_F069;
        stray_answers--;
        stray_sent++;
      end else begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

endmodule
