// Complex value times a reciprocal, rounded by 2^-28 and saturated to 20 or 16 bits
//
// Each 38-bit component is cut into four chunks of at most 10 bits and the 22-bit reciprocal into
// two of 11, so the first stage holds eight small products. The second stage joins the two
// products of each chunk into a row, and the 60-bit sum of the four rows is formed in three chunks
// (28, 20 and 12 bits) over three more stages, with the rounding constant in the low chunk and the
// saturation in the last one. The pipeline has no control: the result follows its operands by
// five cycles.
`include "dh_assert.svh"

module dh_chan_scale #(
    parameter int unsigned OP_W     = 38,
    parameter int unsigned RECIP_W  = 22,
    parameter int unsigned OUT_W    = 20,
    parameter int unsigned NARROW_W = 16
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
  localparam int unsigned N_ROW = 4;
  localparam int unsigned X_CHUNK_W = (OP_W + N_ROW - 1) / N_ROW;
  localparam int unsigned X_TOP_W = OP_W - (N_ROW - 1) * X_CHUNK_W;
  localparam int unsigned Y_LO_W = RECIP_W / 2;
  localparam int unsigned Y_HI_W = RECIP_W - Y_LO_W;
  localparam int unsigned PP_W = X_CHUNK_W + Y_HI_W + 2;
  localparam int unsigned ROW_W = X_CHUNK_W + RECIP_W + 1;
  localparam int unsigned MID_W = OUT_W;
  localparam int unsigned TOP_W = PROD_W - SHIFT - MID_W;
  localparam int unsigned CARRY_W = 3;
  localparam int unsigned DELAY = 5;

  typedef logic signed [PP_W-1:0] pp_t;
  typedef pp_t [N_ROW-1:0][1:0] pp_set_t;
  typedef logic signed [ROW_W-1:0] row_t;
  typedef row_t [N_ROW-1:0] row_set_t;

  // Chunk c of x, the top chunk signed and the others unsigned
  function automatic logic signed [X_CHUNK_W:0] x_chunk(input logic signed [OP_W-1:0] x,
                                                        input int unsigned c);
    if (c == N_ROW - 1) begin
      return (X_CHUNK_W + 1)'($signed(x[OP_W-1-:X_TOP_W]));
    end
    return {1'b0, x[c*X_CHUNK_W+:X_CHUNK_W]};
  endfunction

  // Products of every x chunk with the low and high half of y
  function automatic pp_set_t partials(input logic signed [OP_W-1:0] x,
                                       input logic [RECIP_W-1:0] y);
    logic signed [Y_HI_W:0] y_hi;
    logic signed [Y_LO_W:0] y_lo;
    pp_set_t result;
    y_hi = {1'b0, y[RECIP_W-1:Y_LO_W]};
    y_lo = {1'b0, y[Y_LO_W-1:0]};
    for (int unsigned c = 0; c < N_ROW; c++) begin
      result[c][1] = PP_W'(x_chunk(x, c) * y_hi);
      result[c][0] = PP_W'(x_chunk(x, c) * y_lo);
    end
    return result;
  endfunction

  // Row c = chunk c of x times y
  function automatic row_set_t rows(input pp_set_t pps);
    row_set_t result;
    for (int unsigned c = 0; c < N_ROW; c++) begin
      result[c] = (ROW_W'(pps[c][1]) <<< Y_LO_W) + ROW_W'(pps[c][0]);
    end
    return result;
  endfunction

  // Row c as a full-width term
  function automatic logic signed [PROD_W-1:0] term(input row_set_t row_set,
                                                    input int unsigned index);
    return PROD_W'(row_set[index]) <<< (index * X_CHUNK_W);
  endfunction

  pp_set_t pp_re_q;
  pp_set_t pp_im_q;
  logic [DELAY-2:0] narrow_q;
  row_set_t row_re_q;
  row_set_t row_im_q;
  row_set_t row2_re_q;
  row_set_t row2_im_q;
  logic [CARRY_W-1:0] low_carry_re_q;
  logic [CARRY_W-1:0] low_carry_im_q;
  row_set_t row3_re_q;
  row_set_t row3_im_q;
  logic [MID_W-1:0] mid_re_q;
  logic [MID_W-1:0] mid_im_q;
  logic [CARRY_W-1:0] mid_carry_re_q;
  logic [CARRY_W-1:0] mid_carry_im_q;
  logic signed [OUT_W-1:0] result_re_q;
  logic signed [OUT_W-1:0] result_im_q;

  // Each chunk reads its own bits of the full-width terms
  /* verilator lint_off UNUSEDSIGNAL */

  // Low chunk with the rounding constant
  function automatic logic [CARRY_W-1:0] low_carry(input row_set_t row_set);
    logic [SHIFT+CARRY_W-1:0] sum;
    logic signed [PROD_W-1:0] value;
    sum = (SHIFT + CARRY_W)'(1) << (SHIFT - 1);
    for (int unsigned i = 0; i < N_ROW; i++) begin
      value = term(row_set, i);
      sum   = sum + (SHIFT + CARRY_W)'(value[SHIFT-1:0]);
    end
    return CARRY_W'(sum >> SHIFT);
  endfunction

  // Middle chunk: the low OUT_W bits of the result
  function automatic logic [MID_W+CARRY_W-1:0] mid_sum(input row_set_t row_set,
                                                       input logic [CARRY_W-1:0] carry);
    logic [MID_W+CARRY_W-1:0] sum;
    logic signed [PROD_W-1:0] value;
    sum = (MID_W + CARRY_W)'(carry);
    for (int unsigned i = 0; i < N_ROW; i++) begin
      value = term(row_set, i);
      sum   = sum + (MID_W + CARRY_W)'(value[SHIFT+:MID_W]);
    end
    return sum;
  endfunction

  // Top chunk, signed
  function automatic logic signed [TOP_W-1:0] top_sum(input row_set_t row_set,
                                                      input logic [CARRY_W-1:0] carry);
    logic signed [ TOP_W-1:0] sum;
    logic signed [PROD_W-1:0] value;
    sum = TOP_W'(carry);
    for (int unsigned i = 0; i < N_ROW; i++) begin
      value = term(row_set, i);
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

  assign mid_re = mid_sum(row2_re_q, low_carry_re_q);
  assign mid_im = mid_sum(row2_im_q, low_carry_im_q);

  always_ff @(posedge clk_i) begin
    // Stage 1: chunk products
    pp_re_q        <= partials(operand_re_i, recip_i);
    pp_im_q        <= partials(operand_im_i, recip_i);
    narrow_q       <= {narrow_q[DELAY-3:0], narrow_i};

    // Stage 2: rows
    row_re_q       <= rows(pp_re_q);
    row_im_q       <= rows(pp_im_q);

    // Stage 3: low chunk
    row2_re_q      <= row_re_q;
    row2_im_q      <= row_im_q;
    low_carry_re_q <= low_carry(row_re_q);
    low_carry_im_q <= low_carry(row_im_q);

    // Stage 4: middle chunk
    row3_re_q      <= row2_re_q;
    row3_im_q      <= row2_im_q;
    mid_re_q       <= mid_re[MID_W-1:0];
    mid_im_q       <= mid_im[MID_W-1:0];
    mid_carry_re_q <= CARRY_W'(mid_re[MID_W+:CARRY_W]);
    mid_carry_im_q <= CARRY_W'(mid_im[MID_W+:CARRY_W]);

    // Stage 5: top chunk and saturation
    result_re_q    <= saturate(top_sum(row3_re_q, mid_carry_re_q), mid_re_q, narrow_q[DELAY-2]);
    result_im_q    <= saturate(top_sum(row3_im_q, mid_carry_im_q), mid_im_q, narrow_q[DELAY-2]);
  end

  assign result_re_o = result_re_q;
  assign result_im_o = result_im_q;

  `DH_ASSERT_KNOWN(NarrowKnown, narrow_i)

endmodule
