// Adaptive overlapped cluster selection for one survivor, both axes
//
// We slice the estimate on each axis, form the two overlapped 2-level windows around the decision and
// drop the clusters whose edge ratio falls below the EDGE threshold (falling back to the best window per
// axis when all four go). The box spanned by the kept clusters is then grown or shrunk by one level per
// axis according to the layer gain. The ratio test is cross-multiplied, so it takes three stages of
// products and one compare.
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
    output logic       [       1:0][WIDTH_W-1:0] box_width_o
);

  // Pipeline stages from valid_i to valid_o
  localparam int unsigned Latency = 6;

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
  localparam int unsigned RatioProdW = ThrKeepW + MaxW;
  localparam int unsigned MinProdW = 2 * MinW - 1;
  localparam int unsigned EdgeShift = 16;
  localparam int unsigned FallbackProdW = MinW + MaxW;

  typedef logic signed [EsW-1:0] es_t;
  typedef logic signed [CoarseW-1:0] coarse_t;
  typedef logic signed [DistW-1:0] dist_t;
  typedef logic signed [SpanW-1:0] span_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [LEVEL_W:0] count_t;
  typedef logic [WIDTH_W-1:0] width_t;
  typedef logic [MinW-1:0] min_t;
  typedef logic [MaxW-1:0] max_t;

  logic [Latency-1:0] valid_q;

  // Stage 1: slice
  es_t [NumAxes-1:0] es_d, es_q;
  level_t [NumAxes-1:0][NumWindows-1:0] start_d, start_q1, start_q2, start_q3, start_q4, start_q5;
  logic grow_q1, grow_q2, grow_q3, grow_q4, grow_q5;
  logic shrink_q1, shrink_q2, shrink_q3, shrink_q4, shrink_q5;
  dh_mod_e mod_q1, mod_q2, mod_q3, mod_q4, mod_q5;
  logic [THR_W-1:0] tb_q1, tb_q2;

  // Stage 2: window distances
  min_t [NumAxes-1:0][NumWindows-1:0] min_d, min_q;
  max_t [NumAxes-1:0][NumWindows-1:0] max_d, max_q;
  coarse_t [NumAxes-1:0] coarse_q2, coarse_q3, coarse_q4, coarse_q5;

  // Stage 3: first products
  logic [NumWindows-1:0][ThrProdW-1:0] thr_i_q;
  max_t [NumWindows-1:0] max_q_q;
  logic [NumWindows-1:0][NumWindows-1:0][MinProdW-1:0] min_prod_q3, min_prod_q4;
  logic [NumAxes-1:0][FallbackProdW-1:0] upper_prod_q, lower_prod_q;

  // Stage 4: full right-hand side
  logic [NumWindows-1:0][NumWindows-1:0][RatioProdW-1:0] ratio_prod_q;
  logic [NumWindows-1:0] thr_big_q;
  logic [NumAxes-1:0] prefer_upper_q4, prefer_upper_q5;

  // Stage 5: removal
  logic [NumWindows-1:0][NumWindows-1:0] removed_d, removed_q;

  // Stage 6: box and sizing
  level_t [NumAxes-1:0] box_lo_d, box_lo_q;
  width_t [NumAxes-1:0] box_width_d, box_width_q;

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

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
      end
    end
  end

  always_ff @(posedge clk_i) begin
    min_q     <= min_d;
    max_q     <= max_d;
    coarse_q2 <= {coarse_t'(es_q[1] >>> HalfShift), coarse_t'(es_q[0] >>> HalfShift)};
    start_q2  <= start_q1;
    grow_q2   <= grow_q1;
    shrink_q2 <= shrink_q1;
    mod_q2    <= mod_q1;
    tb_q2     <= tb_q1;
  end

  // First products: threshold by I maximum, minimum pairs, fallback ratios
  always_ff @(posedge clk_i) begin
    for (int x = 0; x < NumWindows; x++) begin
      thr_i_q[x] <= ThrProdW'(tb_q2) * ThrProdW'(max_q[0][x]);
      max_q_q[x] <= max_q[1][x];
      for (int y = 0; y < NumWindows; y++) begin
        min_prod_q3[x][y] <= MinProdW'(min_q[0][x]) * MinProdW'(min_q[1][y]);
      end
    end
    for (int axis = 0; axis < NumAxes; axis++) begin
      upper_prod_q[axis] <= FallbackProdW'(min_q[axis][1]) * FallbackProdW'(max_q[axis][0]);
      lower_prod_q[axis] <= FallbackProdW'(min_q[axis][0]) * FallbackProdW'(max_q[axis][1]);
    end
    coarse_q3 <= coarse_q2;
    start_q3  <= start_q2;
    grow_q3   <= grow_q2;
    shrink_q3 <= shrink_q2;
    mod_q3    <= mod_q2;
  end

  // A threshold product of 2^26 or more removes the cluster whatever the Q side, because the left
  // side never exceeds 2^34 while the Q maximum is at least 512. Only its low bits go on.
  always_ff @(posedge clk_i) begin
    for (int x = 0; x < NumWindows; x++) begin
      thr_big_q[x] <= |thr_i_q[x][ThrProdW-1:ThrKeepW];
      for (int y = 0; y < NumWindows; y++) begin
        ratio_prod_q[x][y] <= RatioProdW'(thr_i_q[x][ThrKeepW-1:0]) * RatioProdW'(max_q_q[y]);
      end
    end
    for (int axis = 0; axis < NumAxes; axis++) begin
      prefer_upper_q4[axis] <= upper_prod_q[axis] > lower_prod_q[axis];
    end
    min_prod_q4 <= min_prod_q3;
    coarse_q4   <= coarse_q3;
    start_q4    <= start_q3;
    grow_q4     <= grow_q3;
    shrink_q4   <= shrink_q3;
    mod_q4      <= mod_q3;
  end

  // Edge-ratio removal
  always_comb begin
    for (int x = 0; x < NumWindows; x++) begin
      for (int y = 0; y < NumWindows; y++) begin
        removed_d[x][y] = thr_big_q[x] ||
            (RatioProdW'({min_prod_q4[x][y], EdgeShift'(0)}) < ratio_prod_q[x][y]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    removed_q       <= removed_d;
    prefer_upper_q5 <= prefer_upper_q4;
    coarse_q5       <= coarse_q4;
    start_q5        <= start_q4;
    grow_q5         <= grow_q4;
    shrink_q5       <= shrink_q4;
    mod_q5          <= mod_q4;
  end

  // Box of the kept clusters, then dynamic sizing
  always_comb begin
    logic [NumAxes-1:0][NumWindows-1:0] kept_window;
    level_t [NumAxes-1:0] lo;
    level_t [NumAxes-1:0] hi;
    logic [NumAxes-1:0] near_high;
    count_t levels;
    width_t width_i;
    width_t width_q;

    levels = axis_levels(mod_q5);

    if (&removed_q) begin
      for (int axis = 0; axis < NumAxes; axis++) begin
        kept_window[axis] = prefer_upper_q5[axis] ? 2'b10 : 2'b01;
      end
    end else begin
      kept_window[0][0] = !removed_q[0][0] || !removed_q[0][1];
      kept_window[0][1] = !removed_q[1][0] || !removed_q[1][1];
      kept_window[1][0] = !removed_q[0][0] || !removed_q[1][0];
      kept_window[1][1] = !removed_q[0][1] || !removed_q[1][1];
    end

    for (int axis = 0; axis < NumAxes; axis++) begin
      lo[axis] = kept_window[axis][0] ? start_q5[axis][0] : start_q5[axis][1];
      hi[axis] = (kept_window[axis][1] ? start_q5[axis][1] : start_q5[axis][0]) + level_t'(1);
      // At or above the box centre: es >= (lo + hi - (M - 1)) 256
      near_high[axis] = coarse_q5[axis] >=
          coarse_t'(span_t'(lo[axis]) + span_t'(hi[axis]) - span_t'(levels) + span_t'(1));
    end

    width_i = width_t'(hi[0] - lo[0]) + width_t'(1);
    width_q = width_t'(hi[1] - lo[1]) + width_t'(1);

    if (grow_q5) begin
      if (count_t'(width_i) < levels && (int'(width_i) + 1) * int'(width_q) <= int'(N_CAND)) begin
        if ((near_high[0] && count_t'(hi[0]) < levels - count_t'(1)) || lo[0] == '0) begin
          hi[0] = hi[0] + level_t'(1);
        end else begin
          lo[0] = lo[0] - level_t'(1);
        end
        width_i = width_i + width_t'(1);
      end
      if (count_t'(width_q) < levels && int'(width_i) * (int'(width_q) + 1) <= int'(N_CAND)) begin
        if ((near_high[1] && count_t'(hi[1]) < levels - count_t'(1)) || lo[1] == '0) begin
          hi[1] = hi[1] + level_t'(1);
        end else begin
          lo[1] = lo[1] - level_t'(1);
        end
        width_q = width_q + width_t'(1);
      end
    end else if (shrink_q5) begin
      if (width_i > width_t'(2)) begin
        if (near_high[0]) begin
          lo[0] = lo[0] + level_t'(1);
        end else begin
          hi[0] = hi[0] - level_t'(1);
        end
        width_i = width_i - width_t'(1);
      end
      if (width_q > width_t'(2)) begin
        if (near_high[1]) begin
          lo[1] = lo[1] + level_t'(1);
        end else begin
          hi[1] = hi[1] - level_t'(1);
        end
        width_q = width_q - width_t'(1);
      end
    end

    box_lo_d    = lo;
    box_width_d = {width_q, width_i};
  end

  always_ff @(posedge clk_i) begin
    box_lo_q    <= box_lo_d;
    box_width_q <= box_width_d;
  end

  assign valid_o     = valid_q[Latency-1];
  assign box_lo_o    = box_lo_q;
  assign box_width_o = box_width_q;

  // Distances stay in their ranges
  for (genvar axis = 0; axis < NumAxes; axis++) begin : gen_check
    for (genvar w = 0; w < NumWindows; w++) begin : gen_window
      `DH_ASSERT(MinAtMostHalf_A, valid_q[1] |-> min_q[axis][w] <= min_t'(512))
      `DH_ASSERT(MaxAtLeastHalf_A, valid_q[1] |-> max_q[axis][w] >= max_t'(512))
    end
    `DH_ASSERT(BoxInside_A,
               valid_q[Latency-2] |->
               count_t'(box_lo_d[axis]) + count_t'(box_width_d[axis]) <= axis_levels(
                   mod_q5
               ))
    `DH_ASSERT(
        BoxWidth_A,
        valid_q[Latency-2] |-> box_width_d[axis] >= width_t'(2) && box_width_d[axis] <= width_t'(4))
  end
  `DH_ASSERT(BoxSize_A,
             valid_q[Latency-2] |-> 32'(box_width_d[0]) * 32'(box_width_d[1]) <= 32'(N_CAND))
  `DH_ASSERT_KNOWN(BoxKnown_A, valid_o ? {box_lo_o, box_width_o} : '0)

endmodule
