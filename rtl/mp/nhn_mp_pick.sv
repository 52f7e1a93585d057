// Round-robin pick in two levels

`include "nhn_assert.svh"

module nhn_mp_pick #(
    parameter int unsigned N    = 32,
    parameter bit          Hold = 1'b1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    output logic                               valid_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] idx_o,
    output logic [                      N-1:0] onehot_o,
    input  logic [                      N-1:0] flag_i,
    output logic                               flag_o,
    input  logic                               take_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned GroupW = 8;
  localparam int unsigned LowW = $clog2(GroupW);
  localparam int unsigned Groups = (N + GroupW - 1) / GroupW;
  localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned PadN = Groups * GroupW;

  typedef logic [N-1:0] vec_t;
  typedef logic [PadN-1:0] pad_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [Groups-1:0] group_mask_t;
  typedef logic [LowW-1:0] low_t;
  typedef logic [GroupIdxW-1:0] group_idx_t;

  // Lowest set bit of a group and lowest group with a request
  function automatic low_t lowest_bit(group_t bits);
    low_t low;
    low = '0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (bits[i]) low = low_t'(i);
    end
    return low;
  endfunction

  function automatic logic lowest_flag(group_t bits, group_t flags);
    logic flag;
    flag = 1'b0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (bits[i]) flag = flags[i];
    end
    return flag;
  endfunction

  function automatic group_idx_t lowest_group(group_mask_t groups);
    group_idx_t low;
    low = '0;
    for (int i = Groups - 1; i >= 0; i--) begin
      if (groups[i]) low = group_idx_t'(i);
    end
    return low;
  endfunction

  vec_t                     req;
  logic                     advance;
  vec_t                     mask_q;
  vec_t                     mask_d;
  pad_t                     plain_pad;
  pad_t                     masked_pad;
  group_mask_t              plain_any;
  group_mask_t              masked_any;
  low_t        [Groups-1:0] plain_low;
  low_t        [Groups-1:0] masked_low;
  pad_t                     flag_pad;
  group_mask_t              plain_flag;
  group_mask_t              masked_flag;
  logic                     flag;
  logic                     use_masked;
  group_idx_t               plain_group;
  group_idx_t               masked_group;
  group_idx_t               group;
  low_t                     low;
  logic                     any;
  logic        [  IdxW-1:0] gnt_idx;
  vec_t                     gnt;
  pad_t                     plain_gnt_pad;
  pad_t                     masked_gnt_pad;

  // Find the lowest request of each group of eight, at or after the pointer
  // and anywhere, beside each other. The one chosen is then selected by
  // group. A flat 64-wide encoder is built by synthesis as a ripple chain of
  // some 40 gates, which misses the clock, so these picks do not use it.
  assign plain_pad  = pad_t'(req);
  assign masked_pad = pad_t'(req & mask_q);
  assign flag_pad   = pad_t'(flag_i);

  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign plain_any[g]   = plain_pad[g*GroupW+:GroupW] != '0;
    assign masked_any[g]  = masked_pad[g*GroupW+:GroupW] != '0;
    assign plain_low[g]   = lowest_bit(plain_pad[g*GroupW+:GroupW]);
    assign masked_low[g]  = lowest_bit(masked_pad[g*GroupW+:GroupW]);
    assign plain_flag[g]  = lowest_flag(plain_pad[g*GroupW+:GroupW], flag_pad[g*GroupW+:GroupW]);
    assign masked_flag[g] = lowest_flag(masked_pad[g*GroupW+:GroupW], flag_pad[g*GroupW+:GroupW]);
  end

  assign use_masked   = masked_any != '0;
  assign any          = plain_any != '0;
  assign plain_group  = lowest_group(plain_any);
  assign masked_group = lowest_group(masked_any);
  assign group        = use_masked ? masked_group : plain_group;
  assign low          = use_masked ? masked_low[masked_group] : plain_low[plain_group];
  assign gnt_idx      = IdxW'({group, low});

  // Select the winner's flag beside its index, not through it
  assign flag         = use_masked ? masked_flag[masked_group] : plain_flag[plain_group];

  // Build the one-hot grant from the group and the bit within it, beside the
  // index rather than from it, because the table's takes use it
  always_comb begin
    plain_gnt_pad  = '0;
    masked_gnt_pad = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_idx_t'(g) == plain_group) begin
        for (int unsigned b = 0; b < GroupW; b++) begin
          plain_gnt_pad[g*GroupW+b] = plain_low[g] == low_t'(b);
        end
      end
      if (group_idx_t'(g) == masked_group) begin
        for (int unsigned b = 0; b < GroupW; b++) begin
          masked_gnt_pad[g*GroupW+b] = masked_low[g] == low_t'(b);
        end
      end
    end
    gnt = use_masked ? vec_t'(masked_gnt_pad & masked_pad) : vec_t'(plain_gnt_pad & plain_pad);
    for (int unsigned i = 0; i < N; i++) begin
      mask_d[i] = i > 32'(gnt_idx);
    end
  end

  // Move the pointer past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance && any) begin
      mask_q <= mask_d;
    end
  end

  if (Hold) begin : g_hold
    logic            valid_q;
    logic [IdxW-1:0] idx_q;
    vec_t            onehot_q;
    logic            flag_q;

    // Pick again when nothing is held or the held pick is taken. The held
    // request is always left out, because a taken one drops only in the next
    // cycle, so that the take only enables the load.
    assign req     = req_i & ~onehot_q;
    assign advance = !valid_q || take_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q  <= 1'b0;
        idx_q    <= '0;
        onehot_q <= '0;
        flag_q   <= 1'b0;
      end else if (advance) begin
        valid_q  <= any;
        idx_q    <= gnt_idx;
        onehot_q <= gnt;
        flag_q   <= flag;
      end
    end

    assign valid_o  = valid_q;
    assign idx_o    = idx_q;
    assign onehot_o = onehot_q;
    assign flag_o   = flag_q;

    `NHN_ASSERT(held_still_requested, valid_q |-> req_i[idx_q], clk_i, rst_ni)
    `NHN_ASSERT(held_onehot_matches, onehot_q == (valid_q ? vec_t'(1) << idx_q : '0), clk_i, rst_ni)
  end else begin : g_direct
    // Show the pick at once and move on when it is taken
    assign req      = req_i;
    assign advance  = take_i;
    assign valid_o  = any;
    assign idx_o    = gnt_idx;
    assign onehot_o = gnt;
    assign flag_o   = flag;
  end

  `NHN_ASSERT_INIT(group_width_power_of_two, GroupW == (1 << LowW))
  `NHN_ASSERT(take_when_valid, take_i |-> valid_o, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(grant_onehot, gnt, clk_i, rst_ni)
  `NHN_ASSERT(grant_requested, (gnt & ~req) == '0, clk_i, rst_ni)
  `NHN_ASSERT(valid_means_grant, any == (gnt != '0), clk_i, rst_ni)
  `NHN_ASSERT(grant_matches_index, any |-> gnt[gnt_idx], clk_i, rst_ni)
  `NHN_ASSERT(grant_after_pointer, (req & mask_q) != '0 |-> (gnt & mask_q) != '0, clk_i, rst_ni)
  `NHN_ASSERT(grant_lowest, ((use_masked ? (req & mask_q) : req) & (gnt - vec_t'(1))) == '0, clk_i,
              rst_ni)
  `NHN_ASSERT(flag_of_grant, any |-> flag == flag_i[gnt_idx], clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(request_known, req_i, clk_i, rst_ni)

endmodule
