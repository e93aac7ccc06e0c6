// LLR output port seen from the testbench
interface dh_tb_llr_if (
  input logic clk,
  input logic rst_n
);
  import dh_pkg::*;

  logic                  tvalid;
  logic                  tready;
  logic [LLR_DATA_W-1:0] tdata;
  logic [LLR_KEEP_W-1:0] tkeep;
  logic [30:0]           tuser;
  logic                  tlast;
endinterface
