// Column of weighted sums times the reciprocal, rounded by 2^-SCALE_SHIFT and saturated to 16 bits.
// Each part is split into four partial products of at most 15 x 10 bits. The next stage sums their low
// SCALE_SHIFT bits with the rounding constant into a carry, and the last adds their top bits with that
// carry and saturates. The pipeline has no control: results follow operands by three cycles.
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

  localparam int unsigned PROD_W = NUM_W + RECIP_W;
  localparam int unsigned X_LO_W = NUM_W / 2;
  localparam int unsigned X_HI_W = NUM_W - X_LO_W;
  localparam int unsigned Y_LO_W = RECIP_W / 2;
  localparam int unsigned Y_HI_W = RECIP_W - Y_LO_W;
  localparam int unsigned PP_W = X_HI_W + Y_HI_W + 1;
  localparam int unsigned TOP_W = PROD_W - SCALE_SHIFT;
  localparam int unsigned N_PP = 4;
  localparam int unsigned CARRY_W = 3;
  localparam int unsigned N_PARTS = 2 * N_ANT;

  typedef logic signed [PP_W-1:0] pp_t;
  typedef pp_t [N_PP-1:0] pp_set_t;

  // Partial product weights: hi*hi, hi*lo, lo*hi, lo*lo
  localparam int unsigned W_HH = X_LO_W + Y_LO_W;
  localparam int unsigned W_HL = X_LO_W;
  localparam int unsigned W_LH = Y_LO_W;

  function automatic pp_set_t partials(input logic signed [NUM_W-1:0] x,
                                       input logic [RECIP_W-1:0] y);
    logic signed [X_HI_W-1:0] x_hi;
    logic signed [  X_LO_W:0] x_lo;
    logic signed [  Y_HI_W:0] y_hi;
    logic signed [  Y_LO_W:0] y_lo;
    pp_set_t                  result;
    x_hi      = x[NUM_W-1:X_LO_W];
    x_lo      = {1'b0, x[X_LO_W-1:0]};
    y_hi      = {1'b0, y[RECIP_W-1:Y_LO_W]};
    y_lo      = {1'b0, y[Y_LO_W-1:0]};
    result[0] = PP_W'(x_hi * y_hi);
    result[1] = PP_W'(x_hi * y_lo);
    result[2] = PP_W'(x_lo * y_hi);
    result[3] = PP_W'(x_lo * y_lo);
    return result;
  endfunction

  function automatic logic signed [PROD_W-1:0] term(input pp_set_t pps, input int unsigned index);
    logic signed [PROD_W-1:0] value;
    value = PROD_W'(pps[index]);
    case (index)
      0: return value <<< W_HH;
      1: return value <<< W_HL;
      2: return value <<< W_LH;
      default: return value;
    endcase
  endfunction

  // Each chunk reads its own bits of the full-width terms
  /* verilator lint_off UNUSEDSIGNAL */

  // Low chunk with the rounding constant
  function automatic logic [CARRY_W-1:0] low_carry(input pp_set_t pps);
    logic        [SCALE_SHIFT+CARRY_W-1:0] sum;
    logic signed [             PROD_W-1:0] value;
    sum = (SCALE_SHIFT + CARRY_W)'(1) << (SCALE_SHIFT - 1);
    for (int unsigned i = 0; i < N_PP; i++) begin
      value = term(pps, i);
      sum   = sum + (SCALE_SHIFT + CARRY_W)'(value[SCALE_SHIFT-1:0]);
    end
    return CARRY_W'(sum >> SCALE_SHIFT);
  endfunction

  // Top chunk, which holds the rounded result
  function automatic logic signed [TOP_W-1:0] top_sum(input pp_set_t pps,
                                                      input logic [CARRY_W-1:0] carry);
    logic signed [ TOP_W-1:0] sum;
    logic signed [PROD_W-1:0] value;
    sum = TOP_W'(carry);
    for (int unsigned i = 0; i < N_PP; i++) begin
      value = term(pps, i);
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

  pp_set_t [N_PARTS-1:0]              pp_q;
  pp_set_t [N_PARTS-1:0]              pp2_q;
  logic    [N_PARTS-1:0][CARRY_W-1:0] carry_q;
  logic    [N_PARTS-1:0][   IQ_W-1:0] result_q;
  logic    [N_PARTS-1:0]              clipped_q;
  logic    [N_PARTS-1:0][     IQ_W:0] result;

  for (genvar p = 0; p < N_PARTS; p++) begin : g_part
    logic signed [NUM_W-1:0] operand;
    assign operand   = (p % 2 == 0) ? num_i[p/2].re : num_i[p/2].im;
    assign result[p] = saturate(top_sum(pp2_q[p], carry_q[p]));

    always_ff @(posedge clk_i) begin
      // Stage 1: partial products
      pp_q[p]      <= partials(operand, recip_i);

      // Stage 2: low chunk
      pp2_q[p]     <= pp_q[p];
      carry_q[p]   <= low_carry(pp_q[p]);

      // Stage 3: top chunk and saturation
      result_q[p]  <= result[p][IQ_W-1:0];
      clipped_q[p] <= result[p][IQ_W];
    end
  end

  for (genvar r = 0; r < N_ANT; r++) begin : g_out
    assign h_o[r].re = result_q[2*r];
    assign h_o[r].im = result_q[2*r+1];
  end

  assign saturated_o = |clipped_q;

  `DH_ASSERT(
      RecipInRange,
      valid_i |-> ((recip_i > (RECIP_W'(1) << (RECIP_W - 2))) && (recip_i <= (RECIP_W'(1) << (RECIP_W - 1)))))

endmodule
