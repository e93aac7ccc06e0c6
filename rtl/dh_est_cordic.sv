// Pipelined CORDIC for the phase tracking and the data rotation.
// Each operation picks rotation (turn (x, y) by an angle) or vectoring (angle of (x, y)) and runs one
// iteration per stage after a stage that folds the operand into the first quadrant range. An operation can
// enter in every cycle and leaves CORDIC_LAT cycles later from the last iteration's registers, with its tag.
// The datapath is IN_W + 2 bits wide, enough for the CORDIC gain on a full-scale operand in any direction.
`include "dh_assert.svh"

module dh_est_cordic
  import dh_est_pkg::ANGLE_W;
  import dh_est_pkg::CORDIC_ITER;
  import dh_est_pkg::CORDIC_LAT;
  import dh_est_pkg::cordic_atan;
#(
    parameter  int unsigned IN_W      = 16,
    parameter  int unsigned TAG_W     = 1,
    // Without vectoring, in_vectoring_i must be low and its logic is left out
    parameter  bit          VECTORING = 1'b1,
    localparam int unsigned OUT_W     = IN_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation: rotation when in_vectoring_i is low, vectoring when high
    input logic                      in_valid_i,
    input logic                      in_vectoring_i,
    input logic signed [   IN_W-1:0] in_x_i,
    input logic signed [   IN_W-1:0] in_y_i,
    input logic        [ANGLE_W-1:0] in_angle_i,
    input logic        [  TAG_W-1:0] in_tag_i,

    // Result: (x, y) of a rotation, angle of a vectoring
    output logic                      out_valid_o,
    output logic signed [  OUT_W-1:0] out_x_o,
    output logic signed [  OUT_W-1:0] out_y_o,
    output logic        [ANGLE_W-1:0] out_angle_o,
    output logic        [  TAG_W-1:0] out_tag_o
);

  localparam int unsigned STAGES = CORDIC_ITER + 1;
  localparam int unsigned QUARTER_SHIFT = ANGLE_W - 2;
  localparam logic [ANGLE_W-1:0] EIGHTH = ANGLE_W'(1) << (ANGLE_W - 3);
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  typedef logic signed [OUT_W-1:0] coord_t;

  // Stage s holds the operand after s iterations
  logic   [     STAGES-1:0]              valid_q;
  logic   [CORDIC_ITER-1:0]              vectoring;
  coord_t [     STAGES-1:0]              x_q;
  coord_t [     STAGES-1:0]              y_q;
  logic   [     STAGES-1:0][ANGLE_W-1:0] z_q;
  logic   [     STAGES-1:0][  TAG_W-1:0] tag_q;

  // Quadrant fold
  logic   [    ANGLE_W-1:0]              angle_round;
  logic   [            1:0]              quadrant;
  logic   [    ANGLE_W-1:0]              residual;
  coord_t                                x_in;
  coord_t                                y_in;
  coord_t                                x_fold;
  coord_t                                y_fold;
  logic   [    ANGLE_W-1:0]              z_fold;

  assign x_in = OUT_W'(in_x_i);
  assign y_in = OUT_W'(in_y_i);

  // The rotation angle is rounded to the nearest quarter turn, which the fold takes exactly; the rest
  // lies in [-1/8, 1/8) of a turn. Vectoring takes the left half plane through the origin.
  assign angle_round = in_angle_i + EIGHTH;
  assign quadrant = angle_round[ANGLE_W-1:QUARTER_SHIFT];
  assign residual = {
    {(ANGLE_W - QUARTER_SHIFT + 1) {~angle_round[QUARTER_SHIFT-1]}}, angle_round[QUARTER_SHIFT-2:0]
  };

  always_comb begin
    x_fold = x_in;
    y_fold = y_in;
    z_fold = '0;
    if (VECTORING && in_vectoring_i) begin
      if (in_x_i < 0) begin
        x_fold = -x_in;
        y_fold = -y_in;
        z_fold = HALF_TURN;
      end
    end else begin
      z_fold = residual;
      unique case (quadrant)
        2'd1: begin
          x_fold = -y_in;
          y_fold = x_in;
        end
        2'd2: begin
          x_fold = -x_in;
          y_fold = -y_in;
        end
        2'd3: begin
          x_fold = y_in;
          y_fold = -x_in;
        end
        default: ;
      endcase
    end
  end

  // Valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
    end
  end

  // Fold stage
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      x_q[0]   <= x_fold;
      y_q[0]   <= y_fold;
      z_q[0]   <= z_fold;
      tag_q[0] <= in_tag_i;
    end
  end

  // Mode of each stage's operation
  if (VECTORING) begin : g_mode
    logic [CORDIC_ITER-1:0] vectoring_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        vectoring_q[0] <= in_vectoring_i;
      end
      for (int i = 0; i + 1 < CORDIC_ITER; i++) begin
        if (valid_q[i]) begin
          vectoring_q[i+1] <= vectoring_q[i];
        end
      end
    end

    assign vectoring = vectoring_q;
  end else begin : g_rotation_only
    assign vectoring = '0;
  end

  // Iterations
  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iter
    localparam logic [ANGLE_W-1:0] ATAN = cordic_atan(i);

    logic   counter_clockwise;
    coord_t x_shift;
    coord_t y_shift;

    // Vectoring drives y to zero, rotation drives z to zero
    assign counter_clockwise = vectoring[i] ? y_q[i][OUT_W-1] : !z_q[i][ANGLE_W-1];
    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_ff @(posedge clk_i) begin
      if (valid_q[i]) begin
        tag_q[i+1] <= tag_q[i];
        if (counter_clockwise) begin
          x_q[i+1] <= x_q[i] - y_shift;
          y_q[i+1] <= y_q[i] + x_shift;
          z_q[i+1] <= z_q[i] - ATAN;
        end else begin
          x_q[i+1] <= x_q[i] + y_shift;
          y_q[i+1] <= y_q[i] - x_shift;
          z_q[i+1] <= z_q[i] + ATAN;
        end
      end
    end
  end

  // The last iteration's registers are the result
  assign out_valid_o = valid_q[STAGES-1];
  assign out_x_o     = x_q[STAGES-1];
  assign out_y_o     = y_q[STAGES-1];
  assign out_angle_o = z_q[STAGES-1];
  assign out_tag_o   = tag_q[STAGES-1];

  // Checks
  `DH_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `DH_ASSERT_KNOWN(InOperandKnown, in_valid_i ? {in_vectoring_i, in_x_i, in_y_i, in_angle_i} : '0)
  `DH_ASSERT(LatencyMatches, STAGES == CORDIC_LAT)
  if (!VECTORING) begin : g_rotation_check
    `DH_ASSERT(RotationOnly, in_valid_i |-> !in_vectoring_i)
  end
  `DH_COVER(VectoringLeftHalf, in_valid_i && in_vectoring_i && in_x_i < 0)
  `DH_COVER(RotationThirdQuadrant, in_valid_i && !in_vectoring_i && quadrant == 2'd2)

endmodule
