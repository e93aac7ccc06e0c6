// Single-port RAM with one-cycle read, on fakeram7_256x256 tiles or flops
`include "dh_assert.svh"

module dh_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_AW = 8;

  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macro
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [   PAD_W-1:0]            wdata_pad;
    logic [MACRO_AW-1:0]            word_addr;
    logic [   ROW_W-1:0]            row_sel;
    logic [   ROW_W-1:0]            read_row_q;
    // Padding bits above WIDTH are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    ROWS-1:0][PAD_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = PAD_W'(wdata_i);

    // Address split
    if (ADDR_W > MACRO_AW) begin : g_rows
      assign word_addr = addr_i[MACRO_AW-1:0];
      assign row_sel   = addr_i[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign word_addr = MACRO_AW'(addr_i);
      assign row_sel   = '0;
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (row_sel == ROW_W'(r))),
            .we_in  (we_i),
            .addr_in(word_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        read_row_q <= row_sel;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  // Checks, from the first edge on
  `DH_CHECKS_START(checks_on_q)

  `DH_ASSERT(AccessKnown, en_i |-> !$isunknown({we_i, addr_i}), clk_i, checks_on_q)
  `DH_ASSERT(AddressInRange, en_i |-> (32'(addr_i) < DEPTH), clk_i, checks_on_q)

endmodule
