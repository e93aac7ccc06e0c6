// RAM wrapper testbench: random accesses against a reference array, macro tiles and flops
`timescale 1ns / 1ps

module tb_ram;

  localparam int unsigned CLK_HALF = 5;

  logic        clk;
  int unsigned checks;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Single-port: two rows of tiles, one row with a partial tile, and flops
  tb_ram_sp_case #(
      .DEPTH(600),
      .WIDTH(300)
  ) u_sp_rows (
      .clk_i(clk)
  );
  tb_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(290)
  ) u_sp_narrow (
      .clk_i(clk)
  );
  tb_ram_sp_case #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_sp_flops (
      .clk_i(clk)
  );

  // One read, one write: the output buffer size, two rows of tiles, and flops
  tb_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(290)
  ) u_rf_buffer (
      .clk_i(clk)
  );
  tb_ram_1r1w_case #(
      .DEPTH(80),
      .WIDTH(100)
  ) u_rf_rows (
      .clk_i(clk)
  );
  tb_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(100)
  ) u_rf_flops (
      .clk_i(clk)
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (6000) @(posedge clk);
    #1;
    checks = u_sp_rows.checks + u_sp_narrow.checks + u_sp_flops.checks + u_rf_buffer.checks +
        u_rf_rows.checks + u_rf_flops.checks;
    errors = u_sp_rows.errors + u_sp_narrow.errors + u_sp_flops.errors + u_rf_buffer.errors +
        u_rf_rows.errors + u_rf_flops.errors;
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    end
    $finish;
  end

endmodule
