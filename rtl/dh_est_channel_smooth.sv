// Seven-tone window of LS sums and the weighted sum of one column per cycle.
// A shift finishes the LS sums of the entering tone and moves the window one tone on, taking the new
// centre's weight constants and the first digit of its reciprocal. Each issued column forms
// N = sum of u_j S[k + j] from masked symmetric pairs and tap products on 10-bit chunks, then
// scales it by 2^e, while the reciprocal runs beside it. Both leave SMOOTH_LAT cycles after the issue.
`include "dh_assert.svh"

module dh_est_channel_smooth
  import dh_pkg::COL_W;
  import dh_est_pkg::*;
  import dh_est_channel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Window
    input  logic    start_i,
    input  logic    shift_i,
    // The step's last flag belongs to the scan control
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t   step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output centre_t centre_o,

    // Columns
    input  logic    [        3:0][TAP_W-1:0] taps_i,
    input  logic                             issue_i,
    input  logic    [  COL_W-1:0]            col_i,
    output num_iq_t [  N_ANT-1:0]            num_o,
    output logic    [RECIP_W-1:0]            recip_o
);

  localparam int unsigned PAIRS = HALF_TAPS + 1;
  // Tap products on 10-bit chunks of the pair sums, so that no stage adds more than about 20 bits
  localparam int unsigned LO_W = 10;
  localparam int unsigned HI_W = PAIR_W - LO_W;
  localparam int unsigned CHUNK_PROD_W = LO_W + TAP_W + 2;
  // Each tap product is formed from the tap's two nibbles in one stage and joined in the next
  localparam int unsigned NIBBLE_W = TAP_W / 2;
  localparam int unsigned NIBBLE_PROD_W = LO_W + NIBBLE_W + 2;
  localparam int unsigned CHUNK_SUM_W = CHUNK_PROD_W + 2;
  localparam int unsigned UPPER_W = NUM_W - LO_W;
  // Stages that carry e to the scaling
  localparam int unsigned SHIFT_STAGES = SMOOTH_LAT - 1;


  // Window, tone k + j - HALF_TAPS at index j
  ls_tone_t [WINDOW-1:0] tone_q;
  logic     [WINDOW-1:0] trained_q;
  centre_t               centre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trained_q <= '0;
      centre_q  <= '0;
    end else if (start_i) begin
      trained_q <= '0;
      centre_q  <= '0;
    end else if (shift_i) begin
      trained_q <= {step_i.trained, trained_q[WINDOW-1:1]};
      centre_q  <= step_i.centre;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift_i) begin
      for (int unsigned j = 0; j + 1 < WINDOW; j++) begin
        tone_q[j] <= tone_q[j+1];
      end
      tone_q[WINDOW-1] <= ls_last(step_i.pre);
    end
  end

  assign centre_o = centre_q;

  // First digit of the centre's reciprocal, taken as the centre loads
  logic [WSUM_W-1:0] first_remainder_q;
  logic [       1:0] first_digit_q;
  logic [WSUM_W-1:0] first_remainder;
  logic [       1:0] first_digit;

  dh_est_channel_digit u_first_digit (
      .divisor_i  (step_i.centre.divisor),
      .divisor3_i (step_i.centre.divisor3),
      .remainder_i(step_i.centre.remainder),
      .remainder_o(first_remainder),
      .digit_o    (first_digit)
  );

  always_ff @(posedge clk_i) begin
    if (shift_i) begin
      first_remainder_q <= first_remainder;
      first_digit_q     <= first_digit;
    end
  end

  // Column select with the training mask, symmetric pairs, tap products by chunk, their sums
  typedef logic signed [CHUNK_PROD_W-1:0] chunk_prod_t;
  typedef logic signed [CHUNK_SUM_W-1:0] chunk_sum_t;

  // Parts: the real and imaginary part of each antenna
  localparam int unsigned N_PARTS = 2 * N_ANT;

  ls_iq_t      [      WINDOW-1:0][  N_ANT-1:0]                                    select_q;
  pair_iq_t    [       N_ANT-1:0][  PAIRS-1:0]                                    pair_q;
  logic signed [     N_PARTS-1:0][  PAIRS-1:0][      1:0][1:0][NIBBLE_PROD_W-1:0] nibble_prod_q;
  chunk_prod_t [     N_PARTS-1:0][  PAIRS-1:0][      1:0]                         chunk_prod_q;
  logic        [     RECIP_W-1:0]                                                 recip;
  logic        [     RECIP_W-1:0]                                                 recip_q;
  chunk_sum_t  [     N_PARTS-1:0][        1:0][      1:0]                         pair_prod_q;
  chunk_sum_t  [     N_PARTS-1:0][        1:0]                                    chunk_sum_q;
  num_iq_t     [       N_ANT-1:0]                                                 num_q;
  num_iq_t     [       N_ANT-1:0]                                                 scaled_q;
  logic        [SHIFT_STAGES-1:0][SHIFT_W-1:0]                                    shift_q;
  // One copy of the taps per part, so that no tap bit drives every multiplier
  (* keep *)logic        [     N_PARTS-1:0][        3:0][TAP_W-1:0]                         taps_copy_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < N_PARTS; p++) begin
      taps_copy_q[p] <= taps_i;
    end
  end

  function automatic logic signed [PAIR_W-1:0] part_of(input pair_iq_t x, input int unsigned part);
    return (part % 2 == 0) ? x.re : x.im;
  endfunction

  function automatic pair_iq_t pair_sum(input ls_iq_t low, input ls_iq_t high, input logic single);
    pair_iq_t result;
    result.re = PAIR_W'(low.re) + (single ? '0 : PAIR_W'(high.re));
    result.im = PAIR_W'(low.im) + (single ? '0 : PAIR_W'(high.im));
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    // Stage 0: column of every window tone, untrained tones as zero
    for (int unsigned j = 0; j < WINDOW; j++) begin
      for (int unsigned r = 0; r < N_ANT; r++) begin
        select_q[j][r] <= trained_q[j] ? tone_q[j][r][ANT_W'(col_i)] : '0;
      end
    end
    shift_q[0] <= centre_q.shift;

    // Stage 1: symmetric pairs
    for (int unsigned r = 0; r < N_ANT; r++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        pair_q[r][i] <= pair_sum(select_q[HALF_TAPS-i][r], select_q[HALF_TAPS+i][r], i == 0);
      end
    end

    // Stage 2: products of the tap's nibbles and the low (unsigned) and high (signed) chunk of every pair
    for (int unsigned p = 0; p < N_PARTS; p++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        logic signed [PAIR_W-1:0] value;
        logic signed [    LO_W:0] low;
        logic signed [  HI_W-1:0] high;
        value = part_of(pair_q[p/2][i], p);
        low   = $signed({1'b0, value[LO_W-1:0]});
        high  = value[PAIR_W-1:LO_W];
        for (int unsigned n = 0; n < 2; n++) begin
          logic signed [NIBBLE_W:0] nibble;
          nibble = $signed({1'b0, taps_copy_q[p][i][n*NIBBLE_W+:NIBBLE_W]});
          nibble_prod_q[p][i][0][n] <= NIBBLE_PROD_W'(low * nibble);
          nibble_prod_q[p][i][1][n] <= NIBBLE_PROD_W'(high * nibble);
        end
      end
    end

    // Stage 3: tap products
    for (int unsigned p = 0; p < N_PARTS; p++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          chunk_prod_q[p][i][c] <= CHUNK_PROD_W'($signed(nibble_prod_q[p][i][c][0])) +
              (CHUNK_PROD_W'($signed(nibble_prod_q[p][i][c][1])) <<< NIBBLE_W);
        end
      end
    end

    // Stage 4: pairs of products, chunk by chunk
    for (int unsigned p = 0; p < N_PARTS; p++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          pair_prod_q[p][h][c] <= CHUNK_SUM_W'(chunk_prod_q[p][2*h][c])
              + CHUNK_SUM_W'(chunk_prod_q[p][2*h+1][c]);
        end
      end
    end

    // Stage 5: chunk sums
    for (int unsigned p = 0; p < N_PARTS; p++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        chunk_sum_q[p][c] <= pair_prod_q[p][0][c] + pair_prod_q[p][1][c];
      end
    end

    // Stage 6: N = high 2^LO_W + low, the low chunk's own bits passed through
    for (int unsigned p = 0; p < N_PARTS; p++) begin
      logic signed [NUM_W-1:0] sum;
      sum[LO_W-1:0]     = chunk_sum_q[p][0][LO_W-1:0];
      sum[NUM_W-1:LO_W] = UPPER_W'(chunk_sum_q[p][1]) + UPPER_W'(chunk_sum_q[p][0] >>> LO_W);
      if (p % 2 == 0) begin
        num_q[p/2].re <= sum;
      end else begin
        num_q[p/2].im <= sum;
      end
    end

    // Stage 7: scale by 2^e, which cannot overflow because D 2^e < 2^11
    for (int unsigned r = 0; r < N_ANT; r++) begin
      scaled_q[r].re <= num_q[r].re <<< shift_q[SHIFT_STAGES-1];
      scaled_q[r].im <= num_q[r].im <<< shift_q[SHIFT_STAGES-1];
    end

    for (int unsigned k = 1; k < SHIFT_STAGES; k++) begin
      shift_q[k] <= shift_q[k-1];
    end
  end

  assign num_o = scaled_q;

  // Reciprocal of the centre's normalized weight sum, from its second digit on
  dh_est_channel_recip u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (issue_i && !centre_q.zero),
      .divisor_i  (centre_q.divisor),
      .divisor3_i (centre_q.divisor3),
      .remainder_i(first_remainder_q),
      .digit_i    (first_digit_q),
      .exact_i    (centre_q.exact),
      .recip_o    (recip)
  );

  // The reciprocal waits a cycle for the tap products' second stage
  always_ff @(posedge clk_i) begin
    recip_q <= recip;
  end

  assign recip_o = recip_q;

  // Checks
  logic [SMOOTH_LAT-2:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[SMOOTH_LAT-3:0], issue_i};
    end
  end

  for (genvar r = 0; r < N_ANT; r++) begin : g_check
    `DH_ASSERT(ScaleFits,
               issued_q[SMOOTH_LAT-2] |->
                   (((num_q[r].re <<< shift_q[SHIFT_STAGES-1]) >>> shift_q[SHIFT_STAGES-1]) == num_q[r].re)
                   && (((num_q[r].im <<< shift_q[SHIFT_STAGES-1]) >>> shift_q[SHIFT_STAGES-1])
                       == num_q[r].im))
  end

  `DH_ASSERT(IssueOnValidCentre, issue_i |-> centre_q.valid)
  `DH_ASSERT(ColumnInRange, issue_i |-> (32'(col_i) < N_ANT))
  `DH_ASSERT(NoShiftAndStart, !(shift_i && start_i))

endmodule
