// Partial Euclidean distances and metrics of the 16 children of one survivor
//
// Every box level lies within two levels of the sliced level k0, so we weight the squares of those five
// levels on each axis while the cluster selector runs. With d the clamped distance to k0 and S = rnd(d^2, 10),
// level k0 + s has the rounded square S - s d + 256 s^2, so one square and two products per weight half
// serve all five levels. Once the box arrives we pick its levels, and each child's metric is one
// saturating add of an I term, which already holds the parent metric, and a Q term.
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
  localparam int unsigned NumHalves = 2;
  localparam int unsigned SideLevels = 4;
  localparam int unsigned NumLevels = 5;
  localparam int unsigned CenterLevel = 2;
  localparam int unsigned LevelShift = 9;
  localparam int unsigned GridShift = 8;

  // Stages of the early part: clamped distance, its square, products, level products, axis terms
  localparam int unsigned DistanceDepth = BOX_DELAY - 2;
  localparam int unsigned WeightDepth = BOX_DELAY - 1;

  // The clamped estimate holds +-(16 + 1) 256, and its distance to k0 is at most 512
  localparam int unsigned ClampW = 14;
  localparam int unsigned DistanceW = 11;
  localparam int unsigned SquareShift = 10;
  localparam int unsigned SquareW = 9;
  localparam int unsigned OffsetW = 2;
  localparam int unsigned CountW = LEVEL_W + 1;

  // Weight halves and their products; a level product w_h rnd(dist^2, 10) stays below 4095 2304
  localparam int unsigned HalfW = WT_W / 2;
  localparam int unsigned SquareProductW = HalfW + SquareW - 1;
  localparam int unsigned DistanceProductW = HalfW + DistanceW;
  localparam int unsigned LevelProductW = 24;
  localparam int unsigned RoundShift = 8;
  localparam int unsigned UpperShift = HalfW - RoundShift;
  localparam int unsigned UpperKeepW = MET_W - UpperShift;
  localparam int unsigned LowerKeepW = LevelProductW - RoundShift;
  localparam int unsigned TermSumW = MET_W + 2;
  localparam int unsigned MetricSumW = MET_W + 1;

  typedef logic signed [ClampW-1:0] clamp_t;
  typedef logic signed [DistanceW-1:0] distance_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [SquareProductW-1:0] square_product_t;
  typedef logic signed [DistanceProductW-1:0] distance_product_t;
  typedef logic [LevelProductW-1:0] level_product_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [ClampW-LevelShift:0] coarse_t;
  typedef logic signed [ClampW-GridShift:0] grid_t;

  typedef struct packed {
    level_t level;
    distance_t distance;
  } slice_t;

  // Weighted square of one level on one axis: saturated, or the value below 2^20
  typedef struct packed {
    logic saturated;
    logic [MET_W-1:0] value;
  } term_t;

  logic [Latency-1:0] valid_q;

  // Survivor fields in step with the pipeline
  dh_mod_e [BOX_DELAY+1:0] mod_q;
  logic [BOX_DELAY-1:0][NumAxes-1:0][LEVEL_W-1:0] level_q;
  logic [BOX_DELAY-1:0] survivor_valid_q;
  logic [WeightDepth-1:0][WT_W-1:0] weight_q;
  logic [BOX_DELAY-1:0][MET_W-1:0] metric_q;

  // Early part
  level_t [NumAxes-1:0] level_d;
  distance_t [NumAxes-1:0] distance_d;
  logic [DistanceDepth-1:0][NumAxes-1:0][DistanceW-1:0] distance_q;
  square_t [NumAxes-1:0] square_q;
  square_product_t [NumAxes-1:0][NumHalves-1:0] square_product_q;
  distance_product_t [NumAxes-1:0][NumHalves-1:0] distance_product_q;
  logic [NumAxes-1:0][NumLevels-1:0][UpperKeepW-1:0] upper_d, upper_q;
  logic [NumAxes-1:0][NumLevels-1:0] upper_over_d, upper_over_q;
  logic [NumAxes-1:0][NumLevels-1:0][LowerKeepW-1:0] lower_d, lower_q;
  term_t [NumAxes-1:0][NumLevels-1:0] term_d, term_q;

  // Late part
  offset_t [NumAxes-1:0] offset_d, offset_q;
  logic [1:0][NumAxes-1:0][LEVEL_W-1:0] box_lo_q;
  logic [1:0][NumAxes-1:0][WIDTH_W-1:0] box_width_q;
  logic [1:0] box_survivor_q;
  term_t [NumAxes-1:0][SideLevels-1:0] pick_d, pick_q;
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

  // Clamp to +-(M + 1) 256, slice, and take the distance to the sliced level k0
  function automatic slice_t slice_axis(input logic signed [E_W-1:0] e, input dh_mod_e modulation);
    slice_t slice;
    count_t levels;
    logic signed [E_W-1:0] limit;
    clamp_t clamped;
    coarse_t coarse;
    coarse_t half;
    grid_t grid;
    levels = axis_levels(modulation);
    limit = (E_W'(levels) + E_W'(1)) << GridShift;
    if (e > limit) begin
      clamped = clamp_t'(limit);
    end else if (e < -limit) begin
      clamped = clamp_t'(-limit);
    end else begin
      clamped = clamp_t'(e);
    end
    half   = coarse_t'(levels) >>> 1;
    coarse = coarse_t'(clamped >>> LevelShift) + half;
    if (coarse < 0) begin
      slice.level = '0;
    end else if (coarse >= coarse_t'(levels)) begin
      slice.level = level_t'(levels - count_t'(1));
    end else begin
      slice.level = level_t'(coarse);
    end
    grid = grid_t'({slice.level, 1'b0}) - grid_t'(levels) + grid_t'(1);
    slice.distance = distance_t'(clamped - (clamp_t'(grid) <<< GridShift));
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
    mod_q            <= {mod_q[BOX_DELAY:0], modulation_i};
    level_q          <= {level_q[BOX_DELAY-2:0], level_d};
    survivor_valid_q <= {survivor_valid_q[BOX_DELAY-2:0], survivor_valid_i};
    weight_q         <= {weight_q[WeightDepth-2:0], weight_i};
    metric_q         <= {metric_q[BOX_DELAY-2:0], metric_i};
    distance_q       <= {distance_q[DistanceDepth-2:0], distance_d};
  end

  // S = rnd(d^2, 10), then w_h S and w_h d for each weight half
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      distance_t distance;
      logic [2*DistanceW-1:0] power;
      distance = distance_q[DistanceDepth-2][axis];
      power = (2 * DistanceW)'(distance * distance) + (2 * DistanceW)'(1 << (SquareShift - 1));
      square_q[axis] <= SquareW'(power >> SquareShift);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int half = 0; half < NumHalves; half++) begin
        half_t weight_half;
        weight_half = weight_q[WeightDepth-2][half*HalfW+:HalfW];
        square_product_q[axis][half] <= square_product_t'(weight_half * square_q[axis]);
        distance_product_q[axis][half] <= distance_product_t'(
            $signed({1'b0, weight_half}) * $signed(distance_q[DistanceDepth-1][axis]));
      end
    end
  end

  // w_h T(k0 + s) = w_h S - s w_h d + 256 s^2 w_h. The true value lies in [0, 2^24), so the sum
  // wraps to it. The low half carries the rounding bias of rnd(w T, 8).
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int idx = 0; idx < NumLevels; idx++) begin
        level_product_t [NumHalves-1:0] product;
        for (int half = 0; half < NumHalves; half++) begin
          product[half] = level_product_t'(square_product_q[axis][half]);
          if (idx != int'(CenterLevel)) begin
            int unsigned magnitude;
            level_product_t slope;
            level_product_t curve;
            magnitude = idx > int'(CenterLevel) ? idx - CenterLevel : CenterLevel - idx;
            slope = level_product_t'(distance_product_q[axis][half]) << (magnitude - 1);
            curve = level_product_t'(weight_q[WeightDepth-1][half*HalfW+:HalfW]) <<
                (GridShift + 2 * (magnitude - 1));
            if (idx > int'(CenterLevel)) begin
              product[half] = product[half] - slope + curve;
            end else begin
              product[half] = product[half] + slope + curve;
            end
          end
        end
        product[0] = product[0] + level_product_t'(1 << (RoundShift - 1));
        upper_d[axis][idx] = product[1][UpperKeepW-1:0];
        upper_over_d[axis][idx] = |product[1][LevelProductW-1:UpperKeepW];
        lower_d[axis][idx] = product[0][LevelProductW-1:RoundShift];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    upper_q      <= upper_d;
    upper_over_q <= upper_over_d;
    lower_q      <= lower_d;
  end

  // Axis terms rnd(w T, 8), the I term with the parent metric added
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int idx = 0; idx < NumLevels; idx++) begin
        logic [TermSumW-1:0] sum;
        sum = (TermSumW'(upper_q[axis][idx]) << UpperShift) + TermSumW'(lower_q[axis][idx]);
        if (axis == 0) begin
          sum = sum + TermSumW'(metric_q[BOX_DELAY-1]);
        end
        term_d[axis][idx].saturated = upper_over_q[axis][idx] || (|sum[TermSumW-1:MET_W]);
        term_d[axis][idx].value = sum[MET_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_q <= term_d;
  end

  // Box position among the five levels, k0 - 2 .. k0 + 2
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      offset_d[axis] = offset_t'(box_lo_i[axis] - level_q[BOX_DELAY-1][axis] + level_t'(CenterLevel));
    end
  end

  always_ff @(posedge clk_i) begin
    offset_q       <= offset_d;
    box_lo_q       <= {box_lo_q[0], box_lo_i};
    box_width_q    <= {box_width_q[0], box_width_i};
    box_survivor_q <= {box_survivor_q[0], survivor_valid_q[BOX_DELAY-1]};
  end

  // Pick the terms of the box levels; a position past the five levels is never a valid child
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int pos = 0; pos < SideLevels; pos++) begin
        pick_d[axis][pos] = '0;
        for (int idx = pos; idx < NumLevels; idx++) begin
          if (int'(offset_q[axis]) + pos == idx) begin
            pick_d[axis][pos] = term_q[axis][idx];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q <= pick_d;
  end

  // Grid value 2k - (M - 1) of level k
  function automatic logic [SYM_W-1:0] grid_value(input count_t level, input dh_mod_e modulation);
    return SYM_W'({level, 1'b0} - axis_levels(modulation) + count_t'(1));
  endfunction

  // metric = min(MET_MAX, I term + Q term), zero for an invalid child
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int pos = 0; pos < SideLevels; pos++) begin
        side_sym_d[axis][pos] = grid_value(count_t'(box_lo_q[1][axis]) + count_t'(pos), mod_q[BOX_DELAY+1]);
      end
    end

    for (int qo = 0; qo < SideLevels; qo++) begin
      for (int io = 0; io < SideLevels; io++) begin
        int unsigned slot;
        logic [MetricSumW-1:0] sum;
        slot = SideLevels * qo + io;
        sum = MetricSumW'(pick_q[0][io].value) + MetricSumW'(pick_q[1][qo].value);
        child_valid_d[slot] = box_survivor_q[1] &&
            io < int'(box_width_q[1][0]) && qo < int'(box_width_q[1][1]);
        if (!child_valid_d[slot]) begin
          metric_d[slot] = '0;
        end else if (pick_q[0][io].saturated || pick_q[1][qo].saturated || sum[MET_W]) begin
          metric_d[slot] = MET_MAX;
        end else begin
          metric_d[slot] = sum[MET_W-1:0];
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
  end
  `DH_ASSERT(DelayLongEnough_A, BOX_DELAY >= 4)
  `DH_ASSERT_KNOWN(ChildrenKnown_A, valid_o ? {child_valid_o, metric_o, sym_o} : '0)

endmodule
