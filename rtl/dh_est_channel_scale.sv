// Column of weighted sums times the reciprocal, rounded by 2^-SCALE_SHIFT and saturated to 16 bits.
// The operands are registered first, with a copy of the reciprocal per chunk and of the part per
// reciprocal half. Each part is cut into three 10-bit chunks and each 9-bit reciprocal half into a 5-bit and a 4-bit
// piece, giving twelve small products that are joined into the six chunk-by-half products in the next
// stage. Those are added in pairs of one chunk into three terms, the low SCALE_SHIFT bits of the terms are
// summed with the rounding constant into a carry, and the last stage adds the top bits with that carry and
// saturates. The pipeline has no control: results follow operands by SCALE_LAT cycles.
`include "dh_assert.svh"

module dh_est_channel_scale
  import dh_pkg::IQ_W;
  import dh_pkg::dh_iq_t;
  import dh_est_pkg::N_ANT;
  import dh_est_pkg::RECIP_W;
  import dh_est_channel_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  num_iq_t [  N_ANT-1:0] num_i,
    input  logic    [RECIP_W-1:0] recip_i,
    output dh_iq_t  [  N_ANT-1:0] h_o,
    output logic                  saturated_o
);

  localparam int unsigned CHUNK_W = 10;
  localparam int unsigned N_CHUNKS = 3;
  localparam int unsigned TOP_CHUNK_W = NUM_W - 2 * CHUNK_W;
  localparam int unsigned HALF_W = RECIP_W / 2;
  localparam int unsigned PIECE_W = 5;
  // A small product: a chunk (with sign room) times a piece of a reciprocal half
  localparam int unsigned SP_W = CHUNK_W + PIECE_W + 2;
  // A partial product: a chunk (with sign room) times a reciprocal half
  localparam int unsigned PP_W = CHUNK_W + HALF_W + 2;
  // A term: chunk c times the whole reciprocal, at weight 2^(CHUNK_W c)
  localparam int unsigned TERM_W = CHUNK_W + RECIP_W + 2;
  localparam int unsigned PROD_W = NUM_W + RECIP_W;
  localparam int unsigned TOP_W = PROD_W - SCALE_SHIFT;
  localparam int unsigned CARRY_W = 2;
  localparam int unsigned N_PARTS = 2 * N_ANT;

  typedef logic signed [SP_W-1:0] sp_t;
  typedef sp_t [1:0][N_CHUNKS-1:0][1:0] sp_set_t;
  typedef logic signed [PP_W-1:0] pp_t;
  typedef pp_t [N_CHUNKS-1:0][1:0] pp_set_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef term_t [N_CHUNKS-1:0] term_set_t;

  // Chunk c of the part (x[h], one copy per half) times piece p of reciprocal half h, at [h][c][p]
  function automatic sp_set_t small_products(input logic signed [1:0][NUM_W-1:0] x,
                                             input logic [N_CHUNKS-1:0][RECIP_W-1:0] y);
    sp_set_t                 result;
    logic signed [PIECE_W:0] piece  [N_CHUNKS][       2] [2];
    logic signed [CHUNK_W:0] chunk  [       2][N_CHUNKS];
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned c = 0; c < N_CHUNKS; c++) begin
        piece[c][h][0] = {1'b0, y[c][h*HALF_W+:PIECE_W]};
        piece[c][h][1] = {2'b0, y[c][h*HALF_W+PIECE_W+:HALF_W-PIECE_W]};
      end
      chunk[h][0] = {1'b0, x[h][CHUNK_W-1:0]};
      chunk[h][1] = {1'b0, x[h][2*CHUNK_W-1:CHUNK_W]};
      chunk[h][2] = (CHUNK_W + 1)'($signed(x[h][NUM_W-1:2*CHUNK_W]));
    end
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned c = 0; c < N_CHUNKS; c++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          result[h][c][p] = SP_W'(chunk[h][c] * piece[c][h][p]);
        end
      end
    end
    return result;
  endfunction

  // Chunk c times reciprocal half h
  function automatic pp_set_t partials(input sp_set_t sps);
    pp_set_t result;
    for (int unsigned c = 0; c < N_CHUNKS; c++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        result[c][h] = PP_W'(sps[h][c][0]) + (PP_W'(sps[h][c][1]) <<< PIECE_W);
      end
    end
    return result;
  endfunction

  // Chunk c times the reciprocal
  function automatic term_set_t terms(input pp_set_t pps);
    term_set_t result;
    for (int unsigned c = 0; c < N_CHUNKS; c++) begin
      result[c] = TERM_W'(pps[c][0]) + (TERM_W'(pps[c][1]) <<< HALF_W);
    end
    return result;
  endfunction

  // The terms at their weights, full width
  function automatic logic signed [PROD_W-1:0] weighted(input term_set_t t, input int unsigned c);
    return PROD_W'(t[c]) <<< (CHUNK_W * c);
  endfunction

  // Each chunk reads its own bits of the full-width terms
  /* verilator lint_off UNUSEDSIGNAL */

  // Low bits with the rounding constant, as a carry into the top
  function automatic logic [CARRY_W-1:0] low_carry(input term_set_t t);
    logic        [SCALE_SHIFT+CARRY_W-1:0] sum;
    logic signed [             PROD_W-1:0] value;
    sum = (SCALE_SHIFT + CARRY_W)'(1) << (SCALE_SHIFT - 1);
    for (int unsigned c = 0; c < N_CHUNKS; c++) begin
      value = weighted(t, c);
      sum   = sum + (SCALE_SHIFT + CARRY_W)'(value[SCALE_SHIFT-1:0]);
    end
    return CARRY_W'(sum >> SCALE_SHIFT);
  endfunction

  // Top bits, which hold the rounded result
  function automatic logic signed [TOP_W-1:0] top_sum(input term_set_t t,
                                                      input logic [CARRY_W-1:0] carry);
    logic signed [ TOP_W-1:0] sum;
    logic signed [PROD_W-1:0] value;
    sum = TOP_W'(carry);
    for (int unsigned c = 0; c < N_CHUNKS; c++) begin
      value = weighted(t, c);
      sum   = sum + value[PROD_W-1-:TOP_W];
    end
    return sum;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Saturation to a sample, with its flag above the value
  function automatic logic [IQ_W:0] saturate(input logic signed [TOP_W-1:0] value);
    logic signed [TOP_W-1:0] high;
    logic signed [TOP_W-1:0] low;
    high = TOP_W'((1 << (IQ_W - 1)) - 1);
    low  = ~high;
    if (value > high) begin
      return {1'b1, IQ_W'(high)};
    end else if (value < low) begin
      return {1'b1, IQ_W'(low)};
    end
    return {1'b0, IQ_W'(value)};
  endfunction

  sp_set_t   [N_PARTS-1:0]              sp_q;
  pp_set_t   [N_PARTS-1:0]              pp_q;
  term_set_t [N_PARTS-1:0]              term_q;
  term_set_t [N_PARTS-1:0]              term2_q;
  logic      [N_PARTS-1:0][CARRY_W-1:0] carry_q;
  logic      [N_PARTS-1:0][   IQ_W-1:0] result_q;
  logic      [N_PARTS-1:0]              clipped_q;
  logic      [N_PARTS-1:0][     IQ_W:0] result;

  for (genvar p = 0; p < N_PARTS; p++) begin : g_part
    // Each chunk of a part takes its own copy of the reciprocal, and each reciprocal half its own copy of
    // the part, which would otherwise drive too many multipliers
    (* keep *) logic signed [1:0][NUM_W-1:0] operand_q;
    (* keep *) logic [N_CHUNKS-1:0][RECIP_W-1:0] recip_q;
    assign result[p] = saturate(top_sum(term2_q[p], carry_q[p]));

    always_ff @(posedge clk_i) begin
      // Stage 0: operands
      for (int unsigned h = 0; h < 2; h++) begin
        operand_q[h] <= (p % 2 == 0) ? num_i[p/2].re : num_i[p/2].im;
      end
      recip_q      <= {N_CHUNKS{recip_i}};

      // Stage 1: small products
      sp_q[p]      <= small_products(operand_q, recip_q);

      // Stage 2: partial products
      pp_q[p]      <= partials(sp_q[p]);

      // Stage 3: chunk terms
      term_q[p]    <= terms(pp_q[p]);

      // Stage 4: low bits
      term2_q[p]   <= term_q[p];
      carry_q[p]   <= low_carry(term_q[p]);

      // Stage 5: top bits and saturation
      result_q[p]  <= result[p][IQ_W-1:0];
      clipped_q[p] <= result[p][IQ_W];
    end
  end

  for (genvar r = 0; r < N_ANT; r++) begin : g_out
    assign h_o[r].re = result_q[2*r];
    assign h_o[r].im = result_q[2*r+1];
  end

  assign saturated_o = |clipped_q;

  if ((TOP_CHUNK_W > CHUNK_W) || (TOP_CHUNK_W < 2)) begin : g_width_check
    $error("dh_est_channel_scale: a %0d-bit sum does not fit three %0d-bit chunks", NUM_W, CHUNK_W);
  end

  `DH_ASSERT(
      RecipInRange,
      valid_i |-> ((recip_i > (RECIP_W'(1) << (RECIP_W - 2))) && (recip_i <= (RECIP_W'(1) << (RECIP_W - 1)))))

endmodule
