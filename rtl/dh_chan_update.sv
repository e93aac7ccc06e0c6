// Complex multiply-subtract acc - conj(u) v (or acc - u v) for the Cholesky and Q updates
//
// Both factors are cut in halves, so the first stage holds sixteen products of about 10 x 10
// bits. The second stage joins the two products of each half of u into a row (a half of u times
// v), and the exact sum of the accumulator and the four rows of each component is formed in three
// chunks over three more stages. The pipeline has no control: the result follows its operands by
// five cycles.
`include "dh_assert.svh"

module dh_chan_update #(
    parameter int unsigned ACC_W = 43,
    parameter int unsigned U_W   = 20,
    parameter int unsigned V_W   = 20,
    parameter bit          CONJ  = 1'b1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic signed [ACC_W-1:0] acc_re_i,
    input  logic signed [ACC_W-1:0] acc_im_i,
    input  logic signed [  U_W-1:0] u_re_i,
    input  logic signed [  U_W-1:0] u_im_i,
    input  logic signed [  V_W-1:0] v_re_i,
    input  logic signed [  V_W-1:0] v_im_i,
    output logic signed [ACC_W-1:0] result_re_o,
    output logic signed [ACC_W-1:0] result_im_o
);

  localparam int unsigned U_LO_W = U_W / 2;
  localparam int unsigned U_HI_W = U_W - U_LO_W;
  localparam int unsigned V_LO_W = V_W / 2;
  localparam int unsigned V_HI_W = V_W - V_LO_W;
  localparam int unsigned PP_W = U_LO_W + V_LO_W + 2;
  localparam int unsigned ROW_W = U_LO_W + V_W + 1;
  localparam int unsigned LO_W = (ACC_W + 2) / 3;
  localparam int unsigned MID_W = (ACC_W + 1) / 3;
  localparam int unsigned HI_W = ACC_W - LO_W - MID_W;
  localparam int unsigned CARRY_W = 4;
  // Rows per component: two products, two halves of u each
  localparam int unsigned N_TERM = 4;

  typedef logic signed [PP_W-1:0] pp_t;
  typedef pp_t [1:0][1:0] pp_pair_t;
  typedef logic signed [ROW_W-1:0] row_t;
  typedef row_t [N_TERM-1:0] rows_t;

  // Products of the halves of u (first index) and of v (second index)
  function automatic pp_pair_t partials(input logic signed [U_W-1:0] u,
                                        input logic signed [V_W-1:0] v);
    logic signed [U_HI_W-1:0] u_hi;
    logic signed [U_LO_W:0] u_lo;
    logic signed [V_HI_W-1:0] v_hi;
    logic signed [V_LO_W:0] v_lo;
    pp_pair_t result;
    u_hi = u[U_W-1:U_LO_W];
    u_lo = {1'b0, u[U_LO_W-1:0]};
    v_hi = v[V_W-1:V_LO_W];
    v_lo = {1'b0, v[V_LO_W-1:0]};
    result[1][1] = PP_W'(u_hi * v_hi);
    result[1][0] = PP_W'(u_hi * v_lo);
    result[0][1] = PP_W'(u_lo * v_hi);
    result[0][0] = PP_W'(u_lo * v_lo);
    return result;
  endfunction

  // Half of u times v
  function automatic row_t row(input pp_pair_t pps, input int unsigned half);
    return (ROW_W'(pps[half][1]) <<< V_LO_W) + ROW_W'(pps[half][0]);
  endfunction

  // Term i of a component as an ACC_W-bit value; odd terms hold the high half of u
  function automatic logic signed [ACC_W-1:0] widen(input rows_t rows, input int unsigned index);
    logic signed [ACC_W-1:0] value;
    value = ACC_W'(rows[index]);
    if (index[0]) begin
      return value <<< U_LO_W;
    end
    return value;
  endfunction

  // Each chunk reads its own bits of the full-width terms
  /* verilator lint_off UNUSEDSIGNAL */

  // Chunk of acc - sum of signed terms with the carry of the chunk below; sign bit 1 means the
  // term is subtracted
  function automatic logic signed [LO_W+CARRY_W-1:0] low_sum(
      input logic signed [ACC_W-1:0] acc, input rows_t rows, input logic [N_TERM-1:0] minus);
    logic signed [LO_W+CARRY_W-1:0] sum;
    logic signed [ACC_W-1:0] value;
    sum = (LO_W + CARRY_W)'({1'b0, acc[LO_W-1:0]});
    for (int unsigned i = 0; i < N_TERM; i++) begin
      value = widen(rows, i);
      if (minus[i]) begin
        sum = sum - (LO_W + CARRY_W)'({1'b0, value[LO_W-1:0]});
      end else begin
        sum = sum + (LO_W + CARRY_W)'({1'b0, value[LO_W-1:0]});
      end
    end
    return sum;
  endfunction

  function automatic logic signed [MID_W+CARRY_W-1:0] mid_sum(
      input logic signed [ACC_W-1:0] acc, input rows_t rows, input logic [N_TERM-1:0] minus,
      input logic signed [CARRY_W-1:0] carry);
    logic signed [MID_W+CARRY_W-1:0] sum;
    logic signed [ACC_W-1:0] value;
    sum = (MID_W + CARRY_W)'(carry) + (MID_W + CARRY_W)'({1'b0, acc[LO_W+:MID_W]});
    for (int unsigned i = 0; i < N_TERM; i++) begin
      value = widen(rows, i);
      if (minus[i]) begin
        sum = sum - (MID_W + CARRY_W)'({1'b0, value[LO_W+:MID_W]});
      end else begin
        sum = sum + (MID_W + CARRY_W)'({1'b0, value[LO_W+:MID_W]});
      end
    end
    return sum;
  endfunction

  function automatic logic signed [HI_W-1:0] high_sum(
      input logic signed [ACC_W-1:0] acc, input rows_t rows, input logic [N_TERM-1:0] minus,
      input logic signed [CARRY_W-1:0] carry);
    logic signed [ HI_W-1:0] sum;
    logic signed [ACC_W-1:0] value;
    sum = HI_W'(carry) + acc[ACC_W-1-:HI_W];
    for (int unsigned i = 0; i < N_TERM; i++) begin
      value = widen(rows, i);
      if (minus[i]) begin
        sum = sum - value[ACC_W-1-:HI_W];
      end else begin
        sum = sum + value[ACC_W-1-:HI_W];
      end
    end
    return sum;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Signs: re subtracts u.re v.re and (conj) u.im v.im, im subtracts u.re v.im and (plain) u.im v.re
  localparam logic [N_TERM-1:0] MINUS_RE = CONJ ? 4'b1111 : 4'b0011;
  localparam logic [N_TERM-1:0] MINUS_IM = CONJ ? 4'b0011 : 4'b1111;

  // Products of each component: u.re with v.re or v.im first, then u.im
  pp_pair_t [1:0] pp_re_q;
  pp_pair_t [1:0] pp_im_q;
  rows_t rows_re_q;
  rows_t rows_im_q;
  rows_t rows2_re_q;
  rows_t rows2_im_q;
  rows_t rows3_re_q;
  rows_t rows3_im_q;
  logic signed [ACC_W-1:0] acc_re_q[4];
  logic signed [ACC_W-1:0] acc_im_q[4];
  logic [LO_W-1:0] low_re_q[2];
  logic [LO_W-1:0] low_im_q[2];
  logic [MID_W-1:0] mid_re_q;
  logic [MID_W-1:0] mid_im_q;
  logic signed [CARRY_W-1:0] low_carry_re_q;
  logic signed [CARRY_W-1:0] low_carry_im_q;
  logic signed [CARRY_W-1:0] mid_carry_re_q;
  logic signed [CARRY_W-1:0] mid_carry_im_q;
  logic signed [ACC_W-1:0] result_re_q;
  logic signed [ACC_W-1:0] result_im_q;
  logic signed [LO_W+CARRY_W-1:0] low_re;
  logic signed [LO_W+CARRY_W-1:0] low_im;
  logic signed [MID_W+CARRY_W-1:0] mid_re;
  logic signed [MID_W+CARRY_W-1:0] mid_im;

  function automatic rows_t join_rows(input pp_pair_t [1:0] pps);
    rows_t rows;
    for (int unsigned p = 0; p < 2; p++) begin
      rows[2*p]   = row(pps[p], 0);
      rows[2*p+1] = row(pps[p], 1);
    end
    return rows;
  endfunction

  assign low_re = low_sum(acc_re_q[1], rows_re_q, MINUS_RE);
  assign low_im = low_sum(acc_im_q[1], rows_im_q, MINUS_IM);
  assign mid_re = mid_sum(acc_re_q[2], rows2_re_q, MINUS_RE, low_carry_re_q);
  assign mid_im = mid_sum(acc_im_q[2], rows2_im_q, MINUS_IM, low_carry_im_q);

  always_ff @(posedge clk_i) begin
    // Stage 1: products
    pp_re_q        <= {partials(u_im_i, v_im_i), partials(u_re_i, v_re_i)};
    pp_im_q        <= {partials(u_im_i, v_re_i), partials(u_re_i, v_im_i)};
    acc_re_q[0]    <= acc_re_i;
    acc_im_q[0]    <= acc_im_i;

    // Stage 2: rows
    rows_re_q      <= join_rows(pp_re_q);
    rows_im_q      <= join_rows(pp_im_q);
    acc_re_q[1]    <= acc_re_q[0];
    acc_im_q[1]    <= acc_im_q[0];

    // Stage 3: low chunk
    rows2_re_q     <= rows_re_q;
    rows2_im_q     <= rows_im_q;
    acc_re_q[2]    <= acc_re_q[1];
    acc_im_q[2]    <= acc_im_q[1];
    low_re_q[0]    <= low_re[LO_W-1:0];
    low_im_q[0]    <= low_im[LO_W-1:0];
    low_carry_re_q <= CARRY_W'(low_re >>> LO_W);
    low_carry_im_q <= CARRY_W'(low_im >>> LO_W);

    // Stage 4: middle chunk
    rows3_re_q     <= rows2_re_q;
    rows3_im_q     <= rows2_im_q;
    acc_re_q[3]    <= acc_re_q[2];
    acc_im_q[3]    <= acc_im_q[2];
    low_re_q[1]    <= low_re_q[0];
    low_im_q[1]    <= low_im_q[0];
    mid_re_q       <= mid_re[MID_W-1:0];
    mid_im_q       <= mid_im[MID_W-1:0];
    mid_carry_re_q <= CARRY_W'(mid_re >>> MID_W);
    mid_carry_im_q <= CARRY_W'(mid_im >>> MID_W);

    // Stage 5: high chunk
    result_re_q    <= {high_sum(acc_re_q[3], rows3_re_q, MINUS_RE, mid_carry_re_q), mid_re_q,
                       low_re_q[1]};
    result_im_q    <= {high_sum(acc_im_q[3], rows3_im_q, MINUS_IM, mid_carry_im_q), mid_im_q,
                       low_im_q[1]};
  end

  assign result_re_o = result_re_q;
  assign result_im_o = result_im_q;

  `DH_ASSERT_KNOWN(OperandKnown, u_re_i)

endmodule
