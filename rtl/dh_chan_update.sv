// Complex multiply-subtract acc - conj(u) v (or acc - u v) for the Cholesky and Q updates
//
// The product is split on v into two partial products per real multiply (at most 20 x 10 bits),
// and the exact sum with the accumulator is formed in three chunks over three more stages. The
// pipeline has no control: the result follows its operands by four cycles.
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

  localparam int unsigned V_LO_W = V_W / 2;
  localparam int unsigned V_HI_W = V_W - V_LO_W;
  localparam int unsigned PP_W = U_W + V_HI_W + 1;
  localparam int unsigned LO_W = (ACC_W + 2) / 3;
  localparam int unsigned MID_W = (ACC_W + 1) / 3;
  localparam int unsigned HI_W = ACC_W - LO_W - MID_W;
  localparam int unsigned CARRY_W = 4;
  // Terms per component: two products, two partial products each
  localparam int unsigned N_TERM = 4;

  typedef logic signed [PP_W-1:0] pp_t;
  typedef pp_t [N_TERM-1:0] terms_t;

  // Partial products of u * v: hi part first, then lo
  function automatic logic [1:0][PP_W-1:0] partials(input logic signed [U_W-1:0] u,
                                                    input logic signed [V_W-1:0] v);
    logic signed [V_HI_W-1:0] v_hi;
    logic signed [V_LO_W:0] v_lo;
    logic [1:0][PP_W-1:0] result;
    v_hi = v[V_W-1:V_LO_W];
    v_lo = {1'b0, v[V_LO_W-1:0]};
    result[1] = PP_W'(u * v_hi);
    result[0] = PP_W'(u * v_lo);
    return result;
  endfunction

  // Term i of a component as an ACC_W-bit value
  function automatic logic signed [ACC_W-1:0] widen(input terms_t terms, input int unsigned index);
    logic signed [ACC_W-1:0] value;
    value = ACC_W'(terms[index]);
    if (index[0]) begin
      return value <<< V_LO_W;
    end
    return value;
  endfunction

  // Each chunk reads its own bits of the full-width terms
  /* verilator lint_off UNUSEDSIGNAL */

  // Chunk of acc - sum of signed terms with the carry of the chunk below; sign bit 1 means the
  // term is subtracted
  function automatic logic signed [LO_W+CARRY_W-1:0] low_sum(
      input logic signed [ACC_W-1:0] acc, input terms_t terms, input logic [N_TERM-1:0] minus);
    logic signed [LO_W+CARRY_W-1:0] sum;
    logic signed [ACC_W-1:0] value;
    sum = (LO_W + CARRY_W)'({1'b0, acc[LO_W-1:0]});
    for (int unsigned i = 0; i < N_TERM; i++) begin
      value = widen(terms, i);
      if (minus[i]) begin
        sum = sum - (LO_W + CARRY_W)'({1'b0, value[LO_W-1:0]});
      end else begin
        sum = sum + (LO_W + CARRY_W)'({1'b0, value[LO_W-1:0]});
      end
    end
    return sum;
  endfunction

  function automatic logic signed [MID_W+CARRY_W-1:0] mid_sum(
      input logic signed [ACC_W-1:0] acc, input terms_t terms, input logic [N_TERM-1:0] minus,
      input logic signed [CARRY_W-1:0] carry);
    logic signed [MID_W+CARRY_W-1:0] sum;
    logic signed [ACC_W-1:0] value;
    sum = (MID_W + CARRY_W)'(carry) + (MID_W + CARRY_W)'({1'b0, acc[LO_W+:MID_W]});
    for (int unsigned i = 0; i < N_TERM; i++) begin
      value = widen(terms, i);
      if (minus[i]) begin
        sum = sum - (MID_W + CARRY_W)'({1'b0, value[LO_W+:MID_W]});
      end else begin
        sum = sum + (MID_W + CARRY_W)'({1'b0, value[LO_W+:MID_W]});
      end
    end
    return sum;
  endfunction

  function automatic logic signed [HI_W-1:0] high_sum(
      input logic signed [ACC_W-1:0] acc, input terms_t terms, input logic [N_TERM-1:0] minus,
      input logic signed [CARRY_W-1:0] carry);
    logic signed [ HI_W-1:0] sum;
    logic signed [ACC_W-1:0] value;
    sum = HI_W'(carry) + acc[ACC_W-1-:HI_W];
    for (int unsigned i = 0; i < N_TERM; i++) begin
      value = widen(terms, i);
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

  terms_t terms_re_q;
  terms_t terms_im_q;
  terms_t terms2_re_q;
  terms_t terms2_im_q;
  terms_t terms3_re_q;
  terms_t terms3_im_q;
  logic signed [ACC_W-1:0] acc_re_q[1:3];
  logic signed [ACC_W-1:0] acc_im_q[1:3];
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

  assign low_re = low_sum(acc_re_q[1], terms_re_q, MINUS_RE);
  assign low_im = low_sum(acc_im_q[1], terms_im_q, MINUS_IM);
  assign mid_re = mid_sum(acc_re_q[2], terms2_re_q, MINUS_RE, low_carry_re_q);
  assign mid_im = mid_sum(acc_im_q[2], terms2_im_q, MINUS_IM, low_carry_im_q);

  always_ff @(posedge clk_i) begin
    // Stage 1: partial products (terms 1:0 from u.re v.re or v.im, 3:2 from u.im)
    terms_re_q <= {partials(u_im_i, v_im_i), partials(u_re_i, v_re_i)};
    terms_im_q <= {partials(u_im_i, v_re_i), partials(u_re_i, v_im_i)};
    acc_re_q[1] <= acc_re_i;
    acc_im_q[1] <= acc_im_i;

    // Stage 2: low chunk
    terms2_re_q <= terms_re_q;
    terms2_im_q <= terms_im_q;
    acc_re_q[2] <= acc_re_q[1];
    acc_im_q[2] <= acc_im_q[1];
    low_re_q[0] <= low_re[LO_W-1:0];
    low_im_q[0] <= low_im[LO_W-1:0];
    low_carry_re_q <= CARRY_W'(low_re >>> LO_W);
    low_carry_im_q <= CARRY_W'(low_im >>> LO_W);

    // Stage 3: middle chunk
    terms3_re_q <= terms2_re_q;
    terms3_im_q <= terms2_im_q;
    acc_re_q[3] <= acc_re_q[2];
    acc_im_q[3] <= acc_im_q[2];
    low_re_q[1] <= low_re_q[0];
    low_im_q[1] <= low_im_q[0];
    mid_re_q <= mid_re[MID_W-1:0];
    mid_im_q <= mid_im[MID_W-1:0];
    mid_carry_re_q <= CARRY_W'(mid_re >>> MID_W);
    mid_carry_im_q <= CARRY_W'(mid_im >>> MID_W);

    // Stage 4: high chunk
    result_re_q <= {
      high_sum(acc_re_q[3], terms3_re_q, MINUS_RE, mid_carry_re_q), mid_re_q, low_re_q[1]
    };
    result_im_q <= {
      high_sum(acc_im_q[3], terms3_im_q, MINUS_IM, mid_carry_im_q), mid_im_q, low_im_q[1]
    };
  end

  assign result_re_o = result_re_q;
  assign result_im_o = result_im_q;

  `DH_ASSERT_KNOWN(OperandKnown, u_re_i)

endmodule
