// AXI4-Stream input port seen from the testbench
interface dh_tb_stream_if (
  input logic clk,
  input logic rst_n
);
  import dh_pkg::*;

  logic                   tvalid;
  logic                   tready;
  logic [N_ANT*32-1:0]    tdata;
  logic [30:0]            tuser;
  logic                   tlast;
endinterface
