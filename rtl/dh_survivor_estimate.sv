// Interference-cancelled estimate of one survivor's symbol at layer LAYER
//
// Every product of rhog with a decided symbol is taken as three radix-4 Booth rows of the five-bit
// symbol. The first stage registers the inputs with the symbols already Booth-encoded, the second
// reduces the rows, the centre term and the negation carries to four carry-save rows, and the third
// takes them to two and adds those in three blocks, the upper two both with and without a carry in.
// The last stage picks the upper blocks by the carries, rounds and saturates.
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
    // The caller drives these straight from registers, because the Booth digits are formed ahead of
    // the first register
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
  localparam int unsigned Latency = 4;

  // Layers above this one hold decided symbols
  localparam int unsigned NumAbove = N_ANT - 1 - LAYER;

  localparam int unsigned ProdW = RHOG_W + SYM_W + 1;
  localparam int unsigned AccW = ProdW + $clog2(N_ANT) + 1;
  localparam int unsigned FracShift = 4;

  // Booth rows: each axis sums two real products per decided layer
  localparam int unsigned NumAxes = 2;
  localparam int unsigned Digits = (SYM_W + 1) / 2;
  localparam int unsigned TopShift = 2 * (Digits - 1);
  localparam int unsigned Terms = 2 * (N_ANT - 1);
  localparam int unsigned Rows = Terms * Digits + 2;
  localparam int unsigned CountW = $clog2(Terms + 1);
  // Rows left after the second stage
  localparam int unsigned PartRows = 4;
  // The sum is added in three blocks
  localparam int unsigned BlockW = (AccW + 2) / 3;
  localparam int unsigned TopW = AccW - 2 * BlockW;

  typedef logic signed [AccW-1:0] acc_t;
  typedef acc_t [PartRows-1:0] part_t;
  typedef logic [BlockW:0] block_t;
  typedef logic [TopW-1:0] top_t;

  typedef struct packed {
    logic negative;
    logic times_one;
    logic times_two;
  } digit_t;

  logic [Latency-1:0] valid_q;

  // Stage 1: inputs, symbols as digits
  digit_t [NumAxes-1:0][Terms-1:0][Digits-1:0] digit_d, digit_q;
  logic [NumAxes-1:0][CountW-1:0] top_negatives_d, top_negatives_q;
  dh_rhog_t [N_ANT-2:0] rhog_q;
  dh_cplx_e_t ztg_q;

  // Stage 2: four carry-save rows
  part_t [NumAxes-1:0] part_d, part_q;

  // Stage 3: block sums, the upper two with a carry in of zero and of one
  block_t [NumAxes-1:0] low_q, middle_q, middle_plus_q;
  top_t [NumAxes-1:0] top_q, top_plus_q;

  // Stage 4: estimate
  dh_cplx_e_t e_d, e_q;

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Booth digit k of a symbol, negated on request
  function automatic digit_t booth_digit(input logic signed [SYM_W-1:0] sym, input int unsigned k,
                                         input logic negate);
    logic [SYM_W+1:0] padded;
    logic [2:0] bits;
    digit_t digit;
    padded = {sym[SYM_W-1], sym, 1'b0};
    bits = padded[2*k+:3];
    digit.negative = bits[2] ^ negate;
    digit.times_one = bits[1] ^ bits[0];
    digit.times_two = (bits[2] && !bits[1] && !bits[0]) || (!bits[2] && bits[1] && bits[0]);
    return digit;
  endfunction

  // Digits of every term, with re - rhog.re s.re + rhog.im s.im and im - rhog.re s.im - rhog.im s.re.
  // Term 2j multiplies rhog[j].re and term 2j+1 rhog[j].im.
  always_comb begin
    logic signed [SYM_W-1:0] sym;
    logic negate;
    digit_d = '0;
    top_negatives_d = '0;
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int t = 0; t < Terms; t++) begin
        if (t / 2 < int'(NumAbove)) begin
          if (axis == 0) begin
            sym    = (t % 2 == 0) ? sym_i[LAYER+1+t/2].re : sym_i[LAYER+1+t/2].im;
            negate = (t % 2 == 0);
          end else begin
            sym    = (t % 2 == 0) ? sym_i[LAYER+1+t/2].im : sym_i[LAYER+1+t/2].re;
            negate = 1'b1;
          end
          for (int k = 0; k < int'(Digits); k++) begin
            digit_d[axis][t][k] = booth_digit(sym, k, negate);
          end
          top_negatives_d[axis] = top_negatives_d[axis] +
              CountW'(digit_d[axis][t][Digits-1].negative);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    digit_q         <= digit_d;
    top_negatives_q <= top_negatives_d;
    rhog_q          <= rhog_i;
    ztg_q           <= ztg_i;
  end

  // Row of one digit: a negative row is inverted, its +1 goes into a free bit of another row
  function automatic acc_t booth_row(input logic signed [RHOG_W-1:0] rhog, input digit_t digit,
                                     input int unsigned k);
    acc_t magnitude;
    magnitude = '0;
    if (digit.times_two) begin
      magnitude = acc_t'(rhog) <<< 1;
    end else if (digit.times_one) begin
      magnitude = acc_t'(rhog);
    end
    if (digit.negative) begin
      magnitude = ~magnitude;
    end
    return magnitude << (2 * k);
  endfunction

  // Carry-save reduction of the rows to at most PartRows
  function automatic part_t reduce(input acc_t [Rows-1:0] in_rows);
    return dh_csa#(AccW, Rows, PartRows)::reduce(in_rows, PartRows);
  endfunction

  // Rows of both axes
  always_comb begin
    acc_t [Rows-1:0] rows;
    logic signed [RHOG_W-1:0] factor;
    logic signed [E_W-1:0] centre;
    for (int axis = 0; axis < NumAxes; axis++) begin
      rows = '0;
      for (int t = 0; t < Terms; t++) begin
        if (t / 2 < int'(NumAbove)) begin
          factor = (t % 2 == 0) ? rhog_q[t/2].re : rhog_q[t/2].im;
          for (int k = 0; k < int'(Digits); k++) begin
            rows[t*Digits+k] = rows[t*Digits+k] | booth_row(factor, digit_q[axis][t][k], k);
            if (k + 1 < int'(Digits)) begin
              rows[t*Digits+k+1][2*k] = digit_q[axis][t][k].negative;
            end
          end
        end
      end
      // The rounding half of rnd(acc, 4) sits below the centre term
      centre = (axis == 0) ? ztg_q.re : ztg_q.im;
      rows[Rows-2] = (acc_t'(centre) <<< FracShift) | acc_t'(1 << (FracShift - 1));
      rows[Rows-1] = acc_t'(top_negatives_q[axis]) << TopShift;
      part_d[axis] = reduce(rows);
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  // Last two carry-save levels, then the block sums
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      acc_t   sum_three;
      acc_t   carry_three;
      acc_t   sum;
      acc_t   carry;
      block_t sum_middle;
      block_t carry_middle;
      top_t   sum_top;
      top_t   carry_top;
      sum_three = part_q[axis][0] ^ part_q[axis][1] ^ part_q[axis][2];
      carry_three = ((part_q[axis][0] & part_q[axis][1]) | (part_q[axis][0] & part_q[axis][2]) |
                     (part_q[axis][1] & part_q[axis][2])) << 1;
      sum = sum_three ^ carry_three ^ part_q[axis][3];
      carry       = ((sum_three & carry_three) | (sum_three & part_q[axis][3]) |
                     (carry_three & part_q[axis][3])) << 1;
      sum_middle = block_t'(sum[2*BlockW-1:BlockW]);
      carry_middle = block_t'(carry[2*BlockW-1:BlockW]);
      sum_top = sum[AccW-1:2*BlockW];
      carry_top = carry[AccW-1:2*BlockW];
      low_q[axis]         <= block_t'(sum[BlockW-1:0]) + block_t'(carry[BlockW-1:0]);
      middle_q[axis]      <= sum_middle + carry_middle;
      middle_plus_q[axis] <= sum_middle + carry_middle + block_t'(1);
      top_q[axis]         <= sum_top + carry_top;
      top_plus_q[axis]    <= sum_top + carry_top + top_t'(1);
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

  always_comb begin
    acc_t   acc;
    block_t middle;
    top_t   top;
    for (int axis = 0; axis < NumAxes; axis++) begin
      middle = low_q[axis][BlockW] ? middle_plus_q[axis] : middle_q[axis];
      top    = middle[BlockW] ? top_plus_q[axis] : top_q[axis];
      acc    = {top, middle[BlockW-1:0], low_q[axis][BlockW-1:0]};
      if (axis == 0) begin
        e_d.re = round_sat(acc);
      end else begin
        e_d.im = round_sat(acc);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    e_q <= e_d;
  end

  assign valid_o = valid_q[Latency-1];
  assign e_o     = e_q;

  `DH_ASSERT(LayerInRange_A, LAYER < N_ANT)
  `DH_ASSERT_KNOWN(EstimateKnown_A, valid_o ? e_o : '0)

endmodule
