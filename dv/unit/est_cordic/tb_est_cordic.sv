// CORDIC testbench: the data pass and pilot pass widths against the C model's rotation and vectoring
`timescale 1ns / 1ps

module tb_est_cordic;
  import dh_est_pkg::*;
  import dh_est_dpi_pkg::*;

  localparam int unsigned ClkHalf = 5;
  localparam int unsigned TagW = 16;
  // Operand widths of the two users: the data pass rotates CORDIC_X0, the pilot pass takes sums of pilots
  localparam int unsigned NarrowW = 16;
  localparam int unsigned WideW = 29;
  localparam int unsigned NarrowOutW = NarrowW + 2;
  localparam int unsigned WideOutW = WideW + 2;
  localparam int unsigned WatchdogCycles = 2_000_000;

  typedef struct {
    bit     vectoring;
    longint x;
    longint y;
    int     angle;
    longint x_exp;
    longint y_exp;
    int     angle_exp;
    int     tag;
    longint cycle;
  } op_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int checked[2];
  int checked_vec[2];
  int checked_rot[2];
  string test_name;
  int op_count;

  // Drive side
  logic narrow_valid;
  logic narrow_vectoring;
  logic signed [NarrowW-1:0] narrow_x;
  logic signed [NarrowW-1:0] narrow_y;
  logic [ANGLE_W-1:0] narrow_angle;
  logic [TagW-1:0] narrow_tag;
  logic wide_valid;
  logic wide_vectoring;
  logic signed [WideW-1:0] wide_x;
  logic signed [WideW-1:0] wide_y;
  logic [ANGLE_W-1:0] wide_angle;
  logic [TagW-1:0] wide_tag;

  // Results
  logic narrow_out_valid;
  logic signed [NarrowOutW-1:0] narrow_out_x;
  logic signed [NarrowOutW-1:0] narrow_out_y;
  logic [ANGLE_W-1:0] narrow_out_angle;
  logic [TagW-1:0] narrow_out_tag;
  logic wide_out_valid;
  logic signed [WideOutW-1:0] wide_out_x;
  logic signed [WideOutW-1:0] wide_out_y;
  logic [ANGLE_W-1:0] wide_out_angle;
  logic [TagW-1:0] wide_out_tag;

  op_t expected[2][$];

  dh_est_cordic #(
      .IN_W (NarrowW),
      .TAG_W(TagW)
  ) u_narrow (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .in_valid_i    (narrow_valid),
      .in_vectoring_i(narrow_vectoring),
      .in_x_i        (narrow_x),
      .in_y_i        (narrow_y),
      .in_angle_i    (narrow_angle),
      .in_tag_i      (narrow_tag),
      .out_valid_o   (narrow_out_valid),
      .out_x_o       (narrow_out_x),
      .out_y_o       (narrow_out_y),
      .out_angle_o   (narrow_out_angle),
      .out_tag_o     (narrow_out_tag)
  );

  dh_est_cordic #(
      .IN_W (WideW),
      .TAG_W(TagW)
  ) u_wide (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .in_valid_i    (wide_valid),
      .in_vectoring_i(wide_vectoring),
      .in_x_i        (wide_x),
      .in_y_i        (wide_y),
      .in_angle_i    (wide_angle),
      .in_tag_i      (wide_tag),
      .out_valid_o   (wide_out_valid),
      .out_x_o       (wide_out_x),
      .out_y_o       (wide_out_y),
      .out_angle_o   (wide_out_angle),
      .out_tag_o     (wide_out_tag)
  );

  initial clk = 1'b0;
  always #(ClkHalf) clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Reset low at the previous edge as well
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // Operand helpers
  function automatic longint rand_signed(int unsigned width);
    longint value;
    value = {$urandom(), $urandom()};
    value = value & ((longint'(1) << width) - 1);
    if (value >= (longint'(1) << (width - 1))) value -= longint'(1) << width;
    return value;
  endfunction

  function automatic longint max_of(int unsigned width);
    return (longint'(1) << (width - 1)) - 1;
  endfunction

  function automatic longint min_of(int unsigned width);
    return -(longint'(1) << (width - 1));
  endfunction

  function automatic longint clamp(longint value, int unsigned width);
    if (value > max_of(width)) return max_of(width);
    if (value < min_of(width)) return min_of(width);
    return value;
  endfunction

  // Expected result from the model
  function automatic op_t make_op(bit vectoring, longint x, longint y, int angle);
    op_t op;
    op.vectoring = vectoring;
    op.x = x;
    op.y = y;
    op.angle = angle & 32'hFF_FFFF;
    if (vectoring) begin
      op.angle_exp = dh_est_dpi_cordic_vec(x, y) & 32'hFF_FFFF;
      op.x_exp = 0;
      op.y_exp = 0;
    end else begin
      dh_est_dpi_cordic_rot(x, y, op.angle, op.x_exp, op.y_exp);
      op.angle_exp = 0;
    end
    return op;
  endfunction

  // One operation per unit and cycle at most
  task automatic issue(int unit, op_t op);
    // Sampled at the next edge
    op.cycle = cycle + 1;
    if (unit == 0) begin
      op.tag = int'(checked[0] + expected[0].size()) & 16'hFFFF;
      narrow_valid <= 1'b1;
      narrow_vectoring <= op.vectoring;
      narrow_x <= NarrowW'(op.x);
      narrow_y <= NarrowW'(op.y);
      narrow_angle <= ANGLE_W'(op.angle);
      narrow_tag <= TagW'(op.tag);
    end else begin
      op.tag = int'(checked[1] + expected[1].size()) & 16'hFFFF;
      wide_valid <= 1'b1;
      wide_vectoring <= op.vectoring;
      wide_x <= WideW'(op.x);
      wide_y <= WideW'(op.y);
      wide_angle <= ANGLE_W'(op.angle);
      wide_tag <= TagW'(op.tag);
    end
    expected[unit].push_back(op);
  endtask

  function automatic int unsigned width_of(int unit);
    return (unit == 0) ? NarrowW : WideW;
  endfunction

  // Random operand of one unit, in the ranges its user gives it, or anywhere in its input range
  function automatic op_t random_op(int unit);
    int unsigned width;
    int unsigned scale;
    bit vectoring;
    longint x;
    longint y;
    width = width_of(unit);
    vectoring = $urandom_range(1, 0);
    scale = $urandom_range(width, 1);
    x = rand_signed(scale);
    y = rand_signed(scale);
    if ($urandom_range(3, 0) == 0) begin
      x = rand_signed(width);
      y = rand_signed(width);
    end
    if (unit == 0 && !vectoring && $urandom_range(1, 0) == 1) begin
      x = CORDIC_X0;
      y = 0;
    end
    return make_op(vectoring, x, y, int'($urandom()));
  endfunction

  // Directed operands: quadrant boundaries of the rotation, the 45 degree diagonals of vectoring, every
  // sign combination, zero and full scale
  task automatic edge_ops(int unit, ref op_t ops[$]);
    int unsigned width;
    longint values[$];
    int angles[$];
    longint big;
    width = width_of(unit);
    big = max_of(width);
    values = '{
        0,
        1,
        -1,
        2,
        -2,
        big,
        -big,
        min_of(width),
        big - 1,
        12345 % big,
        -(12345 % big),
        big / 2 + 1
    };
    for (int j = 0; j < 8; j++) begin
      for (int d = -2; d <= 2; d++) begin
        angles.push_back((j * (1 << 21) + d) & 32'hFF_FFFF);
      end
    end
    angles.push_back(32'hFF_FFFF);
    angles.push_back(32'h80_0000);
    angles.push_back(32'h7F_FFFF);
    // Every pair of edge values, both modes
    foreach (values[a]) begin
      foreach (values[b]) begin
        ops.push_back(make_op(1'b1, values[a], values[b], 0));
        ops.push_back(make_op(1'b0, values[a], values[b], angles[(a*7+b)%angles.size()]));
      end
    end
    // Rotation boundaries on full-scale and unit operands
    foreach (angles[i]) begin
      ops.push_back(make_op(1'b0, big, 0, angles[i]));
      ops.push_back(make_op(1'b0, min_of(width), min_of(width), angles[i]));
      ops.push_back(make_op(1'b0, big, -big, angles[i]));
      ops.push_back(make_op(1'b0, 1, 1, angles[i]));
      if (unit == 0) ops.push_back(make_op(1'b0, CORDIC_X0, 0, angles[i]));
    end
    // Vectoring on the diagonals and axes of every quadrant, and one step off them
    for (int sx = -1; sx <= 1; sx += 2) begin
      for (int sy = -1; sy <= 1; sy += 2) begin
        for (int off = -1; off <= 1; off++) begin
          longint m;
          m = big - 1;
          ops.push_back(make_op(1'b1, sx * m, clamp(sy * m + off, width), 0));
          ops.push_back(make_op(1'b1, sx * 1000, sy * 1000 + off, 0));
          ops.push_back(make_op(1'b1, sx * 3, sy * 3 + off, 0));
          ops.push_back(make_op(1'b1, clamp(sx * m + off, width), 0, 0));
          ops.push_back(make_op(1'b1, 0, clamp(sy * m + off, width), 0));
        end
      end
    end
  endtask

  // Checks
  task automatic check_out(int unit, logic signed [63:0] x, logic signed [63:0] y, int angle,
                           int tag);
    op_t op;
    if (expected[unit].size() == 0) begin
      $error("unit %0d: result with no operation in flight (tag %0d)", unit, tag);
      errors++;
      return;
    end
    op = expected[unit].pop_front();
    if (cycle - op.cycle != CORDIC_LAT) begin
      $error("unit %0d: latency %0d, expected %0d", unit, cycle - op.cycle, CORDIC_LAT);
      errors++;
    end
    if (tag != op.tag) begin
      $error("unit %0d: tag %0d, expected %0d", unit, tag, op.tag);
      errors++;
    end
    if (op.vectoring) begin
      checked_vec[unit]++;
      if (angle != op.angle_exp) begin
        $error("unit %0d: vec(%0d, %0d) = %0d, expected %0d", unit, op.x, op.y, angle,
               op.angle_exp);
        errors++;
      end
    end else begin
      checked_rot[unit]++;
      if (x != op.x_exp || y != op.y_exp) begin
        $error("unit %0d: rot(%0d, %0d, %0d) = (%0d, %0d), expected (%0d, %0d)", unit, op.x, op.y,
               op.angle, x, y, op.x_exp, op.y_exp);
        errors++;
      end
    end
    checked[unit]++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (narrow_out_valid) begin
        check_out(0, 64'(narrow_out_x), 64'(narrow_out_y), int'(narrow_out_angle),
                  int'(narrow_out_tag));
      end
      if (wide_out_valid) begin
        check_out(1, 64'(wide_out_x), 64'(wide_out_y), int'(wide_out_angle), int'(wide_out_tag));
      end
    end else if (reset_held && (narrow_out_valid || wide_out_valid)) begin
      // From a random start the reset acts at its first edge, so this holds from the second edge of a reset
      $error("result valid in reset");
      errors++;
    end
  end

  task automatic idle_inputs();
    narrow_valid <= 1'b0;
    wide_valid <= 1'b0;
    narrow_vectoring <= 1'($urandom());
    narrow_x <= NarrowW'($urandom());
    narrow_y <= NarrowW'($urandom());
    narrow_angle <= ANGLE_W'($urandom());
    narrow_tag <= TagW'($urandom());
    wide_vectoring <= 1'($urandom());
    wide_x <= WideW'($urandom());
    wide_y <= WideW'($urandom());
    wide_angle <= ANGLE_W'($urandom());
    wide_tag <= TagW'($urandom());
  endtask

  task automatic drain();
    for (int i = 0; i < CORDIC_LAT + 4; i++) begin
      @(posedge clk);
      idle_inputs();
    end
  endtask

  // Random traffic, each unit busy with probability load_pct percent per cycle
  task automatic run_random(int count, int load_pct);
    int issued[2];
    issued = '{0, 0};
    while (issued[0] < count || issued[1] < count) begin
      @(posedge clk);
      idle_inputs();
      for (int unit = 0; unit < 2; unit++) begin
        if (issued[unit] < count && $urandom_range(99, 0) < load_pct) begin
          issue(unit, random_op(unit));
          issued[unit]++;
        end
      end
    end
    drain();
  endtask

  task automatic run_edges();
    op_t ops  [2] [$];
    int  index[2];
    edge_ops(0, ops[0]);
    edge_ops(1, ops[1]);
    index = '{0, 0};
    while (index[0] < ops[0].size() || index[1] < ops[1].size()) begin
      @(posedge clk);
      idle_inputs();
      for (int unit = 0; unit < 2; unit++) begin
        if (index[unit] < ops[unit].size()) begin
          issue(unit, ops[unit][index[unit]]);
          index[unit]++;
        end
      end
    end
    drain();
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    idle_inputs();
    repeat (cycles) @(posedge clk);
    expected[0].delete();
    expected[1].delete();
    rst_n <= 1'b1;
  endtask

  initial begin
    int self_failures;
    cycle = 0;
    errors = 0;
    checked = '{0, 0};
    checked_vec = '{0, 0};
    checked_rot = '{0, 0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ops=%d", op_count)) op_count = 20000;
    self_failures = dh_est_dpi_self_test(0);
    if (self_failures != 0) begin
      $error("C model self-test: %0d failures", self_failures);
      errors++;
    end
    rst_n <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "random": run_random(op_count, 100);
      "sparse": run_random(op_count / 4, 30);
      "edges":  run_edges();
      "reset": begin
        // Reset with operations in flight: none of them may come out, and the pipeline restarts clean
        for (int round = 0; round < 4; round++) begin
          for (int i = 0; i < 7 + 5 * round; i++) begin
            @(posedge clk);
            idle_inputs();
            issue(0, random_op(0));
            issue(1, random_op(1));
          end
          @(posedge clk);
          do_reset(1 + round);
          @(posedge clk);
          idle_inputs();
          issue(0, random_op(0));
          issue(1, random_op(1));
          drain();
        end
        run_random(op_count / 10, 80);
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    for (int unit = 0; unit < 2; unit++) begin
      if (expected[unit].size() != 0) begin
        $error("unit %0d: %0d results missing", unit, expected[unit].size());
        errors++;
      end
      if (checked_vec[unit] == 0 || checked_rot[unit] == 0) begin
        $error("unit %0d: a mode was never checked", unit);
        errors++;
      end
      $display("unit %0d (IN_W %0d): %0d rotations and %0d vectorings checked", unit, width_of(unit
               ), checked_rot[unit], checked_vec[unit]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog");
    $finish;
  end

endmodule
