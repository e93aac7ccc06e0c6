// Port protocol and reset rules of the detector, checked on every cycle
module dh_tb_protocol_checker
  import dh_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  s_y_tvalid_i,
  input  logic                  s_y_tready_o,
  input  logic [N_ANT*32-1:0]   s_y_tdata_i,
  input  logic [27:0]           s_y_tuser_i,
  input  logic                  s_y_tlast_i,
  input  logic                  s_chan_tvalid_i,
  input  logic                  s_chan_tready_o,
  input  logic [N_ANT*32-1:0]   s_chan_tdata_i,
  input  logic [30:0]           s_chan_tuser_i,
  input  logic                  s_chan_tlast_i,
  input  logic                  m_llr_tvalid_o,
  input  logic                  m_llr_tready_i,
  input  logic [LLR_DATA_W-1:0] m_llr_tdata_o,
  input  logic [LLR_KEEP_W-1:0] m_llr_tkeep_o,
  input  logic [30:0]           m_llr_tuser_o,
  input  logic                  m_llr_tlast_o,
  input  logic [11:0]           paddr_i,
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [31:0]           pwdata_i,
  input  logic [31:0]           prdata_o,
  input  logic                  pready_o,
  input  logic                  pslverr_o,
  input  logic                  irq_o,
  input  logic                  chan_commit_o,
  output int unsigned           failures_o
);

  // Reset release through two flip-flops, as specified
  logic sync_q1;
  logic sync_q2;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q1 <= 1'b0;
      sync_q2 <= 1'b0;
    end else begin
      sync_q1 <= 1'b1;
      sync_q2 <= sync_q1;
    end
  end

  int unsigned failures;
  initial failures = 0;
  assign failures_o = failures;

  // Reset nets that start low see no falling edge, so the first edge is left out
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i) armed <= 1'b1;

  logic active;
  logic y_accept;
  logic chan0_accept;
  assign active = sync_q2 && rst_ni;
  assign y_accept = s_y_tvalid_i && s_y_tready_o;
  assign chan0_accept = s_chan_tvalid_i && s_chan_tready_o && (s_chan_tuser_i[14:12] == 3'd0);

  // Nothing taken or offered in reset
  quiet_in_reset : assert property (@(posedge clk_i)
    (armed && !active) |-> (!s_y_tready_o && !s_chan_tready_o && !pready_o && !m_llr_tvalid_o && !irq_o && !chan_commit_o))
  else begin
    failures++;
    $error("in reset: s_y_tready_o %b s_chan_tready_o %b pready_o %b m_llr_tvalid_o %b irq_o %b chan_commit_o %b",
           $sampled(s_y_tready_o), $sampled(s_chan_tready_o), $sampled(pready_o), $sampled(m_llr_tvalid_o),
           $sampled(irq_o), $sampled(chan_commit_o));
  end

  control_known : assert property (@(posedge clk_i) disable iff (!active)
    !$isunknown({s_y_tready_o, s_chan_tready_o, m_llr_tvalid_o, pready_o, irq_o, chan_commit_o}))
  else begin
    failures++;
    $error("a control output is unknown");
  end

  llr_known : assert property (@(posedge clk_i) disable iff (!active)
    m_llr_tvalid_o |-> !$isunknown({m_llr_tdata_o, m_llr_tkeep_o, m_llr_tuser_o, m_llr_tlast_o}))
  else begin
    failures++;
    $error("m_llr payload unknown while TVALID is high");
  end

  // Output held until taken
  llr_stable : assert property (@(posedge clk_i) disable iff (!active)
    (m_llr_tvalid_o && !m_llr_tready_i) |=>
      (m_llr_tvalid_o && $stable(m_llr_tdata_o) && $stable(m_llr_tkeep_o) && $stable(m_llr_tuser_o) &&
       $stable(m_llr_tlast_o)))
  else begin
    failures++;
    $error("m_llr beat dropped or changed before TREADY");
  end

  // The testbench's own sources keep the AXI4-Stream rules
  y_source_stable : assert property (@(posedge clk_i) disable iff (!active)
    (s_y_tvalid_i && !s_y_tready_o) |=>
      (s_y_tvalid_i && $stable(s_y_tdata_i) && $stable(s_y_tuser_i) && $stable(s_y_tlast_i)))
  else begin
    failures++;
    $error("testbench s_y source broke the handshake");
  end

  chan_source_stable : assert property (@(posedge clk_i) disable iff (!active)
    (s_chan_tvalid_i && !s_chan_tready_o) |=>
      (s_chan_tvalid_i && $stable(s_chan_tdata_i) && $stable(s_chan_tuser_i) && $stable(s_chan_tlast_i)))
  else begin
    failures++;
    $error("testbench s_chan source broke the handshake");
  end

  // APB: no wait states, known response
  apb_no_wait : assert property (@(posedge clk_i) disable iff (!active)
    (psel_i && penable_i) |-> pready_o)
  else begin
    failures++;
    $error("PREADY low in an access phase");
  end

  apb_response_known : assert property (@(posedge clk_i) disable iff (!active)
    (psel_i && penable_i && pready_o) |-> !$isunknown({prdata_o, pslverr_o}))
  else begin
    failures++;
    $error("APB response unknown");
  end

  apb_setup_then_access : assert property (@(posedge clk_i) disable iff (!active)
    (psel_i && !penable_i) |=> (psel_i && penable_i && $stable(paddr_i) && $stable(pwrite_i) &&
                                 $stable(pwdata_i)))
  else begin
    failures++;
    $error("testbench APB requester broke the protocol");
  end

  // Commit strobe lasts one cycle
  commit_single : assert property (@(posedge clk_i) disable iff (!active)
    chan_commit_o |=> !chan_commit_o)
  else begin
    failures++;
    $error("chan_commit_o high for more than one cycle");
  end

  // Pacing of vectors and of tones
  vector_pacing : assert property (@(posedge clk_i) disable iff (!active)
    y_accept |=> !y_accept [* VEC_II - 1])
  else begin
    failures++;
    $error("two vectors accepted less than VEC_II cycles apart");
  end

  tone_pacing : assert property (@(posedge clk_i) disable iff (!active)
    chan0_accept |=> !chan0_accept [* CHAN_II - 1])
  else begin
    failures++;
    $error("two column-0 beats accepted less than CHAN_II cycles apart");
  end

  // Cover points of the cases the tests aim at
  cover_full_output : cover property (@(posedge clk_i) disable iff (!active)
    s_y_tvalid_i && !s_y_tready_o && m_llr_tvalid_o && !m_llr_tready_i);
  cover_vector_at_commit : cover property (@(posedge clk_i) disable iff (!active)
    y_accept && chan_commit_o);
  cover_error_beat : cover property (@(posedge clk_i) disable iff (!active)
    m_llr_tvalid_o && m_llr_tready_i && (m_llr_tuser_o[30:29] != 2'd0));

endmodule
