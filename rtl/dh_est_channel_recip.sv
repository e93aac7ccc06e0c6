// Reciprocal R = floor(2^27 / Dn) of a normalized weight sum Dn in [1024, 2047], one per cycle.
// Above 1024 the leading quotient bits are always 01 with remainder 2048 - Dn, which the caller supplies
// with 3 Dn and the first of the eight radix-4 digits of the 16 low bits. We form the other seven, one per
// stage. Dn = 1024 gives exactly 2^17. The pipeline has no control: the result follows its operands by
// STAGES cycles.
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
    input  logic [        1:0] digit_i,
    input  logic               exact_i,
    output logic [RECIP_W-1:0] recip_o
);

  localparam int unsigned FRACTION_W = RECIP_W - 2;
  localparam int unsigned STAGES = FRACTION_W / 2 - 1;

  typedef struct packed {
    logic [WSUM_W-1:0]     divisor;
    logic [WSUM_W+1:0]     divisor3;
    logic [WSUM_W-1:0]     remainder;
    logic                  exact;
    logic [FRACTION_W-1:0] quotient;
  } state_t;

  state_t              first;
  state_t [STAGES-1:0] stage_q;

  assign first = '{
          divisor: divisor_i,
          divisor3: divisor3_i,
          remainder: remainder_i,
          exact: exact_i,
          quotient: FRACTION_W'(digit_i)
      };

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    state_t              from;
    logic   [WSUM_W-1:0] remainder;
    logic   [       1:0] digit;

    assign from = (s == 0) ? first : stage_q[(s+STAGES-1)%STAGES];

    dh_est_channel_digit u_digit (
        .divisor_i  (from.divisor),
        .divisor3_i (from.divisor3),
        .remainder_i(from.remainder),
        .remainder_o(remainder),
        .digit_o    (digit)
    );

    always_ff @(posedge clk_i) begin
      stage_q[s]           <= from;
      stage_q[s].remainder <= remainder;
      stage_q[s].quotient  <= {from.quotient[FRACTION_W-3:0], digit};
    end
  end

  assign recip_o = stage_q[STAGES-1].exact ? RECIP_W'(1) << (RECIP_W - 1)
                                           : {2'b01, stage_q[STAGES-1].quotient};

  `DH_ASSERT(Normalized, valid_i |-> divisor_i[WSUM_W-1])
  `DH_ASSERT(RemainderBelowDivisor, (valid_i && !exact_i) |-> (remainder_i < divisor_i))
  `DH_ASSERT(TripleDivisor, valid_i |-> (divisor3_i == (WSUM_W + 2)'(3 * 32'(divisor_i))))

endmodule
