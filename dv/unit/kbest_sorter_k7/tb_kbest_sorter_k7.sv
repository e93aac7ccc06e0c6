// Sorter unit test in the K_MAX = 7 build
module tb_kbest_sorter_k7;
  tb_kbest_sorter u_tb ();
endmodule
