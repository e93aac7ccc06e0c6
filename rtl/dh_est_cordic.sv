// Pipelined CORDIC for the phase tracking and the data rotation.
// Each operation picks rotation (turn (x, y) by an angle) or vectoring (angle of (x, y)) and runs one
// iteration per stage after a stage that folds the operand into the first quadrant range. An operation can
// enter in every cycle and leaves CORDIC_LAT cycles later from the last iteration's registers, with its tag.
// The datapath is IN_W + 2 bits wide, enough for the CORDIC gain on a full-scale operand in any direction.
// Every add of an iteration is cut in three sections with the upper two formed for both carries, and each
// stage's direction is decided at the end of the stage before, in register copies for each coordinate, so
// no carry chain runs the full width and no select spans a whole stage. The fold stage loads only with an
// operation, which keeps the caller's operand select off its data path. The iteration registers load in
// every cycle, because an enable from the valid chain would reach every bit of a stage, and only the valid
// chain tells operations from idle cycles.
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
  logic   [CORDIC_ITER-2:0]              vectoring;
  coord_t [     STAGES-1:0]              x_q;
  coord_t [     STAGES-1:0]              y_q;
  logic   [     STAGES-1:0][ANGLE_W-1:0] z_q;
  logic   [     STAGES-1:0][  TAG_W-1:0] tag_q;
  // Direction of each stage's iteration (counter-clockwise when set), in copies for each coordinate
  localparam int unsigned DIR_COPIES = 4;
  (* keep *)logic   [CORDIC_ITER-1:0][DIR_COPIES-1:0] dir_x_q;
  (* keep *)logic   [CORDIC_ITER-1:0][DIR_COPIES-1:0] dir_y_q;
  (* keep *)logic   [CORDIC_ITER-1:0][DIR_COPIES-1:0] dir_z_q;

  // Quadrant fold
  logic   [    ANGLE_W-1:0]                 angle_round;
  logic   [            1:0]                 quadrant;
  logic   [    ANGLE_W-1:0]                 residual;
  coord_t                                   x_in;
  coord_t                                   y_in;
  coord_t                                   x_fold;
  coord_t                                   y_fold;
  logic   [    ANGLE_W-1:0]                 z_fold;

  assign x_in = OUT_W'(in_x_i);
  assign y_in = OUT_W'(in_y_i);

  // The rotation angle is rounded to the nearest quarter turn, which the fold takes exactly; the rest
  // lies in [-1/8, 1/8) of a turn. Vectoring takes the left half plane through the origin.
  assign angle_round = in_angle_i + EIGHTH;
  assign quadrant = angle_round[ANGLE_W-1:QUARTER_SHIFT];
  assign residual = {
    {(ANGLE_W - QUARTER_SHIFT + 1) {~angle_round[QUARTER_SHIFT-1]}}, angle_round[QUARTER_SHIFT-2:0]
  };

  // Sum a + b + carry_in as two halves, the upper one formed for both carries of the lower
  function automatic coord_t split_add_coord(input coord_t a, input coord_t b,
                                             input logic carry_in);
    localparam int unsigned LOW_W = OUT_W / 2;
    localparam int unsigned HIGH_W = OUT_W - LOW_W;
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_0;
    logic [HIGH_W-1:0] high_1;
    low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);
    high_0 = a[OUT_W-1:LOW_W] + b[OUT_W-1:LOW_W];
    high_1 = a[OUT_W-1:LOW_W] + b[OUT_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_1 : high_0, low[LOW_W-1:0]};
  endfunction

  // The fold swaps the coordinates for quarter turns 1 and 3 and negates as ~v + 1
  logic swap;
  logic negate_x;
  logic negate_y;
  logic fold_vectoring;

  assign fold_vectoring = VECTORING && in_vectoring_i;

  always_comb begin
    swap     = 1'b0;
    negate_x = 1'b0;
    negate_y = 1'b0;
    z_fold   = '0;
    if (fold_vectoring) begin
      if (in_x_i < 0) begin
        negate_x = 1'b1;
        negate_y = 1'b1;
        z_fold   = HALF_TURN;
      end
    end else begin
      z_fold = residual;
      unique case (quadrant)
        2'd1: begin
          swap     = 1'b1;
          negate_x = 1'b1;
        end
        2'd2: begin
          negate_x = 1'b1;
          negate_y = 1'b1;
        end
        2'd3: begin
          swap     = 1'b1;
          negate_y = 1'b1;
        end
        default: ;
      endcase
    end
    x_fold = split_add_coord((swap ? y_in : x_in) ^ {OUT_W{negate_x}}, '0, negate_x);
    y_fold = split_add_coord((swap ? x_in : y_in) ^ {OUT_W{negate_y}}, '0, negate_y);
  end

  // Valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
    end
  end

  // Fold stage. Vectoring drives y to zero, rotation drives z to zero.
  logic fold_direction;

  assign fold_direction = fold_vectoring ? y_fold[OUT_W-1] : !z_fold[ANGLE_W-1];

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      x_q[0]     <= x_fold;
      y_q[0]     <= y_fold;
      z_q[0]     <= z_fold;
      tag_q[0]   <= in_tag_i;
      dir_x_q[0] <= {DIR_COPIES{fold_direction}};
      dir_y_q[0] <= {DIR_COPIES{fold_direction}};
      dir_z_q[0] <= {DIR_COPIES{fold_direction}};
    end
  end

  // Mode of each stage's operation, read by the direction of the stage after it
  if (VECTORING) begin : g_mode
    logic [CORDIC_ITER-2:0] vectoring_q;

    always_ff @(posedge clk_i) begin
      vectoring_q <= {vectoring_q[CORDIC_ITER-3:0], in_vectoring_i};
    end

    assign vectoring = vectoring_q;
  end else begin : g_rotation_only
    assign vectoring = '0;
  end

  // Iterations
  localparam int unsigned COORD_CUT_0 = OUT_W / 3;
  localparam int unsigned COORD_CUT_1 = 2 * OUT_W / 3;
  localparam int unsigned ANGLE_CUT_0 = ANGLE_W / 3;
  localparam int unsigned ANGLE_CUT_1 = 2 * ANGLE_W / 3;

  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iter
    localparam logic [ANGLE_W-1:0] ATAN = cordic_atan(i);

    coord_t x_shift;
    coord_t y_shift;
    coord_t x_operand;
    coord_t y_operand;
    logic [ANGLE_W-1:0] z_operand;
    coord_t x_next;
    coord_t y_next;
    logic [ANGLE_W-1:0] z_next;
    // Each sum is cut in three sections, the upper two formed for both carries of the one below and
    // kept apart so that synthesis does not rebuild them behind that carry
    coord_t [1:0] coord_q;
    coord_t [1:0] coord_operand;
    logic [1:0] coord_carry;
    coord_t [1:0] coord_next;

    assign coord_q       = {y_q[i], x_q[i]};
    assign coord_operand = {y_operand, x_operand};
    assign coord_carry   = {!dir_y_q[i][0], dir_x_q[i][0]};

    for (genvar k = 0; k < 2; k++) begin : g_coord
      (* keep *) logic [COORD_CUT_0:0] low;
      (* keep *) logic [COORD_CUT_1-COORD_CUT_0:0] mid_0;
      (* keep *) logic [COORD_CUT_1-COORD_CUT_0:0] mid_1;
      (* keep *) logic [OUT_W-COORD_CUT_1-1:0] top_0;
      (* keep *) logic [OUT_W-COORD_CUT_1-1:0] top_1;
      logic [COORD_CUT_1-COORD_CUT_0:0] mid;

      assign low = {1'b0, coord_q[k][COORD_CUT_0-1:0]} + {1'b0, coord_operand[k][COORD_CUT_0-1:0]}
          + (COORD_CUT_0 + 1)'(coord_carry[k]);
      assign mid_0 = {1'b0, coord_q[k][COORD_CUT_1-1:COORD_CUT_0]}
          + {1'b0, coord_operand[k][COORD_CUT_1-1:COORD_CUT_0]};
      assign mid_1 = {1'b0, coord_q[k][COORD_CUT_1-1:COORD_CUT_0]}
          + {1'b0, coord_operand[k][COORD_CUT_1-1:COORD_CUT_0]} + 1'b1;
      assign top_0 = coord_q[k][OUT_W-1:COORD_CUT_1] + coord_operand[k][OUT_W-1:COORD_CUT_1];
      assign top_1 = coord_q[k][OUT_W-1:COORD_CUT_1] + coord_operand[k][OUT_W-1:COORD_CUT_1] + 1'b1;
      assign mid = low[COORD_CUT_0] ? mid_1 : mid_0;
      assign coord_next[k] = {
        mid[COORD_CUT_1-COORD_CUT_0] ? top_1 : top_0,
        mid[COORD_CUT_1-COORD_CUT_0-1:0],
        low[COORD_CUT_0-1:0]
      };
    end

    (* keep *) logic [ANGLE_CUT_0:0] z_low;
    (* keep *) logic [ANGLE_CUT_1-ANGLE_CUT_0:0] z_mid_0;
    (* keep *) logic [ANGLE_CUT_1-ANGLE_CUT_0:0] z_mid_1;
    (* keep *) logic [ANGLE_W-ANGLE_CUT_1-1:0] z_top_0;
    (* keep *) logic [ANGLE_W-ANGLE_CUT_1-1:0] z_top_1;
    logic [ANGLE_CUT_1-ANGLE_CUT_0:0] z_mid;

    assign z_low = {1'b0, z_q[i][ANGLE_CUT_0-1:0]} + {1'b0, z_operand[ANGLE_CUT_0-1:0]}
        + (ANGLE_CUT_0 + 1)'(dir_z_q[i][0]);
    assign z_mid_0 = {1'b0, z_q[i][ANGLE_CUT_1-1:ANGLE_CUT_0]} + {1'b0, z_operand[ANGLE_CUT_1-1:ANGLE_CUT_0]};
    assign z_mid_1 = {1'b0, z_q[i][ANGLE_CUT_1-1:ANGLE_CUT_0]} + {1'b0, z_operand[ANGLE_CUT_1-1:ANGLE_CUT_0]}
        + 1'b1;
    assign z_top_0 = z_q[i][ANGLE_W-1:ANGLE_CUT_1] + z_operand[ANGLE_W-1:ANGLE_CUT_1];
    assign z_top_1 = z_q[i][ANGLE_W-1:ANGLE_CUT_1] + z_operand[ANGLE_W-1:ANGLE_CUT_1] + 1'b1;
    assign z_mid = z_low[ANGLE_CUT_0] ? z_mid_1 : z_mid_0;
    assign z_next = {
      z_mid[ANGLE_CUT_1-ANGLE_CUT_0] ? z_top_1 : z_top_0,
      z_mid[ANGLE_CUT_1-ANGLE_CUT_0-1:0],
      z_low[ANGLE_CUT_0-1:0]
    };

    // x' = x - d asr(y, i), y' = y + d asr(x, i), z' = z - d atan_i, with a subtraction as ~b + 1. Each
    // direction copy drives a quarter of its coordinate.
    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    for (genvar b = 0; b < OUT_W; b++) begin : g_operand
      assign x_operand[b] = y_shift[b] ^ dir_x_q[i][b*DIR_COPIES/OUT_W];
      assign y_operand[b] = x_shift[b] ^ !dir_y_q[i][b*DIR_COPIES/OUT_W];
    end

    for (genvar b = 0; b < ANGLE_W; b++) begin : g_angle_operand
      assign z_operand[b] = ATAN[b] ^ dir_z_q[i][b*DIR_COPIES/ANGLE_W];
    end

    assign x_next = coord_next[0];
    assign y_next = coord_next[1];

    always_ff @(posedge clk_i) begin
      tag_q[i+1] <= tag_q[i];
      x_q[i+1]   <= x_next;
      y_q[i+1]   <= y_next;
      z_q[i+1]   <= z_next;
    end

    if (i + 1 < CORDIC_ITER) begin : g_next_direction
      logic direction;

      assign direction = vectoring[i] ? y_next[OUT_W-1] : !z_next[ANGLE_W-1];

      always_ff @(posedge clk_i) begin
        dir_x_q[i+1] <= {DIR_COPIES{direction}};
        dir_y_q[i+1] <= {DIR_COPIES{direction}};
        dir_z_q[i+1] <= {DIR_COPIES{direction}};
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
