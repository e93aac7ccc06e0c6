// Channel preprocessor: sorted MMSE QR of one tone every CHAN_II cycles, at a fixed latency
//
// A tone enters with its token, which walks a shift register for LATENCY cycles; every unit acts
// at fixed offsets of it. The Gram unit sorts the columns and forms the augmented Gram matrix,
// then N_ANT column steps, PERIOD cycles apart, each factor one layer and update the rest. The
// record is assembled in a small array indexed by a tone slot, because its fields are produced
// up to LATENCY cycles apart and several tones are in flight.
`include "dh_assert.svh"

module dh_chan_preproc
  import dh_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  tone_valid_i,
    input  logic         [TONE_AW-1:0]            tone_index_i,
    input  dh_iq_t       [  N_ANT-1:0][N_ANT-1:0] tone_h_i,
    input  logic         [ NVAR_W-1:0]            tone_nvar_i,
    output logic                                  rec_valid_o,
    output logic         [TONE_AW-1:0]            rec_tone_o,
    output dh_chan_rec_t                          rec_o,
    output logic                                  busy_o
);

  // Schedule
  localparam int unsigned PIVOT_OFF = 6;
  localparam int unsigned STEP_OUT = 2 * RD_W / 4 + INVR_W / 2 + 4;
  localparam int unsigned PERIOD = STEP_OUT + 3;
  localparam int unsigned LATENCY = PIVOT_OFF + (N_ANT - 1) * PERIOD + STEP_OUT + N_ANT;
  localparam int unsigned TOK_N = LATENCY + 1;
  localparam int unsigned S_COPY = N_ANT + 4;
  localparam int unsigned T_COPY = (CHAN_II < 23 + N_ANT) ? CHAN_II : 23 + N_ANT;
  localparam int unsigned SLOTS_NEEDED = (LATENCY + CHAN_II) / CHAN_II;
  localparam int unsigned TONE_SLOT_W = (SLOTS_NEEDED > 2) ? $clog2(SLOTS_NEEDED) : 1;
  localparam int unsigned SLOTS = 1 << TONE_SLOT_W;
  localparam int unsigned N_TRI = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned N_T = N_ANT * N_ANT;

  // Internal widths of S (Gram and Schur complements) and T (scaled columns)
  localparam int unsigned S_W = 41 + $clog2(N_ANT);
  localparam int unsigned T_W = 36 + $clog2(N_ANT);

  // Tone tokens
  logic [TOK_N-1:1] tok_valid_q;
  logic [TOK_N-1:1][TONE_SLOT_W-1:0] tok_slot_q;
  logic [TOK_N-1:0] tok_valid;
  logic [TOK_N-1:0][TONE_SLOT_W-1:0] tok_slot;
  logic [TONE_SLOT_W-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= '0;
      tok_slot_q  <= '0;
      slot_q      <= '0;
    end else begin
      tok_valid_q <= tok_valid[TOK_N-2:0];
      tok_slot_q  <= tok_slot[TOK_N-2:0];
      if (tone_valid_i) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  assign tok_valid = {tok_valid_q, tone_valid_i};
  assign tok_slot  = {tok_slot_q, slot_q};

  // Gram matrix, sort, gains
  logic signed [S_W-1:0] pivot[N_ANT+1];
  logic [N_TRI-1:0] s_en[N_ANT];
  logic s_bank[N_ANT];
  logic [N_TRI-1:0][S_W-1:0] s_re[N_ANT];
  logic [N_TRI-1:0][S_W-1:0] s_im[N_ANT];
  logic [N_T-1:0] t_en[N_ANT];
  logic t_bank[N_ANT];
  logic [N_T-1:0][T_W-1:0] t_re[N_ANT];
  logic [N_T-1:0][T_W-1:0] t_im[N_ANT];

  logic perm_wr;
  logic [TONE_SLOT_W-1:0] perm_slot;
  logic [N_ANT-1:0][ANT_W-1:0] perm;
  logic gain_wr;
  logic [TONE_SLOT_W-1:0] gain_slot;
  logic [N_ANT-1:0][GAIN_W-1:0] gain;
  logic [INVN_W-1:0] inv_nvar;

  dh_chan_gram #(
      .TOK_N      (TOK_N),
      .TONE_SLOT_W(TONE_SLOT_W),
      .S_W        (S_W),
      .T_W        (T_W),
      .S_COPY     (S_COPY),
      .T_COPY     (T_COPY),
      .PIVOT_OFF  (PIVOT_OFF)
  ) u_gram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tok_valid_i(tok_valid),
      .tok_slot_i (tok_slot),
      .tone_h_i   (tone_h_i),
      .tone_nvar_i(tone_nvar_i),
      .d_o        (pivot[0]),
      .s_wr_en_o  (s_en[0]),
      .s_wr_bank_o(s_bank[0]),
      .s_wr_re_o  (s_re[0]),
      .s_wr_im_o  (s_im[0]),
      .t_wr_en_o  (t_en[0]),
      .t_wr_bank_o(t_bank[0]),
      .t_wr_re_o  (t_re[0]),
      .t_wr_im_o  (t_im[0]),
      .perm_wr_o  (perm_wr),
      .perm_slot_o(perm_slot),
      .perm_o     (perm),
      .gain_wr_o  (gain_wr),
      .gain_slot_o(gain_slot),
      .gain_o     (gain),
      .inv_nvar_o (inv_nvar)
  );

  // Column steps
  logic rdiag_wr[N_ANT];
  logic [TONE_SLOT_W-1:0] rdiag_slot[N_ANT];
  logic [RD_W-1:0] rdiag[N_ANT];
  logic invr_wr[N_ANT];
  logic [TONE_SLOT_W-1:0] invr_slot[N_ANT];
  logic [INVR_W-1:0] invr[N_ANT];
  logic [N_ANT-1:0] roff_wr[N_ANT];
  logic [TONE_SLOT_W-1:0] roff_slot[N_ANT];
  dh_roff_t roff[N_ANT];
  logic [N_ANT-1:0] q_wr[N_ANT];
  logic [TONE_SLOT_W-1:0] q_slot[N_ANT];
  dh_q_t q[N_ANT];

  for (genvar k = 0; k < N_ANT; k++) begin : g_step
    // The last step has no next step, so its outputs of this group stay unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic [N_TRI-1:0] next_s_en;
    logic next_s_bank;
    logic signed [S_W-1:0] next_s_re;
    logic signed [S_W-1:0] next_s_im;
    logic [N_T-1:0] next_t_en;
    logic next_t_bank;
    logic signed [T_W-1:0] next_t_re;
    logic signed [T_W-1:0] next_t_im;
    /* verilator lint_on UNUSEDSIGNAL */

    dh_chan_column_step #(
        .ROW   (k),
        .BASE  (PIVOT_OFF + k * PERIOD),
        .TOK_N (TOK_N),
        .TONE_SLOT_W(TONE_SLOT_W),
        .S_W   (S_W),
        .T_W   (T_W)
    ) u_step (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .tok_valid_i  (tok_valid),
        .tok_slot_i   (tok_slot),
        .d_i          (pivot[k]),
        .s_wr_en_i    (s_en[k]),
        .s_wr_bank_i  (s_bank[k]),
        .s_wr_re_i    (s_re[k]),
        .s_wr_im_i    (s_im[k]),
        .t_wr_en_i    (t_en[k]),
        .t_wr_bank_i  (t_bank[k]),
        .t_wr_re_i    (t_re[k]),
        .t_wr_im_i    (t_im[k]),
        .d_o          (pivot[k+1]),
        .next_s_en_o  (next_s_en),
        .next_s_bank_o(next_s_bank),
        .next_s_re_o  (next_s_re),
        .next_s_im_o  (next_s_im),
        .next_t_en_o  (next_t_en),
        .next_t_bank_o(next_t_bank),
        .next_t_re_o  (next_t_re),
        .next_t_im_o  (next_t_im),
        .rdiag_wr_o   (rdiag_wr[k]),
        .rdiag_slot_o (rdiag_slot[k]),
        .rdiag_o      (rdiag[k]),
        .invr_wr_o    (invr_wr[k]),
        .invr_slot_o  (invr_slot[k]),
        .invr_o       (invr[k]),
        .roff_wr_o    (roff_wr[k]),
        .roff_slot_o  (roff_slot[k]),
        .roff_o       (roff[k]),
        .q_wr_o       (q_wr[k]),
        .q_slot_o     (q_slot[k]),
        .q_o          (q[k])
    );

    // The update lanes write one entry per cycle into the next step
    if (k + 1 < N_ANT) begin : g_link
      assign s_en[k+1]   = next_s_en;
      assign s_bank[k+1] = next_s_bank;
      assign s_re[k+1]   = {N_TRI{next_s_re}};
      assign s_im[k+1]   = {N_TRI{next_s_im}};
      assign t_en[k+1]   = next_t_en;
      assign t_bank[k+1] = next_t_bank;
      assign t_re[k+1]   = {N_T{next_t_re}};
      assign t_im[k+1]   = {N_T{next_t_im}};
    end
  end

  // Record assembly by tone slot
  dh_chan_rec_t rec_q[SLOTS];
  logic [TONE_AW-1:0] tone_q[SLOTS];

  always_ff @(posedge clk_i) begin
    if (tone_valid_i) begin
      tone_q[slot_q]     <= tone_index_i;
      rec_q[slot_q].nvar <= tone_nvar_i;
    end
    if (perm_wr) begin
      rec_q[perm_slot].perm <= perm;
    end
    if (gain_wr) begin
      rec_q[gain_slot].gain     <= gain;
      rec_q[gain_slot].inv_nvar <= inv_nvar;
    end
    for (int unsigned k = 0; k < N_ANT; k++) begin
      if (rdiag_wr[k]) begin
        rec_q[rdiag_slot[k]].r_diag[k] <= rdiag[k];
      end
      if (invr_wr[k]) begin
        rec_q[invr_slot[k]].inv_r[k] <= invr[k];
      end
      for (int unsigned j = k + 1; j < N_ANT; j++) begin
        if (roff_wr[k][j]) begin
          rec_q[roff_slot[k]].r_off[tri_index(k, j)] <= roff[k];
        end
      end
      for (int unsigned r = 0; r < N_ANT; r++) begin
        if (q_wr[k][r]) begin
          rec_q[q_slot[k]].qh[k][r].re <= q[k].re;
          rec_q[q_slot[k]].qh[k][r].im <= -q[k].im;
        end
      end
    end
  end

  assign rec_valid_o = tok_valid_q[LATENCY];
  assign rec_tone_o  = tone_q[tok_slot_q[LATENCY]];
  assign rec_o       = rec_q[tok_slot_q[LATENCY]];
  assign busy_o      = |tok_valid_q[LATENCY-1:1];

  // Tones come at most one per CHAN_II cycles
  `DH_ASSERT(ToneSpacing, tone_valid_i |-> (tok_valid_q[CHAN_II-1:1] == '0))
  for (genvar k = 0; k < N_ANT; k++) begin : g_check
    `DH_ASSERT(RecordDiagonalFloor, rec_valid_o |-> (rec_o.r_diag[k] >= RD_W'(128)))
  end
  `DH_ASSERT_KNOWN(RecordKnown, rec_valid_o ? rec_o : '0)

endmodule
