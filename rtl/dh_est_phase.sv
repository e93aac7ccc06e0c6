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

  // Slope estimate
  localparam int unsigned DK_W = TONE_AW + 1;
  localparam int unsigned TERM_W = ANGLE_W + DK_W;
  localparam int unsigned T_W = TERM_W + PILOT_IDX_W;
  localparam int unsigned CHUNK_W = 13;
  localparam int unsigned T_HI_W = T_W - 2 * CHUNK_W;
  localparam int unsigned PART_W = CHUNK_W + INVQ_W;
  localparam int unsigned HI_W = T_HI_W + INVQ_W + 1;
  localparam int unsigned GAIN_PROD_W = T_W + INVQ_W + 1;
  localparam int unsigned GAIN_PRE_SHIFT = 17;
  localparam int unsigned GAIN_SHIFTED_W = GAIN_PROD_W - GAIN_PRE_SHIFT;
  localparam int unsigned GAIN_STAGES = 6;
  localparam int unsigned SYMBOL_W = 16;

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [PILOT_W-1:0] pilot_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DK_W-1:0] dk_t;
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

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DEROTATE,
    ST_ANGLES,
    ST_SLOPE,
    ST_GAIN,
    ST_UPDATE,
    ST_SEND
  } state_e;

  // Per-context packet constants and loop state
  logic             [         N_CTX-1:0]                  refs_valid_q;
  logic             [         N_CTX-1:0][PILOT_CNT_W-1:0] n_pilots_q;
  logic             [         N_CTX-1:0][     KBAR_W-1:0] kbar_q;
  logic             [         N_CTX-1:0]                  q_zero_q;
  logic             [         N_CTX-1:0][     INVQ_W-1:0] inv_q_q;
  logic             [         N_CTX-1:0][    QBITS_W-1:0] q_bits_q;
  angle_t           [         N_CTX-1:0]                  phase_q;
  angle_t           [         N_CTX-1:0]                  slope_q;
  angle_t           [         N_CTX-1:0]                  phase_rate_q;
  angle_t           [         N_CTX-1:0]                  slope_rate_q;
  logic             [         N_CTX-1:0][   SYMBOL_W-1:0] last_symbol_q;
  logic             [         N_CTX-1:0]                  seen_symbol_q;

  // Symbol in the front, and in this half
  logic                                                   front_idle;
  logic                                                   front_done;
  logic             [    SLOT_IDX_W-1:0]                  front_slot_q;
  logic                                                   front_ctx_q;
  logic             [         TAG_W-1:0]                  front_tag_q;
  logic             [         TONE_AW:0]                  front_n_data_q;
  logic                                                   front_no_pilots_q;
  logic                                                   front_busy_q;
  state_e                                                 state_q;
  logic             [    SLOT_IDX_W-1:0]                  sym_slot_q;
  logic                                                   sym_ctx_q;
  logic             [         TAG_W-1:0]                  sym_tag_q;
  logic             [         TONE_AW:0]                  sym_n_data_q;
  // Snapshot fields of the symbol's context
  logic                                                   slope_en;
  logic             [    MAX_PILOTS-1:0]                  pilot_signs;
  logic             [  GAIN_SHIFT_W-1:0]                  phase_shift;
  logic             [  GAIN_SHIFT_W-1:0]                  slope_shift;
  logic             [   PILOT_CNT_W-1:0]                  n_pilots;
  angle_t                                                 neg_phase_pred_q;
  angle_t                                                 phase_pred_q;
  angle_t                                                 slope_pred_q;
  logic                                                   start;
  logic                                                   take;
  logic                                                   pass_marker;
  logic                                                   finish;
  logic             [   PILOT_CNT_W-1:0]                  issue_count_q;
  logic             [   PILOT_CNT_W-1:0]                  derotated_count_q;
  logic             [   PILOT_CNT_W-1:0]                  theta_count_q;
  logic             [   PILOT_CNT_W-1:0]                  term_count_q;

  // Front results
  logic             [       SHIFT_W-1:0]                  norm_shift;
  logic                                                   polarity_minus;
  logic             [   PILOT_IDX_W-1:0]                  sign_start;
  corr_t                                                  corr_re;
  corr_t                                                  corr_im;
  dk_t                                                    corr_dk;

  // Normalization, signs and the derotation angle
  logic             [   PILOT_IDX_W-1:0]                  sign_index_q;
  logic                                                   r1_valid_q;
  logic             [   PILOT_IDX_W-1:0]                  r1_index_q;
  norm_t                                                  r1_re_q;
  norm_t                                                  r1_im_q;
  logic                                                   r1_minus_q;
  dk_t                                                    r1_dk_q;
  logic                                                   r2_valid_q;
  logic             [   PILOT_IDX_W-1:0]                  r2_index_q;
  pilot_t                                                 r2_re_q;
  pilot_t                                                 r2_im_q;
  dk_t                                                    r2_dk_q;
  angle_t                                                 r2_beta_q;
  logic                                                   r3_valid_q;
  logic             [   PILOT_IDX_W-1:0]                  r3_index_q;
  pilot_t                                                 r3_re_q;
  pilot_t                                                 r3_im_q;
  dk_t                                                    r3_dk_q;
  angle_t                                                 r3_angle_q;

  // CORDIC
  logic                                                   cordic_valid;
  logic                                                   cordic_vectoring;
  sum_t                                                   cordic_x;
  sum_t                                                   cordic_y;
  angle_t                                                 cordic_angle;
  cordic_tag_t                                            cordic_tag;
  logic                                                   cordic_out_valid;
  logic signed      [  CORDIC_OUT_W-1:0]                  cordic_out_x;
  logic signed      [  CORDIC_OUT_W-1:0]                  cordic_out_y;
  angle_t                                                 cordic_out_angle;
  cordic_tag_t                                            cordic_out_tag;
  logic                                                   derotated;
  rot_t                                                   pilot_re;
  rot_t                                                   pilot_im;
  sum_t                                                   sum_re_q;
  sum_t                                                   sum_im_q;
  logic                                                   sum_issue;
  logic                                                   sum_issued_q;
  logic                                                   sum_zero_q;
  angle_t                                                 common_q;
  logic                                                   common_valid_q;
  angle_t           [    MAX_PILOTS-1:0]                  pilot_angle_q;
  logic             [    MAX_PILOTS-1:0]                  pilot_zero_q;
  dk_t              [    MAX_PILOTS-1:0]                  pilot_dk_q;

  // Slope estimate
  logic                                                   t1_valid_q;
  logic signed      [       ANGLE_W-1:0]                  t1_theta_q;
  dk_t                                                    t1_dk_q;
  logic                                                   t2_valid_q;
  logic signed      [        TERM_W-1:0]                  t2_term_q;
  logic signed      [           T_W-1:0]                  t_sum_q;
  logic             [   GAIN_STAGES-1:0]                  gain_pipe_q;
  logic             [        PART_W-1:0]                  g1_lo_q;
  logic             [        PART_W-1:0]                  g1_mid_q;
  logic signed      [          HI_W-1:0]                  g1_hi_q;
  logic             [        PART_W-1:0]                  g2_lo_q;
  logic signed      [   GAIN_PROD_W-1:0]                  g2_upper_q;
  logic signed      [   GAIN_PROD_W-1:0]                  g3_prod_q;
  logic signed      [GAIN_SHIFTED_W-1:0]                  g3_shifted_q;
  logic signed      [GAIN_SHIFTED_W-1:0]                  g4_rounded_q;
  logic signed      [GAIN_SHIFTED_W-1:0]                  g4_rounded;
  angle_t                                                 slope_error_q;

  // Loop update
  logic                                                   no_pilot;
  angle_t                                                 common_error;
  angle_t                                                 slope_error;
  angle_t                                                 phase_new;
  angle_t                                                 slope_new;
  angle_t                                                 phase_rate_new;
  angle_t                                                 slope_rate_new;
  dh_est_phase_ev_t                                       ev_q;

  // Output register
  logic                                                   rot_valid_q;
  dh_est_rot_desc_t                                       rot_desc_q;
  logic                                                   rot_free;

  assign slope_en = ctx_cfg_i[sym_ctx_q].slope_en;
  assign pilot_signs = ctx_cfg_i[sym_ctx_q].pilot_signs;
  assign phase_shift = ctx_cfg_i[sym_ctx_q].phase_shift;
  assign slope_shift = ctx_cfg_i[sym_ctx_q].slope_shift;
  assign n_pilots = n_pilots_q[sym_ctx_q];
  // The output register is taken only when empty, so no ready path runs through the pass
  assign rot_free = !rot_valid_q;

  // Queue side. A symbol enters the front once this half no longer reads the front's correlations, and an
  // end marker passes only when both halves are empty, to stay behind the packet's last symbol.
  assign start = data_valid_i && !data_desc_i.last && refs_valid_q[data_desc_i.ctx] && front_idle &&
      !front_busy_q && (state_q != ST_DEROTATE);
  assign pass_marker = data_valid_i && data_desc_i.last && front_idle && !front_busy_q &&
      (state_q == ST_IDLE) && rot_free;
  assign data_ready_o = start || pass_marker;
  assign take = (state_q == ST_IDLE) && front_busy_q && (front_done || front_no_pilots_q);
  assign finish = (state_q == ST_SEND) && rot_free;

  // Packet constants and loop state per context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_valid_q  <= '0;
      n_pilots_q    <= '0;
      kbar_q        <= '0;
      q_zero_q      <= '0;
      inv_q_q       <= '0;
      q_bits_q      <= '0;
      phase_q       <= '0;
      slope_q       <= '0;
      phase_rate_q  <= '0;
      slope_rate_q  <= '0;
      last_symbol_q <= '0;
      seen_symbol_q <= '0;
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
      if (state_q == ST_UPDATE) begin
        phase_q[sym_ctx_q]      <= phase_new;
        slope_q[sym_ctx_q]      <= slope_new;
        phase_rate_q[sym_ctx_q] <= phase_rate_new;
        slope_rate_q[sym_ctx_q] <= slope_rate_new;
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
            state_q <= front_no_pilots_q ? ST_UPDATE : ST_DEROTATE;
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
          if (term_count_q == n_pilots) begin
            state_q <= ST_GAIN;
          end
        end
        ST_GAIN: begin
          if (gain_pipe_q[GAIN_STAGES-1]) begin
            state_q <= ST_UPDATE;
          end
        end
        ST_UPDATE: state_q <= ST_SEND;
        ST_SEND: begin
          if (rot_free) begin
            state_q <= ST_IDLE;
          end
        end
        default:   state_q <= ST_IDLE;
      endcase
    end
  end

  // Descriptor and prediction, taken with the symbol from the front
  always_ff @(posedge clk_i) begin
    if (take) begin
      sym_slot_q <= front_slot_q;
      sym_ctx_q <= front_ctx_q;
      sym_tag_q <= front_tag_q;
      sym_n_data_q <= front_n_data_q;
      phase_pred_q <= phase_q[front_ctx_q] + phase_rate_q[front_ctx_q];
      neg_phase_pred_q <= '0 - (phase_q[front_ctx_q] + phase_rate_q[front_ctx_q]);
      slope_pred_q     <= ctx_cfg_i[front_ctx_q].slope_en ?
          slope_q[front_ctx_q] + slope_rate_q[front_ctx_q] : '0;
    end
  end

  // a0_m = p_m (asr(Re c_m, sh) + j asr(Im c_m, sh)), turned by -beta_m = -(phi_p + delta_p (k_m - kbar))
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
      sign_index_q  <= '0;
      r1_valid_q    <= 1'b0;
      r2_valid_q    <= 1'b0;
      r3_valid_q    <= 1'b0;
    end else begin
      r1_valid_q <= (state_q == ST_DEROTATE);
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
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
      r1_minus_q <= polarity_minus ^ pilot_signs[sign_index_q];
      r1_dk_q    <= corr_dk;
    end
    if (r1_valid_q) begin
      r2_index_q <= r1_index_q;
      r2_re_q    <= r1_minus_q ? -PILOT_W'(r1_re_q) : PILOT_W'(r1_re_q);
      r2_im_q    <= r1_minus_q ? -PILOT_W'(r1_im_q) : PILOT_W'(r1_im_q);
      r2_dk_q    <= r1_dk_q;
      r2_beta_q  <= ANGLE_W'(TERM_W'($signed(slope_pred_q)) * TERM_W'(r1_dk_q));
    end
    if (r2_valid_q) begin
      r3_index_q <= r2_index_q;
      r3_re_q    <= r2_re_q;
      r3_im_q    <= r2_im_q;
      r3_dk_q    <= r2_dk_q;
      r3_angle_q <= neg_phase_pred_q - r2_beta_q;
    end
  end

  // CORDIC: the derotations, then each pilot's angle straight from its derotation, then the sum's angle
  assign derotated = cordic_out_valid && (cordic_out_tag.op == OP_DEROTATE);
  assign pilot_re  = ROT_W'(cordic_out_x);
  assign pilot_im  = ROT_W'(cordic_out_y);
  assign sum_issue = (state_q == ST_ANGLES) && !sum_issued_q && (derotated_count_q == n_pilots);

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
    end else if (derotated) begin
      cordic_valid     = 1'b1;
      cordic_vectoring = 1'b1;
      cordic_x         = SUM_W'(pilot_re);
      cordic_y         = SUM_W'(pilot_im);
      cordic_tag.op    = OP_PILOT_ANGLE;
      cordic_tag.index = cordic_out_tag.index;
      cordic_tag.zero  = (pilot_re == '0) && (pilot_im == '0);
      cordic_tag.dk    = cordic_out_tag.dk;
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
      derotated_count_q <= '0;
      sum_issued_q      <= 1'b0;
      common_valid_q    <= 1'b0;
    end else begin
      if (take) begin
        derotated_count_q <= '0;
        sum_issued_q      <= 1'b0;
        common_valid_q    <= 1'b0;
      end else begin
        if (derotated) begin
          derotated_count_q <= derotated_count_q + 1'b1;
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

  always_ff @(posedge clk_i) begin
    if (take) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (derotated) begin
      sum_re_q <= sum_re_q + SUM_W'(pilot_re);
      sum_im_q <= sum_im_q + SUM_W'(pilot_im);
    end
    if (sum_issue) begin
      sum_zero_q <= (sum_re_q == '0) && (sum_im_q == '0);
    end
    if (cordic_out_valid && cordic_out_tag.op == OP_PILOT_ANGLE) begin
      pilot_angle_q[cordic_out_tag.index] <= cordic_out_angle;
      pilot_zero_q[cordic_out_tag.index]  <= cordic_out_tag.zero;
      pilot_dk_q[cordic_out_tag.index]    <= cordic_out_tag.dk;
    end
    if (cordic_out_valid && cordic_out_tag.op == OP_SUM_ANGLE) begin
      common_q <= cordic_out_angle;
    end
  end

  // T = sum of (k_m - kbar) theta_m, theta_m = swrap(vec(a_m) - e0)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_count_q <= '0;
      term_count_q  <= '0;
      t1_valid_q    <= 1'b0;
      t2_valid_q    <= 1'b0;
    end else begin
      t1_valid_q <= (state_q == ST_SLOPE) && (theta_count_q != n_pilots);
      t2_valid_q <= t1_valid_q;
      if (take) begin
        theta_count_q <= '0;
        term_count_q  <= '0;
      end else begin
        if (state_q == ST_SLOPE && theta_count_q != n_pilots) begin
          theta_count_q <= theta_count_q + 1'b1;
        end
        if (t2_valid_q) begin
          term_count_q <= term_count_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SLOPE && theta_count_q != n_pilots) begin
      t1_theta_q <= pilot_zero_q[PILOT_IDX_W'(theta_count_q)] ? '0 :
          pilot_angle_q[PILOT_IDX_W'(theta_count_q)] - common_q;
      t1_dk_q <= pilot_dk_q[PILOT_IDX_W'(theta_count_q)];
    end
    if (t1_valid_q) begin
      t2_term_q <= TERM_W'(t1_dk_q) * TERM_W'(t1_theta_q);
    end
    if (take) begin
      t_sum_q <= '0;
    end else if (t2_valid_q) begin
      t_sum_q <= t_sum_q + T_W'(t2_term_q);
    end
  end

  // e1 = sat(rnd(T invQ, b + 17), 24): the product in three 13-bit slices of T, summed over two stages,
  // then rnd(x, s) as (asr(x, s - 1) + 1) >> 1 so that the rounding add is on the narrow shifted value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_pipe_q <= '0;
    end else begin
      gain_pipe_q <= {
        gain_pipe_q[GAIN_STAGES-2:0], (state_q == ST_SLOPE) && (term_count_q == n_pilots)
      };
    end
  end

  assign g4_rounded = (g3_shifted_q + GAIN_SHIFTED_W'(1)) >>> 1;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SLOPE) begin
      g1_lo_q <= PART_W'(t_sum_q[CHUNK_W-1:0]) * PART_W'(inv_q_q[sym_ctx_q]);
      g1_mid_q <= PART_W'(t_sum_q[2*CHUNK_W-1:CHUNK_W]) * PART_W'(inv_q_q[sym_ctx_q]);
      g1_hi_q <= HI_W'($signed(
          t_sum_q[T_W-1:2*CHUNK_W]
      )) * HI_W'($signed(
          {1'b0, inv_q_q[sym_ctx_q]}
      ));
    end
    if (gain_pipe_q[0]) begin
      g2_lo_q    <= g1_lo_q;
      g2_upper_q <= (GAIN_PROD_W'(g1_hi_q) <<< CHUNK_W) + GAIN_PROD_W'({1'b0, g1_mid_q});
    end
    if (gain_pipe_q[1]) begin
      g3_prod_q <= (g2_upper_q <<< CHUNK_W) + GAIN_PROD_W'({1'b0, g2_lo_q});
    end
    if (gain_pipe_q[2]) begin
      g3_shifted_q <= GAIN_SHIFTED_W'(g3_prod_q >>> GAIN_PRE_SHIFT) >>> (q_bits_q[sym_ctx_q] - 1'b1);
    end
    if (gain_pipe_q[3]) begin
      g4_rounded_q <= g4_rounded;
    end
    if (gain_pipe_q[4]) begin
      if (g4_rounded_q > GAIN_SHIFTED_W'((1 << (ANGLE_W - 1)) - 1)) begin
        slope_error_q <= ANGLE_W'((1 << (ANGLE_W - 1)) - 1);
      end else if (g4_rounded_q < -GAIN_SHIFTED_W'(1 << (ANGLE_W - 1))) begin
        slope_error_q <= ANGLE_W'(1 << (ANGLE_W - 1));
      end else begin
        slope_error_q <= ANGLE_W'(g4_rounded_q);
      end
    end
  end

  // Loop update: correction, then the rates
  assign no_pilot = (n_pilots == '0) || sum_zero_q;
  assign common_error = no_pilot ? '0 : common_q;
  assign slope_error = (no_pilot || !slope_en || q_zero_q[sym_ctx_q]) ? '0 : slope_error_q;
  assign phase_new = phase_pred_q + common_error;
  assign slope_new = slope_en ? slope_pred_q + slope_error : '0;
  assign phase_rate_new = phase_rate_q[sym_ctx_q] + angle_t'($signed(common_error) >>> phase_shift);
  assign slope_rate_new = slope_en ? slope_rate_q[sym_ctx_q] + angle_t'($signed(
      slope_error
  ) >>> slope_shift) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q.no_pilot    <= (state_q == ST_UPDATE) && no_pilot;
      ev_q.phase_valid <= (state_q == ST_UPDATE);
      if (state_q == ST_UPDATE) begin
        ev_q.phase <= phase_new;
        ev_q.slope <= slope_new;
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
      rot_desc_q.kbar   <= kbar_q[sym_ctx_q];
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
  `DH_ASSERT(
      NoTakeOfContextInUse,
      ctx_take_i |-> !(front_busy_q && ctx_take_id_i == front_ctx_q) && !(state_q != ST_IDLE && ctx_take_id_i == sym_ctx_q))

  // Descriptor order within a packet
  `DH_ASSERT(
      SymbolsInOrder,
      start && seen_symbol_q[data_desc_i.ctx] |-> data_desc_i.symbol > last_symbol_q[data_desc_i.ctx])

  // The schedule never offers the CORDIC two operations at once
  `DH_ASSERT(OneCordicOperation, $onehot0({r3_valid_q, derotated, sum_issue}))
  `DH_ASSERT(
      DerotatedFits,
      derotated |-> (cordic_out_x == CORDIC_OUT_W'(pilot_re)) && (cordic_out_y == CORDIC_OUT_W'(pilot_im)))

  `DH_COVER(SixteenPilots, take && n_pilots_q[front_ctx_q] == PILOT_CNT_W'(MAX_PILOTS))
  `DH_COVER(SumZero, ev_q.no_pilot && n_pilots != '0)
  `DH_COVER(FrontOverlaps, start && state_q != ST_IDLE)
  `DH_COVER(MarkerPassed, pass_marker)

endmodule
