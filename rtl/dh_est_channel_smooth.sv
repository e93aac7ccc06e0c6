// Seven-tone window of LS sums and the weighted sum of one column per cycle.
// A shift finishes the LS sums of the entering tone and moves the window one tone on, taking the new
// centre's weight constants. Each issued column forms N = sum of u_j S[k + j] as masked symmetric pairs,
// four tap products and one sum, then scales it by 2^e, while the reciprocal of the centre's normalized
// weight sum runs beside it. Both leave SMOOTH_LAT cycles after the issue.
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

  typedef struct packed {
    logic signed [TAP_PROD_W-1:0] im;
    logic signed [TAP_PROD_W-1:0] re;
  } prod_iq_t;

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

  // Column select, training mask and symmetric pairs
  pair_iq_t [N_ANT-1:0][  PAIRS-1:0] pair;
  pair_iq_t [N_ANT-1:0][  PAIRS-1:0] pair_q;
  prod_iq_t [N_ANT-1:0][  PAIRS-1:0] prod_q;
  num_iq_t  [N_ANT-1:0]              num_q;
  num_iq_t  [N_ANT-1:0]              scaled_q;
  logic     [      2:0][SHIFT_W-1:0] shift_q;

  always_comb begin
    for (int unsigned r = 0; r < N_ANT; r++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        ls_iq_t low;
        ls_iq_t high;
        low  = trained_q[HALF_TAPS-i] ? tone_q[HALF_TAPS-i][r][ANT_W'(col_i)] : '0;
        high = trained_q[HALF_TAPS+i] ? tone_q[HALF_TAPS+i][r][ANT_W'(col_i)] : '0;
        if (i == 0) begin
          pair[r][i].re = PAIR_W'(low.re);
          pair[r][i].im = PAIR_W'(low.im);
        end else begin
          pair[r][i].re = PAIR_W'(low.re) + PAIR_W'(high.re);
          pair[r][i].im = PAIR_W'(low.im) + PAIR_W'(high.im);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // Stage 0: pairs
    pair_q     <= pair;
    shift_q[0] <= centre_q.shift;

    // Stage 1: tap products
    for (int unsigned r = 0; r < N_ANT; r++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        prod_q[r][i].re <= TAP_PROD_W'(pair_q[r][i].re * $signed({1'b0, taps_i[i]}));
        prod_q[r][i].im <= TAP_PROD_W'(pair_q[r][i].im * $signed({1'b0, taps_i[i]}));
      end
    end
    shift_q[1] <= shift_q[0];

    // Stage 2: weighted sum
    for (int unsigned r = 0; r < N_ANT; r++) begin
      logic signed [NUM_W-1:0] sum_re;
      logic signed [NUM_W-1:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int unsigned i = 0; i < PAIRS; i++) begin
        sum_re = sum_re + NUM_W'(prod_q[r][i].re);
        sum_im = sum_im + NUM_W'(prod_q[r][i].im);
      end
      num_q[r].re <= sum_re;
      num_q[r].im <= sum_im;
    end
    shift_q[2] <= shift_q[1];

    // Stage 3: scale by 2^e, which cannot overflow because D 2^e < 2^11
    for (int unsigned r = 0; r < N_ANT; r++) begin
      scaled_q[r].re <= num_q[r].re <<< shift_q[2];
      scaled_q[r].im <= num_q[r].im <<< shift_q[2];
    end
  end

  assign num_o = scaled_q;

  // Reciprocal of the centre's normalized weight sum
  dh_est_channel_recip u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (issue_i && !centre_q.zero),
      .divisor_i  (centre_q.divisor),
      .divisor3_i (centre_q.divisor3),
      .remainder_i(centre_q.remainder),
      .exact_i    (centre_q.exact),
      .recip_o    (recip_o)
  );

  // Checks
  logic [2:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[1:0], issue_i};
    end
  end

  for (genvar r = 0; r < N_ANT; r++) begin : g_check
    `DH_ASSERT(ScaleFits,
               issued_q[2] |-> (((num_q[r].re <<< shift_q[2]) >>> shift_q[2]) == num_q[r].re)
                                          && (((num_q[r].im <<< shift_q[2]) >>> shift_q[2])
                                              == num_q[r].im))
  end

  `DH_ASSERT(IssueOnValidCentre, issue_i |-> centre_q.valid)
  `DH_ASSERT(ColumnInRange, issue_i |-> (32'(col_i) < N_ANT))
  `DH_ASSERT(NoShiftAndStart, !(shift_i && start_i))

endmodule
