// Front of the pilot pass: reads a data symbol's pilot tones and correlates each with its reference,
// c_m = sum over r of conj(g_m[r]) Y[r], keeping c_m and k_m - kbar per pilot for the back of the pass.
// It also finds the normalization shift, the polarity sign and the first pilot pattern index of the symbol.
// Nothing here depends on the tracking loop, so the next symbol's pilots are read while the back of the
// pass still works on the previous one.
`include "dh_assert.svh"

module dh_est_phase_pilots
  import dh_pkg::IQ_W;
  import dh_est_pkg::*;
#(
    localparam int unsigned CORR_W  = GREF_W + IQ_W + 1 + ANT_W,
    localparam int unsigned SHIFT_W = $clog2(CORR_W + 1),
    localparam int unsigned DK_W    = TONE_AW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Symbol start, taken only while idle
    input  logic                   start_i,
    input  logic [ SLOT_IDX_W-1:0] start_slot_i,
    input  logic                   start_ctx_i,
    input  logic [           15:0] start_symbol_i,
    input  logic [PILOT_CNT_W-1:0] start_n_pilots_i,
    input  logic [     KBAR_W-1:0] start_kbar_i,
    input  logic [            6:0] start_offset_i,
    input  logic                   start_polarity_en_i,
    input  logic                   start_rotate_en_i,
    output logic                   idle_o,

    // Pilot references from the channel pass
    input dh_est_pilot_wr_t pilot_wr_i,

    // Slot read port
    output logic                               rd_en_o,
    output logic              [SLOT_IDX_W-1:0] rd_index_o,
    output logic              [   TONE_AW-1:0] rd_addr_o,
    input  dh_est_slot_word_t                  rd_data_i,

    // Results, held from done_o until take_i
    output logic                          done_o,
    input  logic                          take_i,
    output logic        [    SHIFT_W-1:0] norm_shift_o,
    output logic                          polarity_minus_o,
    output logic        [PILOT_IDX_W-1:0] sign_start_o,
    input  logic        [PILOT_IDX_W-1:0] pilot_index_i,
    output logic signed [     CORR_W-1:0] corr_re_o,
    output logic signed [     CORR_W-1:0] corr_im_o,
    output logic signed [       DK_W-1:0] dk_o
);

  // Samples split at bit 8 and references at bit 9: each product, complex part and antenna sum is kept as
  // four quarters, one per pair of halves, which are joined only at the end in two stages, so that no
  // carry chain runs the full width. Quarter q takes the reference's high half when q[1] is set and the
  // sample's when q[0] is set.
  localparam int unsigned SAMPLE_LO_W = 8;
  localparam int unsigned GREF_LO_W = 9;
  localparam int unsigned SAMPLE_PART_W = IQ_W - SAMPLE_LO_W + 1;
  localparam int unsigned GREF_PART_W =
      (GREF_W - GREF_LO_W > GREF_LO_W + 1) ? GREF_W - GREF_LO_W : GREF_LO_W + 1;
  localparam int unsigned PROD_W = GREF_PART_W + SAMPLE_PART_W;
  localparam int unsigned PART_W = PROD_W + 1;
  localparam int unsigned HALF_SUM_W = PART_W + ANT_W;
  localparam int unsigned PAIR_SUM_W = HALF_SUM_W + SAMPLE_LO_W + 1;
  // The last join is cut at this bit, with the upper part formed for both carries
  localparam int unsigned JOIN_CUT = 20;
  localparam int unsigned CORR_LAT = 5 + ANT_W;
  localparam int unsigned NORM_BITS = 22;
  localparam int unsigned TABLE_DEPTH = N_CTX * MAX_PILOTS;
  localparam int unsigned TABLE_AW = $clog2(TABLE_DEPTH);
  localparam int unsigned SYMBOL_W = 16;
  localparam int unsigned REM_STEPS = SYMBOL_W + 1;
  localparam int unsigned REM_COUNT_W = $clog2(REM_STEPS + 1);
  localparam int unsigned POLARITY_W = 7;
  // The remainder never reaches 127; the table is padded to a power of two so every index is in range
  localparam logic [2**POLARITY_W-1:0] POLARITY_BITS = {1'b0, POLARITY_TABLE};

  typedef logic signed [GREF_W-1:0] gref_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [HALF_SUM_W-1:0] half_sum_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [DK_W-1:0] dk_t;

  // Pilot table entry: tone and reference, re in [0] and im in [1] of each antenna
  typedef struct packed {
    logic [TONE_AW-1:0]                tone;
    logic [N_ANT-1:0][1:0][GREF_W-1:0] gref;
  } pilot_entry_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_COLLECT,
    ST_DONE
  } state_e;

  // Symbol
  state_e                                                                  state_q;
  logic         [ SLOT_IDX_W-1:0]                                          slot_q;
  logic                                                                    ctx_q;
  logic         [PILOT_CNT_W-1:0]                                          n_pilots_q;
  logic         [     KBAR_W-1:0]                                          kbar_q;
  logic                                                                    polarity_en_q;
  logic                                                                    rotate_en_q;
  logic         [PILOT_CNT_W-1:0]                                          read_count_q;
  logic         [PILOT_CNT_W-1:0]                                          corr_count_q;

  // Remainders n mod N_P and (n + z) mod 127, one dividend bit per cycle
  logic         [  REM_STEPS-1:0]                                          rem_symbol_q;
  logic         [  REM_STEPS-1:0]                                          rem_offset_q;
  logic         [PILOT_CNT_W-1:0]                                          rem_pilot_q;
  logic         [ POLARITY_W-1:0]                                          rem_polarity_q;
  logic         [  PILOT_CNT_W:0]                                          rem_pilot_next;
  logic         [   POLARITY_W:0]                                          rem_polarity_next;
  logic         [REM_COUNT_W-1:0]                                          rem_steps_q;
  logic                                                                    rem_done;
  logic                                                                    rem_load_q;
  logic         [   SYMBOL_W-1:0]                                          symbol_q;
  logic         [            6:0]                                          offset_q;

  // Slot and table reads
  logic         [SLOT_RD_LAT-1:0]                                          rd_pipe_q;
  logic         [SLOT_RD_LAT-1:0][PILOT_IDX_W-1:0]                         rd_pipe_index_q;
  logic                                                                    table_re;
  logic         [   TABLE_AW-1:0]                                          table_raddr;
  logic         [   TABLE_AW-1:0]                                          table_waddr;
  pilot_entry_t                                                            table_wdata;
  pilot_entry_t                                                            table_rdata;
  pilot_entry_t                                                            table_q;
  dk_t                                                                     table_dk_q;
  logic                                                                    arrive;
  logic         [PILOT_IDX_W-1:0]                                          arrive_index;

  // Correlation pipeline
  logic         [   CORR_LAT-1:0]                                          corr_pipe_q;
  logic         [   CORR_LAT-1:0][PILOT_IDX_W-1:0]                         corr_index_q;
  // Each half multiplier reads its own copy of its operands, kept apart by synthesis, so that no register
  // drives several multipliers' partial products
  (* keep *)logic         [      N_ANT-1:0][            3:0][3:0][  GREF_PART_W-1:0] op_gref_q;
  (* keep *)logic         [      N_ANT-1:0][            3:0][3:0][SAMPLE_PART_W-1:0] op_sample_q;
  dk_t                                                                     op_dk_q;
  prod_t        [      N_ANT-1:0][            3:0][3:0]                    prod_q;
  dk_t                                                                     p1_dk_q;
  part_t        [      N_ANT-1:0][            3:0]                         part_re_q;
  part_t        [      N_ANT-1:0][            3:0]                         part_im_q;
  logic signed  [            1:0][ PAIR_SUM_W-1:0]                         pair_re_q;
  logic signed  [            1:0][ PAIR_SUM_W-1:0]                         pair_im_q;
  logic                                                                    corr_valid;
  logic         [PILOT_IDX_W-1:0]                                          corr_index;
  corr_t                                                                   corr_re;
  corr_t                                                                   corr_re_join_q;
  corr_t                                                                   corr_im_join_q;
  corr_t                                                                   corr_im;
  logic                                                                    mag_valid_q;
  logic         [     CORR_W-1:0]                                          mag_q;
  logic         [     CORR_W-1:0]                                          mag_or_q;
  logic         [    SHIFT_W-1:0]                                          mag_bits;

  // Results
  corr_t        [ MAX_PILOTS-1:0]                                          corr_re_q;
  corr_t        [ MAX_PILOTS-1:0]                                          corr_im_q;
  dk_t          [ MAX_PILOTS-1:0]                                          dk_q;
  logic         [    SHIFT_W-1:0]                                          norm_shift_q;
  logic                                                                    polarity_minus_q;
  logic         [PILOT_IDX_W-1:0]                                          sign_start_q;
  logic                                                                    finish;

  assign idle_o = (state_q == ST_IDLE);
  assign finish = (state_q == ST_COLLECT) && (corr_count_q == n_pilots_q) && rem_done && !rem_load_q;

  // Symbol sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_READ;
          end
        end
        ST_READ: begin
          if (read_count_q == n_pilots_q - 1'b1) begin
            state_q <= ST_COLLECT;
          end
        end
        ST_COLLECT: begin
          if (finish) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (take_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      slot_q        <= start_slot_i;
      ctx_q         <= start_ctx_i;
      n_pilots_q    <= start_n_pilots_i;
      kbar_q        <= start_kbar_i;
      polarity_en_q <= start_polarity_en_i;
      rotate_en_q   <= start_rotate_en_i;
    end
  end

  // Remainders
  assign rem_done = (rem_steps_q == '0);
  assign rem_pilot_next = {rem_pilot_q, rem_symbol_q[REM_STEPS-1]};
  assign rem_polarity_next = {rem_polarity_q, rem_offset_q[REM_STEPS-1]};

  // The symbol and the offset are added in the cycle after the start, off the queue's read path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_steps_q <= '0;
      rem_load_q  <= 1'b0;
    end else begin
      rem_load_q <= start_i;
      if (rem_load_q) begin
        rem_steps_q <= REM_COUNT_W'(REM_STEPS);
      end else if (!rem_done) begin
        rem_steps_q <= rem_steps_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      symbol_q <= start_symbol_i;
      offset_q <= start_offset_i;
    end
    if (rem_load_q) begin
      rem_symbol_q   <= REM_STEPS'(symbol_q);
      rem_offset_q   <= REM_STEPS'(symbol_q) + REM_STEPS'(offset_q);
      rem_pilot_q    <= '0;
      rem_polarity_q <= '0;
    end else if (!rem_done) begin
      rem_symbol_q <= rem_symbol_q << 1;
      rem_offset_q <= rem_offset_q << 1;
      rem_pilot_q <= PILOT_CNT_W'((rem_pilot_next >= (PILOT_CNT_W + 1)'(n_pilots_q)) ?
          rem_pilot_next - (PILOT_CNT_W + 1)'(n_pilots_q) : rem_pilot_next);
      rem_polarity_q <= POLARITY_W'((rem_polarity_next >= (POLARITY_W + 1)'(POLARITY_LEN)) ?
          rem_polarity_next - (POLARITY_W + 1)'(POLARITY_LEN) : rem_polarity_next);
    end
  end

  // Pilot reads at slot address N_TONES-1-m, with the table read timed to land with the slot word
  assign rd_en_o    = (state_q == ST_READ);
  assign rd_index_o = slot_q;
  assign rd_addr_o  = TONE_AW'(N_TONES - 1) - TONE_AW'(read_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q    <= '0;
      read_count_q <= '0;
    end else begin
      rd_pipe_q <= {rd_pipe_q[SLOT_RD_LAT-2:0], rd_en_o};
      if (start_i) begin
        read_count_q <= '0;
      end else if (rd_en_o) begin
        read_count_q <= read_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_pipe_index_q <= {rd_pipe_index_q[SLOT_RD_LAT-2:0], PILOT_IDX_W'(read_count_q)};
  end

  // The table word is registered before the products, so the table is read one cycle earlier
  assign table_re         = rd_pipe_q[SLOT_RD_LAT-3];
  assign table_raddr      = {ctx_q, rd_pipe_index_q[SLOT_RD_LAT-3]};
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

  always_ff @(posedge clk_i) begin
    if (rd_pipe_q[SLOT_RD_LAT-2]) begin
      table_q    <= table_rdata;
      table_dk_q <= $signed({1'b0, table_rdata.tone}) - $signed({1'b0, kbar_q});
    end
  end

  assign arrive       = rd_pipe_q[SLOT_RD_LAT-1];
  assign arrive_index = rd_pipe_index_q[SLOT_RD_LAT-1];

  // Correlation: products and complex parts of each half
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
      op_dk_q <= table_dk_q;
      for (int r = 0; r < N_ANT; r++) begin
        for (int k = 0; k < 4; k++) begin
          logic [  IQ_W-1:0] sample;
          logic [GREF_W-1:0] gref;
          sample = (k == 0 || k == 3) ? rd_data_i.samples[r].re : rd_data_i.samples[r].im;
          gref   = table_q.gref[r][(k==1||k==3)?1 : 0];
          for (int q = 0; q < 4; q++) begin
            op_gref_q[r][k][q] <= (q / 2 == 1) ? GREF_PART_W'($signed(
                gref[GREF_W-1:GREF_LO_W]
            )) : GREF_PART_W'({1'b0, gref[GREF_LO_W-1:0]});
            op_sample_q[r][k][q] <= (q % 2 == 1) ? {sample[IQ_W-1], sample[IQ_W-1:SAMPLE_LO_W]}
                : {1'b0, sample[SAMPLE_LO_W-1:0]};
          end
        end
      end
    end
    if (corr_pipe_q[0]) begin
      p1_dk_q <= op_dk_q;
    end
    // The products load in every cycle from operand registers that hold, so no enable sits behind them
    for (int r = 0; r < N_ANT; r++) begin
      for (int k = 0; k < 4; k++) begin
        for (int q = 0; q < 4; q++) begin
          prod_q[r][k][q] <= $signed(op_gref_q[r][k][q]) * $signed(op_sample_q[r][k][q]);
        end
      end
    end
    if (corr_pipe_q[1]) begin
      for (int r = 0; r < N_ANT; r++) begin
        for (int q = 0; q < 4; q++) begin
          part_re_q[r][q] <= PART_W'(prod_q[r][0][q]) + PART_W'(prod_q[r][1][q]);
          part_im_q[r][q] <= PART_W'(prod_q[r][2][q]) - PART_W'(prod_q[r][3][q]);
        end
      end
      dk_q[corr_index_q[1]] <= p1_dk_q;
    end
  end

  // Antenna sums of each quarter, one tree level per stage
  for (genvar level = 0; level <= ANT_W; level++) begin : g_tree
    localparam int unsigned COUNT = N_ANT >> level;
    half_sum_t [COUNT-1:0][3:0] re;
    half_sum_t [COUNT-1:0][3:0] im;

    if (level == 0) begin : g_leaf
      for (genvar r = 0; r < N_ANT; r++) begin : g_ant
        for (genvar h = 0; h < 4; h++) begin : g_quarter
          assign re[r][h] = HALF_SUM_W'(part_re_q[r][h]);
          assign im[r][h] = HALF_SUM_W'(part_im_q[r][h]);
        end
      end
    end else begin : g_node
      half_sum_t [COUNT-1:0][3:0] re_q;
      half_sum_t [COUNT-1:0][3:0] im_q;
      always_ff @(posedge clk_i) begin
        if (corr_pipe_q[level+1]) begin
          for (int j = 0; j < COUNT; j++) begin
            for (int h = 0; h < 4; h++) begin
              re_q[j][h] <= g_tree[level-1].re[2*j][h] + g_tree[level-1].re[2*j+1][h];
              im_q[j][h] <= g_tree[level-1].im[2*j][h] + g_tree[level-1].im[2*j+1][h];
            end
          end
        end
      end
      assign re = re_q;
      assign im = im_q;
    end
  end

  // Quarters joined: first the sample halves of each reference half, then the reference halves
  function automatic logic signed [PAIR_SUM_W-1:0] pair_join(input half_sum_t low,
                                                             input half_sum_t high);
    return PAIR_SUM_W'(low) + (PAIR_SUM_W'(high) <<< SAMPLE_LO_W);
  endfunction

  function automatic corr_t corr_join(input logic signed [PAIR_SUM_W-1:0] low,
                                      input logic signed [PAIR_SUM_W-1:0] high);
    logic [CORR_W-1:0] a;
    logic [CORR_W-1:0] b;
    logic [JOIN_CUT:0] bottom;
    logic [CORR_W-JOIN_CUT-1:0] top_0;
    logic [CORR_W-JOIN_CUT-1:0] top_1;
    a      = CORR_W'(low);
    b      = CORR_W'(high) << GREF_LO_W;
    bottom = {1'b0, a[JOIN_CUT-1:0]} + {1'b0, b[JOIN_CUT-1:0]};
    top_0  = a[CORR_W-1:JOIN_CUT] + b[CORR_W-1:JOIN_CUT];
    top_1  = a[CORR_W-1:JOIN_CUT] + b[CORR_W-1:JOIN_CUT] + 1'b1;
    return {bottom[JOIN_CUT] ? top_1 : top_0, bottom[JOIN_CUT-1:0]};
  endfunction

  always_ff @(posedge clk_i) begin
    if (corr_pipe_q[ANT_W+2]) begin
      for (int g = 0; g < 2; g++) begin
        pair_re_q[g] <= pair_join(g_tree[ANT_W].re[0][2*g], g_tree[ANT_W].re[0][2*g+1]);
        pair_im_q[g] <= pair_join(g_tree[ANT_W].im[0][2*g], g_tree[ANT_W].im[0][2*g+1]);
      end
    end
    if (corr_pipe_q[ANT_W+3]) begin
      corr_re_join_q <= corr_join(pair_re_q[0], pair_re_q[1]);
      corr_im_join_q <= corr_join(pair_im_q[0], pair_im_q[1]);
    end
  end

  assign corr_valid = corr_pipe_q[CORR_LAT-1];
  assign corr_index = corr_index_q[CORR_LAT-1];
  assign corr_re    = corr_re_join_q;
  assign corr_im    = corr_im_join_q;

  // Largest part of any c_m: its bit length is that of the OR of all magnitudes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q  <= 1'b0;
      corr_count_q <= '0;
    end else begin
      mag_valid_q <= corr_valid;
      if (start_i) begin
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
    if (start_i) begin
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

  // Shift, polarity and the first pattern index of the symbol
  always_ff @(posedge clk_i) begin
    if (finish) begin
      norm_shift_q     <= (mag_bits > SHIFT_W'(NORM_BITS)) ? mag_bits - SHIFT_W'(NORM_BITS) : '0;
      polarity_minus_q <= polarity_en_q && POLARITY_BITS[rem_polarity_q];
      sign_start_q     <= rotate_en_q ? PILOT_IDX_W'(rem_pilot_q) : '0;
    end
  end

  assign done_o           = (state_q == ST_DONE);
  assign norm_shift_o     = norm_shift_q;
  assign polarity_minus_o = polarity_minus_q;
  assign sign_start_o     = sign_start_q;
  assign corr_re_o        = corr_re_q[pilot_index_i];
  assign corr_im_o        = corr_im_q[pilot_index_i];
  assign dk_o             = dk_q[pilot_index_i];

  // Checks
  `DH_ASSERT(StartWhileIdle, start_i |-> state_q == ST_IDLE)
  `DH_ASSERT(StartWithPilots, start_i |-> start_n_pilots_i != '0)
  `DH_ASSERT(TakeWhenDone, take_i |-> state_q == ST_DONE)
  `DH_ASSERT(PilotToneMatches, arrive |-> rd_data_i.tone == table_q.tone)
  `DH_ASSERT(NoCountBeyondPilots, mag_valid_q |-> corr_count_q < n_pilots_q)

endmodule
