// Reciprocal R = floor(2^27 / Dn) of a normalized weight sum Dn in [1024, 2047], one per cycle.
// Above 1024 the leading quotient bits are always 01 with remainder 2048 - Dn, which the caller supplies
// with 3 Dn, so we only run the 16 low bits: eight radix-4 digits, two per stage over four stages. Dn = 1024
// gives exactly 2^17. The pipeline has no control: the result follows its operands by STAGES cycles.
`include "dh_assert.svh"

module dh_est_channel_recip
  import dh_est_pkg::WSUM_W;
  import dh_est_pkg::RECIP_W;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic [ WSUM_W-1:0] divisor_i,
    input  logic [ WSUM_W+1:0] divisor3_i,
    input  logic [ WSUM_W-1:0] remainder_i,
    input  logic               exact_i,
    output logic [RECIP_W-1:0] recip_o
);

  localparam int unsigned FRACTION_W = RECIP_W - 2;
  localparam int unsigned DIGITS_PER_STAGE = 2;
  localparam int unsigned STAGES = FRACTION_W / (2 * DIGITS_PER_STAGE);
  localparam int unsigned TRIAL_W = WSUM_W + 3;

  typedef struct packed {
    logic [WSUM_W-1:0]     divisor;
    logic [WSUM_W+1:0]     divisor3;
    logic [WSUM_W-1:0]     remainder;
    logic                  exact;
    logic [FRACTION_W-1:0] quotient;
  } state_t;

  // One radix-4 digit: the largest multiple of the divisor that fits the shifted remainder
  function automatic state_t digit_step(input state_t state);
    logic   [TRIAL_W-1:0] shifted;
    logic   [TRIAL_W-1:0] trial1;
    logic   [TRIAL_W-1:0] trial2;
    logic   [TRIAL_W-1:0] trial3;
    logic   [        1:0] digit;
    state_t               next;
    shifted = TRIAL_W'({state.remainder, 2'b00});
    trial1  = shifted - TRIAL_W'(state.divisor);
    trial2  = shifted - TRIAL_W'({state.divisor, 1'b0});
    trial3  = shifted - TRIAL_W'(state.divisor3);
    next    = state;
    if (!trial3[TRIAL_W-1]) begin
      digit          = 2'd3;
      next.remainder = WSUM_W'(trial3);
    end else if (!trial2[TRIAL_W-1]) begin
      digit          = 2'd2;
      next.remainder = WSUM_W'(trial2);
    end else if (!trial1[TRIAL_W-1]) begin
      digit          = 2'd1;
      next.remainder = WSUM_W'(trial1);
    end else begin
      digit          = 2'd0;
      next.remainder = WSUM_W'(shifted);
    end
    next.quotient = {state.quotient[FRACTION_W-3:0], digit};
    return next;
  endfunction

  function automatic state_t stage_step(input state_t state);
    state_t next;
    next = state;
    for (int unsigned i = 0; i < DIGITS_PER_STAGE; i++) begin
      next = digit_step(next);
    end
    return next;
  endfunction

  state_t              first;
  state_t [STAGES-1:0] stage_q;

  assign first = '{
          divisor: divisor_i,
          divisor3: divisor3_i,
          remainder: remainder_i,
          exact: exact_i,
          quotient: '0
      };

  // Stages
  always_ff @(posedge clk_i) begin
    stage_q[0] <= stage_step(first);
    for (int unsigned s = 1; s < STAGES; s++) begin
      stage_q[s] <= stage_step(stage_q[s-1]);
    end
  end

  assign recip_o = stage_q[STAGES-1].exact ? RECIP_W'(1) << (RECIP_W - 1)
                                           : {2'b01, stage_q[STAGES-1].quotient};

  `DH_ASSERT(Normalized, valid_i |-> divisor_i[WSUM_W-1])
  `DH_ASSERT(RemainderBelowDivisor, (valid_i && !exact_i) |-> (remainder_i < divisor_i))
  `DH_ASSERT(TripleDivisor, valid_i |-> (divisor3_i == (WSUM_W + 2)'(3 * 32'(divisor_i))))

  if (STAGES * 2 * DIGITS_PER_STAGE != FRACTION_W) begin : g_width_check
    $error("dh_est_channel_recip: %0d fraction bits do not fill %0d stages", FRACTION_W, STAGES);
  end

endmodule
