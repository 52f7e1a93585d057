// SECDED encoder

`include "nhn_assert.svh"

module nhn_secded_enc #(
    parameter int unsigned DataW = 32
) (
    input  logic [                                DataW-1:0] data_i,
    output logic [DataW+nhn_pkg::secded_parity_w(DataW)-1:0] code_o
);

  localparam int unsigned ParityW = nhn_pkg::secded_parity_w(DataW);
  localparam int unsigned HammingW = ParityW - 1;

  typedef logic [HammingW-1:0][DataW-1:0] cover_t;

  // Data bit i sits at the (i+1)th Hamming position that is not a power of
  // two, and check bit j covers every position with bit j set
  function automatic cover_t cover_masks();
    cover_t      masks;
    int unsigned position;
    masks    = '0;
    position = 1;
    for (int unsigned i = 0; i < DataW; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned j = 0; j < HammingW; j++) begin
        masks[j][i] = position[j];
      end
    end
    return masks;
  endfunction

  // The overall parity holds each data bit once and again for each check
  // bit that covers it. Take it from the data bits with an even number of
  // check bits, so that it does not wait for the check bits.
  function automatic logic [DataW-1:0] overall_mask(cover_t masks);
    logic [DataW-1:0] mask;
    for (int unsigned i = 0; i < DataW; i++) begin
      mask[i] = 1'b1;
      for (int unsigned j = 0; j < HammingW; j++) mask[i] = mask[i] ^ masks[j][i];
    end
    return mask;
  endfunction

  localparam cover_t CoverMasks = cover_masks();
  localparam logic [DataW-1:0] OverallMask = overall_mask(CoverMasks);

  logic [HammingW-1:0] hamming;

  // Compute the Hamming check bits
  always_comb begin
    for (int unsigned j = 0; j < HammingW; j++) begin
      hamming[j] = ^(data_i & CoverMasks[j]);
    end
  end

  // Append the check bits and the overall parity
  assign code_o = {^(data_i & OverallMask), hamming, data_i};

  `NHN_ASSERT_INIT(data_width_nonzero, DataW > 0)

endmodule
