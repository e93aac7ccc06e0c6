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

  logic [ DIVISOR_W-1:0] step_rem;
  logic [QUOTIENT_W-1:0] step_low;
  logic [QUOTIENT_W-1:0] step_quotient;
  logic [ DIVISOR_W-1:0] step_divisor;
  logic [ DIVISOR_W+1:0] step_divisor3;
  logic [   TRIAL_W-1:0] shifted;
  logic [   TRIAL_W-1:0] trial1;
  logic [   TRIAL_W-1:0] trial2;
  logic [   TRIAL_W-1:0] trial3;
  logic [ DIVISOR_W-1:0] next_rem;
  logic [           1:0] digit;

  assign dividend_ext = EXT_W'(dividend_i);

  // Step operands: fresh at start, else the running state
  always_comb begin
    if (start_i) begin
      step_rem      = dividend_ext[EXT_W-1:QUOTIENT_W];
      step_low      = dividend_ext[QUOTIENT_W-1:0];
      step_quotient = '0;
      step_divisor  = divisor_i;
      step_divisor3 = divisor3_i;
    end else begin
      step_rem      = rem_q;
      step_low      = low_q;
      step_quotient = quotient_q;
      step_divisor  = divisor_q;
      step_divisor3 = divisor3_q;
    end
  end

  // Trial subtractions of d, 2d and 3d
  always_comb begin
    shifted = TRIAL_W'({step_rem, step_low[QUOTIENT_W-1-:2]});
    trial1  = shifted - TRIAL_W'(step_divisor);
    trial2  = shifted - TRIAL_W'({step_divisor, 1'b0});
    trial3  = shifted - TRIAL_W'(step_divisor3);
  end

  // Digit selection
  always_comb begin
    if (!trial3[TRIAL_W-1]) begin
      digit    = 2'd3;
      next_rem = DIVISOR_W'(trial3);
    end else if (!trial2[TRIAL_W-1]) begin
      digit    = 2'd2;
      next_rem = DIVISOR_W'(trial2);
    end else if (!trial1[TRIAL_W-1]) begin
      digit    = 2'd1;
      next_rem = DIVISOR_W'(trial1);
    end else begin
      digit    = 2'd0;
      next_rem = DIVISOR_W'(shifted);
    end
  end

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
    if (start_i || (count_q != '0)) begin
      rem_q      <= next_rem;
      quotient_q <= QUOTIENT_W'({step_quotient, digit});
      low_q      <= {step_low[QUOTIENT_W-3:0], 2'b00};
      divisor_q  <= step_divisor;
      divisor3_q <= step_divisor3;
    end
    if (start_i) begin
      aux_q <= aux_i;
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
