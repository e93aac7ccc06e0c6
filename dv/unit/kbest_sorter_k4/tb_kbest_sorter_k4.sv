// Sorter unit test in the K_MAX = 4 build
module tb_kbest_sorter_k4;
  tb_kbest_sorter u_tb ();
endmodule
