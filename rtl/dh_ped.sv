// Partial Euclidean distances and metrics of the 16 children of one survivor
//
// The box from the cluster selector arrives BOX_DELAY cycles after the estimate. Every box level lies
// within two levels of the sliced level k0, so we compute the distances and squares of those five levels
// per axis while the selector runs (each square in two stages of 8-bit halves), and only pick and add
// them once the box is known. Each child then
// takes one sum of squares, a 24x22 multiply split over two stages, and a saturating add.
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
  localparam int unsigned SideLevels = 4;
  localparam int unsigned NumLevels = 5;
  localparam int unsigned LevelShift = 9;
  localparam int unsigned HalfShift = 8;

  // Stages of the early part: estimate delay, distances, partial squares, squares
  localparam int unsigned EstimateDepth = BOX_DELAY - 3;

  localparam int unsigned BaseW = LEVEL_W + 2;
  localparam int unsigned GridW = BaseW + 2;
  localparam int unsigned DiffW = 16;
  localparam int unsigned SquareW = 2 * DiffW - 1;
  localparam int unsigned HalfW = DiffW / 2;
  localparam int unsigned SumW = SquareW + 1;
  localparam int unsigned DistShift = 10;
  localparam int unsigned ScaledW = SumW - DistShift;
  localparam int unsigned SplitW = ScaledW / 2;
  localparam int unsigned PartW = WT_W + SplitW;
  localparam int unsigned MetShift = 8;
  localparam int unsigned MetKeepW = MET_W + MetShift;
  localparam int unsigned MetSumW = MetKeepW + 2;
  localparam int unsigned UpperKeepW = MetKeepW - SplitW;

  typedef logic signed [BaseW-1:0] base_t;
  typedef logic signed [GridW-1:0] grid_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic signed [HalfW-1:0] high_half_t;
  typedef logic signed [HalfW:0] low_half_t;
  typedef logic signed [2*HalfW-1:0] high_square_t;
  typedef logic signed [2*HalfW:0] cross_t;
  typedef logic [2*HalfW-1:0] low_square_t;
  typedef logic [ScaledW-1:0] scaled_t;
  typedef logic [PartW-1:0] part_t;
  typedef logic [LEVEL_W:0] count_t;

  logic [Latency-1:0] valid_q;

  // Early part
  base_t [NumAxes-1:0] base_d;
  dh_cplx_e_t [EstimateDepth-1:0] e_q;
  logic [BOX_DELAY-1:0][NumAxes-1:0][BaseW-1:0] base_q;
  dh_mod_e [BOX_DELAY-1:0] mod_q;
  logic [BOX_DELAY-1:0] survivor_valid_q;
  logic [BOX_DELAY:0][WT_W-1:0] weight_q;
  logic [BOX_DELAY+1:0][MET_W-1:0] metric_q;
  diff_t [NumAxes-1:0][NumLevels-1:0] diff_d, diff_q;
  high_square_t [NumAxes-1:0][NumLevels-1:0] high_square_q;
  cross_t [NumAxes-1:0][NumLevels-1:0] cross_q;
  low_square_t [NumAxes-1:0][NumLevels-1:0] low_square_q;
  high_half_t [NumAxes-1:0][NumLevels-1:0] high_half;
  low_half_t [NumAxes-1:0][NumLevels-1:0] low_half;
  square_t [NumAxes-1:0][NumLevels-1:0] square_q;

  // Late part, one entry per child
  scaled_t [N_CHILD-1:0] scaled_d, scaled_q;
  logic [N_CHILD-1:0] child_valid_d, child_valid_q1, child_valid_q2, child_valid_q3;
  dh_sym_t [N_CHILD-1:0] sym_d, sym_q1, sym_q2, sym_q3;
  part_t [N_CHILD-1:0] upper_part_q, lower_part_q;
  logic [N_CHILD-1:0][MET_W-1:0] metric_d, metric_q3;

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Lowest of the five candidate levels, k0 - 2, with k0 the sliced level of the selector
  function automatic base_t level_base(input logic signed [E_W-1:0] e, input dh_mod_e modulation);
    count_t levels;
    logic signed [E_W-1:0] half;
    logic signed [E_W-1:0] coarse;
    base_t k0;
    levels = axis_levels(modulation);
    half   = E_W'(levels >> 1);
    coarse = e >>> LevelShift;
    if (coarse < -half) begin
      k0 = '0;
    end else if (coarse >= half) begin
      k0 = base_t'(levels) - base_t'(1);
    end else begin
      k0 = base_t'(coarse + half);
    end
    return k0 - base_t'(2);
  endfunction

  assign base_d[0] = level_base(e_i.re, modulation_i);
  assign base_d[1] = level_base(e_i.im, modulation_i);

  // Survivor and estimate delay
  always_ff @(posedge clk_i) begin
    e_q              <= {e_q[EstimateDepth-2:0], e_i};
    base_q           <= {base_q[BOX_DELAY-2:0], base_d};
    mod_q            <= {mod_q[BOX_DELAY-2:0], modulation_i};
    survivor_valid_q <= {survivor_valid_q[BOX_DELAY-2:0], survivor_valid_i};
    weight_q         <= {weight_q[BOX_DELAY-1:0], weight_i};
    metric_q         <= {metric_q[BOX_DELAY:0], metric_i};
  end

  // Grid value 2k - (M - 1) of level k
  function automatic grid_t grid_value(input base_t level, input dh_mod_e modulation);
    return (grid_t'(level) <<< 1) - grid_t'(axis_levels(modulation)) + grid_t'(1);
  endfunction

  // Saturated distance to each candidate level
  function automatic diff_t level_diff(input logic signed [E_W-1:0] e, input grid_t value);
    logic signed [E_W-HalfShift:0] coarse;
    coarse = (E_W - HalfShift + 1)'(e >>> HalfShift) - (E_W - HalfShift + 1)'(value);
    if (coarse > (E_W - HalfShift + 1)'(127)) begin
      return {1'b0, {(DiffW - 1) {1'b1}}};
    end else if (coarse < -(E_W - HalfShift + 1)'(128)) begin
      return {1'b1, {(DiffW - 1) {1'b0}}};
    end
    return {coarse[DiffW-HalfShift-1:0], e[HalfShift-1:0]};
  endfunction

  always_comb begin
    for (int idx = 0; idx < NumLevels; idx++) begin
      diff_d[0][idx] = level_diff(
        e_q[EstimateDepth-1].re,
        grid_value(
          base_t'(base_q[EstimateDepth-1][0]) + base_t'(idx), mod_q[EstimateDepth-1])
      );
      diff_d[1][idx] = level_diff(
        e_q[EstimateDepth-1].im,
        grid_value(
          base_t'(base_q[EstimateDepth-1][1]) + base_t'(idx), mod_q[EstimateDepth-1])
      );
    end
  end

  // d^2 = high^2 2^16 + 2 high low 2^8 + low^2, with the signed high and unsigned low byte of d
  always_comb begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int idx = 0; idx < NumLevels; idx++) begin
        high_half[axis][idx] = diff_q[axis][idx][DiffW-1:HalfW];
        low_half[axis][idx]  = {1'b0, diff_q[axis][idx][HalfW-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q <= diff_d;
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int idx = 0; idx < NumLevels; idx++) begin
        high_square_q[axis][idx] <= high_square_t'(high_half[axis][idx] * high_half[axis][idx]);
        cross_q[axis][idx] <= cross_t'(high_half[axis][idx] * low_half[axis][idx]);
        low_square_q[axis][idx]  <= low_square_t'(diff_q[axis][idx][HalfW-1:0] *
                                                  diff_q[axis][idx][HalfW-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NumAxes; axis++) begin
      for (int idx = 0; idx < NumLevels; idx++) begin
        square_q[axis][idx] <= square_t'((SumW'(high_square_q[axis][idx]) <<< DiffW) +
                                         (SumW'(cross_q[axis][idx]) <<< (HalfW + 1)) +
                                         SumW'(low_square_q[axis][idx]));
      end
    end
  end

  // Pick the squares of the box levels and form rnd(dist, 10)
  always_comb begin
    square_t [NumAxes-1:0][SideLevels-1:0] picked;
    for (int axis = 0; axis < NumAxes; axis++) begin
      base_t offset;
      offset = base_t'({1'b0, box_lo_i[axis]}) - base_t'(base_q[BOX_DELAY-1][axis]);
      for (int pos = 0; pos < SideLevels; pos++) begin
        base_t index;
        index = offset + base_t'(pos);
        picked[axis][pos] = '0;
        for (int idx = 0; idx < NumLevels; idx++) begin
          if (index == base_t'(idx)) begin
            picked[axis][pos] = square_q[axis][idx];
          end
        end
      end
    end

    for (int qo = 0; qo < SideLevels; qo++) begin
      for (int io = 0; io < SideLevels; io++) begin
        int unsigned slot;
        slot = SideLevels * qo + io;
        scaled_d[slot] = scaled_t'((SumW'(picked[0][io]) + SumW'(picked[1][qo]) +
                                    SumW'(1 << (DistShift - 1))) >> DistShift);
        child_valid_d[slot] = survivor_valid_q[BOX_DELAY-1] &&
            io < int'(box_width_i[0]) && qo < int'(box_width_i[1]);
        sym_d[slot] = '0;
        if (child_valid_d[slot]) begin
          sym_d[slot].re =
              SYM_W'(grid_value(base_t'({1'b0, box_lo_i[0]}) + base_t'(io), mod_q[BOX_DELAY-1]));
          sym_d[slot].im =
              SYM_W'(grid_value(base_t'({1'b0, box_lo_i[1]}) + base_t'(qo), mod_q[BOX_DELAY-1]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scaled_q       <= scaled_d;
    child_valid_q1 <= child_valid_d;
    sym_q1         <= sym_d;
  end

  // Weight product, split on the scaled distance
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < N_CHILD; slot++) begin
      upper_part_q[slot] <= part_t'(weight_q[BOX_DELAY]) *
          part_t'(scaled_q[slot][ScaledW-1:SplitW]);
      lower_part_q[slot] <= part_t'(weight_q[BOX_DELAY]) * part_t'(scaled_q[slot][SplitW-1:0]);
    end
    child_valid_q2 <= child_valid_q1;
    sym_q2         <= sym_q1;
  end

  // metric = min(MET_MAX, (parent 2^8 + product + 2^7) >> 8), saturating once the sum reaches 2^28
  always_comb begin
    for (int slot = 0; slot < N_CHILD; slot++) begin
      logic [MetSumW-1:0] sum;
      logic [MetSumW-MetShift-1:0] total;
      logic overflow;
      sum = (MetSumW'(metric_q[BOX_DELAY+1]) << MetShift) +
          (MetSumW'(upper_part_q[slot][UpperKeepW-1:0]) << SplitW) +
          MetSumW'(lower_part_q[slot][MetKeepW-1:0]) + MetSumW'(1 << (MetShift - 1));
      total = (MetSumW - MetShift)'(sum >> MetShift);
      overflow = (|upper_part_q[slot][PartW-1:UpperKeepW]) ||
          (|lower_part_q[slot][PartW-1:MetKeepW]) || (|total[MetSumW-MetShift-1:MET_W]);
      if (!child_valid_q2[slot]) begin
        metric_d[slot] = '0;
      end else if (overflow) begin
        metric_d[slot] = MET_MAX;
      end else begin
        metric_d[slot] = total[MET_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    metric_q3      <= metric_d;
    child_valid_q3 <= child_valid_q2;
    sym_q3         <= sym_q2;
  end

  assign valid_o       = valid_q[Latency-1];
  assign child_valid_o = child_valid_q3;
  assign metric_o      = metric_q3;
  assign sym_o         = sym_q3;

  // The box arrives in step with the survivor and within the five candidate levels
  `DH_ASSERT(BoxInStep_A, box_valid_i == valid_q[BOX_DELAY-1])
  for (genvar axis = 0; axis < NumAxes; axis++) begin : gen_check
    `DH_ASSERT(BoxInLevels_A,
               box_valid_i |->
               base_t'({1'b0, box_lo_i[axis]}) >= base_t'(base_q[BOX_DELAY-1][axis]) &&
               base_t'({1'b0, box_lo_i[axis]}) + base_t'(box_width_i[axis]) <=
               base_t'(base_q[BOX_DELAY-1][axis]) + base_t'(NumLevels))
  end
  `DH_ASSERT(DelayLongEnough_A, BOX_DELAY >= 5)
  `DH_ASSERT_KNOWN(ChildrenKnown_A, valid_o ? {child_valid_o, metric_o, sym_o} : '0)

endmodule
