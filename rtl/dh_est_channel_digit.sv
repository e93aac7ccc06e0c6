// One radix-4 digit of the reciprocal recurrence: the largest multiple of the divisor that fits 4r
`include "dh_assert.svh"

module dh_est_channel_digit
  import dh_est_pkg::WSUM_W;
(
    input  logic [WSUM_W-1:0] divisor_i,
    input  logic [WSUM_W+1:0] divisor3_i,
    input  logic [WSUM_W-1:0] remainder_i,
    output logic [WSUM_W-1:0] remainder_o,
    output logic [       1:0] digit_o
);

  localparam int unsigned TRIAL_W = WSUM_W + 3;

  logic [TRIAL_W-1:0] shifted;
  logic [TRIAL_W-1:0] trial1;
  logic [TRIAL_W-1:0] trial2;
  logic [TRIAL_W-1:0] trial3;

  assign shifted = TRIAL_W'({remainder_i, 2'b00});
  assign trial1  = shifted - TRIAL_W'(divisor_i);
  assign trial2  = shifted - TRIAL_W'({divisor_i, 1'b0});
  assign trial3  = shifted - TRIAL_W'(divisor3_i);

  always_comb begin
    if (!trial3[TRIAL_W-1]) begin
      digit_o     = 2'd3;
      remainder_o = WSUM_W'(trial3);
    end else if (!trial2[TRIAL_W-1]) begin
      digit_o     = 2'd2;
      remainder_o = WSUM_W'(trial2);
    end else if (!trial1[TRIAL_W-1]) begin
      digit_o     = 2'd1;
      remainder_o = WSUM_W'(trial1);
    end else begin
      digit_o     = 2'd0;
      remainder_o = WSUM_W'(shifted);
    end
  end

endmodule
