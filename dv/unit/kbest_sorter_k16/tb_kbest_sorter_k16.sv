// Sorter unit test in the K_MAX = 16 build
module tb_kbest_sorter_k16;
  tb_kbest_sorter u_tb ();
endmodule
