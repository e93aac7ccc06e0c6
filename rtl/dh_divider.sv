// Exact floor division by radix-4 digit recurrence
//
// Restoring division, two quotient bits per cycle: the shifted remainder is compared with d, 2d
// and 3d in parallel and the largest multiple that fits is taken. The caller supplies 3d, which it
// usually has for free, and guarantees dividend < divisor * 2^QUOTIENT_W. The first digit is formed
// in the start cycle, so quotient_o is valid QUOTIENT_W / 2 cycles after start_i and holds until
// the next start.
`include "dh_assert.svh"

module dh_divider #(
    parameter int unsigned DIVIDEND_W = 29,
    parameter int unsigned DIVISOR_W  = 18,
    parameter int unsigned QUOTIENT_W = 22,
    parameter int unsigned AUX_W      = 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    input  logic [ DIVISOR_W+1:0] divisor3_i,
    input  logic [     AUX_W-1:0] aux_i,
    output logic [QUOTIENT_W-1:0] quotient_o,
    output logic [     AUX_W-1:0] aux_o
);

  localparam int unsigned STEPS = QUOTIENT_W / 2;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  localparam int unsigned EXT_W = QUOTIENT_W + DIVISOR_W;
  localparam int unsigned TRIAL_W = DIVISOR_W + 3;

  logic [     EXT_W-1:0] dividend_ext;
  logic [ DIVISOR_W-1:0] rem_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic [QUOTIENT_W-1:0] low_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [ DIVISOR_W+1:0] divisor3_q;
  logic [     AUX_W-1:0] aux_q;
  logic [   COUNT_W-1:0] count_q;

  logic [ DIVISOR_W-1:0] first_rem;
  logic [           1:0] first_digit;
  logic [ DIVISOR_W-1:0] step_rem;
  logic [           1:0] step_digit;

  assign dividend_ext = EXT_W'(dividend_i);

  // One digit: trial subtractions of d, 2d and 3d, and the largest multiple that fits
  function automatic logic [DIVISOR_W+1:0] digit_step(
      input logic [DIVISOR_W-1:0] rem, input logic [1:0] bits, input logic [DIVISOR_W-1:0] divisor,
      input logic [DIVISOR_W+1:0] divisor3);
    logic [TRIAL_W-1:0] shifted;
    logic [TRIAL_W-1:0] trial1;
    logic [TRIAL_W-1:0] trial2;
    logic [TRIAL_W-1:0] trial3;
    shifted = TRIAL_W'({rem, bits});
    trial1  = shifted - TRIAL_W'(divisor);
    trial2  = shifted - TRIAL_W'({divisor, 1'b0});
    trial3  = shifted - TRIAL_W'(divisor3);
    if (!trial3[TRIAL_W-1]) begin
      return {2'd3, DIVISOR_W'(trial3)};
    end else if (!trial2[TRIAL_W-1]) begin
      return {2'd2, DIVISOR_W'(trial2)};
    end else if (!trial1[TRIAL_W-1]) begin
      return {2'd1, DIVISOR_W'(trial1)};
    end
    return {2'd0, DIVISOR_W'(shifted)};
  endfunction

  // The first digit comes from the fresh operands in the start cycle, and the others from the
  // registers alone, so no start select sits ahead of the running trial subtractions
  assign {first_digit, first_rem} = digit_step(
      dividend_ext[EXT_W-1:QUOTIENT_W], dividend_ext[QUOTIENT_W-1-:2], divisor_i, divisor3_i
  );
  assign {step_digit, step_rem} = digit_step(rem_q, low_q[QUOTIENT_W-1-:2], divisor_q, divisor3_q);

  // Step counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= COUNT_W'(STEPS - 1);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Recurrence state
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q      <= first_rem;
      quotient_q <= QUOTIENT_W'(first_digit);
      low_q      <= {dividend_ext[QUOTIENT_W-3:0], 2'b00};
      divisor_q  <= divisor_i;
      divisor3_q <= divisor3_i;
      aux_q      <= aux_i;
    end else if (count_q != '0) begin
      rem_q      <= step_rem;
      quotient_q <= {quotient_q[QUOTIENT_W-3:0], step_digit};
      low_q      <= {low_q[QUOTIENT_W-3:0], 2'b00};
    end
  end

  assign quotient_o = quotient_q;
  assign aux_o      = aux_q;

  `DH_ASSERT(StartWhenIdle, start_i |-> (count_q == '0))
  `DH_ASSERT(DivisorTripled,
             start_i |-> (((DIVISOR_W + 2)'(divisor_i) * (DIVISOR_W + 2)'(3)) == divisor3_i))
  `DH_ASSERT(QuotientFits,
             (start_i && (divisor_i != '0)) |-> (dividend_ext[EXT_W-1:QUOTIENT_W] < divisor_i))

endmodule
