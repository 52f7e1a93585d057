// Credit and beat rules of one link channel

module tb_link_check
  import tb_pkg::*;
#(
    parameter string Name = "channel",
    parameter int unsigned MaxCredits = 15,
    parameter bit IsData = 1'b0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       valid_i,
    input logic       credit_i,
    input logic       beat_i,
    input logic [7:0] tag_i
);

  int unsigned credits;
  int unsigned credits_total;
  int unsigned sent_total;
  logic expect_beat1;
  logic [7:0] open_tag;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits = 0;
      credits_total = 0;
      sent_total = 0;
      expect_beat1 = 1'b0;
      open_tag = '0;
    end else begin
      if (valid_i) begin
        sent_total++;
        if (IsData) begin
          if (expect_beat1) begin
            if (!(beat_i == 1'b1 && tag_i == open_tag))
              tb_error($sformatf("%s: beat of another line between the two beats", Name));
            expect_beat1 = 1'b0;
          end else begin
            if (beat_i != 1'b0) tb_error($sformatf("%s: line starts with beat 1", Name));
            expect_beat1 = 1'b1;
            open_tag = tag_i;
          end
        end
      end
      credits = credits + credit_i - valid_i;
      if (credit_i) credits_total++;
    end
  end

  // Never send without a credit
  send_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> credits != 0)
  else tb_error($sformatf("%s: message sent without a credit", Name));

  // Never return more credits than the buffer holds
  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits + credit_i <= MaxCredits)
  else tb_error($sformatf("%s: credits exceed the buffer of %0d", Name, MaxCredits));

  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_i, credit_i}))
  else tb_error($sformatf("%s: valid or credit unknown", Name));

endmodule
