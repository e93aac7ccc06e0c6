// Channel beat assembly: columns of H into tones, with the alignment and order checks
//
// Beats are collected into a tone buffer in column order; a tone that breaks the order, names a
// tone index out of range or is cut by TLAST is dropped with its event, and beats are discarded
// until a column 0 comes. We pace column-0 beats to one per CHAN_II cycles and also count from the
// last emitted tone, so the preprocessor never sees two tones closer than CHAN_II even when the
// beats of a tone were spread out. A new set only starts when the store allows it, and nothing is
// accepted in the cycle that reports the end of a set, before the store has seen it.
`include "dh_assert.svh"

module dh_chan_ingress
  import dh_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   s_chan_tvalid_i,
    output logic                                   s_chan_tready_o,
    input  dh_iq_t        [  N_ANT-1:0]            s_chan_tdata_i,
    input  dh_chan_user_t                          s_chan_tuser_i,
    input  logic                                   s_chan_tlast_i,
    input  logic                                   start_allowed_i,
    output logic                                   set_start_o,
    output logic                                   set_end_o,
    output logic                                   tone_valid_o,
    output logic          [TONE_AW-1:0]            tone_index_o,
    output dh_iq_t        [  N_ANT-1:0][N_ANT-1:0] tone_h_o,
    output logic          [ NVAR_W-1:0]            tone_nvar_o,
    output logic                                   ev_align_o,
    output logic                                   ev_order_o,
    output logic                                   ev_tone_o,
    output logic                                   ev_tlast_o,
    output logic                                   tone_drop_o
);

  localparam int unsigned PACE_W = $clog2(CHAN_II + 1);
  localparam logic [PACE_W-1:0] COLUMN0_GAP = PACE_W'(CHAN_II - 1);
  localparam logic [PACE_W-1:0] EMIT_GAP = PACE_W'(CHAN_II - N_ANT);
  localparam logic [COL_W-1:0] LAST_COLUMN = COL_W'(N_ANT - 1);

  // Assembly state
  logic                           in_set_q;
  logic                           assembling_q;
  logic   [ COL_W-1:0]            column_q;
  logic   [TONE_W-1:0]            tone_q;
  logic   [NVAR_W-1:0]            nvar_q;
  dh_iq_t [ N_ANT-1:0][N_ANT-1:0] h_q;
  logic   [PACE_W-1:0]            column0_wait_q;
  logic   [PACE_W-1:0]            emit_wait_q;

  // Registered outputs
  logic                           set_start_q;
  logic                           set_end_q;
  logic                           tone_valid_q;
  logic                           ev_align_q;
  logic                           ev_order_q;
  logic                           ev_tone_q;
  logic                           ev_tlast_q;
  logic                           drop_q;
  logic                           extra_drop_q;

  // Handshake and pacing
  logic                           handshake;
  logic                           column0_beat;
  logic                           pace_ok;

  assign column0_beat = (s_chan_tuser_i.column == '0);
  assign pace_ok = (column0_wait_q == '0) && (emit_wait_q == '0);
  assign s_chan_tready_o = rst_ni && !set_end_q && (in_set_q || start_allowed_i) &&
      (pace_ok || !column0_beat);
  assign handshake = s_chan_tvalid_i && s_chan_tready_o;

  // Beat classification
  logic order_break;
  logic fresh;
  logic start_tone;
  logic misaligned;
  logic in_order;
  logic complete;
  logic out_of_range;
  logic cut;

  always_comb begin
    order_break  = handshake && assembling_q &&
        ((s_chan_tuser_i.column != column_q) || (s_chan_tuser_i.tone != tone_q));
    fresh = handshake && (!assembling_q || order_break);
    start_tone = fresh && column0_beat;
    misaligned = fresh && !column0_beat;
    in_order = handshake && assembling_q && !order_break;
    complete = in_order && (column_q == LAST_COLUMN);
    out_of_range = complete && (32'(tone_q) >= N_TONES);
    // TLAST before the last column cuts the tone in assembly (a new column 0 counts as one)
    cut = handshake && s_chan_tlast_i && (start_tone || (in_order && !complete));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_set_q       <= 1'b0;
      assembling_q   <= 1'b0;
      column_q       <= '0;
      column0_wait_q <= '0;
      emit_wait_q    <= '0;
      set_start_q    <= 1'b0;
      set_end_q      <= 1'b0;
      tone_valid_q   <= 1'b0;
      ev_align_q     <= 1'b0;
      ev_order_q     <= 1'b0;
      ev_tone_q      <= 1'b0;
      ev_tlast_q     <= 1'b0;
      drop_q         <= 1'b0;
      extra_drop_q   <= 1'b0;
    end else begin
      // Set boundaries
      set_start_q <= handshake && !in_set_q;
      set_end_q   <= handshake && s_chan_tlast_i;
      if (handshake) begin
        in_set_q <= !s_chan_tlast_i;
      end

      // Tone assembly
      if (start_tone) begin
        assembling_q <= !cut;
        column_q     <= COL_W'(1);
      end else if (in_order) begin
        assembling_q <= !complete && !cut;
        column_q     <= column_q + 1'b1;
      end else if (order_break) begin
        assembling_q <= 1'b0;
      end

      // Pacing
      if (start_tone) begin
        column0_wait_q <= COLUMN0_GAP;
      end else if (column0_wait_q != '0) begin
        column0_wait_q <= column0_wait_q - 1'b1;
      end
      if (complete && !out_of_range) begin
        emit_wait_q <= EMIT_GAP;
      end else if (emit_wait_q != '0) begin
        emit_wait_q <= emit_wait_q - 1'b1;
      end

      // Events; an order break and a cut new tone drop two tones in one beat
      tone_valid_q <= complete && !out_of_range;
      ev_align_q   <= misaligned;
      ev_order_q   <= order_break;
      ev_tone_q    <= out_of_range;
      ev_tlast_q   <= handshake && s_chan_tlast_i && !complete;
      drop_q       <= order_break || out_of_range || cut || extra_drop_q;
      extra_drop_q <= order_break && cut;
    end
  end

  // Tone buffer
  always_ff @(posedge clk_i) begin
    if (start_tone) begin
      tone_q <= s_chan_tuser_i.tone;
      nvar_q <= s_chan_tuser_i.nvar;
      h_q[0] <= s_chan_tdata_i;
    end else if (in_order) begin
      h_q[column_q[ANT_W-1:0]] <= s_chan_tdata_i;
    end
  end

  assign set_start_o  = set_start_q;
  assign set_end_o    = set_end_q;
  assign tone_valid_o = tone_valid_q;
  assign tone_index_o = tone_q[TONE_AW-1:0];
  assign tone_h_o     = h_q;
  assign tone_nvar_o  = nvar_q;
  assign ev_align_o   = ev_align_q;
  assign ev_order_o   = ev_order_q;
  assign ev_tone_o    = ev_tone_q;
  assign ev_tlast_o   = ev_tlast_q;
  assign tone_drop_o  = drop_q;

  // Handshake and pacing checks
  `DH_ASSERT_STABLE(ChanStable, s_chan_tvalid_i, s_chan_tready_o, {s_chan_tdata_i, s_chan_tuser_i,
                                                                   s_chan_tlast_i})
  `DH_ASSERT(ColumnZeroPaced, (handshake && column0_beat) |-> pace_ok)
  `DH_ASSERT(ToneSpacing, tone_valid_q |=> !tone_valid_q [* (CHAN_II - 1)])
  `DH_ASSERT(NoBeatAfterEnd, set_end_q |-> !handshake)
  `DH_ASSERT(StartOnlyWhenAllowed, (handshake && !in_set_q) |-> start_allowed_i)
  `DH_ASSERT(ColumnAfterFirst, assembling_q |-> (column_q != '0))

endmodule
