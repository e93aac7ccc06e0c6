// 1R1W RAM wrapper against a reference array
`timescale 1ns / 1ps

module tb_ram_1r1w_case #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64
) (
    input logic clk_i
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic                     we;
  logic        [ADDR_W-1:0] waddr;
  logic        [ WIDTH-1:0] wdata;
  logic                     re;
  logic        [ADDR_W-1:0] raddr;
  logic        [ WIDTH-1:0] rdata;
  logic        [ WIDTH-1:0] model        [DEPTH];
  logic                     written      [DEPTH];
  logic                     read_pending;
  logic        [ WIDTH-1:0] read_expect;
  int unsigned              checks = 0;
  int unsigned              errors = 0;

  dh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    read_pending = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
    forever begin
      @(posedge clk_i);
      #1;
      if (read_pending) begin
        checks++;
        if (rdata !== read_expect) begin
          errors++;
          $error("%m: read data 0x%0h, expected 0x%0h", rdata, read_expect);
        end
      end
      read_pending = 1'b0;

      // Read a written address other than the one written in this cycle
      we = $urandom_range(0, 1) == 1;
      waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      for (int w = 0; w < WIDTH; w += 32) wdata[w+:32] = $urandom();
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      re = ($urandom_range(0, 3) != 0) && written[raddr] && !(we && raddr == waddr);
      if (re) begin
        read_pending = 1'b1;
        read_expect  = model[raddr];
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
  end

endmodule
