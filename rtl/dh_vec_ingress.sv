// Vector ingress: paces y vectors to one every VEC_II cycles and only while an output entry is free.
// At acceptance we take the output slot, snapshot the configuration and the active bank, and flag
// vectors that cannot be detected (no committed set, or a tone beyond the bank). Everything leaves
// registered one cycle after the handshake.
`include "dh_assert.svh"

module dh_vec_ingress
  import dh_pkg::*;
(
    input  logic                     clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     s_y_tvalid_i,
    output logic                     s_y_tready_o,
    input  dh_iq_t     [  N_ANT-1:0] s_y_tdata_i,
    input  dh_y_user_t               s_y_tuser_i,
    input  logic                     s_y_tlast_i,
    input  dh_cfg_t                  cfg_i,
    input  logic                     credit_ok_i,
    input  logic       [ SLOT_W-1:0] alloc_slot_i,
    output logic                     alloc_o,
    input  logic                     active_bank_i,
    input  logic                     active_valid_i,
    output logic                     vec_valid_o,
    output logic       [ SLOT_W-1:0] vec_slot_o,
    output logic       [TONE_AW-1:0] vec_tone_o,
    output logic                     vec_bank_o,
    output dh_err_e                  vec_err_o,
    output dh_iq_t     [  N_ANT-1:0] vec_y_o,
    output dh_cfg_t                  vec_cfg_o,
    output dh_ctx_t                  ctx_o,
    output logic                     vec_in_o
);

  localparam int unsigned LATENCY = 1;
  localparam int unsigned GAP_W = $clog2(VEC_II);

  logic    [  GAP_W-1:0] gap_q;
  logic                  gap_done;
  logic                  accept;
  dh_err_e               err;

  logic                  vec_valid_q;
  logic    [ SLOT_W-1:0] vec_slot_q;
  logic    [TONE_AW-1:0] vec_tone_q;
  logic                  vec_bank_q;
  dh_err_e               vec_err_q;
  dh_iq_t  [  N_ANT-1:0] vec_y_q;
  dh_cfg_t               vec_cfg_q;
  dh_ctx_t               ctx_q;

  // Pacing and credit
  assign gap_done = (gap_q == '0);
  // The synchronized reset releases on a clock edge, so the port is ready from the first cycle after it
  assign s_y_tready_o = rst_ni && credit_ok_i && gap_done;
  assign accept = s_y_tvalid_i && s_y_tready_o;
  assign alloc_o = accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (accept) begin
      gap_q <= GAP_W'(VEC_II - 1);
    end else if (!gap_done) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Error code, first matching case
  always_comb begin
    if (!active_valid_i) begin
      err = DH_ERR_NO_SET;
    end else if (32'(s_y_tuser_i.tone) >= N_TONES) begin
      err = DH_ERR_TONE;
    end else begin
      err = DH_ERR_NONE;
    end
  end

  // Snapshot at acceptance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_valid_q <= 1'b0;
    end else begin
      vec_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      vec_slot_q <= alloc_slot_i;
      vec_tone_q <= s_y_tuser_i.tone[TONE_AW-1:0];
      vec_bank_q <= active_bank_i;
      vec_err_q  <= err;
      vec_y_q    <= s_y_tdata_i;
      vec_cfg_q  <= cfg_i;
      ctx_q.last <= s_y_tlast_i;
      ctx_q.bank <= active_bank_i;
      ctx_q.tag  <= s_y_tuser_i.tag;
      ctx_q.tone <= s_y_tuser_i.tone;
    end
  end

  assign vec_valid_o = vec_valid_q;
  assign vec_slot_o = vec_slot_q;
  assign vec_tone_o = vec_tone_q;
  assign vec_bank_o = vec_bank_q;
  assign vec_err_o = vec_err_q;
  assign vec_y_o = vec_y_q;
  assign vec_cfg_o = vec_cfg_q;
  assign ctx_o = ctx_q;
  assign vec_in_o = vec_valid_q;

  // Upstream handshake
  logic [$bits(s_y_tdata_i)+$bits(s_y_tuser_i):0] input_beat;
  assign input_beat = {s_y_tdata_i, s_y_tuser_i, s_y_tlast_i};
  `DH_ASSERT_STABLE(InputStable, s_y_tvalid_i, s_y_tready_o, input_beat)
  `DH_ASSERT_KNOWN(InputValidKnown, s_y_tvalid_i)

  // Pacing and credit
  `DH_ASSERT(AcceptNeedsCredit, accept |-> credit_ok_i)
  `DH_ASSERT(AcceptSpacing, accept |=> !accept [* (VEC_II - 1)])
  `DH_ASSERT(OutputFollowsAccept, vec_valid_o |-> $past(accept, LATENCY))
  `DH_ASSERT(SlotFollowsAccept, vec_valid_o |-> (vec_slot_o == $past(alloc_slot_i, LATENCY)))
  `DH_ASSERT(ErrorCodeLegal, vec_valid_o |-> (vec_err_o != DH_ERR_UNWRITTEN))
  `DH_ASSERT_KNOWN(OutputValidKnown, vec_valid_o)
  `DH_COVER(AcceptEveryInterval, accept ##VEC_II accept)

endmodule
