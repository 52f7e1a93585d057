// Testbench types and helpers

package tb_pkg;
  import nhn_pkg::*;

  // Simulation state shared by every testbench unit
  longint unsigned cycle;
  int unsigned error_count;
  int unsigned check_count;
  int unsigned reset_epoch;
  bit verbose;

  // Register offsets from the register map
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegSnpTimeout = 12'h010;
  localparam logic [ApbAddrW-1:0] RegScrubInterval = 12'h014;
  localparam logic [ApbAddrW-1:0] RegMdBaseLo = 12'h018;
  localparam logic [ApbAddrW-1:0] RegMdBaseHi = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegTreeKeyid = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrOverflow = 12'h028;
  localparam logic [ApbAddrW-1:0] RegCeCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h030;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h034;
  localparam logic [ApbAddrW-1:0] RegKeyidLockLo = 12'h040;
  localparam logic [ApbAddrW-1:0] RegKeyidLockHi = 12'h044;
  localparam logic [ApbAddrW-1:0] RegRegionLockLo = 12'h048;
  localparam logic [ApbAddrW-1:0] RegRegionLockHi = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegKeyidPolicyLo = 12'h050;
  localparam logic [ApbAddrW-1:0] RegKeyidPolicyHi = 12'h054;
  localparam logic [ApbAddrW-1:0] RegRegionInit = 12'h058;
  localparam logic [ApbAddrW-1:0] RegMdCmd = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegRegionMode0 = 12'h100;
  localparam logic [ApbAddrW-1:0] RegRegionInitLo = 12'h110;
  localparam logic [ApbAddrW-1:0] RegRegionInitHi = 12'h114;
  localparam logic [ApbAddrW-1:0] RegEpoch0 = 12'h200;
  localparam logic [ApbAddrW-1:0] RegRootLo0 = 12'h300;
  localparam logic [ApbAddrW-1:0] RegErrInfo0 = 12'h400;
  localparam logic [ApbAddrW-1:0] RegEvt0 = 12'h500;
  localparam logic [ApbAddrW-1:0] RegEvtClear = 12'h5FC;
  localparam int unsigned ErrRecordStride = 16;

  // Event counters and the events the testbench counts at the ports
  localparam int unsigned NumEvents = 29;
  localparam int unsigned EvtRetry = 6;
  localparam int unsigned EvtGrant = 12;
  localparam int unsigned EvtSnoop = 13;
  localparam int unsigned EvtSnpFwd = 14;
  localparam int unsigned EvtDataRead = 15;
  localparam int unsigned EvtDataWrite = 16;
  localparam int unsigned EvtMdRead = 17;
  localparam int unsigned EvtMdWrite = 18;
  localparam int unsigned EvtDataMacFail = 25;
  localparam int unsigned EvtPoison = 27;

  // STATUS fields
  localparam int unsigned StatusIdle = 1;
  localparam int unsigned StatusInitBusy = 3;
  localparam int unsigned StatusMdCmdBusy = 4;

  // Record class of a refused region initialization
  localparam logic [3:0] ErrInitRefused = 4'd11;

  localparam logic [31:0] IdValue = 32'h4E48_4E01;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;

  // Agents as the testbench numbers them
  localparam int unsigned NumAgents = NumPorts;
  localparam int unsigned MaxOutstanding = 16;

  localparam int unsigned MaxErrors = 40;

  // Reset synchronizer stages of the block
  localparam int unsigned SyncCycles = 2;

  // Outcome of one request as seen by its agent
  typedef struct {
    req_op_e         op;
    line_addr_t      addr;
    bit              done;
    bit              aborted;
    bit              got_data;
    bit              got_comp;
    bit              got_writego;
    cache_state_e    state;
    bit              poison;
    bit              err;
    line_data_t      data;
    longint unsigned t_issue;
    longint unsigned t_done;
    int unsigned     retries;
  } tb_result_t;

  // Command from a test to an agent
  typedef enum int unsigned {
    CmdReq,
    CmdStore,
    CmdLoad,
    CmdEvict,
    CmdFlush,
    CmdStream,
    CmdRandom
  } tb_cmd_e;

  typedef struct {
    tb_cmd_e     kind;
    int unsigned id;
    req_op_e     op;
    line_addr_t  addr;
    byte_mask_t  mask;
    line_data_t  data;
    bit          raw;
    int unsigned count;
    int unsigned gap;
    int unsigned weights[7];
  } tb_cmd_t;

  // One snoop seen at the block's snoop output
  typedef struct {
    int unsigned     core;
    snp_op_e         op;
    line_addr_t      addr;
    trk_idx_t        trk;
    trk_gen_t        gen;
    longint unsigned t;
  } tb_snoop_t;

  // Expected error record
  typedef struct {
    err_class_e  cls;
    line_addr_t  addr;
    keyid_t      keyid;
    port_idx_t   port;
    int unsigned count;
    bit          check_id;
    bit          count_at_least;
  } tb_record_t;

  function automatic tb_result_t empty_result(req_op_e op, line_addr_t addr);
    tb_result_t r;
    r.op = op;
    r.addr = addr;
    r.done = 0;
    r.aborted = 0;
    r.got_data = 0;
    r.got_comp = 0;
    r.got_writego = 0;
    r.state = StateI;
    r.poison = 0;
    r.err = 0;
    r.data = '0;
    r.t_issue = cycle;
    r.t_done = 0;
    r.retries = 0;
    return r;
  endfunction

  function automatic tb_cmd_t make_cmd(tb_cmd_e kind, req_op_e op, line_addr_t addr);
    tb_cmd_t c;
    c.kind = kind;
    c.id = 0;
    c.op = op;
    c.addr = addr;
    c.mask = '0;
    c.data = '0;
    c.raw = 0;
    c.count = 0;
    c.gap = 0;
    for (int i = 0; i < 7; i++) c.weights[i] = 0;
    return c;
  endfunction

  // A fault campaign takes mismatches as misses of the fault under test instead of errors
  bit error_divert;
  int unsigned diverted_count;
  string diverted_first;

  // Report a mismatch
  function automatic void tb_error(string msg);
    if (error_divert) begin
      if (diverted_first == "") diverted_first = msg;
      diverted_count++;
      $display("[%0d] FAULT CHECK: %s", cycle, msg);
      return;
    end
    error_count++;
    $display("[%0d] ERROR: %s", cycle, msg);
    $error("%s", msg);
    if (error_count >= MaxErrors) begin
      $display("TEST FAILED (stopped after %0d errors)", error_count);
      $fatal(1, "too many errors");
    end
  endfunction

  // Count a check and report it when it fails
  function automatic void tb_check(bit ok, string msg);
    check_count++;
    if (!ok) tb_error(msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void tb_debug(string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  // Mix 64 bits (splitmix64 finalizer)
  function automatic logic [63:0] mix64(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Contents of a line that was never written
  function automatic line_data_t init_line(line_addr_t addr);
    line_data_t d;
    for (int i = 0; i < LineW / 64; i++) begin
      d[i*64+:64] = mix64({34'(addr), 30'(i)});
    end
    return d;
  endfunction

  function automatic line_data_t random_line();
    line_data_t d;
    for (int i = 0; i < LineW / 32; i++) d[i*32+:32] = $urandom();
    return d;
  endfunction

  function automatic byte_mask_t random_mask();
    byte_mask_t m;
    case ($urandom_range(
        0, 3
    ))
      0: m = '1;
      1: m = {$urandom(), $urandom()};
      2: m = byte_mask_t'({$urandom(), $urandom()}) & byte_mask_t'({$urandom(), $urandom()});
      default: begin
        int unsigned first = $urandom_range(0, LineBytes - 1);
        int unsigned last = $urandom_range(first, LineBytes - 1);
        m = '0;
        for (int unsigned i = first; i <= last; i++) m[i] = 1'b1;
      end
    endcase
    if (m == '0) m[$urandom_range(0, LineBytes-1)] = 1'b1;
    return m;
  endfunction

  // Merge the masked bytes of a write over a line
  function automatic line_data_t merge_line(line_data_t base, byte_mask_t mask, line_data_t data);
    line_data_t r = base;
    for (int i = 0; i < LineBytes; i++) if (mask[i]) r[i*8+:8] = data[i*8+:8];
    return r;
  endfunction

  // Marker sent as WriteData when the line is no longer valid
  function automatic line_data_t invalid_line(line_addr_t addr);
    return {16{32'hDEAD_0000 | 32'(addr[15:0])}};
  endfunction

  function automatic string op_name(req_op_e op);
    case (op)
      ReqReadShared: return "ReadShared";
      ReqReadUnique: return "ReadUnique";
      ReqCleanUnique: return "CleanUnique";
      ReqReadOnce: return "ReadOnce";
      ReqWriteUnique: return "WriteUnique";
      ReqWriteBack: return "WriteBack";
      ReqEvict: return "Evict";
      default: return "Reserved";
    endcase
  endfunction

  function automatic string snp_name(snp_op_e op);
    case (op)
      SnpShared: return "SnpShared";
      SnpUnique: return "SnpUnique";
      SnpOnce: return "SnpOnce";
      SnpInvalidate: return "SnpInvalidate";
      SnpCleanInvalid: return "SnpCleanInvalid";
      SnpFlushAll: return "SnpFlushAll";
      default: return "SnpReserved";
    endcase
  endfunction

  function automatic string state_name(cache_state_e s);
    case (s)
      StateI:  return "I";
      StateS:  return "S";
      StateE:  return "E";
      default: return "M";
    endcase
  endfunction

  // Stand-in cipher shared by the engine model and the reference model
  localparam int unsigned CipherKeyW = 128;

  typedef logic [CipherKeyW-1:0] cipher_key_t;

  // Keystream of one line: eight mixed words of key, address, counter and index
  function automatic line_data_t cipher_keystream(cipher_key_t key, axi_addr_t addr,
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
  function automatic logic [MacW-1:0] cipher_tag(cipher_key_t key, axi_addr_t addr,
                                                 logic [CryptoCtrW-1:0] counter, line_data_t data);
    logic [63:0] h;
    h = mix64(key[127:64] ^ 64'h7A6_0000 ^ 64'(addr)) ^ mix64(key[63:0] ^ counter[63:0]);
    h = mix64(h ^ 64'(counter[CryptoCtrW-1:64]));
    for (int i = 0; i < LineW / 64; i++) h = mix64(h ^ data[i*64+:64]);
    return h;
  endfunction

  // Key of a key ID, new for every reset so that counters that restart never meet an old key
  function automatic cipher_key_t test_key(keyid_t keyid, int unsigned generation);
    return {
      mix64({32'h4B45_5900 | 32'(keyid), 32'(generation)}),
      mix64({32'(generation) ^ 32'h5A5A_0000, 32'(keyid)})
    };
  endfunction

  // Byte address of a line, as software sees it in the records
  function automatic logic [PhysAddrW-1:0] line_byte_addr(line_addr_t addr);
    return {addr, LineOffsetW'(0)};
  endfunction

  // Line address with a chosen snoop filter set and tag
  function automatic line_addr_t set_line(sf_set_t set, int unsigned tag);
    return {sf_tag_t'(tag), set};
  endfunction

endpackage
