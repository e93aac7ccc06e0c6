// Complex value times a reciprocal, rounded by 2^-28 and saturated to 20 or 16 bits
//
// Both 38-bit components are multiplied by the 22-bit reciprocal as four partial products of at
// most 19 x 11 bits. The 60-bit sum is then formed in three chunks (28, 20 and 12 bits) over three
// more stages, with the rounding constant in the low chunk, and saturated in the last one. The
// pipeline has no control: the result follows its operands by four cycles.
`include "dh_assert.svh"

module dh_chan_scale #(
    parameter  int unsigned OP_W    = 38,
    parameter  int unsigned RECIP_W = 22,
    parameter  int unsigned OUT_W   = 20,
    parameter  int unsigned NARROW_W = 16
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic signed [   OP_W-1:0] operand_re_i,
    input  logic signed [   OP_W-1:0] operand_im_i,
    input  logic        [RECIP_W-1:0] recip_i,
    input  logic                      narrow_i,
    output logic signed [  OUT_W-1:0] result_re_o,
    output logic signed [  OUT_W-1:0] result_im_o
);

  localparam int unsigned SHIFT = 28;
  localparam int unsigned PROD_W = OP_W + RECIP_W;
  localparam int unsigned X_LO_W = OP_W / 2;
  localparam int unsigned X_HI_W = OP_W - X_LO_W;
  localparam int unsigned Y_LO_W = RECIP_W / 2;
  localparam int unsigned Y_HI_W = RECIP_W - Y_LO_W;
  localparam int unsigned PP_W = X_HI_W + Y_HI_W + 1;
  localparam int unsigned MID_W = OUT_W;
  localparam int unsigned TOP_W = PROD_W - SHIFT - MID_W;
  localparam int unsigned N_PP = 4;
  localparam int unsigned CARRY_W = 3;

  typedef logic signed [PP_W-1:0] pp_t;
  typedef pp_t [N_PP-1:0] pp_set_t;

  // Partial product weights: hi*hi, hi*lo, lo*hi, lo*lo
  localparam int unsigned W_HH = X_LO_W + Y_LO_W;
  localparam int unsigned W_HL = X_LO_W;
  localparam int unsigned W_LH = Y_LO_W;

  function automatic pp_set_t partials(input logic signed [OP_W-1:0] x,
                                       input logic [RECIP_W-1:0] y);
    logic signed [X_HI_W-1:0] x_hi;
    logic signed [X_LO_W:0] x_lo;
    logic signed [Y_HI_W:0] y_hi;
    logic signed [Y_LO_W:0] y_lo;
    pp_set_t result;
    x_hi = x[OP_W-1:X_LO_W];
    x_lo = {1'b0, x[X_LO_W-1:0]};
    y_hi = {1'b0, y[RECIP_W-1:Y_LO_W]};
    y_lo = {1'b0, y[Y_LO_W-1:0]};
    result[0] = PP_W'(x_hi * y_hi);
    result[1] = PP_W'(x_hi * y_lo);
    result[2] = PP_W'(x_lo * y_hi);
    result[3] = PP_W'(x_lo * y_lo);
    return result;
  endfunction

  // Weighted partial products as full-width terms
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

  pp_set_t pp_re_q;
  pp_set_t pp_im_q;
  logic [2:0] narrow_q;
  pp_set_t pp2_re_q;
  pp_set_t pp2_im_q;
  logic [CARRY_W-1:0] low_carry_re_q;
  logic [CARRY_W-1:0] low_carry_im_q;
  pp_set_t pp3_re_q;
  pp_set_t pp3_im_q;
  logic [MID_W-1:0] mid_re_q;
  logic [MID_W-1:0] mid_im_q;
  logic [CARRY_W-1:0] mid_carry_re_q;
  logic [CARRY_W-1:0] mid_carry_im_q;
  logic signed [OUT_W-1:0] result_re_q;
  logic signed [OUT_W-1:0] result_im_q;

  // Each chunk reads its own bits of the full-width terms
  /* verilator lint_off UNUSEDSIGNAL */

  // Low chunk with the rounding constant
  function automatic logic [CARRY_W-1:0] low_carry(input pp_set_t pps);
    logic [SHIFT+CARRY_W-1:0] sum;
    logic signed [PROD_W-1:0] value;
    sum = (SHIFT + CARRY_W)'(1) << (SHIFT - 1);
    for (int unsigned i = 0; i < N_PP; i++) begin
      value = term(pps, i);
      sum   = sum + (SHIFT + CARRY_W)'(value[SHIFT-1:0]);
    end
    return CARRY_W'(sum >> SHIFT);
  endfunction

  // Middle chunk: the low OUT_W bits of the result
  function automatic logic [MID_W+CARRY_W-1:0] mid_sum(input pp_set_t pps,
                                                       input logic [CARRY_W-1:0] carry);
    logic [MID_W+CARRY_W-1:0] sum;
    logic signed [PROD_W-1:0] value;
    sum = (MID_W + CARRY_W)'(carry);
    for (int unsigned i = 0; i < N_PP; i++) begin
      value = term(pps, i);
      sum   = sum + (MID_W + CARRY_W)'(value[SHIFT+:MID_W]);
    end
    return sum;
  endfunction

  // Top chunk, signed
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

  // Saturation of {top, mid} to the output width
  function automatic logic signed [OUT_W-1:0] saturate(
      input logic signed [TOP_W-1:0] top, input logic [MID_W-1:0] mid, input logic narrow);
    logic signed [TOP_W+MID_W-1:0] value;
    logic signed [TOP_W+MID_W-1:0] high;
    logic signed [TOP_W+MID_W-1:0] low;
    value = {top, mid};
    if (narrow) begin
      high = (TOP_W + MID_W)'((1 << (NARROW_W - 1)) - 1);
    end else begin
      high = (TOP_W + MID_W)'((1 << (OUT_W - 1)) - 1);
    end
    low = ~high;
    if (value > high) begin
      return OUT_W'(high);
    end else if (value < low) begin
      return OUT_W'(low);
    end
    return OUT_W'(value);
  endfunction

  logic [MID_W+CARRY_W-1:0] mid_re;
  logic [MID_W+CARRY_W-1:0] mid_im;

  assign mid_re = mid_sum(pp2_re_q, low_carry_re_q);
  assign mid_im = mid_sum(pp2_im_q, low_carry_im_q);

  always_ff @(posedge clk_i) begin
    // Stage 1: partial products
    pp_re_q        <= partials(operand_re_i, recip_i);
    pp_im_q        <= partials(operand_im_i, recip_i);
    narrow_q       <= {narrow_q[1:0], narrow_i};

    // Stage 2: low chunk
    pp2_re_q       <= pp_re_q;
    pp2_im_q       <= pp_im_q;
    low_carry_re_q <= low_carry(pp_re_q);
    low_carry_im_q <= low_carry(pp_im_q);

    // Stage 3: middle chunk
    pp3_re_q       <= pp2_re_q;
    pp3_im_q       <= pp2_im_q;
    mid_re_q       <= mid_re[MID_W-1:0];
    mid_im_q       <= mid_im[MID_W-1:0];
    mid_carry_re_q <= CARRY_W'(mid_re[MID_W+:CARRY_W]);
    mid_carry_im_q <= CARRY_W'(mid_im[MID_W+:CARRY_W]);

    // Stage 4: top chunk and saturation
    result_re_q    <= saturate(top_sum(pp3_re_q, mid_carry_re_q), mid_re_q, narrow_q[2]);
    result_im_q    <= saturate(top_sum(pp3_im_q, mid_carry_im_q), mid_im_q, narrow_q[2]);
  end

  assign result_re_o = result_re_q;
  assign result_im_o = result_im_q;

  `DH_ASSERT_KNOWN(NarrowKnown, narrow_i)

endmodule
