// Pilot references and the packet's slope constants.
// Each pilot column's H is folded into g_m with its stream sign, and the reference is written when the
// pilot's last column arrives. After the scan the divider forms kbar, the squares of the pilot offsets are
// summed into Q over one pilot per cycle, and a radix-2 recurrence forms invQ = floor(2^(b + 17) / Q) in
// two cycles a bit. We keep invQ off the radix-4 divider because its trial subtractions at the 24-bit width of
// Q do not fit one cycle at 600 MHz.
`include "dh_assert.svh"

module dh_est_channel_pilots
  import dh_pkg::COL_W;
  import dh_pkg::dh_iq_t;
  import dh_est_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass
    input logic start_i,
    input logic ctx_i,

    // Pilot tones in scan order
    input  logic                   record_i,
    input  logic [    TONE_AW-1:0] record_tone_i,
    output logic [PILOT_IDX_W-1:0] next_index_o,

    // Columns of pilot tones
    input logic                     column_valid_i,
    input logic   [      COL_W-1:0] column_i,
    input logic                     last_column_i,
    input logic                     negate_i,
    input logic   [PILOT_IDX_W-1:0] column_index_i,
    input logic   [    TONE_AW-1:0] column_tone_i,
    input dh_iq_t [      N_ANT-1:0] h_i,

    // Constants after the scan
    input  logic             finish_i,
    output dh_est_pilot_wr_t pilot_wr_o,
    output dh_est_packet_t   packet_o
);

  localparam int unsigned SUM_W = TONE_AW + PILOT_IDX_W;
  localparam int unsigned DIFF_W = TONE_AW + 1;
  localparam int unsigned SQUARE_W = 2 * TONE_AW;
  // kbar on the radix-4 divider
  localparam int unsigned KBAR_QUOTIENT_W = TONE_AW + (TONE_AW % 2);
  localparam int unsigned KBAR_DIVIDEND_W = SUM_W + 1;
  localparam int unsigned KBAR_CYCLES = KBAR_QUOTIENT_W / 2;
  // invQ, one bit a cycle
  localparam int unsigned INVERSE_CYCLES = INVQ_W;
  localparam int unsigned WAIT_W = $clog2(INVERSE_CYCLES + 1);
  localparam int unsigned REM_W = QSUM_W + 1;
  // Difference, square and sum stages behind the pilot select
  localparam int unsigned SQUARE_DRAIN = 3;

  typedef enum logic [2:0] {
    PILOTS_IDLE,
    PILOTS_KBAR,
    PILOTS_SQUARES,
    PILOTS_BITS,
    PILOTS_INVERSE,
    PILOTS_PACKET
  } pilots_state_e;

  typedef logic signed [GREF_W-1:0] gref_part_t;

  // Pilot columns, registered as they arrive
  logic                     column_valid_q;
  logic   [      COL_W-1:0] column_q;
  logic                     last_column_q;
  logic                     negate_q;
  logic   [PILOT_IDX_W-1:0] column_index_q;
  logic   [    TONE_AW-1:0] column_tone_q;
  dh_iq_t [      N_ANT-1:0] h_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_valid_q <= 1'b0;
    end else begin
      column_valid_q <= column_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (column_valid_i) begin
      column_q       <= column_i;
      last_column_q  <= last_column_i;
      negate_q       <= negate_i;
      column_index_q <= column_index_i;
      column_tone_q  <= column_tone_i;
      h_q            <= h_i;
    end
  end

  // Pilot references: g = sum of w_s H[:, s], the sign taken as an inversion and a carry
  gref_part_t       [N_ANT-1:0][1:0] acc_q;
  gref_part_t       [N_ANT-1:0][1:0] folded;
  dh_est_pilot_wr_t                  pilot_wr_q;

  always_comb begin
    for (int unsigned r = 0; r < N_ANT; r++) begin
      gref_part_t base_re;
      gref_part_t base_im;
      gref_part_t h_re;
      gref_part_t h_im;
      base_re = (column_q == '0) ? '0 : acc_q[r][0];
      base_im = (column_q == '0) ? '0 : acc_q[r][1];
      h_re = GREF_W'(h_q[r].re);
      h_im = GREF_W'(h_q[r].im);
      folded[r][0] = base_re + (negate_q ? ~h_re : h_re) + GREF_W'(negate_q);
      folded[r][1] = base_im + (negate_q ? ~h_im : h_im) + GREF_W'(negate_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (column_valid_q) begin
      acc_q <= folded;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_wr_q <= '0;
    end else begin
      pilot_wr_q.we <= column_valid_q && last_column_q;
      if (column_valid_q && last_column_q) begin
        pilot_wr_q.ctx   <= ctx_i;
        pilot_wr_q.index <= column_index_q;
        pilot_wr_q.tone  <= column_tone_q;
        pilot_wr_q.gref  <= folded;
      end
    end
  end

  // Pilot tones, their count and sum
  logic [PILOT_CNT_W-1:0]              count_q;
  logic [      SUM_W-1:0]              tone_sum_q;
  logic [ MAX_PILOTS-1:0][TONE_AW-1:0] tone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      tone_sum_q <= '0;
    end else if (start_i) begin
      count_q    <= '0;
      tone_sum_q <= '0;
    end else if (record_i) begin
      count_q    <= count_q + 1'b1;
      tone_sum_q <= tone_sum_q + SUM_W'(record_tone_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_i) begin
      tone_q[count_q[PILOT_IDX_W-1:0]] <= record_tone_i;
    end
  end

  assign next_index_o = count_q[PILOT_IDX_W-1:0];

  // Constants
  pilots_state_e                        state_q;
  logic           [         WAIT_W-1:0] wait_q;
  logic           [    PILOT_CNT_W-1:0] select_q;
  logic           [   SQUARE_DRAIN-1:0] square_valid_q;
  logic signed    [         DIFF_W-1:0] diff_q;
  logic           [       SQUARE_W-1:0] square_q;
  logic           [         QSUM_W-1:0] q_sum_q;
  logic           [        QBITS_W-1:0] bits_q;
  logic           [         KBAR_W-1:0] kbar_q;
  logic           [         INVQ_W-1:0] inv_q_q;
  logic                                 q_zero_q;
  logic                                 ctx_q;
  dh_est_packet_t                       packet_q;

  logic                                 divide_start;
  // The divider's side channel is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 divider_aux;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [KBAR_DIVIDEND_W-1:0] kbar_dividend;
  logic           [KBAR_QUOTIENT_W-1:0] kbar_quotient;
  logic           [        QBITS_W-1:0] bit_length;
  logic                                 selecting;
  logic           [          REM_W-1:0] remainder_q;
  logic           [          REM_W-1:0] trial_q;
  logic                                 trial_phase_q;

  // Bit length of Q
  always_comb begin
    bit_length = '0;
    for (int unsigned i = 0; i < QSUM_W; i++) begin
      if (q_sum_q[i]) begin
        bit_length = QBITS_W'(i + 1);
      end
    end
  end

  assign selecting = (state_q == PILOTS_SQUARES) && (select_q != count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PILOTS_IDLE;
      wait_q         <= '0;
      select_q       <= '0;
      square_valid_q <= '0;
      q_sum_q        <= '0;
      bits_q         <= '0;
      kbar_q         <= '0;
      inv_q_q        <= '0;
      q_zero_q       <= 1'b0;
      trial_phase_q  <= 1'b0;
      ctx_q          <= 1'b0;
      packet_q       <= '0;
    end else begin
      packet_q.valid <= 1'b0;
      square_valid_q <= {square_valid_q[SQUARE_DRAIN-2:0], selecting};
      if (square_valid_q[1]) begin
        q_sum_q <= q_sum_q + QSUM_W'(square_q);
      end
      unique case (state_q)
        PILOTS_IDLE: begin
          if (finish_i) begin
            ctx_q    <= ctx_i;
            q_sum_q  <= '0;
            select_q <= '0;
            if (count_q == '0) begin
              kbar_q   <= '0;
              inv_q_q  <= '0;
              bits_q   <= '0;
              q_zero_q <= 1'b1;
              state_q  <= PILOTS_PACKET;
            end else begin
              wait_q  <= WAIT_W'(KBAR_CYCLES - 1);
              state_q <= PILOTS_KBAR;
            end
          end
        end
        PILOTS_KBAR: begin
          if (wait_q == '0) begin
            kbar_q  <= KBAR_W'(kbar_quotient);
            state_q <= PILOTS_SQUARES;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        PILOTS_SQUARES: begin
          if (selecting) begin
            select_q <= select_q + 1'b1;
          end else if (square_valid_q == '0) begin
            state_q <= PILOTS_BITS;
          end
        end
        PILOTS_BITS: begin
          // 2^(b + 17) / Q from its leading bit: the first partial remainder is 2^(b - 1)
          bits_q        <= bit_length;
          remainder_q   <= REM_W'(1) << (bit_length - 1'b1);
          inv_q_q       <= '0;
          trial_phase_q <= 1'b0;
          if (q_sum_q == '0) begin
            q_zero_q <= 1'b1;
            state_q  <= PILOTS_PACKET;
          end else begin
            q_zero_q <= 1'b0;
            state_q  <= PILOTS_INVERSE;
            wait_q   <= WAIT_W'(INVERSE_CYCLES - 1);
          end
        end
        PILOTS_INVERSE: begin
          // Two cycles a bit: the trial subtraction, then the choice
          trial_phase_q <= !trial_phase_q;
          if (trial_phase_q) begin
            inv_q_q     <= {inv_q_q[INVQ_W-2:0], !trial_q[REM_W-1]};
            remainder_q <= (trial_q[REM_W-1] ? remainder_q : trial_q) << 1;
            if (wait_q == '0) begin
              state_q <= PILOTS_PACKET;
            end else begin
              wait_q <= wait_q - 1'b1;
            end
          end
        end
        PILOTS_PACKET: begin
          packet_q <= '{
              valid: 1'b1,
              ctx: ctx_q,
              n_pilots: count_q,
              kbar: kbar_q,
              q_zero: q_zero_q,
              inv_q: inv_q_q,
              q_bits: bits_q
          };
          state_q <= PILOTS_IDLE;
        end
        default: state_q <= PILOTS_IDLE;
      endcase
    end
  end

  // Offsets and their squares
  always_ff @(posedge clk_i) begin
    diff_q   <= $signed({1'b0, tone_q[select_q[PILOT_IDX_W-1:0]]}) - $signed({1'b0, kbar_q});
    square_q <= SQUARE_W'(diff_q * diff_q);
  end

  // Inverse step: the remainder stays below 2Q, so one subtraction of REM_W bits decides each bit. It is
  // formed as ~Q + 1 added in two halves, the upper one for both carries of the lower, kept apart so that
  // synthesis does not rebuild the upper one behind the lower one's carry.
  localparam int unsigned TRIAL_CUT = REM_W / 2;
  logic [REM_W-1:0] trial_operand;
  (* keep *) logic [TRIAL_CUT:0] trial_low;
  (* keep *) logic [REM_W-TRIAL_CUT-1:0] trial_high_0;
  (* keep *) logic [REM_W-TRIAL_CUT-1:0] trial_high_1;

  assign trial_operand = ~REM_W'(q_sum_q);
  assign trial_low = {1'b0, remainder_q[TRIAL_CUT-1:0]} + {1'b0, trial_operand[TRIAL_CUT-1:0]}
      + (TRIAL_CUT + 1)'(1);
  assign trial_high_0 = remainder_q[REM_W-1:TRIAL_CUT] + trial_operand[REM_W-1:TRIAL_CUT];
  assign trial_high_1 = remainder_q[REM_W-1:TRIAL_CUT] + trial_operand[REM_W-1:TRIAL_CUT] + 1'b1;

  always_ff @(posedge clk_i) begin
    trial_q <= {trial_low[TRIAL_CUT] ? trial_high_1 : trial_high_0, trial_low[TRIAL_CUT-1:0]};
  end

  // kbar = floor((sum of k_m + floor(N_P / 2)) / N_P), from the finish cycle
  assign divide_start  = (state_q == PILOTS_IDLE) && finish_i && (count_q != '0);
  assign kbar_dividend = KBAR_DIVIDEND_W'(tone_sum_q) + KBAR_DIVIDEND_W'(count_q >> 1);

  dh_divider #(
      .DIVIDEND_W(KBAR_DIVIDEND_W),
      .DIVISOR_W (PILOT_CNT_W),
      .QUOTIENT_W(KBAR_QUOTIENT_W),
      .AUX_W     (1)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i(kbar_dividend),
      .divisor_i (count_q),
      .divisor3_i((PILOT_CNT_W + 2)'(count_q) + (PILOT_CNT_W + 2)'({count_q, 1'b0})),
      .aux_i     (1'b0),
      .quotient_o(kbar_quotient),
      .aux_o     (divider_aux)
  );

  assign pilot_wr_o = pilot_wr_q;
  assign packet_o   = packet_q;

  `DH_ASSERT(InverseRemainder,
             (state_q == PILOTS_INVERSE) |-> (remainder_q < (REM_W'(q_sum_q) << 1)))
  `DH_ASSERT(PilotCountInRange, 32'(count_q) <= MAX_PILOTS)
  `DH_ASSERT(RecordBelowLimit, record_i |-> (32'(count_q) < MAX_PILOTS))
  `DH_ASSERT(FinishWhenIdle, finish_i |-> (state_q == PILOTS_IDLE))
  `DH_ASSERT(NoRecordWhileBusy, record_i |-> (state_q == PILOTS_IDLE))
  `DH_ASSERT(
      InverseInRange,
      (packet_q.valid && !packet_q.q_zero) |-> (packet_q.inv_q > (INVQ_W'(1) << (INVQ_W - 2))))

endmodule
