// Adaptive overlapped cluster selection for one survivor, both axes
//
// We slice the estimate on each axis, form the two overlapped 2-level windows around the decision and
// drop the clusters whose edge ratio falls below the EDGE threshold (falling back to the best window per
// axis when all four go). The box spanned by the kept clusters then grows by one level per axis on a weak
// layer, or drops the corner point farthest from the estimate on a strong one. The ratio test is cross-multiplied with Booth rows and carry-save
// sums, one multiply in two stages, so it takes four stages and one compare. The sized box of every
// possible set of kept windows is ready beside the compare, and the last stage only selects one.
`include "dh_assert.svh"

module dh_cluster_select
  import dh_pkg::*;
#(
    parameter int unsigned LEVEL_W = 4,
    parameter int unsigned WIDTH_W = 3
) (
    input  logic                                 clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 valid_i,
    input  dh_cplx_e_t                           e_i,
    input  dh_mod_e                              modulation_i,
    input  logic       [ THR_W-1:0]              tb_i,
    input  logic       [ THR_W-1:0]              t1_i,
    input  logic       [ THR_W-1:0]              t2_i,
    input  logic       [GAIN_W-1:0]              gain_i,
    output logic                                 valid_o,
    output logic       [       1:0][LEVEL_W-1:0] box_lo_o,
    output logic       [       1:0][WIDTH_W-1:0] box_width_o,
    output logic                                 drop_o,
    output logic       [       1:0][WIDTH_W-2:0] drop_offset_o
);

  // Pipeline stages from valid_i to valid_o
  localparam int unsigned Latency = 7;

  // Axis index 0 is I and 1 is Q, window index 0 is the lower and 1 the upper window
  localparam int unsigned NumAxes = 2;
  localparam int unsigned NumWindows = 2;

  // Grid distances in units of 2^-8
  localparam int unsigned HalfShift = 8;
  localparam int unsigned LevelShift = 9;
  localparam int unsigned EsW = 14;
  localparam int unsigned CoarseW = EsW - HalfShift;
  localparam int unsigned DistW = EsW + 2;
  localparam int unsigned MinW = 10;
  localparam int unsigned MaxW = 14;
  localparam int unsigned SpanW = 6;

  // Cross-multiplied edge ratio
  localparam int unsigned ThrProdW = THR_W + MaxW;
  localparam int unsigned ThrKeepW = 26;
  localparam int unsigned ThrBlockW = ThrProdW / 3;
  localparam int unsigned MinProdW = 2 * MinW - 1;
  localparam int unsigned EdgeShift = 16;
  localparam int unsigned RatioW = ThrKeepW + MaxW + 2;

  // Booth digits of the unsigned multipliers, and rows of the widest carry-save sum
  localparam int unsigned ThrDigits = (THR_W + 2) / 2;
  localparam int unsigned MinDigits = (MinW + 2) / 2;
  localparam int unsigned MaxDigits = (MaxW + 2) / 2;
  localparam int unsigned SumRows = MaxDigits + 1;
  localparam int unsigned PartRows = 4;

  // Kept windows of an axis: lower, upper or both
  localparam int unsigned NumKept = 3;

  typedef logic signed [EsW-1:0] es_t;
  typedef logic signed [CoarseW-1:0] coarse_t;
  typedef logic signed [DistW-1:0] dist_t;
  typedef logic signed [SpanW-1:0] span_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [LEVEL_W:0] count_t;
  typedef logic [WIDTH_W-1:0] width_t;
  typedef logic [WIDTH_W-2:0] offset_t;
  typedef logic [MinW-1:0] min_t;
  typedef logic [MaxW-1:0] max_t;
  typedef logic [ThrProdW-1:0] thr_t;
  typedef logic [ThrBlockW:0] thr_block_t;
  typedef logic [MinProdW-1:0] min_prod_t;
  typedef logic [RatioW-1:0] ratio_t;

  typedef struct packed {
    logic negative;
    logic times_one;
    logic times_two;
  } digit_t;

  typedef struct packed {
    level_t lo;
    level_t lo_down;
    width_t width;
    logic   near_high;
    logic   grow_high;
    logic   room;
    logic   wide;
  } extent_t;

  // A dropped corner sits at offset 0 or width - 1 on each axis
  typedef struct packed {
    level_t [NumAxes-1:0]  lo;
    width_t [NumAxes-1:0]  width;
    logic                  drop;
    offset_t [NumAxes-1:0] drop_offset;
  } box_t;

  logic [Latency-1:0] valid_q;

  // Stage 1: slice
  es_t [NumAxes-1:0] es_d, es_q;
  level_t [NumAxes-1:0][NumWindows-1:0] start_d, start_q1, start_q2, start_q3, start_q4;
  logic grow_q1, grow_q2, grow_q3, grow_q4, grow_q5;
  logic shrink_q1, shrink_q2, shrink_q3, shrink_q4, shrink_q5;
  dh_mod_e mod_q1, mod_q2, mod_q3, mod_q4, mod_q5;
  logic [THR_W-1:0] tb_q1;

  // Stage 2: window distances, fallback choice
  min_t [NumAxes-1:0][NumWindows-1:0] min_d, min_q;
  max_t [NumAxes-1:0][NumWindows-1:0] max_d, max_q;
  logic [NumAxes-1:0] prefer_upper_d;
  logic [NumAxes-1:0] prefer_upper_q2, prefer_upper_q3, prefer_upper_q4, prefer_upper_q5;
  logic [NumAxes-1:0] prefer_upper_q6;
  logic [THR_W+2:0] thr_padded;
  digit_t [ThrDigits-1:0] thr_digit_q;
  coarse_t [NumAxes-1:0] coarse_q2, coarse_q3, coarse_q4;

  // Stage 3: threshold by I maximum and minimum pairs, in carry-save form
  thr_t [NumWindows-1:0][PartRows-1:0] thr_part_d, thr_part_q;
  min_prod_t [NumWindows-1:0][NumWindows-1:0][PartRows-1:0] min_part_d, min_part_q;
  max_t [NumWindows-1:0] max_q_q3;

  // Stage 4: sums, Q maximum digits. The kept threshold has a copy for each Q window to halve its load.
  logic [NumWindows-1:0][NumWindows-1:0][ThrKeepW-1:0] thr_keep_q;
  logic [NumWindows-1:0] thr_big_q4, thr_big_q5;
  min_prod_t [NumWindows-1:0][NumWindows-1:0] min_prod_q;
  logic [NumWindows-1:0][MaxW+2:0] max_padded;
  digit_t [NumWindows-1:0][MaxDigits-1:0] max_digit_q;

  // Stage 5: right-hand side less the left, in carry-save form, box extent of every kept set
  ratio_t [NumWindows-1:0][NumWindows-1:0] ratio_sum_d, ratio_sum_q, ratio_carry_d, ratio_carry_q;
  extent_t [NumAxes-1:0][NumKept-1:0] extent_d, extent_q;

  // Stage 6: removal, sized box of every kept set
  logic [NumWindows-1:0][NumWindows-1:0] removed_d, removed_q;
  box_t [NumKept-1:0][NumKept-1:0] sized_d, sized_q;

  // Stage 7: box
  box_t box_d, box_q;

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Radix-4 Booth digit k of an unsigned multiplier, whose top digit is never negative
  function automatic digit_t booth_digit(input logic [2:0] bits);
    digit_t digit;
    digit.negative  = bits[2];
    digit.times_one = bits[1] ^ bits[0];
    digit.times_two = (bits[2] && !bits[1] && !bits[0]) || (!bits[2] && bits[1] && bits[0]);
    return digit;
  endfunction

  // Row of one digit; a negative row is inverted and its +1 goes into a free bit of the next row
  function automatic ratio_t booth_row(input ratio_t multiplicand, input digit_t digit,
                                       input int unsigned k);
    ratio_t magnitude;
    magnitude = '0;
    if (digit.times_two) begin
      magnitude = multiplicand << 1;
    end else if (digit.times_one) begin
      magnitude = multiplicand;
    end
    if (digit.negative) begin
      magnitude = ~magnitude;
    end
    return magnitude << (2 * k);
  endfunction

  // Carry-save reduction of up to SumRows rows to two; rows past the used ones are zero
  function automatic void reduce(input ratio_t [SumRows-1:0] rows, output ratio_t sum,
                                 output ratio_t carry);
    // Only the first two rows are left
    /* verilator lint_off UNUSEDSIGNAL */
    ratio_t [PartRows-1:0] part;
    /* verilator lint_on UNUSEDSIGNAL */
    part  = reduce_part(rows, 2);
    sum   = part[0];
    carry = part[1];
  endfunction

  // Carry-save reduction to at most the given number of rows
  function automatic ratio_t [PartRows-1:0] reduce_part(input ratio_t [SumRows-1:0] rows,
                                                        input int unsigned target);
    return dh_csa#(RatioW, SumRows, PartRows)::reduce(rows, target);
  endfunction

  // Slice and place the windows
  function automatic void slice(input logic signed [E_W-1:0] e, input dh_mod_e modulation,
                                output es_t es, output level_t start_lo, output level_t start_hi);
    count_t levels;
    level_t top;
    level_t k0;
    logic signed [E_W-1:0] limit;
    logic signed [E_W-1:0] half;
    logic signed [E_W-1:0] coarse;

    levels = axis_levels(modulation);
    top    = level_t'(levels - count_t'(2));

    // Clamp to half a spacing beyond the outer points
    limit  = E_W'(levels + count_t'(1)) <<< HalfShift;
    if (e > limit) begin
      es = EsW'(limit);
    end else if (e < -limit) begin
      es = EsW'(-limit);
    end else begin
      es = EsW'(e);
    end

    // k0 = clamp((es + 256 M) >> 9, 0, M-1), where 256 M is M/2 whole levels
    half   = E_W'(levels >> 1);
    coarse = e >>> LevelShift;
    if (coarse < -half) begin
      k0 = '0;
    end else if (coarse >= half) begin
      k0 = level_t'(levels - count_t'(1));
    end else begin
      k0 = level_t'(coarse + half);
    end

    start_hi = (k0 > top) ? top : k0;
    if (k0 == '0) begin
      start_lo = '0;
    end else begin
      start_lo = (k0 - level_t'(1) > top) ? top : k0 - level_t'(1);
    end
  endfunction

  always_comb begin
    slice(e_i.re, modulation_i, es_d[0], start_d[0][0], start_d[0][1]);
    slice(e_i.im, modulation_i, es_d[1], start_d[1][0], start_d[1][1]);
  end

  always_ff @(posedge clk_i) begin
    es_q      <= es_d;
    start_q1  <= start_d;
    grow_q1   <= gain_i < t1_i;
    shrink_q1 <= gain_i > t2_i;
    mod_q1    <= modulation_i;
    tb_q1     <= tb_i;
  end

  // Window edge distances, d1 + d2 is always four half spacings
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      prefer_upper_d[axis] = 1'b0;
      for (int w = 0; w < NumWindows; w++) begin
        span_t lo_edge;
        dist_t d1;
        dist_t d2;
        lo_edge = span_t'({1'b0, start_q1[axis][w], 1'b0}) - span_t'(axis_levels(mod_q1));
        d1 = dist_t'(es_q[axis]) - (dist_t'(lo_edge) <<< HalfShift);
        d2 = ((dist_t'(lo_edge) + dist_t'(4)) <<< HalfShift) - dist_t'(es_q[axis]);
        if (d1 < d2) begin
          min_d[axis][w] = (d1 < 0) ? '0 : min_t'(d1);
          max_d[axis][w] = max_t'(d2);
        end else begin
          min_d[axis][w] = (d2 < 0) ? '0 : min_t'(d2);
          max_d[axis][w] = max_t'(d1);
        end
        // The fallback test mn_hi mx_lo > mn_lo mx_hi needs no product. Distinct windows are one
        // level apart with d1 of the lower one in [512, 1024), where the test reduces to d1 > 768.
        if (w == 0) begin
          prefer_upper_d[axis] = (start_q1[axis][0] != start_q1[axis][1]) && (d1 > dist_t'(768));
        end
      end
    end
  end

  assign thr_padded = {2'b00, tb_q1, 1'b0};

  always_ff @(posedge clk_i) begin
    min_q           <= min_d;
    max_q           <= max_d;
    prefer_upper_q2 <= prefer_upper_d;
    for (int k = 0; k < ThrDigits; k++) begin
      thr_digit_q[k] <= booth_digit(thr_padded[2*k+:3]);
    end
    coarse_q2 <= {coarse_t'(es_q[1] >>> HalfShift), coarse_t'(es_q[0] >>> HalfShift)};
    start_q2  <= start_q1;
    grow_q2   <= grow_q1;
    shrink_q2 <= shrink_q1;
    mod_q2    <= mod_q1;
  end

  // Threshold by I maximum and the minimum pairs, as four rows each
  always_comb begin
    ratio_t [SumRows-1:0] rows;
    // Both products are narrower than the rows
    /* verilator lint_off UNUSEDSIGNAL */
    ratio_t [PartRows-1:0] part;
    /* verilator lint_on UNUSEDSIGNAL */
    digit_t digit;
    logic [MinW+2:0] padded;

    for (int x = 0; x < NumWindows; x++) begin
      rows = '0;
      for (int k = 0; k < ThrDigits; k++) begin
        rows[k] = rows[k] | booth_row(ratio_t'(max_q[0][x]), thr_digit_q[k], k);
        if (k + 1 < ThrDigits) begin
          rows[k+1][2*k] = thr_digit_q[k].negative;
        end
      end
      part = reduce_part(rows, PartRows);
      for (int r = 0; r < PartRows; r++) begin
        thr_part_d[x][r] = part[r][ThrProdW-1:0];
      end

      for (int y = 0; y < NumWindows; y++) begin
        rows   = '0;
        padded = {2'b00, min_q[1][y], 1'b0};
        for (int k = 0; k < MinDigits; k++) begin
          digit   = booth_digit(padded[2*k+:3]);
          rows[k] = rows[k] | booth_row(ratio_t'(min_q[0][x]), digit, k);
          if (k + 1 < MinDigits) begin
            rows[k+1][2*k] = digit.negative;
          end
        end
        part = reduce_part(rows, PartRows);
        for (int r = 0; r < PartRows; r++) begin
          min_part_d[x][y][r] = part[r][MinProdW-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    thr_part_q      <= thr_part_d;
    min_part_q      <= min_part_d;
    max_q_q3        <= max_q[1];
    prefer_upper_q3 <= prefer_upper_q2;
    coarse_q3       <= coarse_q2;
    start_q3        <= start_q2;
    grow_q3         <= grow_q2;
    shrink_q3       <= shrink_q2;
    mod_q3          <= mod_q2;
  end

  for (genvar y = 0; y < NumWindows; y++) begin : gen_max_padded
    assign max_padded[y] = {2'b00, max_q_q3[y], 1'b0};
  end

  // Last two carry-save levels of four rows, then three blocks added, the upper two with and without
  // a carry in
  function automatic thr_t add_rows(input thr_t [PartRows-1:0] rows);
    thr_t sum_three;
    thr_t carry_three;
    thr_t sum;
    thr_t carry;
    thr_block_t low;
    thr_block_t middle;
    thr_block_t middle_plus;
    thr_block_t top;
    thr_block_t top_plus;
    sum_three = rows[0] ^ rows[1] ^ rows[2];
    carry_three = ((rows[0] & rows[1]) | (rows[0] & rows[2]) | (rows[1] & rows[2])) << 1;
    sum = sum_three ^ carry_three ^ rows[3];
    carry = ((sum_three & carry_three) | (sum_three & rows[3]) | (carry_three & rows[3])) << 1;
    low = thr_block_t'(sum[ThrBlockW-1:0]) + thr_block_t'(carry[ThrBlockW-1:0]);
    middle = thr_block_t'(sum[2*ThrBlockW-1:ThrBlockW]) +
        thr_block_t'(carry[2*ThrBlockW-1:ThrBlockW]);
    middle_plus = middle + 1'b1;
    middle = low[ThrBlockW] ? middle_plus : middle;
    top = thr_block_t'(sum[ThrProdW-1:2*ThrBlockW]) + thr_block_t'(carry[ThrProdW-1:2*ThrBlockW]);
    top_plus = top + 1'b1;
    top = middle[ThrBlockW] ? top_plus : top;
    return {top[ThrBlockW-1:0], middle[ThrBlockW-1:0], low[ThrBlockW-1:0]};
  endfunction

  // A threshold product of 2^26 or more removes the cluster whatever the Q side, because the left
  // side never exceeds 2^34 while the Q maximum is at least 512. Only its low bits go on.
  always_ff @(posedge clk_i) begin
    for (int x = 0; x < NumWindows; x++) begin
      thr_t thr;
      thr = add_rows(thr_part_q[x]);
      thr_big_q4[x] <= |thr[ThrProdW-1:ThrKeepW];
      for (int y = 0; y < NumWindows; y++) begin
        thr_keep_q[x][y] <= thr[ThrKeepW-1:0];
      end
      for (int y = 0; y < NumWindows; y++) begin
        // The minimum product is narrower than the adder
        /* verilator lint_off UNUSEDSIGNAL */
        thr_t rows_sum;
        /* verilator lint_on UNUSEDSIGNAL */
        rows_sum = add_rows(
          {
            thr_t'(min_part_q[x][y][3]),
            thr_t'(min_part_q[x][y][2]),
            thr_t'(min_part_q[x][y][1]),
            thr_t'(min_part_q[x][y][0])
          }
        );
        min_prod_q[x][y] <= rows_sum[MinProdW-1:0];
      end
    end
    for (int y = 0; y < NumWindows; y++) begin
      for (int k = 0; k < MaxDigits; k++) begin
        max_digit_q[y][k] <= booth_digit(max_padded[y][2*k+:3]);
      end
    end
    prefer_upper_q4 <= prefer_upper_q3;
    coarse_q4       <= coarse_q3;
    start_q4        <= start_q3;
    grow_q4         <= grow_q3;
    shrink_q4       <= shrink_q3;
    mod_q4          <= mod_q3;
  end

  // thr mx_Q - mn_I mn_Q 2^16 - 1 as two rows, so that a removed cluster gives a sum of zero or more
  always_comb begin
    ratio_t [SumRows-1:0] rows;
    ratio_t sum;
    ratio_t carry;
    for (int x = 0; x < NumWindows; x++) begin
      for (int y = 0; y < NumWindows; y++) begin
        rows = '0;
        for (int k = 0; k < MaxDigits; k++) begin
          rows[k] = rows[k] | booth_row(ratio_t'(thr_keep_q[x][y]), max_digit_q[y][k], k);
          if (k + 1 < MaxDigits) begin
            rows[k+1][2*k] = max_digit_q[y][k].negative;
          end
        end
        rows[MaxDigits] = ~(ratio_t'(min_prod_q[x][y]) << EdgeShift);
        reduce(rows, sum, carry);
        ratio_sum_d[x][y]   = sum;
        ratio_carry_d[x][y] = carry;
      end
    end
  end

  // Box of the kept windows on one axis
  function automatic extent_t axis_extent(input logic [NumWindows-1:0] kept_window,
                                          input level_t [NumWindows-1:0] start,
                                          input coarse_t coarse, input count_t levels);
    extent_t extent;
    level_t  hi;
    extent.lo = kept_window[0] ? start[0] : start[1];
    hi = (kept_window[1] ? start[1] : start[0]) + level_t'(1);
    extent.lo_down = extent.lo - level_t'(1);
    extent.width = width_t'(hi - extent.lo) + width_t'(1);
    // At or above the box centre: es >= (lo + hi - (M - 1)) 256
    extent.near_high = coarse >=
        coarse_t'(span_t'(extent.lo) + span_t'(hi) - span_t'(levels) + span_t'(1));
    extent.grow_high = (extent.near_high && count_t'(hi) < levels - count_t'(1)) || extent.lo == '0;
    extent.room = count_t'(extent.width) < levels;
    extent.wide = extent.width > width_t'(2);
    return extent;
  endfunction

  // Kept set index 0 is the lower window, 1 the upper and 2 both
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int k = 0; k < NumKept; k++) begin
        extent_d[axis][k] =
            axis_extent(NumWindows'(k + 1), start_q4[axis], coarse_q4[axis], axis_levels(mod_q4));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ratio_sum_q     <= ratio_sum_d;
    ratio_carry_q   <= ratio_carry_d;
    thr_big_q5      <= thr_big_q4;
    prefer_upper_q5 <= prefer_upper_q4;
    extent_q        <= extent_d;
    grow_q5         <= grow_q4;
    shrink_q5       <= shrink_q4;
    mod_q5          <= mod_q4;
  end

  // Edge-ratio removal
  always_comb begin
    for (int x = 0; x < NumWindows; x++) begin
      for (int y = 0; y < NumWindows; y++) begin
        ratio_t difference;
        difference = ratio_sum_q[x][y] + ratio_carry_q[x][y];
        removed_d[x][y] = thr_big_q5[x] || !difference[RatioW-1];
      end
    end
  end

  // Whether a box of the given widths stays within the cap
  function automatic logic fits(input width_t width_i, input width_t width_q);
    return (2 * WIDTH_W)'(width_i) * (2 * WIDTH_W)'(width_q) <= (2 * WIDTH_W)'(N_CAND);
  endfunction

  // Dynamic sizing of one box, from the extents prepared a stage earlier
  function automatic box_t size_box(input extent_t [NumAxes-1:0] extent, input logic grow,
                                    input logic shrink);
    logic   grow_i;
    logic   grow_q;
    width_t width_i;
    width_t width_q;
    box_t   box;

    box.lo = {extent[1].lo, extent[0].lo};
    box.drop = 1'b0;
    box.drop_offset = '0;
    width_i = extent[0].width;
    width_q = extent[1].width;

    if (grow) begin
      grow_i = extent[0].room && fits(width_i + width_t'(1), width_q);
      if (grow_i) begin
        if (!extent[0].grow_high) begin
          box.lo[0] = extent[0].lo_down;
        end
        width_i = width_i + width_t'(1);
      end
      grow_q = extent[1].room && fits(width_i, width_q + width_t'(1));
      if (grow_q) begin
        if (!extent[1].grow_high) begin
          box.lo[1] = extent[1].lo_down;
        end
        width_q = width_q + width_t'(1);
      end
    end else if (shrink) begin
      // The unsized box is 2 or 3 levels wide, so it holds more than 4 points when one axis is wide
      box.drop = extent[0].wide || extent[1].wide;
      for (int axis = 0; axis < NumAxes; axis++) begin
        if (!extent[axis].near_high) begin
          box.drop_offset[axis] = offset_t'(extent[axis].width - width_t'(1));
        end
      end
    end

    box.width = {width_q, width_i};
    return box;
  endfunction

  always_comb begin
    for (int i = 0; i < NumKept; i++) begin
      for (int q = 0; q < NumKept; q++) begin
        sized_d[i][q] = size_box({extent_q[1][q], extent_q[0][i]}, grow_q5, shrink_q5);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    removed_q       <= removed_d;
    sized_q         <= sized_d;
    prefer_upper_q6 <= prefer_upper_q5;
  end

  // Windows kept on each axis pick the sized box
  always_comb begin
    logic [NumAxes-1:0][NumWindows-1:0] kept_window;

    if (&removed_q) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        kept_window[axis] = prefer_upper_q6[axis] ? 2'b10 : 2'b01;
      end
    end else begin
      kept_window[0][0] = !removed_q[0][0] || !removed_q[0][1];
      kept_window[0][1] = !removed_q[1][0] || !removed_q[1][1];
      kept_window[1][0] = !removed_q[0][0] || !removed_q[1][0];
      kept_window[1][1] = !removed_q[0][1] || !removed_q[1][1];
    end

    box_d = '0;
    for (int i = 0; i < NumKept; i++) begin
      for (int q = 0; q < NumKept; q++) begin
        if (kept_window[0] == NumWindows'(i + 1) && kept_window[1] == NumWindows'(q + 1)) begin
          box_d = sized_q[i][q];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    box_q <= box_d;
  end

  assign valid_o       = valid_q[Latency-1];
  assign box_lo_o      = box_q.lo;
  assign box_width_o   = box_q.width;
  assign drop_o        = box_q.drop;
  assign drop_offset_o = box_q.drop_offset;

  // Distances stay in their ranges
  for (genvar axis = 0; axis < NumAxes; axis++) begin : gen_check
    for (genvar w = 0; w < NumWindows; w++) begin : gen_window
      `DH_ASSERT(MinAtMostHalf_A, valid_q[1] |-> min_q[axis][w] <= min_t'(512))
      `DH_ASSERT(MaxAtLeastHalf_A, valid_q[1] |-> max_q[axis][w] >= max_t'(512))
    end
    for (genvar i = 0; i < NumKept; i++) begin : gen_kept_i
      for (genvar q = 0; q < NumKept; q++) begin : gen_kept_q
        `DH_ASSERT(BoxInside_A,
                   valid_q[Latency-3] |->
                   count_t'(sized_d[i][q].lo[axis]) + count_t'(sized_d[i][q].width[axis]) <=
                   axis_levels(
                       mod_q5
                   ))
        `DH_ASSERT(BoxWidth_A,
                   valid_q[Latency-3] |->
                   sized_d[i][q].width[axis] >= width_t'(2) &&
                   sized_d[i][q].width[axis] <= width_t'(4))
      end
    end
  end
  for (genvar i = 0; i < NumKept; i++) begin : gen_size_i
    for (genvar q = 0; q < NumKept; q++) begin : gen_size_q
      `DH_ASSERT(BoxSize_A,
                 valid_q[Latency-3] |->
                 32'(sized_d[i][q].width[0]) * 32'(sized_d[i][q].width[1]) <= 32'(N_CAND))
    end
  end
  `DH_ASSERT(OneKeptSet_A, valid_q[Latency-2] |-> box_d != '0)
  `DH_ASSERT(
      DropCorner_A,
      valid_o && drop_o |-> 32'(box_width_o[0]) * 32'(box_width_o[1]) > 32'(4) && (drop_offset_o[0] == '0 || width_t'(drop_offset_o[0]) == box_width_o[0] - width_t'(1)) && (drop_offset_o[1] == '0 || width_t'(drop_offset_o[1]) == box_width_o[1] - width_t'(1)))
  `DH_ASSERT_KNOWN(BoxKnown_A, valid_o ? {box_lo_o, box_width_o, drop_o, drop_offset_o} : '0)

endmodule
