// Noise power of the training symbols: the sum A of I^2 + Q^2 over the antennas of every beat marked,
// and the count C of those beats, from a packet's first beat to its last. Each square is formed from 8x8
// partial products, the squares join the running sum in carry-save form, and the final sum is
// carry-propagated a third of its width per cycle, so no add spans the sum's width in one cycle.
`include "dh_assert.svh"

module dh_est_ingress_noise
  import dh_pkg::IQ_W;
  import dh_est_pkg::*;
(
    input logic clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // A beat of a noise tone, the packet's first and last beats
    input logic            beat_i,
    input logic            first_i,
    input logic            last_i,
    input dh_est_samples_t samples_i,

    // Sum and count, valid for one cycle, six cycles after last_i
    output logic              valid_o,
    output logic [NSUM_W-1:0] sum_o,
    output logic [NCNT_W-1:0] count_o
);

  localparam int unsigned SQ_W = 2 * IQ_W;
  localparam int unsigned HALF_W = IQ_W / 2;
  localparam int unsigned NZ_DEPTH = 3;
  localparam int unsigned CSA_IN = 2 * N_ANT + 2;
  localparam int unsigned CHUNK_W = NSUM_W / 3;

  if (NSUM_W != 3 * CHUNK_W) begin : g_chunk_check
    $error("the noise sum splits into three equal chunks");
  end

  // Partial products of x^2 with x = 2^8 h + 2^4 m + l, h signed, m and l unsigned nibbles. The cross
  // term 2 x_high x_low is taken as two 8x4 products, which keeps every multiplier shallow.
  localparam int unsigned NIBBLE_W = HALF_W / 2;
  localparam int unsigned CROSS_W = HALF_W + NIBBLE_W + 1;

  typedef struct packed {
    logic [IQ_W-1:0]           high;
    logic signed [CROSS_W-1:0] cross_high;
    logic signed [CROSS_W-1:0] cross_low;
    logic [IQ_W-1:0]           low;
  } partial_t;

  function automatic partial_t partials(input logic signed [IQ_W-1:0] x);
    partial_t p;
    p.high = IQ_W'($signed(x[IQ_W-1:HALF_W]) * $signed(x[IQ_W-1:HALF_W]));
    p.cross_high = CROSS_W'($signed(x[IQ_W-1:HALF_W]) * $signed({1'b0, x[HALF_W-1:NIBBLE_W]}));
    p.cross_low = CROSS_W'($signed(x[IQ_W-1:HALF_W]) * $signed({1'b0, x[NIBBLE_W-1:0]}));
    p.low = IQ_W'(x[HALF_W-1:0] * x[HALF_W-1:0]);
    return p;
  endfunction

  // x^2 = 2^16 h^2 + 2^13 h m + 2^9 h l + (2^4 m + l)^2. The sum is never negative and below 2^31, so
  // it is formed modulo 2^32 with the cross terms sign-extended.
  function automatic logic [SQ_W-1:0] square_of(input partial_t p);
    return {p.high, {IQ_W{1'b0}}} +
        {{(SQ_W - CROSS_W - HALF_W - NIBBLE_W - 1) {p.cross_high[CROSS_W-1]}}, p.cross_high,
         {(HALF_W + NIBBLE_W + 1) {1'b0}}} +
        {{(SQ_W - CROSS_W - HALF_W - 1) {p.cross_low[CROSS_W-1]}}, p.cross_low, {(HALF_W + 1) {1'b0}}} +
        {{IQ_W{1'b0}}, p.low};
  endfunction

  // Carry-save reduction of the terms to a sum and a carry vector, modulo 2^NSUM_W, in rounds of 3:2
  // compressors. The number of terms in each round follows from CSA_IN alone.
  function automatic logic [1:0][NSUM_W-1:0] compress(input logic [CSA_IN-1:0][NSUM_W-1:0] terms);
    logic [CSA_IN-1:0][NSUM_W-1:0] level;
    logic [CSA_IN-1:0][NSUM_W-1:0] next;
    logic [NSUM_W-1:0] a;
    logic [NSUM_W-1:0] b;
    logic [NSUM_W-1:0] c;
    int unsigned count;
    int unsigned groups;
    level = terms;
    count = CSA_IN;
    for (int unsigned round = 0; round < CSA_IN; round++) begin
      if (count > 2) begin
        groups = count / 3;
        next   = '0;
        for (int unsigned g = 0; g < CSA_IN / 3; g++) begin
          if (g < groups) begin
            a = level[3*g];
            b = level[3*g+1];
            c = level[3*g+2];
            next[2*g] = a ^ b ^ c;
            next[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
          end
        end
        for (int unsigned r = 0; r < 2; r++) begin
          if (3 * groups + r < count) begin
            next[2*groups+r] = level[3*groups+r];
          end
        end
        level = next;
        count = 2 * groups + count % 3;
      end
    end
    return {level[1], level[0]};
  endfunction

  logic            [NZ_DEPTH-1:0]                       nz_add_q;
  logic            [NZ_DEPTH-1:0]                       nz_first_q;
  logic            [NZ_DEPTH-1:0]                       nz_last_q;
  dh_est_samples_t                                      samples_q;
  partial_t        [   N_ANT-1:0][       1:0]           partial_q;
  logic            [   N_ANT-1:0][       1:0][SQ_W-1:0] square_q;
  logic            [  CSA_IN-1:0][NSUM_W-1:0]           csa_in;
  logic            [         1:0][NSUM_W-1:0]           csa_out;
  logic            [  NSUM_W-1:0]                       acc_sum_q;
  logic            [  NSUM_W-1:0]                       acc_carry_q;
  logic            [  NCNT_W-1:0]                       acc_count_q;
  logic                                                 acc_last_q;
  logic                                                 term_add;
  logic                                                 term_first;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nz_add_q   <= '0;
      nz_first_q <= '0;
      nz_last_q  <= '0;
    end else begin
      nz_add_q   <= {nz_add_q[NZ_DEPTH-2:0], beat_i};
      nz_first_q <= {nz_first_q[NZ_DEPTH-2:0], first_i};
      nz_last_q  <= {nz_last_q[NZ_DEPTH-2:0], last_i};
    end
  end

  // The multipliers start from their own copy of the samples, away from the slot write's fanout, and
  // only toggle on beats of noise tones
  always_ff @(posedge clk_i) begin
    if (beat_i) begin
      samples_q <= samples_i;
    end
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (nz_add_q[0]) begin
        partial_q[a][0] <= partials(samples_q[a].re);
        partial_q[a][1] <= partials(samples_q[a].im);
      end
      if (nz_add_q[1]) begin
        square_q[a][0] <= square_of(partial_q[a][0]);
        square_q[a][1] <= square_of(partial_q[a][1]);
      end
    end
  end

  assign term_add   = nz_add_q[NZ_DEPTH-1];
  assign term_first = nz_first_q[NZ_DEPTH-1];

  // The squares join the running sum in carry-save form, so no carry runs the width of the sum in a cycle.
  // The first term of a packet drops the previous sum.
  always_comb begin
    csa_in = '0;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (term_add) begin
        csa_in[2*a]   = NSUM_W'(square_q[a][0]);
        csa_in[2*a+1] = NSUM_W'(square_q[a][1]);
      end
    end
    if (!term_first) begin
      csa_in[CSA_IN-2] = acc_sum_q;
      csa_in[CSA_IN-1] = acc_carry_q;
    end
  end

  assign csa_out = compress(csa_in);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sum_q   <= '0;
      acc_carry_q <= '0;
      acc_count_q <= '0;
      acc_last_q  <= 1'b0;
    end else begin
      acc_sum_q   <= csa_out[0];
      acc_carry_q <= csa_out[1];
      acc_count_q <= (term_first ? '0 : acc_count_q) + NCNT_W'(term_add);
      acc_last_q  <= nz_last_q[NZ_DEPTH-1];
    end
  end

  // Carry-propagate add of the final sum, a third of the width per cycle
  logic [        1:0]              resolve_valid_q;
  logic [ NCNT_W-1:0]              resolve_count_q;
  logic [        1:0][CHUNK_W-1:0] resolve_sum_q;
  logic [        1:0][CHUNK_W-1:0] resolve_carry_q;
  logic [  CHUNK_W:0]              resolve_low_q;
  logic [  CHUNK_W:0]              resolve_mid_q;
  logic [CHUNK_W-1:0]              resolve_low_keep_q;
  logic [CHUNK_W-1:0]              resolve_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_valid_q <= '0;
    end else begin
      resolve_valid_q <= {resolve_valid_q[0], acc_last_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_last_q) begin
      resolve_low_q   <= (CHUNK_W + 1)'(acc_sum_q[CHUNK_W-1:0]) + (CHUNK_W + 1)'(acc_carry_q[CHUNK_W-1:0]);
      resolve_sum_q <= acc_sum_q[NSUM_W-1:CHUNK_W];
      resolve_carry_q <= acc_carry_q[NSUM_W-1:CHUNK_W];
      resolve_count_q <= acc_count_q;
    end
    if (resolve_valid_q[0]) begin
      resolve_mid_q <= (CHUNK_W + 1)'(resolve_sum_q[0]) + (CHUNK_W + 1)'(resolve_carry_q[0]) +
          (CHUNK_W + 1)'(resolve_low_q[CHUNK_W]);
      resolve_low_keep_q <= resolve_low_q[CHUNK_W-1:0];
    end
  end

  assign resolve_high = resolve_sum_q[1] + resolve_carry_q[1] + CHUNK_W'(resolve_mid_q[CHUNK_W]);

  assign valid_o = resolve_valid_q[1];
  assign sum_o = {resolve_high, resolve_mid_q[CHUNK_W-1:0], resolve_low_keep_q};
  assign count_o = resolve_count_q;


  // Flags and the sum
  `DH_ASSERT_KNOWN(FlagsKnown, {beat_i, first_i, last_i})
  `DH_ASSERT(OneSumInFlight, last_i |-> !(|nz_last_q) && !acc_last_q && !(|resolve_valid_q))
  `DH_COVER(FirstMeetsSum, first_i && (|resolve_valid_q))

endmodule
