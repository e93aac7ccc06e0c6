// Pilot pass: common phase and phase slope of each data symbol from its pilots, and the tracking loop.
// For each data symbol in queue order we read its pilots from the slot, correlate them with the packet's
// pilot references, turn them back by the loop's prediction in the CORDIC, and vector their sum and each
// pilot to get the residual phase and slope. The loop state of the symbol's context is then updated and
// the symbol goes on to the data pass with its phase and slope. End markers pass straight through.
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

  // Correlation widths
  localparam int unsigned PROD_W = GREF_W + IQ_W;
  localparam int unsigned PART_W = PROD_W + 1;
  localparam int unsigned CORR_W = PART_W + ANT_W;
  localparam int unsigned CORR_LAT = 2 + ANT_W;
  localparam int unsigned SHIFT_W = $clog2(CORR_W + 1);

  // Pilots after normalization (23 bits), with the sign (24), derotated (25) and summed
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
  localparam int unsigned T_LO_W = 20;
  localparam int unsigned T_HI_W = T_W - T_LO_W;
  localparam int unsigned LO_W = T_LO_W + INVQ_W;
  localparam int unsigned HI_W = T_HI_W + INVQ_W + 1;
  localparam int unsigned GAIN_PROD_W = T_W + INVQ_W + 1;
  localparam int unsigned GAIN_PRE_SHIFT = 17;
  localparam int unsigned GAIN_SHIFTED_W = GAIN_PROD_W - GAIN_PRE_SHIFT;
  localparam int unsigned GAIN_STAGES = 5;

  // Pilot table and remainders
  localparam int unsigned TABLE_DEPTH = N_CTX * MAX_PILOTS;
  localparam int unsigned TABLE_AW = $clog2(TABLE_DEPTH);
  localparam int unsigned SYMBOL_W = 16;
  localparam int unsigned REM_STEPS = SYMBOL_W + 1;
  localparam int unsigned REM_COUNT_W = $clog2(REM_STEPS + 1);
  localparam int unsigned POLARITY_W = 7;

  typedef logic signed [GREF_W-1:0] gref_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [PILOT_W-1:0] pilot_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DK_W-1:0] dk_t;
  typedef logic [ANGLE_W-1:0] angle_t;

  // Pilot table entry: tone and reference, re in [0] and im in [1] of each antenna
  typedef struct packed {
    logic [TONE_AW-1:0]                tone;
    logic [N_ANT-1:0][1:0][GREF_W-1:0] gref;
  } pilot_entry_t;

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
  } cordic_tag_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_READ,
    ST_COLLECT,
    ST_SHIFT,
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

  // Symbol in progress
  state_e                                                 state_q;
  logic             [    SLOT_IDX_W-1:0]                  sym_slot_q;
  logic                                                   sym_ctx_q;
  logic             [         TAG_W-1:0]                  sym_tag_q;
  logic             [         TONE_AW:0]                  sym_n_data_q;
  // The pass reads its own fields of the snapshot only
  /* verilator lint_off UNUSEDSIGNAL */
  dh_est_cfg_t                                            cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   PILOT_CNT_W-1:0]                  n_pilots;
  logic             [        KBAR_W-1:0]                  kbar;
  angle_t                                                 phase_pred_q;
  angle_t                                                 slope_pred_q;
  logic                                                   start;
  logic                                                   pass_marker;
  logic                                                   finish;
  logic             [   PILOT_CNT_W-1:0]                  read_count_q;
  logic             [   PILOT_CNT_W-1:0]                  corr_count_q;
  logic             [   PILOT_CNT_W-1:0]                  issue_count_q;
  logic             [   PILOT_CNT_W-1:0]                  derotated_count_q;
  logic             [   PILOT_CNT_W-1:0]                  theta_count_q;
  logic             [   PILOT_CNT_W-1:0]                  term_count_q;

  // Remainders n mod N_P and (n + z) mod 127, one dividend bit per cycle
  logic             [     REM_STEPS-1:0]                  rem_symbol_q;
  logic             [     REM_STEPS-1:0]                  rem_offset_q;
  logic             [   PILOT_CNT_W-1:0]                  rem_pilot_q;
  logic             [    POLARITY_W-1:0]                  rem_polarity_q;
  logic             [     PILOT_CNT_W:0]                  rem_pilot_next;
  logic             [      POLARITY_W:0]                  rem_polarity_next;
  logic             [   REM_COUNT_W-1:0]                  rem_steps_q;
  logic                                                   rem_done;

  // Slot and table reads
  logic             [   SLOT_RD_LAT-1:0]                  rd_pipe_q;
  logic             [   SLOT_RD_LAT-1:0][PILOT_IDX_W-1:0] rd_pipe_index_q;
  logic                                                   table_re;
  logic             [      TABLE_AW-1:0]                  table_raddr;
  logic             [      TABLE_AW-1:0]                  table_waddr;
  pilot_entry_t                                           table_wdata;
  pilot_entry_t                                           table_rdata;
  logic                                                   arrive;
  logic             [   PILOT_IDX_W-1:0]                  arrive_index;
  dk_t                                                    arrive_dk;

  // Correlation pipeline
  logic             [      CORR_LAT-1:0]                  corr_pipe_q;
  logic             [      CORR_LAT-1:0][PILOT_IDX_W-1:0] corr_index_q;
  prod_t            [         N_ANT-1:0][            3:0] prod_q;
  dk_t                                                    p1_dk_q;
  angle_t                                                 p1_beta_q;
  part_t            [         N_ANT-1:0]                  part_re_q;
  part_t            [         N_ANT-1:0]                  part_im_q;
  logic                                                   corr_valid;
  logic             [   PILOT_IDX_W-1:0]                  corr_index;
  corr_t                                                  corr_re;
  corr_t                                                  corr_im;
  logic                                                   mag_valid_q;
  logic             [        CORR_W-1:0]                  mag_q;
  logic             [        CORR_W-1:0]                  mag_or_q;

  // Per-pilot values of the symbol
  corr_t            [    MAX_PILOTS-1:0]                  corr_re_q;
  corr_t            [    MAX_PILOTS-1:0]                  corr_im_q;
  dk_t              [    MAX_PILOTS-1:0]                  dk_q;
  angle_t           [    MAX_PILOTS-1:0]                  derotate_q;
  angle_t           [    MAX_PILOTS-1:0]                  pilot_angle_q;
  logic             [    MAX_PILOTS-1:0]                  pilot_zero_q;

  // Normalization and signs
  logic             [       SHIFT_W-1:0]                  mag_bits;
  logic             [       SHIFT_W-1:0]                  norm_shift_q;
  logic                                                   polarity_minus_q;
  logic             [   PILOT_IDX_W-1:0]                  sign_index_q;
  logic                                                   r1_valid_q;
  logic             [   PILOT_IDX_W-1:0]                  r1_index_q;
  norm_t                                                  r1_re_q;
  norm_t                                                  r1_im_q;
  logic                                                   r1_minus_q;
  angle_t                                                 r1_angle_q;
  logic                                                   r2_valid_q;
  logic             [   PILOT_IDX_W-1:0]                  r2_index_q;
  pilot_t                                                 r2_re_q;
  pilot_t                                                 r2_im_q;
  angle_t                                                 r2_angle_q;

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
  logic                                                   pilot_valid_q;
  logic             [   PILOT_IDX_W-1:0]                  pilot_index_q;
  rot_t                                                   pilot_re_q;
  rot_t                                                   pilot_im_q;
  sum_t                                                   sum_re_q;
  sum_t                                                   sum_im_q;
  logic                                                   sum_issue;
  logic                                                   sum_issued_q;
  logic                                                   sum_zero_q;
  angle_t                                                 common_q;
  logic                                                   common_valid_q;

  // Slope estimate
  logic                                                   t1_valid_q;
  logic signed      [       ANGLE_W-1:0]                  t1_theta_q;
  dk_t                                                    t1_dk_q;
  logic                                                   t2_valid_q;
  logic signed      [        TERM_W-1:0]                  t2_term_q;
  logic signed      [           T_W-1:0]                  t_sum_q;
  logic             [   GAIN_STAGES-1:0]                  gain_pipe_q;
  logic             [          LO_W-1:0]                  g1_lo_q;
  logic signed      [          HI_W-1:0]                  g1_hi_q;
  logic signed      [   GAIN_PROD_W-1:0]                  g2_prod_q;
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

  assign cfg = ctx_cfg_i[sym_ctx_q];
  assign n_pilots = n_pilots_q[sym_ctx_q];
  assign kbar = kbar_q[sym_ctx_q];
  // The output register is taken only when empty, so no ready path runs through the pass
  assign rot_free = !rot_valid_q;

  // Queue side
  assign pass_marker = (state_q == ST_IDLE) && data_valid_i && data_desc_i.last && rot_free;
  assign start = (state_q == ST_IDLE) && data_valid_i && !data_desc_i.last &&
      refs_valid_q[data_desc_i.ctx];
  assign data_ready_o = pass_marker || start;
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

  // Symbol sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= (n_pilots_q[data_desc_i.ctx] == '0) ? ST_UPDATE : ST_READ;
          end
        end
        ST_READ: begin
          if (read_count_q == n_pilots - 1'b1) begin
            state_q <= ST_COLLECT;
          end
        end
        ST_COLLECT: begin
          if (corr_count_q == n_pilots && rem_done) begin
            state_q <= ST_SHIFT;
          end
        end
        ST_SHIFT:  state_q <= ST_DEROTATE;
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

  // Descriptor and prediction
  always_ff @(posedge clk_i) begin
    if (start) begin
      sym_slot_q <= data_desc_i.slot;
      sym_ctx_q <= data_desc_i.ctx;
      sym_tag_q <= data_desc_i.tag;
      sym_n_data_q <= data_desc_i.n_data;
      phase_pred_q <= phase_q[data_desc_i.ctx] + phase_rate_q[data_desc_i.ctx];
      slope_pred_q <= ctx_cfg_i[data_desc_i.ctx].slope_en ?
          slope_q[data_desc_i.ctx] + slope_rate_q[data_desc_i.ctx] : '0;
    end
  end

  // Remainders
  assign rem_done = (rem_steps_q == '0);
  assign rem_pilot_next = {rem_pilot_q, rem_symbol_q[REM_STEPS-1]};
  assign rem_polarity_next = {rem_polarity_q, rem_offset_q[REM_STEPS-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_steps_q <= '0;
    end else if (start) begin
      rem_steps_q <= REM_COUNT_W'(REM_STEPS);
    end else if (!rem_done) begin
      rem_steps_q <= rem_steps_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      rem_symbol_q <= REM_STEPS'(data_desc_i.symbol);
      rem_offset_q <= REM_STEPS'(data_desc_i.symbol) +
          REM_STEPS'(ctx_cfg_i[data_desc_i.ctx].polarity_offset);
      rem_pilot_q <= '0;
      rem_polarity_q <= '0;
    end else if (!rem_done) begin
      rem_symbol_q <= rem_symbol_q << 1;
      rem_offset_q <= rem_offset_q << 1;
      rem_pilot_q <= PILOT_CNT_W'((rem_pilot_next >= (PILOT_CNT_W + 1)'(n_pilots)) ?
          rem_pilot_next - (PILOT_CNT_W + 1)'(n_pilots) : rem_pilot_next);
      rem_polarity_q <= POLARITY_W'((rem_polarity_next >= (POLARITY_W + 1)'(POLARITY_LEN)) ?
          rem_polarity_next - (POLARITY_W + 1)'(POLARITY_LEN) : rem_polarity_next);
    end
  end

  // Pilot reads at slot address N_TONES-1-m, with the table read timed to land with the slot word
  assign rd_en_o    = (state_q == ST_READ);
  assign rd_index_o = sym_slot_q;
  assign rd_addr_o  = TONE_AW'(N_TONES - 1) - TONE_AW'(read_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q    <= '0;
      read_count_q <= '0;
    end else begin
      rd_pipe_q <= {rd_pipe_q[SLOT_RD_LAT-2:0], rd_en_o};
      if (start) begin
        read_count_q <= '0;
      end else if (rd_en_o) begin
        read_count_q <= read_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_pipe_index_q <= {rd_pipe_index_q[SLOT_RD_LAT-2:0], PILOT_IDX_W'(read_count_q)};
  end

  assign table_re         = rd_pipe_q[SLOT_RD_LAT-2];
  assign table_raddr      = {sym_ctx_q, rd_pipe_index_q[SLOT_RD_LAT-2]};
  assign table_waddr      = {pilot_wr_i.ctx, pilot_wr_i.index};
  assign table_wdata.tone = pilot_wr_i.tone;
  assign table_wdata.gref = pilot_wr_i.gref;

  dh_ram_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH($bits(pilot_entry_t))
  ) u_pilot_table (
      .clk_i  (clk_i),
      .we_i   (pilot_wr_i.we),
      .waddr_i(table_waddr),
      .wdata_i(table_wdata),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_rdata)
  );

  assign arrive       = rd_pipe_q[SLOT_RD_LAT-1];
  assign arrive_index = rd_pipe_index_q[SLOT_RD_LAT-1];
  assign arrive_dk    = $signed({1'b0, table_rdata.tone}) - $signed({1'b0, kbar});

  // Correlation: products, complex parts, then one antenna tree level per stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_pipe_q <= '0;
    end else begin
      corr_pipe_q <= {corr_pipe_q[CORR_LAT-2:0], arrive};
    end
  end

  always_ff @(posedge clk_i) begin
    corr_index_q <= {corr_index_q[CORR_LAT-2:0], arrive_index};
  end

  always_ff @(posedge clk_i) begin
    if (arrive) begin
      p1_dk_q   <= arrive_dk;
      p1_beta_q <= ANGLE_W'(TERM_W'($signed(slope_pred_q)) * TERM_W'(arrive_dk));
      for (int r = 0; r < N_ANT; r++) begin
        prod_q[r][0] <= gref_t'(table_rdata.gref[r][0]) * rd_data_i.samples[r].re;
        prod_q[r][1] <= gref_t'(table_rdata.gref[r][1]) * rd_data_i.samples[r].im;
        prod_q[r][2] <= gref_t'(table_rdata.gref[r][0]) * rd_data_i.samples[r].im;
        prod_q[r][3] <= gref_t'(table_rdata.gref[r][1]) * rd_data_i.samples[r].re;
      end
    end
    if (corr_pipe_q[0]) begin
      for (int r = 0; r < N_ANT; r++) begin
        part_re_q[r] <= PART_W'(prod_q[r][0]) + PART_W'(prod_q[r][1]);
        part_im_q[r] <= PART_W'(prod_q[r][2]) - PART_W'(prod_q[r][3]);
      end
      dk_q[corr_index_q[0]]       <= p1_dk_q;
      derotate_q[corr_index_q[0]] <= '0 - (phase_pred_q + p1_beta_q);
    end
  end

  for (genvar level = 0; level <= ANT_W; level++) begin : g_tree
    localparam int unsigned COUNT = N_ANT >> level;
    corr_t [COUNT-1:0] re;
    corr_t [COUNT-1:0] im;

    if (level == 0) begin : g_leaf
      for (genvar r = 0; r < N_ANT; r++) begin : g_ant
        assign re[r] = CORR_W'(part_re_q[r]);
        assign im[r] = CORR_W'(part_im_q[r]);
      end
    end else begin : g_node
      corr_t [COUNT-1:0] re_q;
      corr_t [COUNT-1:0] im_q;
      always_ff @(posedge clk_i) begin
        if (corr_pipe_q[level]) begin
          for (int j = 0; j < COUNT; j++) begin
            re_q[j] <= g_tree[level-1].re[2*j] + g_tree[level-1].re[2*j+1];
            im_q[j] <= g_tree[level-1].im[2*j] + g_tree[level-1].im[2*j+1];
          end
        end
      end
      assign re = re_q;
      assign im = im_q;
    end
  end

  assign corr_valid = corr_pipe_q[CORR_LAT-1];
  assign corr_index = corr_index_q[CORR_LAT-1];
  assign corr_re    = g_tree[ANT_W].re[0];
  assign corr_im    = g_tree[ANT_W].im[0];

  // Largest part of any c_m: its bit length is that of the OR of all magnitudes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q  <= 1'b0;
      corr_count_q <= '0;
    end else begin
      mag_valid_q <= corr_valid;
      if (start) begin
        corr_count_q <= '0;
      end else if (mag_valid_q) begin
        corr_count_q <= corr_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (corr_valid) begin
      corr_re_q[corr_index] <= corr_re;
      corr_im_q[corr_index] <= corr_im;
      mag_q <= (corr_re[CORR_W-1] ? CORR_W'(-corr_re) : CORR_W'(corr_re)) |
          (corr_im[CORR_W-1] ? CORR_W'(-corr_im) : CORR_W'(corr_im));
    end
    if (start) begin
      mag_or_q <= '0;
    end else if (mag_valid_q) begin
      mag_or_q <= mag_or_q | mag_q;
    end
  end

  always_comb begin
    mag_bits = '0;
    for (int b = 0; b < CORR_W; b++) begin
      if (mag_or_q[b]) begin
        mag_bits = SHIFT_W'(b + 1);
      end
    end
  end

  // Shift, polarity and the first pattern index, fixed for the symbol
  always_ff @(posedge clk_i) begin
    if (state_q == ST_SHIFT) begin
      norm_shift_q     <= (mag_bits > SHIFT_W'(NORM_BITS)) ? mag_bits - SHIFT_W'(NORM_BITS) : '0;
      polarity_minus_q <= cfg.polarity_en && POLARITY_TABLE[rem_polarity_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
      sign_index_q  <= '0;
      r1_valid_q    <= 1'b0;
      r2_valid_q    <= 1'b0;
    end else begin
      r1_valid_q <= (state_q == ST_DEROTATE);
      r2_valid_q <= r1_valid_q;
      if (state_q == ST_SHIFT) begin
        issue_count_q <= '0;
        sign_index_q  <= cfg.pilot_rot_en ? PILOT_IDX_W'(rem_pilot_q) : '0;
      end else if (state_q == ST_DEROTATE) begin
        issue_count_q <= issue_count_q + 1'b1;
        sign_index_q  <= (PILOT_CNT_W'(sign_index_q) == n_pilots - 1'b1) ? '0 : sign_index_q + 1'b1;
      end
    end
  end

  // a0_m = p_m (asr(Re c_m, sh) + j asr(Im c_m, sh)), then turned by -beta_m
  always_ff @(posedge clk_i) begin
    if (state_q == ST_DEROTATE) begin
      r1_index_q <= PILOT_IDX_W'(issue_count_q);
      r1_re_q    <= NORM_W'(corr_re_q[PILOT_IDX_W'(issue_count_q)] >>> norm_shift_q);
      r1_im_q    <= NORM_W'(corr_im_q[PILOT_IDX_W'(issue_count_q)] >>> norm_shift_q);
      r1_minus_q <= polarity_minus_q ^ cfg.pilot_signs[sign_index_q];
      r1_angle_q <= derotate_q[PILOT_IDX_W'(issue_count_q)];
    end
    if (r1_valid_q) begin
      r2_index_q <= r1_index_q;
      r2_re_q    <= r1_minus_q ? -PILOT_W'(r1_re_q) : PILOT_W'(r1_re_q);
      r2_im_q    <= r1_minus_q ? -PILOT_W'(r1_im_q) : PILOT_W'(r1_im_q);
      r2_angle_q <= r1_angle_q;
    end
  end

  // CORDIC: derotations, then each pilot's angle as it comes back, then the angle of the sum
  assign sum_issue = (state_q == ST_ANGLES) && !sum_issued_q && (derotated_count_q == n_pilots);

  always_comb begin
    cordic_valid     = 1'b0;
    cordic_vectoring = 1'b0;
    cordic_x         = SUM_W'(r2_re_q);
    cordic_y         = SUM_W'(r2_im_q);
    cordic_angle     = r2_angle_q;
    cordic_tag.op    = OP_DEROTATE;
    cordic_tag.index = r2_index_q;
    cordic_tag.zero  = 1'b0;
    if (r2_valid_q) begin
      cordic_valid = 1'b1;
    end else if (pilot_valid_q) begin
      cordic_valid     = 1'b1;
      cordic_vectoring = 1'b1;
      cordic_x         = SUM_W'(pilot_re_q);
      cordic_y         = SUM_W'(pilot_im_q);
      cordic_tag.op    = OP_PILOT_ANGLE;
      cordic_tag.index = pilot_index_q;
      cordic_tag.zero  = (pilot_re_q == '0) && (pilot_im_q == '0);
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

  assign derotated = cordic_out_valid && (cordic_out_tag.op == OP_DEROTATE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_valid_q     <= 1'b0;
      derotated_count_q <= '0;
      sum_issued_q      <= 1'b0;
      common_valid_q    <= 1'b0;
    end else begin
      pilot_valid_q <= derotated;
      if (start) begin
        derotated_count_q <= '0;
        sum_issued_q      <= 1'b0;
        common_valid_q    <= 1'b0;
      end else begin
        if (pilot_valid_q) begin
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
    if (derotated) begin
      pilot_index_q <= cordic_out_tag.index;
      pilot_re_q    <= ROT_W'(cordic_out_x);
      pilot_im_q    <= ROT_W'(cordic_out_y);
    end
    if (start) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (pilot_valid_q) begin
      sum_re_q <= sum_re_q + SUM_W'(pilot_re_q);
      sum_im_q <= sum_im_q + SUM_W'(pilot_im_q);
    end
    if (sum_issue) begin
      sum_zero_q <= (sum_re_q == '0) && (sum_im_q == '0);
    end
    if (cordic_out_valid && cordic_out_tag.op == OP_PILOT_ANGLE) begin
      pilot_angle_q[cordic_out_tag.index] <= cordic_out_angle;
      pilot_zero_q[cordic_out_tag.index]  <= cordic_out_tag.zero;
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
      if (start) begin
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
      t1_dk_q <= dk_q[PILOT_IDX_W'(theta_count_q)];
    end
    if (t1_valid_q) begin
      t2_term_q <= TERM_W'(t1_dk_q) * TERM_W'(t1_theta_q);
    end
    if (start) begin
      t_sum_q <= '0;
    end else if (t2_valid_q) begin
      t_sum_q <= t_sum_q + T_W'(t2_term_q);
    end
  end

  // e1 = sat(rnd(T invQ, b + 17), 24): the product in two halves, then rnd(x, s) as
  // (asr(x, s - 1) + 1) >> 1 so the rounding add is on the narrow shifted value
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
      g1_lo_q <= LO_W'(t_sum_q[T_LO_W-1:0]) * LO_W'(inv_q_q[sym_ctx_q]);
      g1_hi_q <= HI_W'($signed(t_sum_q[T_W-1:T_LO_W])) * HI_W'($signed({1'b0, inv_q_q[sym_ctx_q]}));
    end
    if (gain_pipe_q[0]) begin
      g2_prod_q <= {
        (GAIN_PROD_W - T_LO_W)'(g1_hi_q) + (GAIN_PROD_W - T_LO_W)'(g1_lo_q[LO_W-1:T_LO_W]),
        g1_lo_q[T_LO_W-1:0]
      };
    end
    if (gain_pipe_q[1]) begin
      g3_shifted_q <= GAIN_SHIFTED_W'(g2_prod_q >>> GAIN_PRE_SHIFT) >>> (q_bits_q[sym_ctx_q] - 1'b1);
    end
    if (gain_pipe_q[2]) begin
      g4_rounded_q <= g4_rounded;
    end
    if (gain_pipe_q[3]) begin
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
  assign slope_error = (no_pilot || !cfg.slope_en || q_zero_q[sym_ctx_q]) ? '0 : slope_error_q;
  assign phase_new = phase_pred_q + common_error;
  assign slope_new = cfg.slope_en ? slope_pred_q + slope_error : '0;
  assign phase_rate_new = phase_rate_q[sym_ctx_q] + angle_t'($signed(
      common_error
  ) >>> cfg.phase_shift);
  assign slope_rate_new = cfg.slope_en ? slope_rate_q[sym_ctx_q] + angle_t'($signed(
      slope_error
  ) >>> cfg.slope_shift) : '0;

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
      rot_desc_q.kbar   <= kbar;
    end
  end

  assign rot_valid_o = rot_valid_q;
  assign rot_desc_o  = rot_desc_q;

  // Handshakes
  `DH_ASSERT_STABLE(DataStable, data_valid_i, data_ready_o, data_desc_i)
  `DH_ASSERT_STABLE(RotStable, rot_valid_o, rot_ready_i, rot_desc_o)
  `DH_ASSERT_KNOWN(RotValidKnown, rot_valid_o)

  // Packet constants and ownership
  `DH_ASSERT(PilotCountInRange, packet_i.valid |-> packet_i.n_pilots <= PILOT_CNT_W'(MAX_PILOTS))
  `DH_ASSERT(TableWrittenBeforeValid, pilot_wr_i.we |-> !refs_valid_q[pilot_wr_i.ctx])
  `DH_ASSERT(NoTakeOfContextInUse,
             ctx_take_i && (state_q != ST_IDLE) |-> ctx_take_id_i != sym_ctx_q)
  `DH_ASSERT(PilotToneMatches, arrive |-> rd_data_i.tone == table_rdata.tone)

  // Descriptor order within a packet
  `DH_ASSERT(
      SymbolsInOrder,
      start && seen_symbol_q[data_desc_i.ctx] |-> data_desc_i.symbol > last_symbol_q[data_desc_i.ctx])

  // The schedule never offers the CORDIC two operations at once
  `DH_ASSERT(OneCordicOperation, $onehot0({r2_valid_q, pilot_valid_q, sum_issue}))
  `DH_ASSERT(
      DerotatedFits,
      derotated |-> (cordic_out_x == CORDIC_OUT_W'(ROT_W'(cordic_out_x))) && (cordic_out_y == CORDIC_OUT_W'(ROT_W'(cordic_out_y))))

  `DH_COVER(SixteenPilots, start && n_pilots_q[data_desc_i.ctx] == PILOT_CNT_W'(MAX_PILOTS))
  `DH_COVER(SumZero, ev_q.no_pilot && n_pilots != '0)
  `DH_COVER(MarkerPassed, pass_marker)

endmodule
