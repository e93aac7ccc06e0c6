// Square-root unit testbench: rounded-up roots, three times each, and the operand's aux bits
`timescale 1ns / 1ps

module tb_isqrt;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned RADICAND_W = 36;
  localparam int unsigned AUX_W = 3;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned STEPS = RADICAND_W / 4;
  localparam longint unsigned ROOT_MAX = (64'd1 << ROOT_W) - 1;
  localparam longint unsigned RADICAND_MAX = ROOT_MAX * ROOT_MAX;
  localparam int unsigned RANDOM_CASES = 4000;

  logic                  clk;
  logic                  rst_n;
  logic                  start;
  logic [RADICAND_W-1:0] radicand;
  logic [     AUX_W-1:0] aux;
  logic [    ROOT_W-1:0] root;
  logic [    ROOT_W+1:0] root3;
  logic [     AUX_W-1:0] aux_out;

  int unsigned           checks;
  int unsigned           errors;

  dh_isqrt #(
      .RADICAND_W(RADICAND_W),
      .AUX_W     (AUX_W)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .radicand_i(radicand),
      .aux_i     (aux),
      .root_o    (root),
      .root3_o   (root3),
      .aux_o     (aux_out)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Smallest integer whose square is at least x, by bisection on 64-bit integers
  function automatic longint unsigned root_up(input longint unsigned x);
    longint unsigned low;
    longint unsigned high;
    longint unsigned middle;
    low  = 0;
    high = ROOT_MAX + 1;
    while (low < high) begin
      middle = (low + high) / 2;
      if (middle * middle >= x) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // One operation: start, then the result from STEPS cycles after the start until the next start
  task automatic check_one(input longint unsigned x, input logic [AUX_W-1:0] tag);
    longint unsigned expected;
    expected = root_up(x);
    @(negedge clk);
    start    = 1'b1;
    radicand = RADICAND_W'(x);
    aux      = tag;
    @(negedge clk);
    start    = 1'b0;
    radicand = '0;
    aux      = '0;
    repeat (STEPS - 1) @(negedge clk);
    for (int hold = 0; hold < 2; hold++) begin
      checks++;
      if (root !== ROOT_W'(expected) || root3 !== (ROOT_W + 2)'(3 * expected) || aux_out !== tag) begin
        errors++;
        $error("radicand %0d aux %0d: got root %0d, 3 root %0d, aux %0d; expected %0d, %0d, %0d", x, tag,
               root, root3, aux_out, expected, 3 * expected, tag);
      end
      @(negedge clk);
    end
  endtask

  initial begin
    int unsigned     seed;
    longint unsigned x;
    longint unsigned r;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks   = 0;
    errors   = 0;
    start    = 1'b0;
    radicand = '0;
    aux      = '0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed: the smallest radicand, squares and their neighbours, the largest radicand
    check_one(1, 3'd1);
    check_one(2, 3'd6);
    for (int k = 0; k < 64; k++) begin
      r = (k < 32) ? longint'(k + 1) : ROOT_MAX - longint'(k - 32);
      check_one(r * r, 3'(k));
      if (r * r > 1) check_one(r * r - 1, 3'(k + 1));
      if (r * r < RADICAND_MAX) check_one(r * r + 1, 3'(k + 2));
    end
    check_one(RADICAND_MAX, 3'd7);

    // Random radicands over every bit length
    for (int n = 0; n < RANDOM_CASES; n++) begin
      x = {$urandom, $urandom} >> ($urandom_range(63, 64 - RADICAND_W));
      if (x == 0) x = 1;
      if (x > RADICAND_MAX) x = RADICAND_MAX;
      check_one(x, 3'($urandom));
    end

    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
