// Data pass: reads each data symbol's tones from its slot, one per cycle, turns every antenna's sample by
// the symbol's phase and slope at that tone, and sends the result on m_y. The angle of each tone goes
// through the CORDIC with the samples riding along in its tag. A packet's beats are held in the output
// buffer until its set has gone out and the consumer has committed it (or the commit wait has timed out),
// and the packet's end marker frees its context once its last beat has left.
`include "dh_assert.svh"

module dh_est_rotate
  import dh_pkg::IQ_W;
  import dh_pkg::TAG_W;
  import dh_est_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Symbols from the pilot pass
    input  logic             rot_valid_i,
    output logic             rot_ready_o,
    input  dh_est_rot_desc_t rot_desc_i,

    // Set release
    input logic                 set_sent_i,
    input logic                 set_sent_ctx_i,
    input logic                 set_empty_i,
    input logic                 commit_i,
    input logic [TIMEOUT_W-1:0] commit_timeout_i,

    // Contexts
    input logic ctx_take_i,
    input logic ctx_take_id_i,

    // Slot read port
    output logic                               rd_en_o,
    output logic              [SLOT_IDX_W-1:0] rd_index_o,
    output logic              [   TONE_AW-1:0] rd_addr_o,
    input  dh_est_slot_word_t                  rd_data_i,
    output logic              [   N_SLOTS-1:0] slot_release_o,

    // Context release
    output logic ctx_release_o,
    output logic ctx_release_id_o,

    output logic                              m_y_tvalid_o,
    input  logic                              m_y_tready_i,
    output logic [             SAMPLES_W-1:0] m_y_tdata_o,
    output logic [$bits(dh_est_y_user_t)-1:0] m_y_tuser_o,
    output logic                              m_y_tlast_o,

    output dh_est_rotate_ev_t ev_o
);

  // Credits cover every beat in flight from its slot read to the buffer, about 36 cycles
  localparam int unsigned OUT_DEPTH = 64;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH) + 1;
  localparam int unsigned COS_IN_W = 16;
  localparam int unsigned COS_OUT_W = COS_IN_W + 2;
  localparam int unsigned COS_W = IQ_W + 1;
  // Samples and (C, S) are cut at bit 8 into halves of at most 9 bits with sign room, so each of the 16
  // products of an antenna is 9 x 9 bits. Their sums are kept by weight (2^16, 2^8, 1), and the rounded
  // result is formed from the upper sum and the top bits of the lower one.
  localparam int unsigned CUT = 8;
  localparam int unsigned PART_W = CUT + 1;
  localparam int unsigned PP_W = 2 * PART_W;
  localparam int unsigned T2_W = PP_W + 1;
  localparam int unsigned T1_W = PP_W + 2;
  localparam int unsigned T0_W = PP_W + 1;
  localparam int unsigned HIGH_W = T1_W;
  localparam int unsigned LOW_W = T1_W;
  localparam int unsigned RES_W = HIGH_W + 2;
  localparam int unsigned DK_W = TONE_AW + 1;
  // Slope products on the three bytes of the slope, to keep each multiplier short
  localparam int unsigned SLOPE_PIECE_W = 8;
  localparam int unsigned SLOPE_PROD_W = SLOPE_PIECE_W + 1 + DK_W;
  localparam int unsigned ROT_SHIFT = 15;
  localparam logic signed [LOW_W-1:0] ROUND = LOW_W'(1 << (ROT_SHIFT - 1));
  localparam logic signed [IQ_W-1:0] SAMPLE_MAX = {1'b0, {(IQ_W - 1) {1'b1}}};
  localparam logic signed [IQ_W-1:0] SAMPLE_MIN = {1'b1, {(IQ_W - 1) {1'b0}}};

  typedef logic [ANGLE_W-1:0] angle_t;
  typedef logic signed [COS_W-1:0] cos_t;
  typedef logic signed [PP_W-1:0] pp_t;
  typedef logic signed [T2_W-1:0] t2_t;
  typedef logic signed [T1_W-1:0] t1_t;
  typedef logic signed [T0_W-1:0] t0_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [RES_W-1:0] res_t;

  typedef enum logic [1:0] {
    SET_WAIT,
    SET_COMMIT,
    SET_RELEASED
  } set_state_e;

  // A beat on its way through the read pipe and the CORDIC
  typedef struct packed {
    logic               ctx;
    logic               last;
    logic [TAG_W-1:0]   tag;
    logic [TONE_AW-1:0] tone;
    dh_est_samples_t    samples;
  } beat_t;

  // Per symbol parameters carried with each read
  typedef struct packed {
    logic                  ctx;
    logic                  first;
    logic                  last;
    logic [SLOT_IDX_W-1:0] slot;
    logic [TAG_W-1:0]      tag;
    angle_t                neg_phase;
    angle_t                slope;
    logic [KBAR_W-1:0]     kbar;
  } read_info_t;

  // Set release per context
  set_state_e      [      N_CTX-1:0]                               set_state_q;
  logic            [      N_CTX-1:0][   TIMEOUT_W-1:0]             wait_count_q;
  logic            [      N_CTX-1:0][   TIMEOUT_W-1:0]             wait_limit_q;
  logic            [      N_CTX-1:0]                               released;
  logic                                                            timeout_q;

  // Symbol being read
  logic                                                            cur_valid_q;
  logic                                                            cur_marker_q;
  logic            [ SLOT_IDX_W-1:0]                               cur_slot_q;
  logic                                                            cur_ctx_q;
  logic            [      TAG_W-1:0]                               cur_tag_q;
  logic            [      TONE_AW:0]                               cur_n_data_q;
  angle_t                                                          cur_neg_phase_q;
  angle_t                                                          cur_slope_q;
  logic            [     KBAR_W-1:0]                               cur_kbar_q;
  logic            [    TONE_AW-1:0]                               addr_q;
  logic                                                            load;
  logic                                                            issue;
  logic                                                            last_read;
  logic                                                            marker_done;
  logic                                                            credit_ok;
  logic            [OUT_COUNT_W-1:0]                               out_count;
  logic                                                            out_pop;
  logic                                                            pend_valid_q;
  logic                                                            pend_ctx_q;
  logic            [OUT_COUNT_W-1:0]                               pend_count_q;
  logic                                                            pend_done;
  logic                                                            ctx_release_q;
  logic                                                            ctx_release_id_q;
  logic            [    N_SLOTS-1:0]                               slot_release_q;
  logic            [    N_SLOTS-1:0]                               slot_release_d;

  // Read pipe
  logic            [SLOT_RD_LAT-1:0]                               rd_pipe_q;
  read_info_t      [SLOT_RD_LAT-1:0]                               rd_info_q;
  read_info_t                                                      read_info;
  logic                                                            arrive;
  read_info_t                                                      arrive_info;
  logic signed     [       DK_W-1:0]                               arrive_dk;

  // Angle stages
  logic                                                            k_valid_q;
  beat_t                                                           k_beat_q;
  angle_t                                                          k_neg_phase_q;
  angle_t                                                          k_slope_q;
  (* keep *)logic signed     [            2:0][        DK_W-1:0]             k_dk_q;
  logic                                                            a_valid_q;
  beat_t                                                           a_beat_q;
  angle_t                                                          a_neg_phase_q;
  logic signed     [            2:0][SLOPE_PROD_W-1:0]             a_prod_q;
  logic                                                            a2_valid_q;
  beat_t                                                           a2_beat_q;
  angle_t                                                          a2_base_q;
  angle_t                                                          a2_beta_q;
  logic                                                            b_valid_q;
  beat_t                                                           b_beat_q;
  angle_t                                                          b_angle_q;

  // CORDIC and product stages
  logic                                                            cordic_valid;
  logic signed     [  COS_OUT_W-1:0]                               cordic_x;
  logic signed     [  COS_OUT_W-1:0]                               cordic_y;
  // A rotation's residual angle is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  angle_t                                                          cordic_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t                                                           cordic_beat;
  cos_t                                                            cos_val;
  cos_t                                                            sin_val;
  logic                                                            s_valid_q;
  beat_t                                                           s_beat_q;
  // Each multiplier reads its own copy of its operands, which synthesis must keep apart, because a
  // shared register would drive every multiplier's partial products. Product q of antenna r multiplies
  // sample part q[3] (re, im) by factor q[2] (C, S), sample half q[1] (high, low) by factor half q[0].
  (* keep *)logic            [      N_ANT-1:0][            15:0][PART_W-1:0] s_y_q;
  (* keep *)logic            [      N_ANT-1:0][            15:0][PART_W-1:0] s_cs_q;
  logic                                                            c1_valid_q;
  beat_t                                                           c1_beat_q;
  pp_t             [      N_ANT-1:0][            15:0]             c1_prod_q;
  logic                                                            c2_valid_q;
  beat_t                                                           c2_beat_q;
  t2_t             [      N_ANT-1:0][             1:0]             c2_t2_q;
  t1_t             [      N_ANT-1:0][             1:0]             c2_t1_q;
  t0_t             [      N_ANT-1:0][             1:0]             c2_t0_q;
  logic                                                            c3_valid_q;
  beat_t                                                           c3_beat_q;
  high_t           [      N_ANT-1:0][             1:0]             c3_high_q;
  low_t            [      N_ANT-1:0][             1:0]             c3_low_q;
  logic                                                            d_valid_q;
  beat_t                                                           d_beat_q;
  res_t            [      N_ANT-1:0][             1:0]             d_q;
  logic                                                            e_valid_q;
  beat_t                                                           e_beat_q;
  logic                                                            e_sat_q;
  dh_est_samples_t                                                 e_samples;
  logic            [    2*N_ANT-1:0]                               e_sat;
  logic                                                            symbol_sent;

  // Set release: the TLAST edge starts the wait, a commit at a later edge or the time-out ends it
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      released[c] = (set_state_q[c] == SET_RELEASED);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_state_q  <= {N_CTX{SET_WAIT}};
      wait_count_q <= '0;
      wait_limit_q <= '0;
      timeout_q    <= 1'b0;
    end else begin
      timeout_q <= 1'b0;
      for (int c = 0; c < N_CTX; c++) begin
        if (ctx_take_i && ctx_take_id_i == 1'(c)) begin
          set_state_q[c] <= SET_WAIT;
        end else if (set_sent_i && set_sent_ctx_i == 1'(c)) begin
          set_state_q[c]  <= set_empty_i ? SET_RELEASED : SET_COMMIT;
          wait_count_q[c] <= '0;
          wait_limit_q[c] <= commit_timeout_i;
        end else if (set_state_q[c] == SET_COMMIT) begin
          if (commit_i) begin
            set_state_q[c] <= SET_RELEASED;
          end else if (wait_count_q[c] == wait_limit_q[c] - 1'b1) begin
            set_state_q[c] <= SET_RELEASED;
            timeout_q      <= 1'b1;
          end else begin
            wait_count_q[c] <= wait_count_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // Symbol sequence. Descriptors are taken only between symbols, which leaves one idle cycle per symbol.
  assign rot_ready_o = !cur_valid_q;
  assign load = rot_valid_i && !cur_valid_q;
  assign issue = cur_valid_q && !cur_marker_q && credit_ok;
  assign last_read = issue && ({1'b0, addr_q} == cur_n_data_q - 1'b1);
  assign marker_done = cur_valid_q && cur_marker_q && !pend_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q      <= 1'b0;
      ctx_release_q    <= 1'b0;
      ctx_release_id_q <= 1'b0;
    end else begin
      if (load) begin
        // A symbol without data tones has nothing to read
        cur_valid_q <= rot_desc_i.last || (rot_desc_i.n_data != '0);
      end else if (last_read || marker_done) begin
        cur_valid_q <= 1'b0;
      end
      ctx_release_q <= pend_done;
      if (pend_done) begin
        ctx_release_id_q <= pend_ctx_q;
      end
    end
  end

  // An end marker waits here for its packet's beats still in flight, which are exactly those issued before
  // it, so the next packet's reads can go ahead meanwhile
  assign pend_done = pend_valid_q && (pend_count_q == '0) && released[pend_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_ctx_q   <= 1'b0;
      pend_count_q <= '0;
    end else if (marker_done) begin
      pend_valid_q <= 1'b1;
      pend_ctx_q   <= cur_ctx_q;
      pend_count_q <= out_count - OUT_COUNT_W'(out_pop);
    end else begin
      if (pend_done) begin
        pend_valid_q <= 1'b0;
      end
      if (pend_valid_q && out_pop) begin
        pend_count_q <= pend_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_marker_q    <= rot_desc_i.last;
      cur_slot_q      <= rot_desc_i.slot;
      cur_ctx_q       <= rot_desc_i.ctx;
      cur_tag_q       <= rot_desc_i.tag;
      cur_n_data_q    <= rot_desc_i.n_data;
      cur_neg_phase_q <= '0 - rot_desc_i.phase;
      cur_slope_q     <= rot_desc_i.slope;
      cur_kbar_q      <= rot_desc_i.kbar;
      addr_q          <= '0;
    end else if (issue) begin
      addr_q <= addr_q + 1'b1;
    end
  end

  assign rd_en_o    = issue;
  assign rd_index_o = cur_slot_q;
  assign rd_addr_o  = addr_q;

  assign ctx_release_o    = ctx_release_q;
  assign ctx_release_id_o = ctx_release_id_q;

  // Slot release one cycle after its last word has come back, or at once without data tones
  always_comb begin
    slot_release_d = '0;
    if (arrive && arrive_info.last) begin
      slot_release_d[arrive_info.slot] = 1'b1;
    end
    if (load && !rot_desc_i.last && rot_desc_i.n_data == '0) begin
      slot_release_d[rot_desc_i.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_release_q <= '0;
    end else begin
      slot_release_q <= slot_release_d;
    end
  end

  assign slot_release_o      = slot_release_q;

  // Read pipe
  assign read_info.ctx       = cur_ctx_q;
  assign read_info.first     = (addr_q == '0);
  assign read_info.last      = last_read;
  assign read_info.slot      = cur_slot_q;
  assign read_info.tag       = cur_tag_q;
  assign read_info.neg_phase = cur_neg_phase_q;
  assign read_info.slope     = cur_slope_q;
  assign read_info.kbar      = cur_kbar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q <= '0;
    end else begin
      rd_pipe_q <= {rd_pipe_q[SLOT_RD_LAT-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_info_q <= {rd_info_q[SLOT_RD_LAT-2:0], read_info};
  end

  assign arrive      = rd_pipe_q[SLOT_RD_LAT-1];
  assign arrive_info = rd_info_q[SLOT_RD_LAT-1];
  assign arrive_dk   = $signed({1'b0, rd_data_i.tone}) - $signed({1'b0, arrive_info.kbar});

  // Tone offset k - kbar
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_valid_q <= 1'b0;
    end else begin
      k_valid_q <= arrive;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive) begin
      k_beat_q.ctx     <= arrive_info.ctx;
      k_beat_q.last    <= arrive_info.last;
      k_beat_q.tag     <= arrive_info.tag;
      k_beat_q.tone    <= rd_data_i.tone;
      k_beat_q.samples <= rd_data_i.samples;
      k_neg_phase_q    <= arrive_info.neg_phase;
      k_slope_q        <= arrive_info.slope;
      k_dk_q           <= {3{arrive_dk}};
    end
  end

  // theta = phi + delta (k - kbar), turned into the CORDIC's angle -theta
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      a2_valid_q <= 1'b0;
      b_valid_q  <= 1'b0;
    end else begin
      a_valid_q  <= k_valid_q;
      a2_valid_q <= a_valid_q;
      b_valid_q  <= a2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (k_valid_q) begin
      a_beat_q <= k_beat_q;
      a_neg_phase_q <= k_neg_phase_q;
    end
    // The products load in every cycle from registers that hold, so no enable sits behind them
    for (int b = 0; b < 3; b++) begin
      a_prod_q[b] <= $signed({1'b0, k_slope_q[b*SLOPE_PIECE_W+:SLOPE_PIECE_W]}) *
          $signed(k_dk_q[b]);
    end
    if (a_valid_q) begin
      a2_beat_q <= a_beat_q;
      a2_base_q <= a_neg_phase_q - ANGLE_W'($signed(a_prod_q[0]));
      a2_beta_q <= (ANGLE_W'($signed(
          a_prod_q[1]
      )) << SLOPE_PIECE_W) + (ANGLE_W'($signed(
          a_prod_q[2]
      )) << (2 * SLOPE_PIECE_W));
    end
    if (a2_valid_q) begin
      b_beat_q  <= a2_beat_q;
      b_angle_q <= a2_base_q - a2_beta_q;
    end
  end

  // (C, S) = rot(CORDIC_X0, 0, -theta)
  dh_est_cordic #(
      .IN_W     (COS_IN_W),
      .TAG_W    ($bits(beat_t)),
      .VECTORING(1'b0)
  ) u_cordic (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (b_valid_q),
      .in_vectoring_i(1'b0),
      .in_x_i        (COS_IN_W'(CORDIC_X0)),
      .in_y_i        ('0),
      .in_angle_i    (b_angle_q),
      .in_tag_i      (b_beat_q),
      .out_valid_o   (cordic_valid),
      .out_x_o       (cordic_x),
      .out_y_o       (cordic_y),
      .out_angle_o   (cordic_angle),
      .out_tag_o     (cordic_beat)
  );

  assign cos_val = COS_W'(cordic_x);
  assign sin_val = COS_W'(cordic_y);

  // Y'[r] = sat(rnd(Y[r] (C + jS), 15), 16)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q  <= 1'b0;
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      d_valid_q  <= 1'b0;
      e_valid_q  <= 1'b0;
      e_sat_q    <= 1'b0;
    end else begin
      s_valid_q  <= cordic_valid;
      c1_valid_q <= s_valid_q;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      d_valid_q  <= c3_valid_q;
      e_valid_q  <= d_valid_q;
      e_sat_q    <= d_valid_q && (e_sat != '0);
    end
  end

  // Upper or lower half of a 16- or 17-bit value, the lower one with a zero sign bit
  function automatic logic [PART_W-1:0] half_of(input logic [COS_W-1:0] value, input logic low);
    return low ? {1'b0, value[CUT-1:0]} : PART_W'($signed(value[COS_W-1:CUT]));
  endfunction

  // Shift and saturate
  always_comb begin
    for (int r = 0; r < N_ANT; r++) begin
      for (int o = 0; o < 2; o++) begin
        logic sat_high;
        logic sat_low;
        logic [IQ_W-1:0] value;
        sat_high = d_q[r][o] > RES_W'(SAMPLE_MAX);
        sat_low = d_q[r][o] < RES_W'(SAMPLE_MIN);
        value = sat_high ? SAMPLE_MAX : sat_low ? SAMPLE_MIN : IQ_W'(d_q[r][o]);
        e_sat[2*r+o] = sat_high || sat_low;
        if (o == 0) begin
          e_samples[r].re = value;
        end else begin
          e_samples[r].im = value;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // (C, S) and the samples are registered once more, in halves, a copy for each product
    if (cordic_valid) begin
      s_beat_q <= cordic_beat;
      for (int r = 0; r < N_ANT; r++) begin
        for (int q = 0; q < 16; q++) begin
          logic [COS_W-1:0] sample;
          logic [COS_W-1:0] factor;
          sample = (q / 8 == 0) ? COS_W'(cordic_beat.samples[r].re) : COS_W'(cordic_beat.samples[r].im);
          factor = ((q / 4) % 2 == 0) ? cos_val : sin_val;
          s_y_q[r][q]  <= half_of(sample, (q / 2) % 2 == 1);
          s_cs_q[r][q] <= half_of(factor, q % 2 == 1);
        end
      end
    end

    // Products
    for (int r = 0; r < N_ANT; r++) begin
      for (int q = 0; q < 16; q++) begin
        c1_prod_q[r][q] <= $signed(s_y_q[r][q]) * $signed(s_cs_q[r][q]);
      end
    end

    // Sums by weight: re = Yre C - Yim S, im = Yre S + Yim C, products at index {part, factor, halves}
    for (int r = 0; r < N_ANT; r++) begin
      for (int o = 0; o < 2; o++) begin
        // Products of re with C (o = 0) or S (o = 1), and of im with S (o = 0) or C (o = 1)
        int a;
        int b;
        a = o * 4;
        b = 8 + (1 - o) * 4;
        if (o == 0) begin
          c2_t2_q[r][o] <= T2_W'(c1_prod_q[r][a]) - T2_W'(c1_prod_q[r][b]);
          c2_t1_q[r][o] <= T1_W'(c1_prod_q[r][a+1]) + T1_W'(c1_prod_q[r][a+2])
              - T1_W'(c1_prod_q[r][b+1]) - T1_W'(c1_prod_q[r][b+2]);
          c2_t0_q[r][o] <= T0_W'(c1_prod_q[r][a+3]) - T0_W'(c1_prod_q[r][b+3]);
        end else begin
          c2_t2_q[r][o] <= T2_W'(c1_prod_q[r][a]) + T2_W'(c1_prod_q[r][b]);
          c2_t1_q[r][o] <= T1_W'(c1_prod_q[r][a+1]) + T1_W'(c1_prod_q[r][a+2])
              + T1_W'(c1_prod_q[r][b+1]) + T1_W'(c1_prod_q[r][b+2]);
          c2_t0_q[r][o] <= T0_W'(c1_prod_q[r][a+3]) + T0_W'(c1_prod_q[r][b+3]);
        end
      end
    end

    // t2 2^16 + t1 2^8 + t0 + 2^14 as high 2^16 + low, the low byte of t1 moving into low
    for (int r = 0; r < N_ANT; r++) begin
      for (int o = 0; o < 2; o++) begin
        c3_high_q[r][o] <= HIGH_W'(c2_t2_q[r][o]) + HIGH_W'(c2_t1_q[r][o] >>> CUT);
        c3_low_q[r][o]  <= LOW_W'(c2_t0_q[r][o]) + LOW_W'({1'b0, c2_t1_q[r][o][CUT-1:0], CUT'(0)}) + ROUND;
      end
    end

    // (high 2^16 + low) >> 15
    for (int r = 0; r < N_ANT; r++) begin
      for (int o = 0; o < 2; o++) begin
        d_q[r][o] <= (RES_W'(c3_high_q[r][o]) <<< 1) + RES_W'(c3_low_q[r][o] >>> ROT_SHIFT);
      end
    end

    if (s_valid_q) begin
      c1_beat_q <= s_beat_q;
    end
    if (c1_valid_q) begin
      c2_beat_q <= c1_beat_q;
    end
    if (c2_valid_q) begin
      c3_beat_q <= c2_beat_q;
    end
    if (c3_valid_q) begin
      d_beat_q <= c3_beat_q;
    end
    if (d_valid_q) begin
      e_beat_q         <= d_beat_q;
      e_beat_q.samples <= e_samples;
    end
  end

  // Output buffer
  dh_est_rotate_out #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .credit_ok_o  (credit_ok),
      .count_o      (out_count),
      .pop_o        (out_pop),
      .issue_i      (issue),
      .in_valid_i   (e_valid_q),
      .in_data_i    (e_beat_q.samples),
      .in_tone_i    (e_beat_q.tone),
      .in_last_i    (e_beat_q.last),
      .in_ctx_i     (e_beat_q.ctx),
      .in_tag_i     (e_beat_q.tag),
      .released_i   (released),
      .m_y_tvalid_o (m_y_tvalid_o),
      .m_y_tready_i (m_y_tready_i),
      .m_y_tdata_o  (m_y_tdata_o),
      .m_y_tuser_o  (m_y_tuser_o),
      .m_y_tlast_o  (m_y_tlast_o),
      .symbol_sent_o(symbol_sent)
  );

  // Events
  assign ev_o.timeout     = timeout_q;
  assign ev_o.symbol_sent = symbol_sent;
  assign ev_o.saturation  = e_sat_q;

  // Handshakes and ordering
  `DH_ASSERT_STABLE(RotStable, rot_valid_i, rot_ready_o, rot_desc_i)
  `DH_ASSERT(SetSentWhileWaiting, set_sent_i |-> set_state_q[set_sent_ctx_i] == SET_WAIT)
  `DH_ASSERT(OneCommitWindow, !(set_state_q[0] == SET_COMMIT && set_state_q[1] == SET_COMMIT))
  `DH_ASSERT(TimeoutLegal, set_sent_i |-> commit_timeout_i != '0)
  `DH_ASSERT(NoPopBeyondPacket, pend_valid_q && out_pop |-> pend_count_q != '0)
  `DH_ASSERT(MarkerWithNothingIssued, marker_done |-> !issue)
  `DH_ASSERT(NoTakeOfHeldContext, ctx_take_i && cur_valid_q |-> ctx_take_id_i != cur_ctx_q)
  `DH_ASSERT(
      CosineFits,
      cordic_valid |-> (cordic_x == COS_OUT_W'(cos_val)) && (cordic_y == COS_OUT_W'(sin_val)))
  `DH_ASSERT(ToneInSymbol, issue |-> {1'b0, addr_q} < cur_n_data_q)
  `DH_ASSERT(TonesAscending, arrive && !arrive_info.first |-> rd_data_i.tone > k_beat_q.tone)
  `DH_COVER(CommitReleases, set_state_q[0] == SET_COMMIT && commit_i)
  `DH_COVER(TimeoutReleases, timeout_q)
  `DH_COVER(EmptySet, set_sent_i && set_empty_i)

endmodule
