// SECDED decoder

`include "nhn_assert.svh"

module nhn_secded_dec #(
    parameter int unsigned DataW = 32
) (
    input  logic [DataW+nhn_pkg::secded_parity_w(DataW)-1:0] code_i,
    output logic [                                DataW-1:0] data_o,
    output logic                                             ce_o,
    output logic                                             ue_o
);

  localparam int unsigned ParityW = nhn_pkg::secded_parity_w(DataW);
  localparam int unsigned HammingW = ParityW - 1;
  localparam int unsigned LastPosition = DataW + HammingW;

  typedef logic [HammingW-1:0] syndrome_t;
  typedef logic [HammingW-1:0][DataW-1:0] cover_t;
  typedef syndrome_t [DataW-1:0] position_t;

  // Hamming position of each data bit, the same placement as the encoder
  function automatic position_t data_positions();
    position_t   positions;
    int unsigned position;
    position = 1;
    for (int unsigned i = 0; i < DataW; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      positions[i] = syndrome_t'(position);
    end
    return positions;
  endfunction

  function automatic cover_t cover_masks(position_t positions);
    cover_t masks;
    for (int unsigned i = 0; i < DataW; i++) begin
      for (int unsigned j = 0; j < HammingW; j++) begin
        masks[j][i] = positions[i][j];
      end
    end
    return masks;
  endfunction

  localparam position_t DataPositions = data_positions();
  localparam cover_t CoverMasks = cover_masks(DataPositions);

  logic      [   DataW-1:0] data;
  logic      [HammingW-1:0] hamming;
  syndrome_t                syndrome;
  logic                     parity_error;
  logic                     position_valid;

  assign data    = code_i[DataW-1:0];
  assign hamming = code_i[DataW+:HammingW];

  // Compute the syndrome and overall parity
  always_comb begin
    for (int unsigned j = 0; j < HammingW; j++) begin
      syndrome[j] = hamming[j] ^ (^(data & CoverMasks[j]));
    end
  end

  assign parity_error   = ^code_i;

  // A syndrome past the last position can only come from three or more flips
  assign position_valid = syndrome <= syndrome_t'(LastPosition);

  // Flip the data bit the syndrome names
  always_comb begin
    for (int unsigned i = 0; i < DataW; i++) begin
      data_o[i] = data[i] ^ (parity_error && syndrome == DataPositions[i]);
    end
  end

  assign ce_o = parity_error && position_valid;
  assign ue_o = (syndrome != '0 && !parity_error) || (parity_error && !position_valid);

  `NHN_ASSERT_INIT(data_width_nonzero, DataW > 0)

endmodule
