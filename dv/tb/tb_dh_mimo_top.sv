// Top-level testbench of the detector; +test=NAME selects the test, +seed=N its random stream
module tb_dh_mimo_top;

  import dh_pkg::*;
  import dh_tb_test_pkg::*;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dh_tb_ctrl_if ctrl (.clk(clk));
  dh_tb_stream_if y_if (
    .clk(clk),
    .rst_n(ctrl.rst_n)
  );
  dh_tb_stream_if chan_if (
    .clk(clk),
    .rst_n(ctrl.rst_n)
  );
  dh_tb_llr_if llr_if (
    .clk(clk),
    .rst_n(ctrl.rst_n)
  );
  dh_tb_apb_if apb_if (
    .clk(clk),
    .rst_n(ctrl.rst_n)
  );

  dh_mimo_top u_dut (
    .clk_i(clk),
    .rst_ni(ctrl.rst_n),
    .s_y_tvalid_i(y_if.tvalid),
    .s_y_tready_o(y_if.tready),
    .s_y_tdata_i(y_if.tdata),
    .s_y_tuser_i(y_if.tuser[27:0]),
    .s_y_tlast_i(y_if.tlast),
    .s_chan_tvalid_i(chan_if.tvalid),
    .s_chan_tready_o(chan_if.tready),
    .s_chan_tdata_i(chan_if.tdata),
    .s_chan_tuser_i(chan_if.tuser),
    .s_chan_tlast_i(chan_if.tlast),
    .m_llr_tvalid_o(llr_if.tvalid),
    .m_llr_tready_i(llr_if.tready),
    .m_llr_tdata_o(llr_if.tdata),
    .m_llr_tkeep_o(llr_if.tkeep),
    .m_llr_tuser_o(llr_if.tuser),
    .m_llr_tlast_o(llr_if.tlast),
    .paddr_i(apb_if.paddr),
    .psel_i(apb_if.psel),
    .penable_i(apb_if.penable),
    .pwrite_i(apb_if.pwrite),
    .pwdata_i(apb_if.pwdata),
    .pstrb_i(apb_if.pstrb),
    .pprot_i(apb_if.pprot),
    .prdata_o(apb_if.prdata),
    .pready_o(apb_if.pready),
    .pslverr_o(apb_if.pslverr),
    .irq_o(apb_if.irq),
    .chan_commit_o(apb_if.chan_commit)
  );

  dh_tb_protocol_checker u_protocol (
    .clk_i(clk),
    .rst_ni(ctrl.rst_n),
    .s_y_tvalid_i(y_if.tvalid),
    .s_y_tready_o(y_if.tready),
    .s_y_tdata_i(y_if.tdata),
    .s_y_tuser_i(y_if.tuser[27:0]),
    .s_y_tlast_i(y_if.tlast),
    .s_chan_tvalid_i(chan_if.tvalid),
    .s_chan_tready_o(chan_if.tready),
    .s_chan_tdata_i(chan_if.tdata),
    .s_chan_tuser_i(chan_if.tuser),
    .s_chan_tlast_i(chan_if.tlast),
    .m_llr_tvalid_o(llr_if.tvalid),
    .m_llr_tready_i(llr_if.tready),
    .m_llr_tdata_o(llr_if.tdata),
    .m_llr_tkeep_o(llr_if.tkeep),
    .m_llr_tuser_o(llr_if.tuser),
    .m_llr_tlast_o(llr_if.tlast),
    .paddr_i(apb_if.paddr),
    .psel_i(apb_if.psel),
    .penable_i(apb_if.penable),
    .pwrite_i(apb_if.pwrite),
    .pwdata_i(apb_if.pwdata),
    .prdata_o(apb_if.prdata),
    .pready_o(apb_if.pready),
    .pslverr_o(apb_if.pslverr),
    .irq_o(apb_if.irq),
    .chan_commit_o(apb_if.chan_commit),
    .failures_o(ctrl.assert_failures)
  );

  // Test selection
  initial begin
    dh_tb_tests tests;
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("test %s seed %0d build %0dx%0d K_MAX %0d N_CAND %0d N_TONES %0d", test_name, seed, N_ANT, N_ANT,
             K_MAX, N_CAND, N_TONES);
    void'($urandom(seed));
    tests = new(ctrl, y_if, chan_if, llr_if, apb_if);
    tests.run(test_name);
  end

  // Cycle watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $fatal(1, "TEST FAILED: cycle limit of %0d reached", limit);
  end

endmodule
