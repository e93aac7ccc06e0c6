// Clock, reset and assertion count shared by the testbench
interface dh_tb_ctrl_if (
  input logic clk
);
  logic        rst_n;
  int unsigned assert_failures;
endinterface
