// Reset of the synthesized top from an unknown start state, with every input idle
module tb_gate_reset;

  import dh_pkg::*;
  import dh_reg_pkg::*;

  localparam int unsigned HoldCycles = 4;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned N_CONTROL = 7;
  localparam int unsigned N_DATA = 5;

  logic clk;
  logic rst_n;

  logic s_y_tready;
  logic s_chan_tready;
  logic m_llr_tvalid;
  logic [LLR_DATA_W-1:0] m_llr_tdata;
  logic [LLR_KEEP_W-1:0] m_llr_tkeep;
  logic [$bits(dh_llr_user_t)-1:0] m_llr_tuser;
  logic m_llr_tlast;
  logic [DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic chan_commit;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Inputs idle and known, with the output sink ready
  dh_mimo_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_y_tvalid_i   (1'b0),
      .s_y_tready_o   (s_y_tready),
      .s_y_tdata_i    ('0),
      .s_y_tuser_i    ('0),
      .s_y_tlast_i    (1'b0),
      .s_chan_tvalid_i(1'b0),
      .s_chan_tready_o(s_chan_tready),
      .s_chan_tdata_i ('0),
      .s_chan_tuser_i ('0),
      .s_chan_tlast_i (1'b0),
      .m_llr_tvalid_o (m_llr_tvalid),
      .m_llr_tready_i (1'b1),
      .m_llr_tdata_o  (m_llr_tdata),
      .m_llr_tkeep_o  (m_llr_tkeep),
      .m_llr_tuser_o  (m_llr_tuser),
      .m_llr_tlast_o  (m_llr_tlast),
      .paddr_i        ('0),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .chan_commit_o  (chan_commit)
  );

  // Control outputs, in the order of their names
  logic [N_CONTROL-1:0] control;
  string control_name[N_CONTROL] = '{
      "s_y_tready_o",
      "s_chan_tready_o",
      "m_llr_tvalid_o",
      "pready_o",
      "pslverr_o",
      "irq_o",
      "chan_commit_o"
  };

  assign control = {chan_commit, irq, pslverr, pready, m_llr_tvalid, s_chan_tready, s_y_tready};

  function automatic string control_values();
    string text = "";
    for (int i = 0; i < N_CONTROL; i++) begin
      text = {text, $sformatf(" %s=%b", control_name[i], control[i])};
    end
    return text;
  endfunction

  // Unknown bits of the data outputs, logged and not judged
  function automatic int unsigned unknown_bits(logic [LLR_DATA_W-1:0] value, int unsigned width);
    int unsigned count = 0;
    for (int i = 0; i < width; i++) begin
      if ($isunknown(value[i])) count++;
    end
    return count;
  endfunction

  function automatic string data_report();
    int unsigned tuser_w = $bits(m_llr_tuser);
    string text = "";
    text = {
      text, $sformatf(" m_llr_tdata_o %0d/%0d", unknown_bits(m_llr_tdata, LLR_DATA_W), LLR_DATA_W)
    };
    text = {
      text, $sformatf(" m_llr_tkeep_o %0d/%0d", unknown_bits(m_llr_tkeep, LLR_KEEP_W), LLR_KEEP_W)
    };
    text = {text, $sformatf(" m_llr_tuser_o %0d/%0d", unknown_bits(m_llr_tuser, tuser_w), tuser_w)};
    text = {text, $sformatf(" m_llr_tlast_o %0d/1", unknown_bits(m_llr_tlast, 1))};
    text = {text, $sformatf(" prdata_o %0d/%0d", unknown_bits(prdata, DATA_W), DATA_W)};
    return text;
  endfunction

  initial begin
    int unsigned failures;
    int unsigned unknown_cycles[N_CONTROL];
    logic [N_CONTROL-1:0] first_value;
    logic [N_CONTROL-1:0] changed;
    logic any_unknown;

    failures = 0;
    changed  = '0;
    for (int i = 0; i < N_CONTROL; i++) unknown_cycles[i] = 0;

    // Unknown start state, seen before the first edge
    rst_n = 1'b1;
    #1;
    any_unknown = $isunknown({control, m_llr_tdata, m_llr_tkeep, m_llr_tuser, m_llr_tlast, prdata});
    $display("before reset:%s", control_values());
    $display("before reset, unknown bits of the data outputs:%s", data_report());
    if (!any_unknown) begin
      $error("every output is known before reset, so the run did not start from an unknown state");
      failures++;
    end

    // Reset asserted before the first edge and released at a falling edge
    rst_n = 1'b0;
    repeat (HoldCycles) @(negedge clk);
    $display("in reset:%s", control_values());
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      if (cycle == 1) first_value = control;
      for (int i = 0; i < N_CONTROL; i++) begin
        if ($isunknown(control[i])) begin
          if (unknown_cycles[i] == 0) begin
            $error("%s is %b in cycle %0d after reset", control_name[i], control[i], cycle);
          end
          unknown_cycles[i]++;
        end else if (control[i] !== first_value[i]) begin
          changed[i] = 1'b1;
        end
      end
    end

    // Summary per control output
    for (int i = 0; i < N_CONTROL; i++) begin
      $display("after reset: %s %b, unknown in %0d of %0d cycles%s", control_name[i], control[i],
               unknown_cycles[i], CheckCycles, changed[i] ? ", changed" : "");
      if (unknown_cycles[i] != 0) failures++;
    end
    $display("after reset, unknown bits of the data outputs:%s", data_report());

    if (failures == 0) begin
      $display("TEST PASSED: every control output known for %0d cycles after reset", CheckCycles);
    end else begin
      $display("TEST FAILED: %0d failures", failures);
    end
    $finish;
  end

endmodule
