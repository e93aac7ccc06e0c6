// Port-only declarations of the ASAP7 memory macros, for reading the design without their libraries
module fakeram7_256x256 (
  input          clk,
  input          ce_in,
  input          we_in,
  input  [7:0]   addr_in,
  input  [255:0] wd_in,
  output [255:0] rd_out
);
endmodule

module fakeregfile_32x46 (
  input         rclk,
  input         wclk,
  input         ren_in,
  input         wen_in,
  input  [4:0]  raddr_in,
  input  [4:0]  waddr_in,
  input  [45:0] wdata_in,
  input  [45:0] wmask_in,
  output [45:0] rdata_out
);
endmodule
