// Interference-cancelled estimate of one survivor's symbol at layer LAYER
`include "dh_assert.svh"

module dh_survivor_estimate
  import dh_pkg::*;
#(
    parameter int unsigned LAYER = 0
) (
    input  logic                   clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   valid_i,
    input  dh_cplx_e_t             ztg_i,
    // Only the entries of the N_ANT-1-LAYER decided layers are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  dh_rhog_t   [N_ANT-2:0] rhog_i,
    input  dh_sym_t    [N_ANT-1:0] sym_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   valid_o,
    output dh_cplx_e_t             e_o
);

  // Pipeline stages from valid_i to valid_o
  localparam int unsigned Latency = 2;

  // Layers above this one hold decided symbols
  localparam int unsigned NumAbove = N_ANT - 1 - LAYER;

  localparam int unsigned ProdW = RHOG_W + SYM_W + 1;
  localparam int unsigned AccW = ProdW + $clog2(N_ANT) + 1;
  localparam int unsigned FracShift = 4;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [AccW-1:0] acc_t;

  logic [Latency-1:0] valid_q;

  prod_t [N_ANT-2:0] prod_re_d, prod_re_q;
  prod_t [N_ANT-2:0] prod_im_d, prod_im_q;
  acc_t base_re_q, base_im_q;
  acc_t acc_re, acc_im;
  dh_cplx_e_t e_d, e_q;

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Complex products with the decided symbols
  for (genvar j = 0; j < N_ANT - 1; j++) begin : gen_prod
    if (j < NumAbove) begin : gen_used
      dh_rhog_t rhog;
      dh_sym_t  sym;
      assign rhog = rhog_i[j];
      assign sym = sym_i[LAYER+1+j];
      assign prod_re_d[j] = ProdW'(rhog.re * sym.re) - ProdW'(rhog.im * sym.im);
      assign prod_im_d[j] = ProdW'(rhog.re * sym.im) + ProdW'(rhog.im * sym.re);
    end else begin : gen_unused
      assign prod_re_d[j] = '0;
      assign prod_im_d[j] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    prod_re_q <= prod_re_d;
    prod_im_q <= prod_im_d;
    // The rounding half of rnd(acc, 4) is folded into the base term
    base_re_q <= (AccW'(ztg_i.re) <<< FracShift) + AccW'(1 << (FracShift - 1));
    base_im_q <= (AccW'(ztg_i.im) <<< FracShift) + AccW'(1 << (FracShift - 1));
  end

  // Cancel interference
  always_comb begin
    acc_re = base_re_q;
    acc_im = base_im_q;
    for (int j = 0; j < N_ANT - 1; j++) begin
      acc_re = acc_re - AccW'(prod_re_q[j]);
      acc_im = acc_im - AccW'(prod_im_q[j]);
    end
  end

  // Round and saturate
  function automatic logic signed [E_W-1:0] round_sat(input acc_t acc);
    acc_t rounded;
    rounded = acc >>> FracShift;
    if (rounded > acc_t'((1 << (E_W - 1)) - 1)) begin
      return {1'b0, {(E_W - 1) {1'b1}}};
    end else if (rounded < -acc_t'(1 << (E_W - 1))) begin
      return {1'b1, {(E_W - 1) {1'b0}}};
    end
    return rounded[E_W-1:0];
  endfunction

  assign e_d.re = round_sat(acc_re);
  assign e_d.im = round_sat(acc_im);

  always_ff @(posedge clk_i) begin
    e_q <= e_d;
  end

  assign valid_o = valid_q[Latency-1];
  assign e_o     = e_q;

  `DH_ASSERT(LayerInRange_A, LAYER < N_ANT)
  `DH_ASSERT_KNOWN(EstimateKnown_A, valid_o ? e_o : '0)

endmodule
