// Simulation model of the ASAP7 fakeregfile_32x46 macro (one read, one masked write port)
`include "dh_assert.svh"

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

  // Write, one mask bit per data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  `DH_ASSERT_KNOWN(WriteEnableKnown, wen_in, wclk, 1'b1)
  `DH_ASSERT_KNOWN(ReadEnableKnown, ren_in, rclk, 1'b1)
  `DH_ASSERT(WriteAddressKnown, wen_in |-> !$isunknown({waddr_in, wmask_in}), wclk, 1'b1)
  `DH_ASSERT(ReadAddressKnown, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)

endmodule
