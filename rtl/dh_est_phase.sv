// Pilot pass: common phase and phase slope of each data symbol from its pilots, and the tracking loop.
// The front (dh_est_phase_pilots) reads and correlates a symbol's pilots. Here we turn them back by the
// loop's prediction in the CORDIC, vector their sum and each pilot for the residual phase and slope,
// update the loop state of the symbol's context and send the symbol on to the data pass. The front takes
// the next symbol as soon as this half has read its correlations, so the two halves overlap.
`include "dh_assert.svh"

module dh_est_phase
  import dh_pkg::IQ_W;
  import dh_pkg::TAG_W;
  import dh_est_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Data symbols from the ingress
    input  logic              data_valid_i,
    output logic              data_ready_o,
    input  dh_est_data_desc_t data_desc_i,

    // Contexts
    input dh_est_cfg_t [N_CTX-1:0] ctx_cfg_i,
    input logic                    ctx_take_i,
    input logic                    ctx_take_id_i,

    // Pilot references and packet constants from the channel pass
    input dh_est_pilot_wr_t pilot_wr_i,
    input dh_est_packet_t   packet_i,

    // Slot read port
    output logic                               rd_en_o,
    output logic              [SLOT_IDX_W-1:0] rd_index_o,
    output logic              [   TONE_AW-1:0] rd_addr_o,
    input  dh_est_slot_word_t                  rd_data_i,

    // Symbols for the data pass
    output logic             rot_valid_o,
    input  logic             rot_ready_i,
    output dh_est_rot_desc_t rot_desc_o,

    output dh_est_phase_ev_t ev_o
);

  // Correlations from the front, normalized to 23 bits, with the sign (24), derotated (25) and summed
  localparam int unsigned CORR_W = GREF_W + IQ_W + 1 + ANT_W;
  localparam int unsigned SHIFT_W = $clog2(CORR_W + 1);
  localparam int unsigned NORM_BITS = 22;
  localparam int unsigned NORM_W = NORM_BITS + 1;
  localparam int unsigned PILOT_W = NORM_W + 1;
  localparam int unsigned ROT_W = PILOT_W + 1;
  localparam int unsigned SUM_W = ROT_W + PILOT_IDX_W;
  localparam int unsigned CORDIC_OUT_W = SUM_W + 2;

  // Angle products are split at bit 12 of the angle, to keep each multiplier short
  localparam int unsigned DK_W = TONE_AW + 1;
  localparam int unsigned TERM_W = ANGLE_W + DK_W;
  localparam int unsigned PIECE_ANGLE_W = 8;
  localparam int unsigned ANGLE_PROD_W = PIECE_ANGLE_W + 1 + DK_W;
  localparam int unsigned TERM_LOW_W = 2 * PIECE_ANGLE_W + 1 + DK_W;

  // Slope estimate: T in a split accumulator, T invQ from six slices, then the rounding shift
  localparam int unsigned T_W = TERM_W + PILOT_IDX_W;
  localparam int unsigned ACC_LO_W = 20;
  localparam int unsigned ACC_HI_W = T_W - ACC_LO_W;
  localparam int unsigned CHUNK_W = 13;
  localparam int unsigned INVQ_LO_W = 10;
  localparam int unsigned SLICE_W = CHUNK_W + INVQ_LO_W + 2;
  localparam int unsigned PIECE_W = 5;
  localparam int unsigned PIECE_PROD_W = CHUNK_W + PIECE_W + 2;
  localparam int unsigned CHUNK_PROD_W = CHUNK_W + INVQ_W + 1;
  localparam int unsigned GAIN_PROD_W = T_W + INVQ_W + 1;
  localparam int unsigned UPPER_W = GAIN_PROD_W - CHUNK_W;
  localparam int unsigned LOW_SPLIT = 20;
  localparam int unsigned LOW_W = LOW_SPLIT + CHUNK_W + 1;
  localparam int unsigned GAIN_PRE_SHIFT = 17;
  localparam int unsigned GAIN_SHIFTED_W = GAIN_PROD_W - GAIN_PRE_SHIFT;
  localparam int unsigned GAIN_STAGES = 10;
  localparam int unsigned SYMBOL_W = 16;

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [PILOT_W-1:0] pilot_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DK_W-1:0] dk_t;
  typedef logic signed [ANGLE_PROD_W-1:0] angle_prod_t;
  typedef logic signed [SLICE_W-1:0] slice_t;
  typedef logic signed [CHUNK_PROD_W-1:0] chunk_prod_t;
  typedef logic [ANGLE_W-1:0] angle_t;

  // CORDIC operations of the pass
  typedef enum logic [1:0] {
    OP_DEROTATE    = 2'd0,
    OP_PILOT_ANGLE = 2'd1,
    OP_SUM_ANGLE   = 2'd2
  } cordic_op_e;

  typedef struct packed {
    cordic_op_e             op;
    logic [PILOT_IDX_W-1:0] index;
    logic                   zero;
    dk_t                    dk;
  } cordic_tag_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DEROTATE,
    ST_ANGLES,
    ST_SLOPE,
    ST_GAIN,
    ST_ADD,
    ST_UPDATE,
    ST_SEND
  } state_e;

  // Per-context packet constants and loop state
  logic [N_CTX-1:0] refs_valid_q;
  logic [N_CTX-1:0][PILOT_CNT_W-1:0] n_pilots_q;
  logic [N_CTX-1:0][KBAR_W-1:0] kbar_q;
  logic [N_CTX-1:0] q_zero_q;
  logic [N_CTX-1:0][INVQ_W-1:0] inv_q_q;
  logic [N_CTX-1:0][QBITS_W-1:0] q_bits_q;
  angle_t [N_CTX-1:0] phase_q;
  angle_t [N_CTX-1:0] slope_q;
  angle_t [N_CTX-1:0] phase_rate_q;
  angle_t [N_CTX-1:0] slope_rate_q;
  logic [N_CTX-1:0][SYMBOL_W-1:0] last_symbol_q;
  logic [N_CTX-1:0] seen_symbol_q;

  // Symbol in the front
  logic front_idle;
  logic front_done;
  logic front_busy_q;
  logic [SLOT_IDX_W-1:0] front_slot_q;
  logic front_ctx_q;
  logic [TAG_W-1:0] front_tag_q;
  logic [TONE_AW:0] front_n_data_q;
  logic front_no_pilots_q;

  // Symbol in this half, with its context's constants, snapshot fields and loop state
  state_e state_q;
  logic [SLOT_IDX_W-1:0] sym_slot_q;
  logic sym_ctx_q;
  logic [TAG_W-1:0] sym_tag_q;
  logic [TONE_AW:0] sym_n_data_q;
  logic [PILOT_CNT_W-1:0] sym_n_pilots_q;
  logic [PILOT_CNT_W-1:0] n_pilots;
  logic [KBAR_W-1:0] sym_kbar_q;
  logic sym_q_zero_q;
  // invQ for the multipliers of each chunk of T, kept apart by synthesis so that none drives them all
  (* keep *) logic [2:0][INVQ_W-1:0] sym_inv_q_q;
  logic [QBITS_W-1:0] sym_q_bits_q;
  logic slope_en_q;
  logic [MAX_PILOTS-1:0] pilot_signs_q;
  logic [GAIN_SHIFT_W-1:0] phase_shift_q;
  logic [GAIN_SHIFT_W-1:0] slope_shift_q;
  angle_t old_phase_rate_q;
  angle_t old_slope_rate_q;
  angle_t phase_pred_q;
  angle_t neg_phase_pred_q;
  angle_t slope_pred_q;
  logic start;
  logic take;
  logic pass_marker;
  logic finish;
  logic [PILOT_CNT_W-1:0] issue_count_q;
  logic [PILOT_CNT_W-1:0] summed_count_q;
  logic [PILOT_CNT_W-1:0] theta_count_q;
  logic [PILOT_CNT_W-1:0] term_count_q;

  // Front results
  logic [SHIFT_W-1:0] norm_shift;
  logic polarity_minus;
  logic [PILOT_IDX_W-1:0] sign_start;
  corr_t corr_re;
  corr_t corr_im;
  dk_t corr_dk;

  // Normalization, signs and the derotation angle
  logic [PILOT_IDX_W-1:0] sign_index_q;
  logic r1_valid_q;
  logic [PILOT_IDX_W-1:0] r1_index_q;
  norm_t r1_re_q;
  norm_t r1_im_q;
  logic r1_minus_q;
  (* keep *) dk_t [2:0] r1_dk_q;
  logic r2_valid_q;
  logic [PILOT_IDX_W-1:0] r2_index_q;
  pilot_t r2_re_q;
  pilot_t r2_im_q;
  dk_t r2_dk_q;
  angle_prod_t [2:0] r2_beta_q;
  logic r2b_valid_q;
  logic [PILOT_IDX_W-1:0] r2b_index_q;
  pilot_t r2b_re_q;
  pilot_t r2b_im_q;
  dk_t r2b_dk_q;
  angle_t r2b_base_q;
  angle_t r2b_beta_q;
  logic r3_valid_q;
  logic [PILOT_IDX_W-1:0] r3_index_q;
  pilot_t r3_re_q;
  pilot_t r3_im_q;
  dk_t r3_dk_q;
  angle_t r3_angle_q;

  // CORDIC
  logic cordic_valid;
  logic cordic_vectoring;
  sum_t cordic_x;
  sum_t cordic_y;
  angle_t cordic_angle;
  cordic_tag_t cordic_tag;
  logic cordic_out_valid;
  logic signed [CORDIC_OUT_W-1:0] cordic_out_x;
  logic signed [CORDIC_OUT_W-1:0] cordic_out_y;
  angle_t cordic_out_angle;
  cordic_tag_t cordic_out_tag;
  logic derotated;
  rot_t pilot_re;
  rot_t pilot_im;
  logic pilot_valid_q;
  rot_t pilot_re_q;
  rot_t pilot_im_q;
  logic [PILOT_IDX_W-1:0] pilot_index_q;
  dk_t pilot_tag_dk_q;
  sum_t sum_re_q;
  sum_t sum_im_q;
  logic sum_issue;
  logic sum_issued_q;
  logic sum_zero_q;
  angle_t common_q;
  logic common_valid_q;
  angle_t [MAX_PILOTS-1:0] pilot_angle_q;
  logic [MAX_PILOTS-1:0] pilot_zero_q;
  dk_t [MAX_PILOTS-1:0] pilot_dk_q;
  logic [PILOT_CNT_W-1:0] angle_count_q;
  angle_t [N_CTX-1:0] next_phase_q;
  angle_t [N_CTX-1:0] next_neg_phase_q;
  angle_t [N_CTX-1:0] next_slope_q;

  // Slope estimate
  logic t1_valid_q;
  logic signed [ANGLE_W-1:0] t1_theta_q;
  (* keep *) dk_t [2:0] t1_dk_q;
  logic t2_valid_q;
  angle_prod_t [2:0] t2_piece_q;
  logic t2b_valid_q;
  logic signed [TERM_LOW_W-1:0] t2b_low_q;
  angle_prod_t t2b_high_q;
  logic t3_valid_q;
  logic signed [TERM_W-1:0] t3_term_q;
  logic [ACC_LO_W-1:0] acc_lo_q;
  logic signed [ACC_HI_W-1:0] acc_hi_q;
  logic acc_carry_q;
  logic [ACC_LO_W:0] acc_lo_sum;
  logic slope_done;
  logic signed [T_W-1:0] t_sum;
  logic [GAIN_STAGES-1:0] gain_pipe_q;
  (* keep *) logic [3:0][T_W-1:0] g0_t_q;
  logic signed [2:0][3:0][PIECE_PROD_W-1:0] g1_piece_q;
  slice_t [2:0][1:0] g1_slice_q;
  chunk_prod_t [2:0] g2_chunk_q;
  logic signed [UPPER_W-1:0] g3_upper_q;
  chunk_prod_t g3_lo_q;
  logic [LOW_W-1:0] g4_low_q;
  logic signed [UPPER_W-LOW_SPLIT-1:0] g4_high_q;
  logic signed [GAIN_PROD_W-1:0] g5_prod_q;
  logic signed [GAIN_SHIFTED_W-1:0] g6_shifted_q;
  logic signed [GAIN_SHIFTED_W-1:0] g7_rounded_q;
  angle_t slope_error;

  // Loop update
  logic no_pilot;
  angle_t common_error_q;
  angle_t slope_error_used_q;
  angle_t common_step_q;
  angle_t slope_step_q;
  angle_t phase_new;
  angle_t slope_new;
  angle_t phase_rate_new;
  angle_t slope_rate_new;
  angle_t phase_new_q;
  angle_t slope_new_q;
  angle_t phase_rate_new_q;
  angle_t slope_rate_new_q;
  dh_est_phase_ev_t ev_q;

  // Output register
  logic rot_valid_q;
  dh_est_rot_desc_t rot_desc_q;
  logic rot_free;

  assign n_pilots = sym_n_pilots_q;
  // The output register is taken only when empty, so no ready path runs through the pass
  assign rot_free = !rot_valid_q;

  // Queue side. A symbol enters the front once this half no longer reads the front's results. An end marker
  // waits for both halves to empty and for its packet's constants, so a context outlives its channel pass.
  assign start = data_valid_i && !data_desc_i.last && refs_valid_q[data_desc_i.ctx] && front_idle &&
      !front_busy_q && (state_q != ST_DEROTATE);
  assign pass_marker = data_valid_i && data_desc_i.last && refs_valid_q[data_desc_i.ctx] && front_idle &&
      !front_busy_q && (state_q == ST_IDLE) && rot_free;
  assign data_ready_o = start || pass_marker;
  assign take = (state_q == ST_IDLE) && front_busy_q && (front_done || front_no_pilots_q);
  assign finish = (state_q == ST_SEND) && rot_free;

  // Packet constants and loop state per context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_valid_q     <= '0;
      n_pilots_q       <= '0;
      kbar_q           <= '0;
      q_zero_q         <= '0;
      inv_q_q          <= '0;
      q_bits_q         <= '0;
      phase_q          <= '0;
      slope_q          <= '0;
      phase_rate_q     <= '0;
      slope_rate_q     <= '0;
      last_symbol_q    <= '0;
      seen_symbol_q    <= '0;
      next_phase_q     <= '0;
      next_neg_phase_q <= '0;
      next_slope_q     <= '0;
    end else begin
      if (ctx_take_i) begin
        refs_valid_q[ctx_take_id_i]  <= 1'b0;
        phase_q[ctx_take_id_i]       <= '0;
        slope_q[ctx_take_id_i]       <= '0;
        phase_rate_q[ctx_take_id_i]  <= '0;
        slope_rate_q[ctx_take_id_i]  <= '0;
        seen_symbol_q[ctx_take_id_i] <= 1'b0;
      end
      if (packet_i.valid) begin
        refs_valid_q[packet_i.ctx] <= 1'b1;
        n_pilots_q[packet_i.ctx]   <= packet_i.n_pilots;
        kbar_q[packet_i.ctx]       <= packet_i.kbar;
        q_zero_q[packet_i.ctx]     <= packet_i.q_zero;
        inv_q_q[packet_i.ctx]      <= packet_i.inv_q;
        q_bits_q[packet_i.ctx]     <= packet_i.q_bits;
      end
      if (start) begin
        last_symbol_q[data_desc_i.ctx] <= data_desc_i.symbol;
        seen_symbol_q[data_desc_i.ctx] <= 1'b1;
      end
      if (ctx_take_i) begin
        next_phase_q[ctx_take_id_i]     <= '0;
        next_neg_phase_q[ctx_take_id_i] <= '0;
        next_slope_q[ctx_take_id_i]     <= '0;
      end
      // Each context forms its own prediction, so no sum waits for the context select
      for (int c = 0; c < N_CTX; c++) begin
        if (state_q == ST_UPDATE && sym_ctx_q == 1'(c)) begin
          next_phase_q[c] <= phase_new_q + phase_rate_new_q;
          next_slope_q[c] <= slope_new_q + slope_rate_new_q;
        end
        if (state_q == ST_SEND && sym_ctx_q == 1'(c)) begin
          next_neg_phase_q[c] <= '0 - next_phase_q[c];
        end
      end
      if (state_q == ST_UPDATE) begin
        phase_q[sym_ctx_q]      <= phase_new_q;
        slope_q[sym_ctx_q]      <= slope_new_q;
        phase_rate_q[sym_ctx_q] <= phase_rate_new_q;
        slope_rate_q[sym_ctx_q] <= slope_rate_new_q;
      end
    end
  end

  // Front
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_busy_q <= 1'b0;
    end else if (start) begin
      front_busy_q <= 1'b1;
    end else if (take) begin
      front_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      front_slot_q      <= data_desc_i.slot;
      front_ctx_q       <= data_desc_i.ctx;
      front_tag_q       <= data_desc_i.tag;
      front_n_data_q    <= data_desc_i.n_data;
      front_no_pilots_q <= (n_pilots_q[data_desc_i.ctx] == '0);
    end
  end

  dh_est_phase_pilots u_pilots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start && (n_pilots_q[data_desc_i.ctx] != '0)),
      .start_slot_i       (data_desc_i.slot),
      .start_ctx_i        (data_desc_i.ctx),
      .start_symbol_i     (data_desc_i.symbol),
      .start_n_pilots_i   (n_pilots_q[data_desc_i.ctx]),
      .start_kbar_i       (kbar_q[data_desc_i.ctx]),
      .start_offset_i     (ctx_cfg_i[data_desc_i.ctx].polarity_offset),
      .start_polarity_en_i(ctx_cfg_i[data_desc_i.ctx].polarity_en),
      .start_rotate_en_i  (ctx_cfg_i[data_desc_i.ctx].pilot_rot_en),
      .idle_o             (front_idle),
      .pilot_wr_i         (pilot_wr_i),
      .rd_en_o            (rd_en_o),
      .rd_index_o         (rd_index_o),
      .rd_addr_o          (rd_addr_o),
      .rd_data_i          (rd_data_i),
      .done_o             (front_done),
      .take_i             (take && !front_no_pilots_q),
      .norm_shift_o       (norm_shift),
      .polarity_minus_o   (polarity_minus),
      .sign_start_o       (sign_start),
      .pilot_index_i      (PILOT_IDX_W'(issue_count_q)),
      .corr_re_o          (corr_re),
      .corr_im_o          (corr_im),
      .dk_o               (corr_dk)
  );

  // Symbol sequence of this half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (take) begin
            state_q <= front_no_pilots_q ? ST_ADD : ST_DEROTATE;
          end
        end
        ST_DEROTATE: begin
          if (issue_count_q == n_pilots - 1'b1) begin
            state_q <= ST_ANGLES;
          end
        end
        ST_ANGLES: begin
          if (common_valid_q) begin
            state_q <= sum_zero_q ? ST_UPDATE : ST_SLOPE;
          end
        end
        ST_SLOPE: begin
          if (slope_done) begin
            state_q <= ST_GAIN;
          end
        end
        ST_GAIN: begin
          if (gain_pipe_q[GAIN_STAGES-1]) begin
            state_q <= ST_UPDATE;
          end
        end
        ST_ADD: state_q <= ST_UPDATE;
        ST_UPDATE: state_q <= ST_SEND;
        ST_SEND: begin
          if (rot_free) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // The symbol's descriptor, constants, rates and prediction come with it from the front
  always_ff @(posedge clk_i) begin
    if (take) begin
      sym_slot_q       <= front_slot_q;
      sym_ctx_q        <= front_ctx_q;
      sym_tag_q        <= front_tag_q;
      sym_n_data_q     <= front_n_data_q;
      sym_n_pilots_q   <= n_pilots_q[front_ctx_q];
      sym_kbar_q       <= kbar_q[front_ctx_q];
      sym_q_zero_q     <= q_zero_q[front_ctx_q];
      sym_inv_q_q      <= {3{inv_q_q[front_ctx_q]}};
      sym_q_bits_q     <= q_bits_q[front_ctx_q];
      slope_en_q       <= ctx_cfg_i[front_ctx_q].slope_en;
      pilot_signs_q    <= ctx_cfg_i[front_ctx_q].pilot_signs;
      phase_shift_q    <= ctx_cfg_i[front_ctx_q].phase_shift;
      slope_shift_q    <= ctx_cfg_i[front_ctx_q].slope_shift;
      phase_pred_q     <= next_phase_q[front_ctx_q];
      neg_phase_pred_q <= next_neg_phase_q[front_ctx_q];
      slope_pred_q     <= next_slope_q[front_ctx_q];
      old_phase_rate_q <= phase_rate_q[front_ctx_q];
      old_slope_rate_q <= slope_rate_q[front_ctx_q];
    end
  end

  // a0_m = p_m (asr(Re c_m, sh) + j asr(Im c_m, sh)), turned by -beta_m = -(phi_p + delta_p (k_m - kbar))
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
      sign_index_q  <= '0;
      r1_valid_q    <= 1'b0;
      r2_valid_q    <= 1'b0;
      r2b_valid_q   <= 1'b0;
      r3_valid_q    <= 1'b0;
    end else begin
      r1_valid_q  <= (state_q == ST_DEROTATE);
      r2_valid_q  <= r1_valid_q;
      r2b_valid_q <= r2_valid_q;
      r3_valid_q  <= r2b_valid_q;
      if (take) begin
        issue_count_q <= '0;
        sign_index_q  <= sign_start;
      end else if (state_q == ST_DEROTATE) begin
        issue_count_q <= issue_count_q + 1'b1;
        sign_index_q  <= (PILOT_CNT_W'(sign_index_q) == n_pilots - 1'b1) ? '0 : sign_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_DEROTATE) begin
      r1_index_q <= PILOT_IDX_W'(issue_count_q);
      r1_re_q    <= NORM_W'(corr_re >>> norm_shift);
      r1_im_q    <= NORM_W'(corr_im >>> norm_shift);
      r1_minus_q <= polarity_minus ^ pilot_signs_q[sign_index_q];
      r1_dk_q    <= {3{corr_dk}};
    end
    // delta_p (k_m - kbar) modulo 2^24 from the three bytes of delta_p, then beta_m in two steps
    if (r1_valid_q) begin
      r2_index_q <= r1_index_q;
      r2_re_q    <= r1_minus_q ? -PILOT_W'(r1_re_q) : PILOT_W'(r1_re_q);
      r2_im_q    <= r1_minus_q ? -PILOT_W'(r1_im_q) : PILOT_W'(r1_im_q);
      r2_dk_q    <= r1_dk_q[0];
    end
    for (int b = 0; b < 3; b++) begin
      r2_beta_q[b] <= $signed({1'b0, slope_pred_q[b*PIECE_ANGLE_W+:PIECE_ANGLE_W]}) * r1_dk_q[b];
    end
    if (r2_valid_q) begin
      r2b_index_q <= r2_index_q;
      r2b_re_q <= r2_re_q;
      r2b_im_q <= r2_im_q;
      r2b_dk_q <= r2_dk_q;
      r2b_base_q <= neg_phase_pred_q - ANGLE_W'(r2_beta_q[0]);
      r2b_beta_q  <= (ANGLE_W'(r2_beta_q[1]) << PIECE_ANGLE_W) + (ANGLE_W'(r2_beta_q[2]) << (2 * PIECE_ANGLE_W));
    end
    if (r2b_valid_q) begin
      r3_index_q <= r2b_index_q;
      r3_re_q    <= r2b_re_q;
      r3_im_q    <= r2b_im_q;
      r3_dk_q    <= r2b_dk_q;
      r3_angle_q <= r2b_base_q - r2b_beta_q;
    end
  end

  // CORDIC: the derotations, then each pilot's angle from its registered derotation, then the sum's angle.
  // The derotation is registered before it goes back in, to keep the output's decode and the operand
  // select apart.
  assign derotated = cordic_out_valid && (cordic_out_tag.op == OP_DEROTATE);
  assign pilot_re  = ROT_W'(cordic_out_x);
  assign pilot_im  = ROT_W'(cordic_out_y);
  assign sum_issue = (state_q == ST_ANGLES) && !sum_issued_q && (summed_count_q == n_pilots);

  always_comb begin
    cordic_valid     = 1'b0;
    cordic_vectoring = 1'b0;
    cordic_x         = SUM_W'(r3_re_q);
    cordic_y         = SUM_W'(r3_im_q);
    cordic_angle     = r3_angle_q;
    cordic_tag.op    = OP_DEROTATE;
    cordic_tag.index = r3_index_q;
    cordic_tag.zero  = 1'b0;
    cordic_tag.dk    = r3_dk_q;
    if (r3_valid_q) begin
      cordic_valid = 1'b1;
    end else if (pilot_valid_q) begin
      cordic_valid     = 1'b1;
      cordic_vectoring = 1'b1;
      cordic_x         = SUM_W'(pilot_re_q);
      cordic_y         = SUM_W'(pilot_im_q);
      cordic_tag.op    = OP_PILOT_ANGLE;
      cordic_tag.index = pilot_index_q;
      cordic_tag.zero  = (pilot_re_q == '0) && (pilot_im_q == '0);
      cordic_tag.dk    = pilot_tag_dk_q;
    end else if (sum_issue) begin
      cordic_valid     = 1'b1;
      cordic_vectoring = 1'b1;
      cordic_x         = sum_re_q;
      cordic_y         = sum_im_q;
      cordic_tag.op    = OP_SUM_ANGLE;
    end
  end

  dh_est_cordic #(
      .IN_W (SUM_W),
      .TAG_W($bits(cordic_tag_t))
  ) u_cordic (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (cordic_valid),
      .in_vectoring_i(cordic_vectoring),
      .in_x_i        (cordic_x),
      .in_y_i        (cordic_y),
      .in_angle_i    (cordic_angle),
      .in_tag_i      (cordic_tag),
      .out_valid_o   (cordic_out_valid),
      .out_x_o       (cordic_out_x),
      .out_y_o       (cordic_out_y),
      .out_angle_o   (cordic_out_angle),
      .out_tag_o     (cordic_out_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_valid_q  <= 1'b0;
      angle_count_q  <= '0;
      summed_count_q <= '0;
      sum_issued_q   <= 1'b0;
      common_valid_q <= 1'b0;
    end else begin
      pilot_valid_q <= derotated;
      if (take) begin
        angle_count_q  <= '0;
        summed_count_q <= '0;
        sum_issued_q   <= 1'b0;
        common_valid_q <= 1'b0;
      end else begin
        if (pilot_valid_q) begin
          summed_count_q <= summed_count_q + 1'b1;
        end
        if (cordic_out_valid && cordic_out_tag.op == OP_PILOT_ANGLE) begin
          angle_count_q <= angle_count_q + 1'b1;
        end
        if (sum_issue) begin
          sum_issued_q <= 1'b1;
        end
        if (cordic_out_valid && cordic_out_tag.op == OP_SUM_ANGLE) begin
          common_valid_q <= 1'b1;
        end
      end
    end
  end

  // The pilot sums are formed in halves, the upper one for both carries of the lower, kept apart so that
  // synthesis does not rebuild the upper one behind the lower one's carry
  localparam int unsigned SUM_CUT = SUM_W / 2;
  sum_t [1:0] sum_next;

  for (genvar k = 0; k < 2; k++) begin : g_sum
    sum_t current;
    sum_t addend;
    (* keep *) logic [SUM_CUT:0] low;
    (* keep *) logic [SUM_W-SUM_CUT-1:0] high_0;
    (* keep *) logic [SUM_W-SUM_CUT-1:0] high_1;

    assign current = (k == 0) ? sum_re_q : sum_im_q;
    assign addend = (k == 0) ? SUM_W'(pilot_re_q) : SUM_W'(pilot_im_q);
    assign low = {1'b0, current[SUM_CUT-1:0]} + {1'b0, addend[SUM_CUT-1:0]};
    assign high_0 = current[SUM_W-1:SUM_CUT] + addend[SUM_W-1:SUM_CUT];
    assign high_1 = current[SUM_W-1:SUM_CUT] + addend[SUM_W-1:SUM_CUT] + 1'b1;
    assign sum_next[k] = {low[SUM_CUT] ? high_1 : high_0, low[SUM_CUT-1:0]};
  end

  always_ff @(posedge clk_i) begin
    if (derotated) begin
      pilot_re_q     <= pilot_re;
      pilot_im_q     <= pilot_im;
      pilot_index_q  <= cordic_out_tag.index;
      pilot_tag_dk_q <= cordic_out_tag.dk;
    end
    if (take) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (pilot_valid_q) begin
      sum_re_q <= sum_next[0];
      sum_im_q <= sum_next[1];
    end
    if (sum_issue) begin
      sum_zero_q <= (sum_re_q == '0) && (sum_im_q == '0);
    end
    // Pilot angles queue up in pilot order, and the slope estimate takes them from the head
    if (cordic_out_valid && cordic_out_tag.op == OP_PILOT_ANGLE) begin
      pilot_angle_q[PILOT_IDX_W'(angle_count_q)] <= cordic_out_angle;
      pilot_zero_q[PILOT_IDX_W'(angle_count_q)]  <= cordic_out_tag.zero;
      pilot_dk_q[PILOT_IDX_W'(angle_count_q)]    <= cordic_out_tag.dk;
    end else if (state_q == ST_SLOPE && theta_count_q != n_pilots) begin
      pilot_angle_q <= pilot_angle_q >> ANGLE_W;
      pilot_zero_q  <= pilot_zero_q >> 1;
      pilot_dk_q    <= pilot_dk_q >> DK_W;
    end
    if (cordic_out_valid && cordic_out_tag.op == OP_SUM_ANGLE) begin
      common_q <= cordic_out_angle;
    end
  end

  // T = sum of (k_m - kbar) theta_m, theta_m = swrap(vec(a_m) - e0). The sum is kept as two halves
  // with the low half's carry added one cycle late, and settles one cycle after the last term.
  assign acc_lo_sum = {1'b0, acc_lo_q} + {1'b0, t3_term_q[ACC_LO_W-1:0]};
  assign slope_done = (state_q == ST_SLOPE) && (term_count_q == n_pilots) && !acc_carry_q;
  assign t_sum = {acc_hi_q, acc_lo_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_count_q <= '0;
      term_count_q  <= '0;
      t1_valid_q    <= 1'b0;
      t2_valid_q    <= 1'b0;
      t2b_valid_q   <= 1'b0;
      t3_valid_q    <= 1'b0;
    end else begin
      t1_valid_q  <= (state_q == ST_SLOPE) && (theta_count_q != n_pilots);
      t2_valid_q  <= t1_valid_q;
      t2b_valid_q <= t2_valid_q;
      t3_valid_q  <= t2b_valid_q;
      if (take) begin
        theta_count_q <= '0;
        term_count_q  <= '0;
      end else begin
        if (state_q == ST_SLOPE && theta_count_q != n_pilots) begin
          theta_count_q <= theta_count_q + 1'b1;
        end
        if (t3_valid_q) begin
          term_count_q <= term_count_q + 1'b1;
        end
      end
    end
  end

  // The slope sum and each pilot's residual angle are formed in halves, the upper one for both carries
  // of the lower, kept apart so that synthesis does not rebuild it behind the lower one's carry
  localparam int unsigned ANGLE_CUT = ANGLE_W / 2;
  angle_t slope_sum;
  angle_t theta_difference;
  angle_t common_inverse;
  (* keep *) logic [ANGLE_CUT:0] slope_low;
  (* keep *) logic [ANGLE_W-ANGLE_CUT-1:0] slope_high_0;
  (* keep *) logic [ANGLE_W-ANGLE_CUT-1:0] slope_high_1;
  (* keep *) logic [ANGLE_CUT:0] theta_low;
  (* keep *) logic [ANGLE_W-ANGLE_CUT-1:0] theta_high_0;
  (* keep *) logic [ANGLE_W-ANGLE_CUT-1:0] theta_high_1;

  assign slope_low = {1'b0, slope_pred_q[ANGLE_CUT-1:0]} + {1'b0, slope_error_used_q[ANGLE_CUT-1:0]};
  assign slope_high_0 = slope_pred_q[ANGLE_W-1:ANGLE_CUT] + slope_error_used_q[ANGLE_W-1:ANGLE_CUT];
  assign slope_high_1 = slope_pred_q[ANGLE_W-1:ANGLE_CUT] + slope_error_used_q[ANGLE_W-1:ANGLE_CUT] + 1'b1;
  assign slope_sum = {slope_low[ANGLE_CUT] ? slope_high_1 : slope_high_0, slope_low[ANGLE_CUT-1:0]};

  // theta_m before swrap: vec(a_m) - e0 as vec(a_m) + ~e0 + 1
  assign common_inverse = ~common_q;
  assign theta_low = {1'b0, pilot_angle_q[0][ANGLE_CUT-1:0]} + {1'b0, common_inverse[ANGLE_CUT-1:0]}
      + (ANGLE_CUT + 1)'(1);
  assign theta_high_0 = pilot_angle_q[0][ANGLE_W-1:ANGLE_CUT] + common_inverse[ANGLE_W-1:ANGLE_CUT];
  assign theta_high_1 = pilot_angle_q[0][ANGLE_W-1:ANGLE_CUT] + common_inverse[ANGLE_W-1:ANGLE_CUT]
      + 1'b1;
  assign theta_difference = {
    theta_low[ANGLE_CUT] ? theta_high_1 : theta_high_0, theta_low[ANGLE_CUT-1:0]
  };

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SLOPE && theta_count_q != n_pilots) begin
      t1_theta_q <= pilot_zero_q[0] ? '0 : theta_difference;
      t1_dk_q    <= {3{pilot_dk_q[0]}};
    end
    // (k_m - kbar) theta_m from the three bytes of theta_m, the top one signed. The products and the
    // gain stages below load in every cycle from registers that hold, so no enable sits behind them.
    for (int b = 0; b < 2; b++) begin
      t2_piece_q[b] <= $signed({1'b0, t1_theta_q[b*PIECE_ANGLE_W+:PIECE_ANGLE_W]}) * t1_dk_q[b];
    end
    t2_piece_q[2] <= $signed(t1_theta_q[ANGLE_W-1:2*PIECE_ANGLE_W]) * t1_dk_q[2];
    if (t2_valid_q) begin
      t2b_low_q  <= TERM_LOW_W'(t2_piece_q[0]) + (TERM_LOW_W'(t2_piece_q[1]) <<< PIECE_ANGLE_W);
      t2b_high_q <= t2_piece_q[2];
    end
    if (t2b_valid_q) begin
      t3_term_q <= (TERM_W'(t2b_high_q) <<< (2 * PIECE_ANGLE_W)) + TERM_W'(t2b_low_q);
    end
    if (take) begin
      acc_lo_q    <= '0;
      acc_hi_q    <= '0;
      acc_carry_q <= 1'b0;
    end else if (t3_valid_q) begin
      acc_lo_q    <= acc_lo_sum[ACC_LO_W-1:0];
      acc_carry_q <= acc_lo_sum[ACC_LO_W];
      acc_hi_q    <= acc_hi_q + ACC_HI_W'(t3_term_q >>> ACC_LO_W) + ACC_HI_W'({1'b0, acc_carry_q});
    end else if (acc_carry_q) begin
      acc_hi_q    <= acc_hi_q + 1'b1;
      acc_carry_q <= 1'b0;
    end
  end

  // The upper chunks are summed above bit CHUNK_W in two halves, the upper one for both carries
  localparam int unsigned GAIN_SUM_W = UPPER_W - CHUNK_W;
  localparam int unsigned GAIN_CUT = GAIN_SUM_W / 2;
  logic [GAIN_SUM_W-1:0] g3_a;
  logic [GAIN_SUM_W-1:0] g3_b;
  (* keep *) logic [GAIN_CUT:0] g3_low;
  (* keep *) logic [GAIN_SUM_W-GAIN_CUT-1:0] g3_high_0;
  (* keep *) logic [GAIN_SUM_W-GAIN_CUT-1:0] g3_high_1;

  assign g3_a = GAIN_SUM_W'(g2_chunk_q[2]);
  assign g3_b = GAIN_SUM_W'(g2_chunk_q[1] >>> CHUNK_W);
  assign g3_low = {1'b0, g3_a[GAIN_CUT-1:0]} + {1'b0, g3_b[GAIN_CUT-1:0]};
  assign g3_high_0 = g3_a[GAIN_SUM_W-1:GAIN_CUT] + g3_b[GAIN_SUM_W-1:GAIN_CUT];
  assign g3_high_1 = g3_a[GAIN_SUM_W-1:GAIN_CUT] + g3_b[GAIN_SUM_W-1:GAIN_CUT] + 1'b1;

  // Each chunk's slices are summed above bit INVQ_LO_W, and the rounding increment is formed, in two
  // parts with the upper one for both carries
  localparam int unsigned SLICE_SUM_W = CHUNK_PROD_W - INVQ_LO_W;
  localparam int unsigned SLICE_CUT = SLICE_SUM_W / 2;
  localparam int unsigned ROUND_CUT = GAIN_SHIFTED_W / 2;
  (* keep *) logic [2:0][SLICE_CUT:0] g2_low;
  (* keep *) logic [2:0][SLICE_SUM_W-SLICE_CUT-1:0] g2_high_0;
  (* keep *) logic [2:0][SLICE_SUM_W-SLICE_CUT-1:0] g2_high_1;
  (* keep *) logic [ROUND_CUT:0] g7_low;
  (* keep *) logic [GAIN_SHIFTED_W-ROUND_CUT-1:0] g7_high_0;
  (* keep *) logic [GAIN_SHIFTED_W-ROUND_CUT-1:0] g7_high_1;

  for (genvar c = 0; c < 3; c++) begin : g_slice_sum
    logic [SLICE_SUM_W-1:0] upper;
    logic [SLICE_SUM_W-1:0] lower;

    assign upper = SLICE_SUM_W'(g1_slice_q[c][1]);
    assign lower = SLICE_SUM_W'(g1_slice_q[c][0] >>> INVQ_LO_W);
    assign g2_low[c] = {1'b0, upper[SLICE_CUT-1:0]} + {1'b0, lower[SLICE_CUT-1:0]};
    assign g2_high_0[c] = upper[SLICE_SUM_W-1:SLICE_CUT] + lower[SLICE_SUM_W-1:SLICE_CUT];
    assign g2_high_1[c] = upper[SLICE_SUM_W-1:SLICE_CUT] + lower[SLICE_SUM_W-1:SLICE_CUT] + 1'b1;
  end

  assign g7_low = {1'b0, g6_shifted_q[ROUND_CUT-1:0]} + (ROUND_CUT + 1)'(1);
  assign g7_high_0 = g6_shifted_q[GAIN_SHIFTED_W-1:ROUND_CUT];
  assign g7_high_1 = g6_shifted_q[GAIN_SHIFTED_W-1:ROUND_CUT] + 1'b1;

  // e1 = sat(rnd(T invQ, b + 17), 24): T is copied off the accumulator, once for each piece of invQ, then
  // twelve products of a 13-bit chunk of T and a 5-bit piece of invQ are joined into six slices and
  // summed over three stages, then rnd(x, s) is taken as (asr(x, s - 1) + 1) >> 1 so that the rounding add
  // is an increment of the shifted value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_pipe_q <= '0;
    end else begin
      gain_pipe_q <= {gain_pipe_q[GAIN_STAGES-2:0], slope_done};
    end
  end

  always_ff @(posedge clk_i) begin
    if (slope_done) begin
      for (int p = 0; p < 4; p++) begin
        g0_t_q[p] <= t_sum;
      end
    end
    for (int c = 0; c < 3; c++) begin
      for (int p = 0; p < 4; p++) begin
        logic signed [CHUNK_W:0] chunk;
        logic signed [PIECE_W:0] piece;
        if (c == 2) begin
          chunk = (CHUNK_W + 1)'($signed(g0_t_q[p][T_W-1:2*CHUNK_W]));
        end else begin
          chunk = $signed({1'b0, g0_t_q[p][c*CHUNK_W+:CHUNK_W]});
        end
        if (p == 3) begin
          piece = $signed({2'b0, sym_inv_q_q[c][INVQ_W-1:3*PIECE_W]});
        end else begin
          piece = $signed({1'b0, sym_inv_q_q[c][p*PIECE_W+:PIECE_W]});
        end
        g1_piece_q[c][p] <= chunk * piece;
      end
    end
    for (int c = 0; c < 3; c++) begin
      for (int h = 0; h < 2; h++) begin
        g1_slice_q[c][h] <= SLICE_W'($signed(g1_piece_q[c][2*h])) +
            (SLICE_W'($signed(g1_piece_q[c][2*h+1])) <<< PIECE_W);
      end
    end
    if (gain_pipe_q[2]) begin
      for (int c = 0; c < 3; c++) begin
        g2_chunk_q[c] <= {
          g2_low[c][SLICE_CUT] ? g2_high_1[c] : g2_high_0[c],
          g2_low[c][SLICE_CUT-1:0],
          g1_slice_q[c][0][INVQ_LO_W-1:0]
        };
      end
    end
    g3_upper_q <= {
      g3_low[GAIN_CUT] ? g3_high_1 : g3_high_0, g3_low[GAIN_CUT-1:0], g2_chunk_q[1][CHUNK_W-1:0]
    };
    g3_lo_q <= g2_chunk_q[0];
    if (gain_pipe_q[4]) begin
      g4_low_q  <= {1'b0, g3_upper_q[LOW_SPLIT-1:0], CHUNK_W'(0)} + LOW_W'(g3_lo_q);
      g4_high_q <= g3_upper_q[UPPER_W-1:LOW_SPLIT];
    end
    if (gain_pipe_q[5]) begin
      g5_prod_q <= {g4_high_q + (UPPER_W - LOW_SPLIT)'(g4_low_q[LOW_W-1]), g4_low_q[LOW_W-2:0]};
    end
    if (gain_pipe_q[6]) begin
      g6_shifted_q <= GAIN_SHIFTED_W'(g5_prod_q >>> GAIN_PRE_SHIFT) >>> (sym_q_bits_q - 1'b1);
    end
    if (gain_pipe_q[7]) begin
      g7_rounded_q <=
          $signed({g7_low[ROUND_CUT] ? g7_high_1 : g7_high_0, g7_low[ROUND_CUT-1:0]}) >>> 1;
    end
  end

  assign slope_error = (g7_rounded_q > GAIN_SHIFTED_W'((1 << (ANGLE_W - 1)) - 1)) ?
      ANGLE_W'((1 << (ANGLE_W - 1)) - 1) : (g7_rounded_q < -GAIN_SHIFTED_W'(1 << (ANGLE_W - 1))) ?
      ANGLE_W'(1 << (ANGLE_W - 1)) : ANGLE_W'(g7_rounded_q);

  // e0, e1 and their rate steps, zero without pilots or with A = 0
  always_ff @(posedge clk_i) begin
    if (take) begin
      common_error_q     <= '0;
      common_step_q      <= '0;
      slope_error_used_q <= '0;
      slope_step_q       <= '0;
    end else begin
      if (state_q == ST_ANGLES && common_valid_q && !sum_zero_q) begin
        common_error_q <= common_q;
        common_step_q  <= angle_t'($signed(common_q) >>> phase_shift_q);
      end
      // Saturated e1 and its rate step stay zero when the slope is not tracked
      if (gain_pipe_q[GAIN_STAGES-2] && slope_en_q && !sym_q_zero_q) begin
        slope_error_used_q <= slope_error;
        slope_step_q       <= angle_t'($signed(slope_error) >>> slope_shift_q);
      end
    end
  end

  // Loop update, and the next symbol's prediction once the state is written
  assign no_pilot = (n_pilots == '0) || sum_zero_q;

  assign phase_new = phase_pred_q + common_error_q;
  assign slope_new = slope_en_q ? slope_sum : '0;
  assign phase_rate_new = old_phase_rate_q + common_step_q;
  assign slope_rate_new = slope_en_q ? old_slope_rate_q + slope_step_q : '0;

  // The new state is summed in every cycle from registers that hold through the symbol, and written a
  // cycle after its last operand has settled. A symbol without pilots reaches the update right after
  // its take, so it waits a cycle in ST_ADD for these sums.
  always_ff @(posedge clk_i) begin
    phase_new_q      <= phase_new;
    slope_new_q      <= slope_new;
    phase_rate_new_q <= phase_rate_new;
    slope_rate_new_q <= slope_rate_new;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q.no_pilot    <= (state_q == ST_UPDATE) && no_pilot;
      ev_q.phase_valid <= (state_q == ST_UPDATE);
      if (state_q == ST_UPDATE) begin
        ev_q.phase <= phase_new_q;
        ev_q.slope <= slope_new_q;
      end
    end
  end

  assign ev_o = ev_q;

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_valid_q <= 1'b0;
    end else if (pass_marker || finish) begin
      rot_valid_q <= 1'b1;
    end else if (rot_ready_i) begin
      rot_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_marker) begin
      rot_desc_q        <= '0;
      rot_desc_q.last   <= 1'b1;
      rot_desc_q.ctx    <= data_desc_i.ctx;
      rot_desc_q.tag    <= data_desc_i.tag;
      rot_desc_q.slot   <= data_desc_i.slot;
      rot_desc_q.n_data <= data_desc_i.n_data;
    end else if (finish) begin
      rot_desc_q.last   <= 1'b0;
      rot_desc_q.slot   <= sym_slot_q;
      rot_desc_q.ctx    <= sym_ctx_q;
      rot_desc_q.tag    <= sym_tag_q;
      rot_desc_q.n_data <= sym_n_data_q;
      rot_desc_q.phase  <= phase_q[sym_ctx_q];
      rot_desc_q.slope  <= slope_q[sym_ctx_q];
      rot_desc_q.kbar   <= sym_kbar_q;
    end
  end

  assign rot_valid_o = rot_valid_q;
  assign rot_desc_o  = rot_desc_q;

  // Handshakes
  `DH_ASSERT_STABLE(DataStable, data_valid_i, data_ready_o, data_desc_i)
  `DH_ASSERT_STABLE(RotStable, rot_valid_o, rot_ready_i, rot_desc_o)
  `DH_ASSERT_KNOWN(RotValidKnown, rot_valid_o)

  // Packet constants and context ownership
  `DH_ASSERT(PilotCountInRange, packet_i.valid |-> packet_i.n_pilots <= PILOT_CNT_W'(MAX_PILOTS))
  `DH_ASSERT(TableWrittenBeforeValid, pilot_wr_i.we |-> !refs_valid_q[pilot_wr_i.ctx])
  `DH_ASSERT(ConstantsOncePerTake, packet_i.valid |-> !refs_valid_q[packet_i.ctx])
  `DH_ASSERT(
      NoTakeOfContextInUse,
      ctx_take_i |-> !(front_busy_q && ctx_take_id_i == front_ctx_q) && !(state_q != ST_IDLE && ctx_take_id_i == sym_ctx_q))

  // Descriptor order within a packet
  `DH_ASSERT(
      SymbolsInOrder,
      start && seen_symbol_q[data_desc_i.ctx] |-> data_desc_i.symbol > last_symbol_q[data_desc_i.ctx])

  // The schedule never offers the CORDIC two operations at once
  `DH_ASSERT(OneCordicOperation, $onehot0({r3_valid_q, pilot_valid_q, sum_issue}))
  `DH_ASSERT(
      DerotatedFits,
      derotated |-> (cordic_out_x == CORDIC_OUT_W'(pilot_re)) && (cordic_out_y == CORDIC_OUT_W'(pilot_im)))

  `DH_COVER(SixteenPilots, take && n_pilots_q[front_ctx_q] == PILOT_CNT_W'(MAX_PILOTS))
  `DH_COVER(SumZero, ev_q.no_pilot && n_pilots != '0)
  `DH_COVER(FrontOverlaps, start && state_q != ST_IDLE)
  `DH_COVER(MarkerPassed, pass_marker)

endmodule
