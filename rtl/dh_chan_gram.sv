// Column energies, sort, Gram matrix, layer gains and noise reciprocal of one tone
//
// N_LANE lanes of 2 N multipliers each work through the tone in groups, one group per cycle:
// first the squares of every element, N_LANE columns at a time (the Gram diagonal, which is also
// the column energy plus the noise term), then N_LANE/2 off-diagonal entries per cycle. The
// diagonal is sorted as soon as it is summed, which gives the permutation and the first pivot
// early. The permuted Gram matrix and the permuted columns of H (times 2^14) are then written
// into the storage of the first column step, and the gains and 1/nvar come from digit-recurrence
// dividers off the critical path.
`include "dh_assert.svh"

module dh_chan_gram
  import dh_pkg::*;
#(
    parameter  int unsigned TOK_N       = 128,
    parameter  int unsigned TONE_SLOT_W = 3,
    parameter  int unsigned S_W         = 43,
    parameter  int unsigned T_W         = 38,
    parameter  int unsigned T_COPY      = 16,
    parameter  int unsigned N_LANE      = 4,
    localparam int unsigned N_TRI       = N_ANT * (N_ANT + 1) / 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic        [      TOK_N-1:0]                  tok_valid_i,
    input  logic        [      TOK_N-1:0][TONE_SLOT_W-1:0] tok_slot_i,
    // channel and noise scaled by the block exponent, and the noise as received
    input  dh_iq_t      [      N_ANT-1:0][      N_ANT-1:0] scaled_h_i,
    input  logic        [     NVAR_W-1:0]                  scaled_nvar_i,
    input  logic        [     NVAR_W-1:0]                  tone_nvar_i,
    // first pivot at SUM_OFF + N_ANT / N_LANE + 1
    output logic signed [        S_W-1:0]                  d_o,
    // storage writes of the first column step
    output logic        [      N_TRI-1:0]                  s_wr_en_o,
    output logic                                           s_wr_bank_o,
    output logic        [      N_TRI-1:0][        S_W-1:0] s_wr_re_o,
    output logic        [      N_TRI-1:0][        S_W-1:0] s_wr_im_o,
    output logic        [N_ANT*N_ANT-1:0]                  t_wr_en_o,
    output logic                                           t_wr_bank_o,
    output logic        [N_ANT*N_ANT-1:0][        T_W-1:0] t_wr_re_o,
    output logic        [N_ANT*N_ANT-1:0][        T_W-1:0] t_wr_im_o,
    // record fields
    output logic                                           perm_wr_o,
    output logic        [TONE_SLOT_W-1:0]                  perm_slot_o,
    output logic        [      N_ANT-1:0][      ANT_W-1:0] perm_o,
    output logic                                           gain_wr_o,
    output logic        [TONE_SLOT_W-1:0]                  gain_slot_o,
    output logic        [      N_ANT-1:0][     GAIN_W-1:0] gain_o,
    output logic        [     INVN_W-1:0]                  inv_nvar_o
);

  localparam int unsigned N_PROD = 2 * N_ANT;
  localparam int unsigned N_PAIR = N_ANT * (N_ANT - 1) / 2;
  localparam int unsigned PAIRS_PER_GROUP = N_LANE / 2;
  localparam int unsigned N_DIAG_GROUP = N_ANT / N_LANE;
  localparam int unsigned N_GROUP = N_DIAG_GROUP + (N_PAIR + PAIRS_PER_GROUP - 1) / PAIRS_PER_GROUP;
  localparam int unsigned GROUP_W = $clog2(N_GROUP + 1);
  localparam int unsigned TABLE_W = $clog2(N_GROUP);
  localparam int unsigned N_TABLE = 1 << TABLE_W;
  localparam int unsigned LAST_DIAG = (N_DIAG_GROUP - 1) * N_LANE;
  localparam int unsigned PROD_W = 2 * IQ_W;
  localparam int unsigned G_W = 33 + $clog2(N_ANT);
  localparam int unsigned LO_W = G_W / 2;
  localparam int unsigned HI_W = G_W - LO_W;
  localparam int unsigned CARRY_W = $clog2(N_PROD + 1) + 1;
  localparam int unsigned ELEM_W = 32;
  localparam int unsigned N_ELEM = N_LANE * N_ANT;
  localparam int unsigned LEVELS = $clog2(N_ELEM);
  localparam int unsigned ENERGY_W = 32 + $clog2(N_ANT);
  localparam int unsigned DIVIDEND_W = ENERGY_W + 12;
  localparam int unsigned GAIN_Q_W = 24;
  // Operands are registered at 1 + group, products one cycle later, lane sums and element
  // energies two cycles after that
  localparam int unsigned SUM_OFF = 5;
  localparam int unsigned PIVOT_OFF = SUM_OFF + N_DIAG_GROUP + 1;
  localparam int unsigned S_COPY = SUM_OFF + N_GROUP;
  localparam int unsigned MAX_OFF = SUM_OFF + LEVELS;
  localparam int unsigned START_OFF = MAX_OFF + N_DIAG_GROUP + 2;
  localparam int unsigned GAIN_START = (START_OFF > PIVOT_OFF + 1) ? START_OFF : PIVOT_OFF + 1;
  localparam int unsigned GAIN_OFF = GAIN_START + GAIN_Q_W / 2;

  // Gram pair p -> (i, j), i < j, row by row
  function automatic int unsigned pair_row(input int unsigned pair);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < N_ANT; i++) begin
      for (int unsigned j = i + 1; j < N_ANT; j++) begin
        if (count == pair) begin
          return i;
        end
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned pair_col(input int unsigned pair);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < N_ANT; i++) begin
      for (int unsigned j = i + 1; j < N_ANT; j++) begin
        if (count == pair) begin
          return j;
        end
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    int unsigned count;
    count = 0;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      for (int unsigned b = a + 1; b < N_ANT; b++) begin
        if ((a == i) && (b == j)) begin
          return count;
        end
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned upper_index(input int unsigned j, input int unsigned l);
    return l * (l + 1) / 2 + j;
  endfunction

  // Input hold. The noise term is held at DIAG_LOAD or above, which keeps every pivot of a nearly
  // dependent column clear of the rounding of the rows above it.
  localparam logic [NVAR_W-1:0] NOISE_LEAST = NVAR_W'(DIAG_LOAD >> 10);

  dh_iq_t [ N_ANT-1:0][N_ANT-1:0] h_q;
  logic   [NVAR_W-1:0]            noise_q;
  logic   [NVAR_W-1:0]            nvar_q;
  logic   [NVAR_W+1:0]            nvar3_q;

  always_ff @(posedge clk_i) begin
    if (tok_valid_i[0]) begin
      h_q     <= scaled_h_i;
      noise_q <= (scaled_nvar_i < NOISE_LEAST) ? NOISE_LEAST : scaled_nvar_i;
      nvar_q  <= tone_nvar_i;
    end
    if (tok_valid_i[1]) begin
      nvar3_q <= (NVAR_W + 2)'(nvar_q) * (NVAR_W + 2)'(3);
    end
  end

  // Columns and kind of every lane in every group
  typedef logic [N_TABLE-1:0][N_LANE-1:0][ANT_W-1:0] column_table_t;
  typedef logic [N_TABLE-1:0][N_LANE-1:0] flag_table_t;

  function automatic column_table_t column_table(input logic second);
    column_table_t table_value;
    table_value = '0;
    for (int unsigned g = 0; g < N_GROUP; g++) begin
      for (int unsigned lane = 0; lane < N_LANE; lane++) begin
        if (g < N_DIAG_GROUP) begin
          table_value[g][lane] = ANT_W'(g * N_LANE + lane);
        end else if ((g - N_DIAG_GROUP) * PAIRS_PER_GROUP + lane / 2 < N_PAIR) begin
          table_value[g][lane] = second ?
              ANT_W'(pair_col((g - N_DIAG_GROUP) * PAIRS_PER_GROUP + lane / 2)) :
              ANT_W'(pair_row((g - N_DIAG_GROUP) * PAIRS_PER_GROUP + lane / 2));
        end
      end
    end
    return table_value;
  endfunction

  // Lanes that form an imaginary part, and lanes without a pair in the last group
  function automatic flag_table_t flag_table(input logic imaginary);
    flag_table_t table_value;
    table_value = '0;
    for (int unsigned g = N_DIAG_GROUP; g < N_GROUP; g++) begin
      for (int unsigned lane = 0; lane < N_LANE; lane++) begin
        if (imaginary) begin
          table_value[g][lane] = (lane % 2 == 1);
        end else begin
          table_value[g][lane] = ((g - N_DIAG_GROUP) * PAIRS_PER_GROUP + lane / 2 >= N_PAIR);
        end
      end
    end
    return table_value;
  endfunction

  localparam column_table_t COLUMN_A = column_table(1'b0);
  localparam column_table_t COLUMN_B = column_table(1'b1);
  localparam flag_table_t IMAGINARY = flag_table(1'b1);
  localparam flag_table_t IDLE_LANE = flag_table(1'b0);

  // Group counter, at group g in the cycle of token 1 + g
  logic [GROUP_W-1:0] group_q;
  logic [TABLE_W-1:0] group_index;
  logic               group_active;

  assign group_active = |tok_valid_i[N_GROUP:1];

  // The tables hold 2^TABLE_W groups and are read through the counter's low bits, because the
  // counter rests at N_GROUP between tones, when the lanes are off.
  assign group_index  = group_q[TABLE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else if (tok_valid_i[0]) begin
      group_q <= '0;
    end else if (group_active) begin
      group_q <= group_q + 1'b1;
    end
  end

  // Multiplier operands: lane sums a.re b.re + a.im b.im, or a.re b.im - a.im b.re
  logic signed [IQ_W-1:0] mul_a      [N_LANE][N_PROD];
  logic signed [IQ_W-1:0] mul_b      [N_LANE][N_PROD];
  logic                   mul_minus  [N_LANE][N_PROD];
  logic                   diag_group;

  always_comb begin
    diag_group = group_active && (group_q < GROUP_W'(N_DIAG_GROUP));
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      dh_iq_t [N_ANT-1:0] column_a;
      dh_iq_t [N_ANT-1:0] column_b;
      logic               lane_on;
      logic               imaginary;
      column_a  = h_q[COLUMN_A[group_index][lane]];
      column_b  = h_q[COLUMN_B[group_index][lane]];
      lane_on   = group_active && !IDLE_LANE[group_index][lane];
      imaginary = IMAGINARY[group_index][lane];
      for (int unsigned r = 0; r < N_ANT; r++) begin
        mul_a[lane][2*r]       = lane_on ? column_a[r].re : '0;
        mul_a[lane][2*r+1]     = lane_on ? column_a[r].im : '0;
        mul_b[lane][2*r]       = !lane_on ? '0 : imaginary ? column_b[r].im : column_b[r].re;
        mul_b[lane][2*r+1]     = !lane_on ? '0 : imaginary ? column_b[r].re : column_b[r].im;
        mul_minus[lane][2*r]   = 1'b0;
        mul_minus[lane][2*r+1] = lane_on && imaginary;
      end
    end
  end

  // Operand registers
  logic signed [IQ_W-1:0] mul_a_q    [N_LANE][N_PROD];
  logic signed [IQ_W-1:0] mul_b_q    [N_LANE][N_PROD];
  logic                   mul_minus_q[N_LANE][N_PROD];
  logic                   mul_diag_q;

  always_ff @(posedge clk_i) begin
    mul_a_q     <= mul_a;
    mul_b_q     <= mul_b;
    mul_minus_q <= mul_minus;
    mul_diag_q  <= diag_group;
  end

  // Products
  logic signed [PROD_W-1:0] prod_q [N_LANE][N_PROD];
  logic                     minus_q[N_LANE][N_PROD];
  logic                     diag_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      for (int unsigned p = 0; p < N_PROD; p++) begin
        prod_q[lane][p]  <= PROD_W'(mul_a_q[lane][p] * mul_b_q[lane][p]);
        minus_q[lane][p] <= mul_minus_q[lane][p];
      end
    end
    diag_q <= mul_diag_q;
  end

  // Lane sums in two chunks; the diagonal lanes add the noise term
  logic signed [    G_W-1:0] term   [N_LANE] [N_PROD+1];
  logic signed [    G_W-1:0] term_q [N_LANE] [N_PROD+1];
  logic        [   LO_W-1:0] low_q  [N_LANE];
  logic signed [CARRY_W-1:0] carry_q[N_LANE];
  logic signed [    G_W-1:0] sum_q  [N_LANE];

  always_comb begin
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      for (int unsigned p = 0; p < N_PROD; p++) begin
        term[lane][p] = minus_q[lane][p] ? -G_W'(prod_q[lane][p]) : G_W'(prod_q[lane][p]);
      end
      term[lane][N_PROD] = diag_q ? G_W'({noise_q, 10'b0}) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      logic signed [LO_W+CARRY_W-1:0] low;
      logic signed [HI_W-1:0] high;
      low = '0;
      for (int unsigned p = 0; p <= N_PROD; p++) begin
        low = low + (LO_W + CARRY_W)'({1'b0, term[lane][p][LO_W-1:0]});
      end
      low_q[lane]   <= low[LO_W-1:0];
      carry_q[lane] <= CARRY_W'(low >>> LO_W);
      term_q[lane]  <= term[lane];
      high = HI_W'(carry_q[lane]);
      for (int unsigned p = 0; p <= N_PROD; p++) begin
        high = high + term_q[lane][p][G_W-1:LO_W];
      end
      sum_q[lane] <= {high, low_q[lane]};
    end
  end

  // Element energies in two chunks, and their maximum
  localparam int unsigned ELEM_LO_W = ELEM_W / 2;
  localparam int unsigned ELEM_HI_W = ELEM_W - ELEM_LO_W;

  logic [ELEM_LO_W:0] elem_low_q[N_ELEM];
  logic [ELEM_HI_W-1:0] elem_high_q[N_ELEM][2];
  logic [ELEM_W-1:0] level_q[LEVELS+1][N_ELEM];
  logic [ELEM_W-1:0] largest_q;
  logic [ELEM_W+1:0] largest3_q;
  logic [ELEM_LO_W+1:0] largest3_low_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      for (int unsigned r = 0; r < N_ANT; r++) begin
        elem_low_q[lane*N_ANT+r] <= (ELEM_LO_W + 1)'(prod_q[lane][2*r][ELEM_LO_W-1:0]) +
            (ELEM_LO_W + 1)'(prod_q[lane][2*r+1][ELEM_LO_W-1:0]);
        elem_high_q[lane*N_ANT+r][0] <= prod_q[lane][2*r][ELEM_W-1:ELEM_LO_W];
        elem_high_q[lane*N_ANT+r][1] <= prod_q[lane][2*r+1][ELEM_W-1:ELEM_LO_W];
      end
    end
    for (int unsigned e = 0; e < N_ELEM; e++) begin
      level_q[0][e] <= {
        elem_high_q[e][0] + elem_high_q[e][1] + ELEM_HI_W'(elem_low_q[e][ELEM_LO_W]),
        elem_low_q[e][ELEM_LO_W-1:0]
      };
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned e = 0; e < (N_ELEM >> (level + 1)); e++) begin
        level_q[level+1][e] <= (level_q[level][2*e] > level_q[level][2*e+1]) ?
            level_q[level][2*e] : level_q[level][2*e+1];
      end
    end
    for (int unsigned g = 0; g < N_DIAG_GROUP; g++) begin
      if (tok_valid_i[MAX_OFF+g] && ((g == 0) || (level_q[LEVELS][0] > largest_q))) begin
        largest_q <= level_q[LEVELS][0];
      end
    end
    // Three times the maximum, low chunk first
    if (tok_valid_i[MAX_OFF+N_DIAG_GROUP]) begin
      largest3_low_q <= (ELEM_LO_W + 2)'(largest_q[ELEM_LO_W-1:0]) +
          (ELEM_LO_W + 2)'({largest_q[ELEM_LO_W-1:0], 1'b0});
    end
    if (tok_valid_i[MAX_OFF+N_DIAG_GROUP+1]) begin
      largest3_q <= {
        (ELEM_HI_W + 2)'(largest_q[ELEM_W-1:ELEM_LO_W]) +
                     (ELEM_HI_W + 2)'({largest_q[ELEM_W-1:ELEM_LO_W], 1'b0}) +
                     (ELEM_HI_W + 2)'(largest3_low_q[ELEM_LO_W+1:ELEM_LO_W]),
        largest3_low_q[ELEM_LO_W-1:0]
      };
    end
  end

  // Gram entries as they complete, and the column energies without the noise term
  logic signed [     G_W-1:0] diag_hold_q[ N_ANT];
  logic        [ENERGY_W-1:0] energy_q   [ N_ANT];
  logic signed [     G_W-1:0] pair_re_q  [N_PAIR];
  logic signed [     G_W-1:0] pair_im_q  [N_PAIR];
  logic signed [     G_W-1:0] pair_neg_q [N_PAIR];

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < N_DIAG_GROUP; g++) begin
      if (tok_valid_i[SUM_OFF+g]) begin
        for (int unsigned lane = 0; lane < N_LANE; lane++) begin
          diag_hold_q[g*N_LANE+lane] <= sum_q[lane];
          energy_q[g*N_LANE+lane]    <= ENERGY_W'(sum_q[lane] - G_W'({noise_q, 10'b0}));
        end
      end
    end
    for (int unsigned g = N_DIAG_GROUP; g < N_GROUP; g++) begin
      if (tok_valid_i[SUM_OFF+g]) begin
        for (int unsigned e = 0; e < PAIRS_PER_GROUP; e++) begin
          if ((g - N_DIAG_GROUP) * PAIRS_PER_GROUP + e < N_PAIR) begin
            pair_re_q[(g-N_DIAG_GROUP)*PAIRS_PER_GROUP+e]  <= sum_q[2*e];
            pair_im_q[(g-N_DIAG_GROUP)*PAIRS_PER_GROUP+e]  <= sum_q[2*e+1];
            pair_neg_q[(g-N_DIAG_GROUP)*PAIRS_PER_GROUP+e] <= -sum_q[2*e+1];
          end
        end
      end
    end
  end

  // Stable ascending sort: column a goes below column b (a < b) when its energy is not larger.
  // The last diagonal group is compared straight from the lane sums.
  logic signed [G_W-1:0] diag_now[N_ANT];
  logic before_q[N_ANT][N_ANT];

  always_comb begin
    for (int c = 0; c < int'(LAST_DIAG); c++) begin
      diag_now[c] = diag_hold_q[c];
    end
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      diag_now[LAST_DIAG+lane] = sum_q[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      for (int unsigned b = 0; b < N_ANT; b++) begin
        before_q[a][b] <= (a < b) ? (diag_now[a] <= diag_now[b]) : 1'b0;
      end
    end
  end

  logic [ANT_W:0] rank[N_ANT];
  logic [N_ANT-1:0][ANT_W-1:0] perm_q;
  logic signed [S_W-1:0] pivot_q;

  always_comb begin
    for (int unsigned c = 0; c < N_ANT; c++) begin
      rank[c] = '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (a < c) begin
          rank[c] = rank[c] + (ANT_W + 1)'(before_q[a][c]);
        end else if (a > c) begin
          rank[c] = rank[c] + (ANT_W + 1)'(!before_q[c][a]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid_i[PIVOT_OFF-1]) begin
      for (int unsigned i = 0; i < N_ANT; i++) begin
        perm_q[i] <= '0;
        for (int unsigned c = 0; c < N_ANT; c++) begin
          if (rank[c] == (ANT_W + 1)'(i)) begin
            perm_q[i] <= ANT_W'(c);
          end
        end
      end
      pivot_q <= '0;
      for (int unsigned c = 0; c < N_ANT; c++) begin
        if (rank[c] == '0) begin
          pivot_q <= S_W'(diag_hold_q[c]);
        end
      end
    end
  end

  assign d_o = pivot_q;
  assign perm_wr_o = tok_valid_i[PIVOT_OFF];
  assign perm_slot_o = tok_slot_i[PIVOT_OFF];
  assign perm_o = perm_q;

  // Full Hermitian Gram matrix in stream order; the lower triangle's imaginary parts are negated as
  // the pairs complete, which keeps the negation off the copy into the first step
  logic signed [G_W-1:0] full_re[N_ANT][N_ANT];
  logic signed [G_W-1:0] full_im[N_ANT][N_ANT];

  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      full_re[a][a] = diag_hold_q[a];
      full_im[a][a] = '0;
      for (int unsigned b = a + 1; b < N_ANT; b++) begin
        full_re[a][b] = pair_re_q[pair_index(a, b)];
        full_im[a][b] = pair_im_q[pair_index(a, b)];
        full_re[b][a] = pair_re_q[pair_index(a, b)];
        full_im[b][a] = pair_neg_q[pair_index(a, b)];
      end
    end
  end

  // Permuted Gram matrix into the first step's storage
  always_comb begin
    s_wr_en_o   = tok_valid_i[S_COPY] ? '1 : '0;
    s_wr_bank_o = tok_slot_i[S_COPY][0];
    for (int unsigned i = 0; i < N_ANT; i++) begin
      for (int unsigned j = i; j < N_ANT; j++) begin
        s_wr_re_o[upper_index(i, j)] = S_W'(full_re[perm_q[i]][perm_q[j]]);
        s_wr_im_o[upper_index(i, j)] = S_W'(full_im[perm_q[i]][perm_q[j]]);
      end
    end
  end

  // Permuted columns of H, times 2^14
  always_comb begin
    t_wr_en_o   = tok_valid_i[T_COPY] ? '1 : '0;
    t_wr_bank_o = tok_slot_i[T_COPY][0];
    for (int unsigned i = 0; i < N_ANT; i++) begin
      for (int unsigned r = 0; r < N_ANT; r++) begin
        t_wr_re_o[i*N_ANT+r] = T_W'(h_q[perm_q[i]][r].re) <<< 14;
        t_wr_im_o[i*N_ANT+r] = T_W'(h_q[perm_q[i]][r].im) <<< 14;
      end
    end
  end

  // Gain dividends: layer energies without the noise term, times 2^12
  logic [DIVIDEND_W-1:0] dividend_q[N_ANT];

  always_ff @(posedge clk_i) begin
    if (tok_valid_i[PIVOT_OFF]) begin
      for (int unsigned i = 0; i < N_ANT; i++) begin
        dividend_q[i] <= {energy_q[perm_q[i]], 12'b0};
      end
    end
  end

  logic [N_ANT-1:0][GAIN_Q_W-1:0] gain_quotient;
  logic [GAIN_Q_W-1:0] nvar_quotient;
  logic [N_ANT-1:0] gain_zero;
  logic nvar_zero;

  for (genvar i = 0; i < N_ANT; i++) begin : g_gain
    dh_divider #(
        .DIVIDEND_W(DIVIDEND_W),
        .DIVISOR_W (ELEM_W),
        .QUOTIENT_W(GAIN_Q_W),
        .AUX_W     (1)
    ) u_gain (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .start_i   (tok_valid_i[GAIN_START]),
        .dividend_i(dividend_q[i]),
        .divisor_i (largest_q),
        .divisor3_i(largest3_q),
        .aux_i     (largest_q == '0),
        .quotient_o(gain_quotient[i]),
        .aux_o     (gain_zero[i])
    );
  end

  dh_divider #(
      .DIVIDEND_W(23),
      .DIVISOR_W (NVAR_W),
      .QUOTIENT_W(GAIN_Q_W),
      .AUX_W     (1)
  ) u_inv_nvar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (tok_valid_i[GAIN_START]),
      .dividend_i(23'(1) << 22),
      .divisor_i (nvar_q),
      .divisor3_i(nvar3_q),
      .aux_i     (nvar_q == '0),
      .quotient_o(nvar_quotient),
      .aux_o     (nvar_zero)
  );

  // Saturation and the zero cases, whose flags ride with the division
  always_comb begin
    gain_wr_o   = tok_valid_i[GAIN_OFF];
    gain_slot_o = tok_slot_i[GAIN_OFF];
    for (int unsigned i = 0; i < N_ANT; i++) begin
      if (gain_zero[i]) begin
        gain_o[i] = '0;
      end else if (gain_quotient[i][GAIN_Q_W-1:GAIN_W] != '0) begin
        gain_o[i] = '1;
      end else begin
        gain_o[i] = gain_quotient[i][GAIN_W-1:0];
      end
    end
    if (nvar_zero || (nvar_quotient[GAIN_Q_W-1:INVN_W] != '0)) begin
      inv_nvar_o = INVN_MAX;
    end else begin
      inv_nvar_o = nvar_quotient[INVN_W-1:0];
    end
  end

  // Every column appears once in the permutation
  function automatic logic [N_ANT-1:0] perm_cover(input logic [N_ANT-1:0][ANT_W-1:0] perm);
    logic [N_ANT-1:0] seen;
    seen = '0;
    for (int unsigned i = 0; i < N_ANT; i++) begin
      seen[perm[i]] = 1'b1;
    end
    return seen;
  endfunction

  `DH_ASSERT(PermIsPermutation, tok_valid_i[PIVOT_OFF] |-> (perm_cover(perm_q) == '1))
  `DH_ASSERT(GroupInTable, group_active |-> (group_q < GROUP_W'(N_GROUP)))

endmodule
