// Single-port RAM wrapper against a reference array
`timescale 1ns / 1ps

module tb_ram_sp_case #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input logic clk_i
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic                     en;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;
  logic        [ WIDTH-1:0] model        [DEPTH];
  logic                     written      [DEPTH];
  logic                     read_pending;
  logic        [ WIDTH-1:0] read_expect;
  int unsigned              checks = 0;
  int unsigned              errors = 0;

  dh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
    forever begin
      @(posedge clk_i);
      #1;
      // Read data one cycle after the read
      if (read_pending) begin
        checks++;
        if (rdata !== read_expect) begin
          errors++;
          $error("%m: read data 0x%0h, expected 0x%0h", rdata, read_expect);
        end
      end
      read_pending = 1'b0;
      en = ($urandom_range(0, 3) != 0);
      we = $urandom_range(0, 1) == 1;
      addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      for (int w = 0; w < WIDTH; w += 32) wdata[w+:32] = $urandom();
      if (en && !we && !written[addr]) we = 1'b1;
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        read_pending = 1'b1;
        read_expect  = model[addr];
      end
    end
  end

endmodule
