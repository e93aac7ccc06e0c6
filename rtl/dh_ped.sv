// Partial Euclidean distances and metrics of the 16 children of one survivor
//
// Every box level lies within two levels of the sliced level k0, so we weight the squares of those five
// levels on each axis while the cluster selector runs. With d the clamped distance to k0 and S = rnd(d^2, 10),
// level k0 + s has the rounded square S - s d + 256 s^2, so one square and two products per weight byte
// serve all five levels. Once the box arrives we pick its levels, and each child's metric is one
// saturating add of the parent metric, an I term and a Q term, in two halves over two stages. The terms
// leave their own stage as halves too, with the carry of the lower half kept apart.
`include "dh_assert.svh"

module dh_ped
  import dh_pkg::*;
#(
    parameter int unsigned BOX_DELAY = 6,
    parameter int unsigned LEVEL_W   = 4,
    parameter int unsigned WIDTH_W   = 3
) (
    input  logic                                  clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Survivor, with its estimate
    input  logic                                  valid_i,
    input  dh_cplx_e_t                            e_i,
    input  dh_mod_e                               modulation_i,
    input  logic       [   WT_W-1:0]              weight_i,
    input  logic       [  MET_W-1:0]              metric_i,
    input  logic                                  survivor_valid_i,
    // Box, BOX_DELAY cycles later
    input  logic                                  box_valid_i,
    input  logic       [        1:0][LEVEL_W-1:0] box_lo_i,
    input  logic       [        1:0][WIDTH_W-1:0] box_width_i,
    // Children
    output logic                                  valid_o,
    output logic       [N_CHILD-1:0]              child_valid_o,
    output logic       [N_CHILD-1:0][  MET_W-1:0] metric_o,
    output dh_sym_t    [N_CHILD-1:0]              sym_o
);

  // Pipeline stages from valid_i to valid_o
  localparam int unsigned Latency = BOX_DELAY + 3;

  localparam int unsigned NumAxes = 2;
  localparam int unsigned NumParts = 3;
  localparam int unsigned SideLevels = 4;
  localparam int unsigned NumLevels = 5;
  localparam int unsigned CenterLevel = 2;
  localparam int unsigned LevelShift = 9;
  localparam int unsigned GridShift = 8;

  // Stages before the box: slice, square, partial products, products, level products, axis terms
  localparam int unsigned DistanceDepth = BOX_DELAY - 5;
  localparam int unsigned WeightDepth = BOX_DELAY - 2;
  localparam int unsigned MetricDepth = BOX_DELAY + 1;
  localparam int unsigned MetricLowStage = BOX_DELAY - 2;
  localparam int unsigned SignDepth = 5;

  // The distance of the clamped estimate to k0 is at most 512, and inside the outer levels the
  // estimate in level spacings with k0 - M / 2 fits LEVEL_W + 2 bits
  localparam int unsigned CoarseW = LEVEL_W + 2;
  localparam int unsigned DistanceW = 11;
  localparam int unsigned MagnitudeW = DistanceW - 1;
  localparam int unsigned SquareShift = 10;
  localparam int unsigned SquareW = 9;
  localparam int unsigned CountW = LEVEL_W + 1;

  // Weight bytes and their products; a level product w_t rnd(dist^2, 10) stays below 255 2304
  localparam int unsigned PartW = WT_W / NumParts;
  localparam int unsigned SquareProductW = PartW + SquareW - 1;
  localparam int unsigned MagnitudeProductW = PartW + MagnitudeW - 1;
  localparam int unsigned SquareSplit = 4;
  localparam int unsigned MagnitudeSplit = 5;
  localparam int unsigned SquareLowW = PartW + SquareSplit;
  localparam int unsigned SquareHighW = PartW + SquareW - 1 - SquareSplit;
  localparam int unsigned MagnitudeLowW = PartW + MagnitudeSplit;
  localparam int unsigned MagnitudeHighW = PartW + MagnitudeW - 1 - MagnitudeSplit;
  localparam int unsigned RowCount = 5;
  localparam int unsigned RowProductW = PartW + RowCount;
  localparam int unsigned LevelProductW = 20;
  localparam int unsigned RoundShift = 8;
  localparam int unsigned UpperKeepW =
      (MET_W - PartW < LevelProductW) ? MET_W - PartW : LevelProductW;
  localparam int unsigned LowerKeepW = LevelProductW - RoundShift;
  localparam int unsigned TermSumW = MET_W + 2;
  localparam int unsigned SplitW = MET_W / 2;
  localparam int unsigned TermHighW = MET_W - SplitW + 1;
  localparam int unsigned LowSumW = SplitW + 3;
  localparam int unsigned HighSumW = MET_W - SplitW + 3;

  typedef logic signed [DistanceW-1:0] distance_t;
  typedef logic [MagnitudeW-1:0] magnitude_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [PartW-1:0] part_t;
  typedef logic [SquareProductW-1:0] square_product_t;
  typedef logic [MagnitudeProductW-1:0] magnitude_product_t;
  typedef logic [LevelProductW-1:0] level_product_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [CoarseW-1:0] coarse_t;

  typedef struct packed {
    level_t level;
    distance_t distance;
  } slice_t;

  // Weighted square of one level on one axis, (high + carry) 2^SplitW + low unless saturated
  typedef struct packed {
    logic saturated;
    logic [TermHighW-1:0] high;
    logic [1:0] carry;
    logic [SplitW-1:0] low;
  } term_t;

  // Upper half of a picked term, with the parent metric's upper half for the I axis
  typedef struct packed {
    logic saturated;
    logic [TermHighW:0] value;
  } high_t;

  logic [Latency-1:0] valid_q;

  // Survivor fields in step with the pipeline
  dh_mod_e [BOX_DELAY+1:0] mod_q;
  logic [BOX_DELAY-1:0][NumAxes-1:0][LEVEL_W-1:0] level_q;
  logic [BOX_DELAY-1:0] survivor_valid_q;
  logic [WeightDepth-1:0][WT_W-1:0] weight_q;
  logic [MetricDepth-1:0][MET_W-1:0] metric_q;

  // Early part
  level_t [NumAxes-1:0] level_d;
  distance_t [NumAxes-1:0] distance_d;
  logic [DistanceDepth-1:0][NumAxes-1:0][DistanceW-1:0] distance_q;
  square_t [NumAxes-1:0] square_q;
  magnitude_t [NumAxes-1:0] magnitude_q;
  logic [SignDepth-1:0][NumAxes-1:0] negative_q;
  logic [NumAxes-1:0][NumParts-1:0][SquareLowW-1:0] square_low_q;
  logic [NumAxes-1:0][NumParts-1:0][SquareHighW-1:0] square_high_q;
  logic [NumAxes-1:0][NumParts-1:0][MagnitudeLowW-1:0] magnitude_low_q;
  logic [NumAxes-1:0][NumParts-1:0][MagnitudeHighW-1:0] magnitude_high_q;
  square_product_t [NumAxes-1:0][NumParts-1:0] square_product_q;
  magnitude_product_t [NumAxes-1:0][NumParts-1:0] magnitude_product_q;
  logic [NumAxes-1:0][NumLevels-1:0][UpperKeepW-1:0] upper_d, upper_q;
  logic [NumAxes-1:0][NumLevels-1:0] upper_over_d, upper_over_q;
  logic [NumAxes-1:0][NumLevels-1:0][LevelProductW-1:0] middle_d, middle_q;
  logic [NumAxes-1:0][NumLevels-1:0][LowerKeepW-1:0] lower_d, lower_q;
  term_t [NumAxes-1:0][NumLevels-1:0] term_d, term_q;

  // Late part
  logic [1:0][NumAxes-1:0][LEVEL_W-1:0] box_lo_q;
  logic [1:0][NumAxes-1:0][WIDTH_W-1:0] box_width_q;
  logic [1:0] box_survivor_q;
  term_t [NumAxes-1:0][SideLevels-1:0] pick_d, pick_q;
  logic [N_CHILD-1:0][LowSumW-1:0] low_sum_d, low_sum_q;
  high_t [NumAxes-1:0][SideLevels-1:0] high_d, high_q;
  logic [N_CHILD-1:0] child_valid_d, child_valid_q;
  logic [N_CHILD-1:0][MET_W-1:0] metric_d, metric_out_q;
  logic [NumAxes-1:0][SideLevels-1:0][SYM_W-1:0] side_sym_d, side_sym_q;

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Slice, and take the distance to the sliced level k0 of the estimate clamped to +-(M + 1) 256.
  // Inside +-256 M the distance is e mod 512 - 256. Within a level spacing beyond the outer levels k0
  // sits on an outer level, so the distance is e mod 512 + 256 above and e mod 512 - 768 below, and
  // the clamp holds it at +-512 further out. The compares thus work side by side on e.
  function automatic slice_t slice_axis(input logic signed [E_W-1:0] e, input dh_mod_e modulation);
    slice_t slice;
    count_t levels;
    coarse_t half;
    coarse_t coarse;
    logic signed [E_W-1:0] border;
    distance_t low;
    levels = axis_levels(modulation);
    half = coarse_t'(levels) >>> 1;
    coarse = coarse_t'(e >>> LevelShift);
    border = E_W'(levels) << GridShift;
    low = distance_t'(e[LevelShift-1:0]);
    if (e > border + E_W'(1 << GridShift)) begin
      slice.distance = distance_t'(2 << GridShift);
    end else if (e >= border) begin
      slice.distance = low + distance_t'(1 << GridShift);
    end else if (e >= -border) begin
      slice.distance = low - distance_t'(1 << GridShift);
    end else if (e >= -border - E_W'(1 << GridShift)) begin
      slice.distance = low - distance_t'(3 << GridShift);
    end else begin
      slice.distance = -distance_t'(2 << GridShift);
    end
    if (e < -border) begin
      slice.level = '0;
    end else if (e >= border) begin
      slice.level = level_t'(levels - count_t'(1));
    end else begin
      slice.level = level_t'(coarse + half);
    end
    return slice;
  endfunction

  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      slice_t slice;
      slice = slice_axis(axis == 0 ? e_i.re : e_i.im, modulation_i);
      level_d[axis] = slice.level;
      distance_d[axis] = slice.distance;
    end
  end

  // Survivor delay
  always_ff @(posedge clk_i) begin
    mod_q[0]            <= modulation_i;
    level_q[0]          <= level_d;
    survivor_valid_q[0] <= survivor_valid_i;
    weight_q[0]         <= weight_i;
    metric_q[0]         <= metric_i;
    distance_q[0]       <= distance_d;
    for (int stage = 1; stage < BOX_DELAY + 2; stage++) begin
      mod_q[stage] <= mod_q[stage-1];
    end
    for (int stage = 1; stage < BOX_DELAY; stage++) begin
      level_q[stage]          <= level_q[stage-1];
      survivor_valid_q[stage] <= survivor_valid_q[stage-1];
    end
    for (int stage = 1; stage < WeightDepth; stage++) begin
      weight_q[stage] <= weight_q[stage-1];
    end
    for (int stage = 1; stage < MetricDepth; stage++) begin
      metric_q[stage] <= metric_q[stage-1];
    end
    for (int stage = 1; stage < DistanceDepth; stage++) begin
      distance_q[stage] <= distance_q[stage-1];
    end
  end

  // S = rnd(d^2, 10), and d as sign and magnitude
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      distance_t distance;
      logic [2*DistanceW-1:0] power;
      distance = distance_q[DistanceDepth-1][axis];
      power = (2 * DistanceW)'(distance * distance) + (2 * DistanceW)'(1 << (SquareShift - 1));
      square_q[axis] <= SquareW'(power >> SquareShift);
      magnitude_q[axis] <= magnitude_t'(distance < 0 ? -distance : distance);
      negative_q[0][axis] <= distance < 0;
    end
    for (int stage = 1; stage < SignDepth; stage++) begin
      negative_q[stage] <= negative_q[stage-1];
    end
  end

  // Short product as a sum of rows, one shifted copy of the weight byte for each set bit of the factor
  function automatic logic [RowProductW-1:0] row_product(input part_t weight,
                                                         input logic [RowCount-1:0] factor);
    logic [RowProductW-1:0] sum;
    sum = '0;
    for (int row = 0; row < RowCount; row++) begin
      sum = sum + (RowProductW'(weight & {PartW{factor[row]}}) << row);
    end
    return sum;
  endfunction

  // w_t S and w_t |d| for each weight byte, as a low and a high partial product summed in the next
  // stage. S reaches 256 and |d| reaches 512 only as a lone top bit, so that bit selects a shifted copy
  // of the weight in place of the rows of the high partial product.
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int part = 0; part < NumParts; part++) begin
        part_t weight_part;
        weight_part = weight_q[WeightDepth-3][part*PartW+:PartW];
        square_low_q[axis][part] <= SquareLowW'(row_product(
            weight_part, RowCount'(square_q[axis][SquareSplit-1:0])
        ));
        square_high_q[axis][part] <= SquareHighW'(row_product(
            weight_part, RowCount'(square_q[axis][SquareW-2:SquareSplit])
        ));
        if (square_q[axis][SquareW-1]) begin
          square_high_q[axis][part] <= SquareHighW'(weight_part) << (SquareW - 1 - SquareSplit);
        end
        magnitude_low_q[axis][part] <= MagnitudeLowW'(row_product(
            weight_part, RowCount'(magnitude_q[axis][MagnitudeSplit-1:0])
        ));
        magnitude_high_q[axis][part] <= MagnitudeHighW'(row_product(
            weight_part, RowCount'(magnitude_q[axis][MagnitudeW-2:MagnitudeSplit])
        ));
        if (magnitude_q[axis][MagnitudeW-1]) begin
          magnitude_high_q[axis][part] <=
              MagnitudeHighW'(weight_part) << (MagnitudeW - 1 - MagnitudeSplit);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int part = 0; part < NumParts; part++) begin
        square_product_q[axis][part] <= square_product_t'(square_low_q[axis][part]) +
            (square_product_t'(square_high_q[axis][part]) << SquareSplit);
        magnitude_product_q[axis][part] <= magnitude_product_t'(magnitude_low_q[axis][part]) +
            (magnitude_product_t'(magnitude_high_q[axis][part]) << MagnitudeSplit);
      end
    end
  end

  // The level s steps from k0 away from the estimate has w_t T = w_t S + 256 s^2 w_t + s w_t |d|, and
  // the level s steps towards it the same with - s w_t |d|. Entry idx is 2 - idx steps away or idx - 2
  // steps towards, so it holds level k0 - 2 + idx for d >= 0 and k0 + 2 - idx for d < 0, and the sign
  // of d waits for the pick. The true values lie in [0, 2^20), so the sums wrap to them. The low byte
  // carries the rounding bias of rnd(w T, 8).
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int idx = 0; idx < NumLevels; idx++) begin
        level_product_t [NumParts-1:0] product;
        for (int part = 0; part < NumParts; part++) begin
          product[part] = level_product_t'(square_product_q[axis][part]);
          if (idx != int'(CenterLevel)) begin
            int unsigned magnitude;
            level_product_t slope;
            level_product_t curve;
            magnitude = idx > int'(CenterLevel) ? idx - CenterLevel : CenterLevel - idx;
            slope = level_product_t'(magnitude_product_q[axis][part]) << (magnitude - 1);
            curve = level_product_t'(weight_q[WeightDepth-1][part*PartW+:PartW]) <<
                (GridShift + 2 * (magnitude - 1));
            if (idx < int'(CenterLevel)) begin
              product[part] = product[part] + curve + slope;
            end else begin
              product[part] = product[part] + curve - slope;
            end
          end
        end
        product[0] = product[0] + level_product_t'(1 << (RoundShift - 1));
        upper_d[axis][idx] = product[2][UpperKeepW-1:0];
        upper_over_d[axis][idx] = ((LevelProductW + 1)'(product[2]) >> UpperKeepW) != '0;
        middle_d[axis][idx] = product[1];
        lower_d[axis][idx] = product[0][LevelProductW-1:RoundShift];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    upper_q      <= upper_d;
    upper_over_q <= upper_over_d;
    middle_q     <= middle_d;
    lower_q      <= lower_d;
  end

  // Axis terms rnd(w T, 8) as a lower half with its carry and an upper half, the I term's lower half with
  // the parent metric's
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int idx = 0; idx < NumLevels; idx++) begin
        logic [TermSumW-1:0] upper;
        logic [TermSumW-1:0] middle;
        logic [TermSumW-1:0] lower;
        logic [  SplitW+1:0] low;
        upper = TermSumW'(upper_q[axis][idx]) << PartW;
        middle = TermSumW'(middle_q[axis][idx]);
        lower = TermSumW'(lower_q[axis][idx]);
        low = (SplitW + 2)'(upper[SplitW-1:0]) + (SplitW + 2)'(middle[SplitW-1:0]) +
            (SplitW + 2)'(lower[SplitW-1:0]);
        if (axis == 0) begin
          low = low + (SplitW + 2)'(metric_q[MetricLowStage][SplitW-1:0]);
        end
        term_d[axis][idx].saturated = upper_over_q[axis][idx];
        term_d[axis][idx].high = TermHighW'(upper >> SplitW) + TermHighW'(middle >> SplitW) +
            TermHighW'(lower >> SplitW);
        term_d[axis][idx].carry = low[SplitW+1:SplitW];
        term_d[axis][idx].low = low[SplitW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_q <= term_d;
  end

  // Pick the terms of the box levels; a position past the five levels is never a valid child
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      level_t offset;
      offset = box_lo_i[axis] - level_q[BOX_DELAY-1][axis] + level_t'(CenterLevel);
      for (int pos = 0; pos < SideLevels; pos++) begin
        pick_d[axis][pos] = '0;
        for (int level = pos; level < NumLevels; level++) begin
          if (offset == level_t'(level - pos)) begin
            pick_d[axis][pos] =
                term_q[axis][negative_q[SignDepth-1][axis] ? NumLevels - 1 - level : level];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q         <= pick_d;
    box_lo_q       <= {box_lo_q[0], box_lo_i};
    box_width_q    <= {box_width_q[0], box_width_i};
    box_survivor_q <= {box_survivor_q[0], survivor_valid_q[BOX_DELAY-1]};
  end

  // Lower halves of each child's sum, and the terms' carries above them
  always_comb begin
    for (int qo = 0; qo < SideLevels; qo++) begin
      for (int io = 0; io < SideLevels; io++) begin
        low_sum_d[SideLevels*qo+io] = LowSumW'(pick_q[0][io].low) + LowSumW'(pick_q[1][qo].low) +
            (LowSumW'(pick_q[0][io].carry) << SplitW) + (LowSumW'(pick_q[1][qo].carry) << SplitW);
      end
    end
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int pos = 0; pos < SideLevels; pos++) begin
        high_d[axis][pos].saturated = pick_q[axis][pos].saturated;
        high_d[axis][pos].value = (TermHighW + 1)'(pick_q[axis][pos].high);
        if (axis == 0) begin
          high_d[axis][pos].value = high_d[axis][pos].value +
              (TermHighW + 1)'(metric_q[MetricDepth-1][MET_W-1:SplitW]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    low_sum_q <= low_sum_d;
    high_q    <= high_d;
  end

  // Grid value 2k - (M - 1) of level k
  function automatic logic [SYM_W-1:0] grid_value(input count_t level, input dh_mod_e modulation);
    return SYM_W'({level, 1'b0} - axis_levels(modulation) + count_t'(1));
  endfunction

  // metric = min(MET_MAX, parent metric + I term + Q term), zero for an invalid child
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int pos = 0; pos < SideLevels; pos++) begin
        side_sym_d[axis][pos] =
            grid_value(count_t'(box_lo_q[1][axis]) + count_t'(pos), mod_q[BOX_DELAY+1]);
      end
    end

    for (int qo = 0; qo < SideLevels; qo++) begin
      for (int io = 0; io < SideLevels; io++) begin
        int unsigned slot;
        logic [HighSumW-1:0] high_sum;
        slot = SideLevels * qo + io;
        high_sum = HighSumW'(high_q[0][io].value) + HighSumW'(high_q[1][qo].value) +
            HighSumW'(low_sum_q[slot][LowSumW-1:SplitW]);
        child_valid_d[slot] = box_survivor_q[1] &&
            io < int'(box_width_q[1][0]) && qo < int'(box_width_q[1][1]);
        if (!child_valid_d[slot]) begin
          metric_d[slot] = '0;
        end else if (high_q[0][io].saturated || high_q[1][qo].saturated ||
                     (|high_sum[HighSumW-1:MET_W-SplitW])) begin
          metric_d[slot] = MET_MAX;
        end else begin
          metric_d[slot] = {high_sum[MET_W-SplitW-1:0], low_sum_q[slot][SplitW-1:0]};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    metric_out_q  <= metric_d;
    child_valid_q <= child_valid_d;
    side_sym_q    <= side_sym_d;
  end

  // Symbols of the box sides, zero for an invalid child
  always_comb begin
    for (int slot = 0; slot < N_CHILD; slot++) begin
      sym_o[slot] = '0;
      if (child_valid_q[slot]) begin
        sym_o[slot].re = side_sym_q[0][slot%SideLevels];
        sym_o[slot].im = side_sym_q[1][slot/SideLevels];
      end
    end
  end

  assign valid_o       = valid_q[Latency-1];
  assign child_valid_o = child_valid_q;
  assign metric_o      = metric_out_q;

  // The box arrives in step with the survivor and within the five levels around k0
  `DH_ASSERT(BoxInStep_A, box_valid_i == valid_q[BOX_DELAY-1])
  for (genvar axis = 0; axis < NumAxes; axis++) begin : gen_check
    `DH_ASSERT(BoxInLevels_A,
               box_valid_i |->
               count_t'(box_lo_i[axis]) + count_t'(CenterLevel) >=
               count_t'(level_q[BOX_DELAY-1][axis]) &&
               count_t'(box_lo_i[axis]) + count_t'(box_width_i[axis]) <=
               count_t'(level_q[BOX_DELAY-1][axis]) + count_t'(NumLevels - CenterLevel))
    // The products take the top bit of S and |d| as a lone bit
    `DH_ASSERT(SquareInRange_A,
               valid_q[DistanceDepth] |-> square_q[axis] <= square_t'(1 << (SquareW - 1)))
    `DH_ASSERT(MagnitudeInRange_A,
               valid_q[DistanceDepth] |-> magnitude_q[axis] <= magnitude_t'(1 << (MagnitudeW - 1)))
  end
  `DH_ASSERT(DelayLongEnough_A, BOX_DELAY >= 6)
  `DH_ASSERT_KNOWN(ChildrenKnown_A, valid_o ? {child_valid_o, metric_o, sym_o} : '0)

endmodule
