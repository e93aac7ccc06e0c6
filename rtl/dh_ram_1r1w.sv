// RAM with one read and one write port and one-cycle read, on fakeregfile_32x46 tiles or flops
`include "dh_assert.svh"

module dh_ram_1r1w #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 32;
  localparam int unsigned MACRO_WIDTH = 46;
  localparam int unsigned MACRO_AW = 5;

  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macro
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [   PAD_W-1:0]            wdata_pad;
    logic [MACRO_AW-1:0]            write_word;
    logic [MACRO_AW-1:0]            read_word;
    logic [   ROW_W-1:0]            write_row;
    logic [   ROW_W-1:0]            read_row;
    logic [   ROW_W-1:0]            read_row_q;
    // Padding bits above WIDTH are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    ROWS-1:0][PAD_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = PAD_W'(wdata_i);

    // Address split
    if (ADDR_W > MACRO_AW) begin : g_rows
      assign write_word = waddr_i[MACRO_AW-1:0];
      assign read_word  = raddr_i[MACRO_AW-1:0];
      assign write_row  = waddr_i[ADDR_W-1:MACRO_AW];
      assign read_row   = raddr_i[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign write_word = MACRO_AW'(waddr_i);
      assign read_word  = MACRO_AW'(raddr_i);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i && (read_row == ROW_W'(r))),
            .wen_in   (we_i && (write_row == ROW_W'(r))),
            .raddr_in (read_word),
            .waddr_in (write_word),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Checks, from the first edge on
  `DH_CHECKS_START(checks_on_q)

  `DH_ASSERT(WriteKnown, we_i |-> !$isunknown(waddr_i), clk_i, checks_on_q)
  `DH_ASSERT(ReadKnown, re_i |-> !$isunknown(raddr_i), clk_i, checks_on_q)
  `DH_ASSERT(WriteAddressInRange, we_i |-> (32'(waddr_i) < DEPTH), clk_i, checks_on_q)
  `DH_ASSERT(ReadAddressInRange, re_i |-> (32'(raddr_i) < DEPTH), clk_i, checks_on_q)
  // The macro leaves a read of the address being written undefined
  `DH_ASSERT(NoReadOfWrittenAddress, (re_i && we_i) |-> (raddr_i != waddr_i), clk_i, checks_on_q)

endmodule
