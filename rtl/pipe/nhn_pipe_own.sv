// Lockdown and ownership check

`include "nhn_assert.svh"

module nhn_pipe_own
  import nhn_pkg::*;
(
    input  req_op_e                       op_i,
    input  line_addr_t                    addr_i,
    input  keyid_t                        keyid_i,
    input  logic                          hit_i,
    input  keyid_t                        entry_owner_i,
    input  core_mask_t                    entry_presence_i,
    input  region_mode_e [NumRegions-1:0] region_mode_i,
    input  logic         [NumRegions-1:0] region_locked_i,
    input  logic         [ NumKeyIds-1:0] keyid_locked_i,
    output logic                          locked_o,
    output logic                          mismatch_o
);

  region_t region;
  logic    exempt;
  logic    encrypted;

  assign region = line_region(addr_i);
  assign encrypted = region_mode_i[region] != ModePlain;

  // Serve WriteBack and Evict under every lock so that caches can drain
  assign exempt = (op_i == ReqWriteBack) || (op_i == ReqEvict);

  assign locked_o = !exempt && (keyid_locked_i[keyid_i] || region_locked_i[region]);
  // Check the owner only of an entry that lists a core
  assign mismatch_o = !exempt && hit_i && (entry_presence_i != '0) && encrypted &&
      (entry_owner_i != keyid_i);

  `NHN_ASSERT_INIT(region_in_line_address, RegionW <= LineAddrW)

endmodule
