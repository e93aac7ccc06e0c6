// Channel preprocessor: sorted MMSE QR of one tone every CHAN_II cycles, at a fixed latency
//
// A tone enters with its token, which walks a shift register for LATENCY cycles; every unit acts
// at fixed offsets of it. The block exponent is found first and H and nvar are scaled by it, then
// the Gram unit sorts the columns and forms the augmented Gram matrix, and N_ANT column steps,
// PERIOD cycles apart, each factor one layer and update the rest. The record is assembled in a
// small array indexed by a tone slot, because its fields are produced up to LATENCY cycles apart
// and several tones are in flight.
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

  // Gram lanes: all columns at once, or two lanes reused over a long tone interval
  localparam int unsigned GRAM_LANES = (CHAN_II >= 8 * N_ANT) ? 2 : N_ANT;
  localparam int unsigned GRAM_GROUPS = N_ANT / GRAM_LANES +
      (N_ANT * (N_ANT - 1) / 2 + GRAM_LANES / 2 - 1) / (GRAM_LANES / 2);

  // Schedule. The Gram unit starts GRAM_OFF cycles after the tone, once the exponent is known, and
  // has its lane sums SUM_OFF cycles after that. A column step has its reciprocal at INV_OFF and
  // its first scaled item STEP_OUT cycles after its start, and the next pivot UPDATE_DELAY later.
  localparam int unsigned GRAM_OFF = 2;
  localparam int unsigned SUM_OFF = 5;
  localparam int unsigned PIVOT_OFF = SUM_OFF + N_ANT / GRAM_LANES + 1;
  localparam int unsigned S_COPY = SUM_OFF + GRAM_GROUPS;
  localparam int unsigned T_COPY = (CHAN_II < 23 + N_ANT) ? CHAN_II : 23 + N_ANT;
  localparam int unsigned INV_OFF = 2 * SQRT_W / 4 + INVR_W / 2;
  localparam int unsigned STEP_OUT = INV_OFF + 5;
  localparam int unsigned UPDATE_DELAY = 5;
  localparam int unsigned PERIOD = STEP_OUT + UPDATE_DELAY;
  // The first step reads the pivot row of S from offset INV_OFF and T from N_ANT - 1 later
  localparam int S_READY = int'(S_COPY) + 1 - int'(INV_OFF);
  localparam int T_READY = int'(T_COPY) + 2 - int'(INV_OFF) - int'(N_ANT);
  localparam int STEP0_LOW = (S_READY > int'(PIVOT_OFF)) ? S_READY : int'(PIVOT_OFF);
  localparam int unsigned STEP0_OFF = (T_READY > STEP0_LOW) ? T_READY : STEP0_LOW;
  localparam int unsigned STEP0_BASE = GRAM_OFF + STEP0_OFF;
  // The first step reads the last item of T no later than the cycle in which the Gram unit copies
  // the next tone of the same bank into it
  localparam int unsigned T_LAST_READ = STEP0_OFF + STEP_OUT + N_ANT * N_ANT - 2;
  localparam int unsigned T_BANKS = (CHAN_II >= STEP_OUT + N_ANT * N_ANT) ? 1 : 2;
  localparam int unsigned T_REUSE = T_COPY + T_BANKS * CHAN_II;
  localparam int unsigned LATENCY = STEP0_BASE + (N_ANT - 1) * PERIOD + STEP_OUT + N_ANT;
  localparam int unsigned TOK_N = LATENCY + 1;
  localparam int unsigned SLOTS_NEEDED = (LATENCY + CHAN_II) / CHAN_II;
  localparam int unsigned TONE_SLOT_W = (SLOTS_NEEDED > 2) ? $clog2(SLOTS_NEEDED) : 1;
  localparam int unsigned N_TRI = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned N_T = N_ANT * N_ANT;

  // Entries a record group needs: tones in flight from its first write to the output, as a power of two
  function automatic int unsigned group_depth(input int unsigned first);
    int unsigned need;
    int unsigned depth;
    need  = (LATENCY - first) / CHAN_II + 1;
    depth = 1;
    while (depth < need) begin
      depth = depth * 2;
    end
    return depth;
  endfunction

  function automatic int unsigned group_index(input logic [TONE_SLOT_W-1:0] slot,
                                              input int unsigned depth);
    return int'(slot) & (depth - 1);
  endfunction

  // Negation of Q's imaginary part, with -(-2^15) saturated to 2^15 - 1
  function automatic logic signed [Q_W-1:0] negate_saturated(input logic signed [Q_W-1:0] value);
    if (value == {1'b1, {(Q_W - 1) {1'b0}}}) begin
      return {1'b0, {(Q_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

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

  // Block exponent: the number of bits of the largest component magnitude equals that of the OR
  // of all magnitudes, so an OR tree takes the place of a tree of comparators
  localparam int unsigned LEN_W = $clog2(IQ_W + 1);

  function automatic logic [IQ_W-1:0] magnitude(input logic signed [IQ_W-1:0] value);
    return value[IQ_W-1] ? IQ_W'(-value) : IQ_W'(value);
  endfunction

  function automatic logic [LEN_W-1:0] bit_length(input logic [IQ_W-1:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int unsigned b = 0; b < IQ_W; b++) begin
      if (value[b]) begin
        length = LEN_W'(b + 1);
      end
    end
    return length;
  endfunction

  dh_iq_t [N_ANT-1:0][N_ANT-1:0] h_hold_q;
  logic [NVAR_W-1:0] nvar_hold_q;
  logic [IQ_W-1:0] magnitude_or;
  logic [LEN_W-1:0] h_length;
  logic [LEN_W-1:0] nvar_length;
  logic [BEXP_W-1:0] h_exponent;
  logic [BEXP_W-1:0] nvar_exponent;
  logic [BEXP_W-1:0] bexp_q;

  always_ff @(posedge clk_i) begin
    if (tone_valid_i) begin
      h_hold_q    <= tone_h_i;
      nvar_hold_q <= tone_nvar_i;
    end
  end

  always_comb begin
    magnitude_or = '0;
    for (int unsigned c = 0; c < N_ANT; c++) begin
      for (int unsigned r = 0; r < N_ANT; r++) begin
        magnitude_or = magnitude_or | magnitude(h_hold_q[c][r].re) | magnitude(h_hold_q[c][r].im);
      end
    end
    h_length    = bit_length(magnitude_or);
    nvar_length = bit_length(nvar_hold_q);
    if (h_length == '0) begin
      h_exponent = BEXP_W'(EXP_MAX);
    end else if (h_length >= LEN_W'(IQ_W - 1)) begin
      h_exponent = '0;
    end else begin
      h_exponent = BEXP_W'(LEN_W'(IQ_W - 1) - h_length);
    end
    if (nvar_length == '0) begin
      nvar_exponent = BEXP_W'(EXP_MAX);
    end else begin
      nvar_exponent = BEXP_W'((LEN_W'(NVAR_W) - nvar_length) >> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid[1]) begin
      bexp_q <= (h_exponent < nvar_exponent) ? h_exponent : nvar_exponent;
    end
  end

  // Scaled channel and noise; both fit their formats, so the shifts lose no bit
  dh_iq_t [N_ANT-1:0][N_ANT-1:0] h_scaled;
  logic [NVAR_W-1:0] nvar_scaled;

  always_comb begin
    for (int unsigned c = 0; c < N_ANT; c++) begin
      for (int unsigned r = 0; r < N_ANT; r++) begin
        h_scaled[c][r].re = h_hold_q[c][r].re <<< bexp_q;
        h_scaled[c][r].im = h_hold_q[c][r].im <<< bexp_q;
      end
    end
    nvar_scaled = nvar_hold_q << {bexp_q, 1'b0};
  end

  // Gram matrix, sort, gains
  logic signed [S_W-1:0] pivot[N_ANT+1];
  logic [N_TRI-1:0] s_en;
  logic s_bank;
  logic [N_TRI-1:0][S_W-1:0] s_re;
  logic [N_TRI-1:0][S_W-1:0] s_im;
  logic [N_T-1:0] t_en;
  logic t_bank;
  logic [N_T-1:0][T_W-1:0] t_re;
  logic [N_T-1:0][T_W-1:0] t_im;

  // Links between the steps, one entry per cycle
  logic [N_TRI-1:0] link_s_en[N_ANT+1];
  logic link_s_bank[N_ANT+1];
  logic signed [S_W-1:0] link_s_re[N_ANT+1];
  logic signed [S_W-1:0] link_s_im[N_ANT+1];
  logic [N_T-1:0] link_t_en[N_ANT+1];
  logic link_t_bank[N_ANT+1];
  logic signed [T_W-1:0] link_t_re[N_ANT+1];
  logic signed [T_W-1:0] link_t_im[N_ANT+1];

  assign link_s_en[0]   = '0;
  assign link_s_bank[0] = 1'b0;
  assign link_s_re[0]   = '0;
  assign link_s_im[0]   = '0;
  assign link_t_en[0]   = '0;
  assign link_t_bank[0] = 1'b0;
  assign link_t_re[0]   = '0;
  assign link_t_im[0]   = '0;

  logic perm_wr;
  logic [TONE_SLOT_W-1:0] perm_slot;
  logic [N_ANT-1:0][ANT_W-1:0] perm;
  logic gain_wr;
  logic [TONE_SLOT_W-1:0] gain_slot;
  logic [N_ANT-1:0][GAIN_W-1:0] gain;
  logic [INVN_W-1:0] inv_nvar;

  dh_chan_gram #(
      .TOK_N      (TOK_N - GRAM_OFF),
      .TONE_SLOT_W(TONE_SLOT_W),
      .S_W        (S_W),
      .T_W        (T_W),
      .T_COPY     (T_COPY),
      .N_LANE     (GRAM_LANES)
  ) u_gram (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tok_valid_i  (tok_valid[TOK_N-1:GRAM_OFF]),
      .tok_slot_i   (tok_slot[TOK_N-1:GRAM_OFF]),
      .scaled_h_i   (h_scaled),
      .scaled_nvar_i(nvar_scaled),
      .tone_nvar_i  (nvar_hold_q),
      .d_o          (pivot[0]),
      .s_wr_en_o    (s_en),
      .s_wr_bank_o  (s_bank),
      .s_wr_re_o    (s_re),
      .s_wr_im_o    (s_im),
      .t_wr_en_o    (t_en),
      .t_wr_bank_o  (t_bank),
      .t_wr_re_o    (t_re),
      .t_wr_im_o    (t_im),
      .perm_wr_o    (perm_wr),
      .perm_slot_o  (perm_slot),
      .perm_o       (perm),
      .gain_wr_o    (gain_wr),
      .gain_slot_o  (gain_slot),
      .gain_o       (gain),
      .inv_nvar_o   (inv_nvar)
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
    // Only the first step is loaded by the Gram unit
    localparam bit FIRST = (k == 0);

    dh_chan_column_step #(
        .ROW        (k),
        .BASE       (STEP0_BASE + k * PERIOD),
        .TOK_N      (TOK_N),
        .TONE_SLOT_W(TONE_SLOT_W),
        .S_W        (S_W),
        .T_W        (T_W)
    ) u_step (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .tok_valid_i  (tok_valid),
        .tok_slot_i   (tok_slot),
        .d_i          (pivot[k]),
        .s_wr_en_i    (FIRST ? s_en : '0),
        .s_wr_bank_i  (FIRST ? s_bank : 1'b0),
        .s_wr_re_i    (FIRST ? s_re : '0),
        .s_wr_im_i    (FIRST ? s_im : '0),
        .t_wr_en_i    (FIRST ? t_en : '0),
        .t_wr_bank_i  (FIRST ? t_bank : 1'b0),
        .t_wr_re_i    (FIRST ? t_re : '0),
        .t_wr_im_i    (FIRST ? t_im : '0),
        .s_link_en_i  (link_s_en[k]),
        .s_link_bank_i(link_s_bank[k]),
        .s_link_re_i  (link_s_re[k]),
        .s_link_im_i  (link_s_im[k]),
        .t_link_en_i  (link_t_en[k]),
        .t_link_bank_i(link_t_bank[k]),
        .t_link_re_i  (link_t_re[k]),
        .t_link_im_i  (link_t_im[k]),
        .d_o          (pivot[k+1]),
        .next_s_en_o  (link_s_en[k+1]),
        .next_s_bank_o(link_s_bank[k+1]),
        .next_s_re_o  (link_s_re[k+1]),
        .next_s_im_o  (link_s_im[k+1]),
        .next_t_en_o  (link_t_en[k+1]),
        .next_t_bank_o(link_t_bank[k+1]),
        .next_t_re_o  (link_t_re[k+1]),
        .next_t_im_o  (link_t_im[k+1]),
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
  end

  // Record assembly. Each group of fields has its own array, as deep as the number of tones that
  // can be in flight between its first write and the output (rounded up to a power of two, so the
  // low bits of the tone slot index it). The whole record in one array would hold every field for
  // the full latency.
  localparam int unsigned EARLY_DEPTH = group_depth(0);

  typedef struct packed {
    logic [TONE_AW-1:0]           tone;
    logic [NVAR_W-1:0]            nvar;
    logic [N_ANT-1:0][ANT_W-1:0]  perm;
    logic [N_ANT-1:0][GAIN_W-1:0] gain;
    logic [INVN_W-1:0]            inv_nvar;
    logic [BEXP_W-1:0]            bexp;
  } early_t;

  early_t early_q[EARLY_DEPTH];
  early_t early;
  logic [TONE_SLOT_W-1:0] out_slot;

  assign out_slot = tok_slot_q[LATENCY];

  always_ff @(posedge clk_i) begin
    if (tone_valid_i) begin
      early_q[group_index(slot_q, EARLY_DEPTH)].tone <= tone_index_i;
      early_q[group_index(slot_q, EARLY_DEPTH)].nvar <= tone_nvar_i;
    end
    if (tok_valid[GRAM_OFF]) begin
      early_q[group_index(tok_slot[GRAM_OFF], EARLY_DEPTH)].bexp <= bexp_q;
    end
    if (perm_wr) begin
      early_q[group_index(perm_slot, EARLY_DEPTH)].perm <= perm;
    end
    if (gain_wr) begin
      early_q[group_index(gain_slot, EARLY_DEPTH)].gain     <= gain;
      early_q[group_index(gain_slot, EARLY_DEPTH)].inv_nvar <= inv_nvar;
    end
  end

  assign early = early_q[group_index(out_slot, EARLY_DEPTH)];

  dh_roff_t [N_OFF-1:0] rec_roff;
  logic [N_ANT-1:0][RD_W-1:0] rec_rdiag;
  logic [N_ANT-1:0][INVR_W-1:0] rec_invr;
  dh_q_t [N_ANT-1:0][N_ANT-1:0] rec_qh;

  for (genvar k = 0; k < N_ANT; k++) begin : g_layer
    localparam int unsigned DIAG_FIRST = STEP0_BASE + k * PERIOD + SQRT_W / 2;
    localparam int unsigned ROW_FIRST = STEP0_BASE + k * PERIOD + STEP_OUT;
    localparam int unsigned DIAG_DEPTH = group_depth(DIAG_FIRST);
    localparam int unsigned ROW_DEPTH = group_depth(ROW_FIRST);

    // Diagonal and its reciprocal
    logic [  RD_W-1:0] rdiag_q[DIAG_DEPTH];
    logic [INVR_W-1:0] invr_q [DIAG_DEPTH];

    always_ff @(posedge clk_i) begin
      if (rdiag_wr[k]) begin
        rdiag_q[group_index(rdiag_slot[k], DIAG_DEPTH)] <= rdiag[k];
      end
      if (invr_wr[k]) begin
        invr_q[group_index(invr_slot[k], DIAG_DEPTH)] <= invr[k];
      end
    end

    assign rec_rdiag[k] = rdiag_q[group_index(out_slot, DIAG_DEPTH)];
    assign rec_invr[k]  = invr_q[group_index(out_slot, DIAG_DEPTH)];

    // Column of Q^H, conjugated as it is stored
    dh_q_t [N_ANT-1:0] qh_q[ROW_DEPTH];

    always_ff @(posedge clk_i) begin
      for (int unsigned r = 0; r < N_ANT; r++) begin
        if (q_wr[k][r]) begin
          qh_q[group_index(q_slot[k], ROW_DEPTH)][r].re <= q[k].re;
          qh_q[group_index(q_slot[k], ROW_DEPTH)][r].im <= negate_saturated(q[k].im);
        end
      end
    end

    assign rec_qh[k] = qh_q[group_index(out_slot, ROW_DEPTH)];

    // Off-diagonal row r_off(k, j), j > k
    if (k + 1 < N_ANT) begin : g_row
      dh_roff_t [N_ANT-2-k:0] row_q[ROW_DEPTH];

      always_ff @(posedge clk_i) begin
        for (int unsigned j = k + 1; j < N_ANT; j++) begin
          if (roff_wr[k][j]) begin
            row_q[group_index(roff_slot[k], ROW_DEPTH)][j-k-1] <= roff[k];
          end
        end
      end

      for (genvar j = k + 1; j < N_ANT; j++) begin : g_entry
        assign rec_roff[tri_index(k, j)] = row_q[group_index(out_slot, ROW_DEPTH)][j-k-1];
      end
    end

    // No tone of this group is overwritten before the record leaves
    `DH_ASSERT(DiagDepth, $countones(tok_valid[LATENCY:DIAG_FIRST]) <= DIAG_DEPTH)
    `DH_ASSERT(RowDepth, $countones(tok_valid[LATENCY:ROW_FIRST]) <= ROW_DEPTH)
  end

  always_comb begin
    rec_o.perm     = early.perm;
    rec_o.qh       = rec_qh;
    rec_o.r_diag   = rec_rdiag;
    rec_o.inv_r    = rec_invr;
    rec_o.r_off    = rec_roff;
    rec_o.gain     = early.gain;
    rec_o.nvar     = early.nvar;
    rec_o.inv_nvar = early.inv_nvar;
    rec_o.bexp     = early.bexp;
  end

  assign rec_valid_o = tok_valid_q[LATENCY];
  assign rec_tone_o  = early.tone;
  assign busy_o      = |tok_valid_q[LATENCY-1:1];

  // The scaled inputs keep every bit
  function automatic logic scale_exact(input dh_iq_t [N_ANT-1:0][N_ANT-1:0] scaled,
                                       input dh_iq_t [N_ANT-1:0][N_ANT-1:0] original,
                                       input logic [BEXP_W-1:0] exponent);
    for (int unsigned c = 0; c < N_ANT; c++) begin
      for (int unsigned r = 0; r < N_ANT; r++) begin
        if (((scaled[c][r].re >>> exponent) != original[c][r].re) ||
            ((scaled[c][r].im >>> exponent) != original[c][r].im)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `DH_ASSERT(ChannelScaleExact, tok_valid_q[GRAM_OFF] |-> scale_exact(h_scaled, h_hold_q, bexp_q))
  `DH_ASSERT(NoiseScaleExact,
             tok_valid_q[GRAM_OFF] |-> ((nvar_scaled >> {bexp_q, 1'b0}) == nvar_hold_q))

  `DH_ASSERT(EarlyDepth, $countones(tok_valid[LATENCY:0]) <= EARLY_DEPTH)

  if (T_LAST_READ > T_REUSE) begin : g_schedule_error
    $error("first column step reads T after its bank is reloaded");
  end

  // Tones come at most one per CHAN_II cycles
  `DH_ASSERT(ToneSpacing, tone_valid_i |-> (tok_valid_q[CHAN_II-1:1] == '0))
  for (genvar k = 0; k < N_ANT; k++) begin : g_check
    `DH_ASSERT(RecordDiagonalFloor, rec_valid_o |-> (rec_o.r_diag[k] >= RD_W'(128)))
  end
  `DH_ASSERT_KNOWN(RecordKnown, rec_valid_o ? rec_o : '0)

endmodule
