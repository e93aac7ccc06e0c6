// Widths and types inside the channel pass
package dh_est_channel_pkg;

  import dh_pkg::IQ_W;
  import dh_pkg::COL_W;
  import dh_pkg::dh_iq_t;
  import dh_est_pkg::*;

  // Level-1 LS terms L (Y_a +- Y_b), the LS sums, and their symmetric pair sums
  parameter int unsigned PRE_W = IQ_W + 2;
  parameter int unsigned PAIR_W = LS_W + 1;
  // Weighted sum N, before and after the shift by e: |N 2^e| < 2047 N_LTF 2^15
  parameter int unsigned NUM_W = IQ_W + LTF_SHIFT + WSUM_W;
  parameter int unsigned SHIFT_W = 4;
  // H = sat(rnd(N 2^e R, SCALE_SHIFT), 16)
  parameter int unsigned SCALE_SHIFT = 27 + LTF_SHIFT;
  // Taps on each side of the centre
  parameter int unsigned HALF_TAPS = 3;
  parameter int unsigned WINDOW = 2 * HALF_TAPS + 1;
  // Scan steps: every tone, then HALF_TAPS steps past the band to bring the last tones to the centre
  parameter int unsigned STEPS = N_TONES + HALF_TAPS;
  parameter int unsigned STEP_W = $clog2(STEPS + 1);
  // Cycles from a column's issue to its scaled sum and reciprocal, and on to its H
  parameter int unsigned SMOOTH_LAT = 8;
  parameter int unsigned SCALE_LAT = 6;
  parameter int unsigned COLUMN_LAT = SMOOTH_LAT + SCALE_LAT;
  // Entries of the training lookahead buffer
  parameter int unsigned LOOKAHEAD = 4;

  typedef struct packed {
    logic signed [PRE_W-1:0] im;
    logic signed [PRE_W-1:0] re;
  } pre_iq_t;

  typedef struct packed {
    logic signed [LS_W-1:0] im;
    logic signed [LS_W-1:0] re;
  } ls_iq_t;

  typedef struct packed {
    logic signed [PAIR_W-1:0] im;
    logic signed [PAIR_W-1:0] re;
  } pair_iq_t;

  typedef struct packed {
    logic signed [NUM_W-1:0] im;
    logic signed [NUM_W-1:0] re;
  } num_iq_t;

  // Level-1 terms of one tone, [antenna][term]
  typedef pre_iq_t [N_ANT-1:0][N_LTF-1:0] pre_tone_t;
  // LS sums of one tone, [antenna][stream]
  typedef ls_iq_t [N_ANT-1:0][N_ANT-1:0] ls_tone_t;

  // Normalized weight sum of the tone at the window centre and the start of its reciprocal
  typedef struct packed {
    logic               valid;
    dh_est_kind_e       kind;
    logic [TONE_AW-1:0] tone;
    logic               zero;
    logic [SHIFT_W-1:0] shift;
    logic [WSUM_W-1:0]  divisor;
    logic [WSUM_W+1:0]  divisor3;
    logic [WSUM_W-1:0]  remainder;
    logic               exact;
  } centre_t;

  // One scan step: the tone entering the window and the tone reaching its centre
  typedef struct packed {
    logic      last;
    centre_t   centre;
    logic      trained;
    pre_tone_t pre;
  } step_t;

  // One column through the datapath
  typedef struct packed {
    logic                   data;
    logic                   pilot;
    logic [TONE_AW-1:0]     tone;
    logic [COL_W-1:0]       col;
    logic                   last_col;
    logic                   negate;
    logic                   tlast;
    logic                   zero;
    logic [PILOT_IDX_W-1:0] pilot_index;
  } column_t;

  // L (a + b), or L (a - b) when diff is set, with L = -1 when negate is set
  function automatic pre_iq_t signed_pair(input dh_iq_t a, input dh_iq_t b, input logic negate,
                                          input logic diff);
    logic    [PRE_W-1:0] a_re;
    logic    [PRE_W-1:0] a_im;
    logic    [PRE_W-1:0] b_re;
    logic    [PRE_W-1:0] b_im;
    logic    [PRE_W-1:0] carry;
    logic                flip_b;
    pre_iq_t             result;
    flip_b = negate ^ diff;
    a_re = PRE_W'(a.re);
    a_im = PRE_W'(a.im);
    b_re = PRE_W'(b.re);
    b_im = PRE_W'(b.im);
    carry = PRE_W'(negate) + PRE_W'(flip_b);
    result.re = (negate ? ~a_re : a_re) + (flip_b ? ~b_re : b_re) + carry;
    result.im = (negate ? ~a_im : a_im) + (flip_b ? ~b_im : b_im) + carry;
    return result;
  endfunction

  // First level of the LS sums, training value applied: pairs (0, 1) and (2, 3) for 2 and 4 symbols,
  // (n, n + 4) for 8
  function automatic pre_tone_t ls_first(input dh_est_samples_t [N_LTF-1:0] y, input logic negate);
    pre_tone_t result;
    for (int unsigned r = 0; r < N_ANT; r++) begin
      if (N_LTF == 8) begin
        for (int unsigned n = 0; n < 4; n++) begin
          result[r][n]   = signed_pair(y[n][r], y[n+4][r], negate, 1'b0);
          result[r][n+4] = signed_pair(y[n][r], y[n+4][r], negate, 1'b1);
        end
      end else begin
        for (int unsigned n = 0; n < N_LTF; n += 2) begin
          result[r][n]   = signed_pair(y[n][r], y[n+1][r], negate, 1'b0);
          result[r][n+1] = signed_pair(y[n][r], y[n+1][r], negate, 1'b1);
        end
      end
    end
    return result;
  endfunction

  // Last level of P4 from the pair sums and differences A = x0 + x1, B = x0 - x1, C = x2 + x3,
  // E = x2 - x3: rows (1 -1 1 1), (1 1 -1 1), (1 1 1 -1), (-1 1 1 1)
  function automatic ls_iq_t [3:0] p4_last(input ls_iq_t a, input ls_iq_t b, input ls_iq_t c,
                                           input ls_iq_t e);
    ls_iq_t [3:0] result;
    result[0].re = b.re + c.re;
    result[0].im = b.im + c.im;
    result[1].re = a.re - e.re;
    result[1].im = a.im - e.im;
    result[2].re = a.re + e.re;
    result[2].im = a.im + e.im;
    result[3].re = c.re - b.re;
    result[3].im = c.im - b.im;
    return result;
  endfunction

  function automatic ls_iq_t widen(input pre_iq_t x);
    ls_iq_t result;
    result.re = LS_W'(x.re);
    result.im = LS_W'(x.im);
    return result;
  endfunction

  function automatic ls_iq_t add_iq(input ls_iq_t a, input ls_iq_t b, input logic diff);
    ls_iq_t result;
    result.re = diff ? a.re - b.re : a.re + b.re;
    result.im = diff ? a.im - b.im : a.im + b.im;
    return result;
  endfunction

  // Remaining levels of the LS sums: S[r][s] = L sum over n of P[s][n] Y_n[r]
  function automatic ls_tone_t ls_last(input pre_tone_t pre);
    ls_tone_t result;
    for (int unsigned r = 0; r < N_ANT; r++) begin
      if (N_LTF == 2) begin
        // P2 rows (1 -1), (1 1)
        result[r][0] = widen(pre[r][1]);
        result[r][1] = widen(pre[r][0]);
      end else if (N_LTF == 4) begin
        {result[r][3%N_ANT], result[r][2%N_ANT], result[r][1], result[r][0]} = p4_last(
            widen(pre[r][0]), widen(pre[r][1]), widen(pre[r][2%N_LTF]), widen(pre[r][3%N_LTF]));
      end else begin
        // P8 = [P4 P4; P4 -P4]: P4 of the sums, then of the differences
        for (int unsigned h = 0; h < 2; h++) begin
          ls_iq_t x0;
          ls_iq_t x1;
          ls_iq_t x2;
          ls_iq_t x3;
          x0 = widen(pre[r][(4*h)%N_LTF]);
          x1 = widen(pre[r][(4*h+1)%N_LTF]);
          x2 = widen(pre[r][(4*h+2)%N_LTF]);
          x3 = widen(pre[r][(4*h+3)%N_LTF]);
          {result[r][(4*h+3)%N_ANT], result[r][(4*h+2)%N_ANT], result[r][(4*h+1)%N_ANT],
           result[r][(4*h)%N_ANT]} =
              p4_last(add_iq(x0, x1, 1'b0), add_iq(x0, x1, 1'b1), add_iq(x2, x3, 1'b0),
                      add_iq(x2, x3, 1'b1));
        end
      end
    end
    return result;
  endfunction

endpackage
