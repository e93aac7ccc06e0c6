// Noise variance of a set: the register value, or the rounded mean noise power by one division.
// We take q = floor(floor((A + h) / 2^s) / C) with h = C N_ANT 2^9 and s = 10 + log2 N_ANT, one step a
// cycle from registered sums. A quotient of 2^16 or more saturates, which a compare finds before the
// divider starts, so the divider only ever forms 16 quotient bits and its operands always fit.
`include "dh_assert.svh"

module dh_est_channel_noise
  import dh_pkg::NVAR_W;
  import dh_est_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [NSUM_W-1:0] noise_sum_i,
    input  logic [NCNT_W-1:0] noise_count_i,
    input  logic              use_register_i,
    input  logic [NVAR_W-1:0] register_i,
    output logic              done_o,
    output logic [NVAR_W-1:0] value_o,
    output logic              saturated_o
);

  localparam int unsigned QUOTIENT_W = NVAR_W;
  localparam int unsigned DIVIDEND_W = NCNT_W + QUOTIENT_W;
  localparam int unsigned DIVIDE_CYCLES = QUOTIENT_W / 2;
  localparam int unsigned WAIT_W = $clog2(DIVIDE_CYCLES + 1);
  localparam int unsigned LOW_SHIFT = 9 + ANT_W;

  typedef enum logic [2:0] {
    NOISE_IDLE,
    NOISE_ROUND,
    NOISE_COMPARE,
    NOISE_DECIDE,
    NOISE_DIVIDE
  } noise_state_e;

  noise_state_e                  state_q;
  logic         [    NSUM_W-1:0] sum_q;
  logic         [    NSUM_W-1:0] dividend_q;
  logic                          too_large_q;
  logic         [    NCNT_W-1:0] count_q;
  logic         [    NCNT_W+1:0] count3_q;
  logic         [    WAIT_W-1:0] wait_q;
  logic         [    NVAR_W-1:0] value_q;
  logic                          done_q;
  logic                          saturated_q;
  logic         [    NSUM_W-1:0] rounded;
  logic         [    NSUM_W-1:0] limit;
  logic                          too_large;
  logic                          divide_start;
  logic                          divide_start_q;
  logic         [QUOTIENT_W-1:0] quotient;
  // The divider's side channel is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          divider_aux;
  /* verilator lint_on UNUSEDSIGNAL */

  // floor((A + h) / 2^s) as floor((floor(A / 2^(s-1)) + C) / 2)
  // The sum is formed in two parts, the upper one for both carries of the lower, kept apart so that
  // synthesis does not rebuild it behind the lower one's carry
  localparam int unsigned ROUND_CUT = NSUM_W / 2;
  logic [NSUM_W-1:0] shifted_sum;
  logic [NSUM_W-1:0] count_wide;
  (* keep *) logic [ROUND_CUT:0] round_low;
  (* keep *) logic [NSUM_W-ROUND_CUT-1:0] round_high_0;
  (* keep *) logic [NSUM_W-ROUND_CUT-1:0] round_high_1;

  assign shifted_sum = sum_q >> LOW_SHIFT;
  assign count_wide = NSUM_W'(count_q);
  assign round_low = {1'b0, shifted_sum[ROUND_CUT-1:0]} + {1'b0, count_wide[ROUND_CUT-1:0]};
  assign round_high_0 = shifted_sum[NSUM_W-1:ROUND_CUT] + count_wide[NSUM_W-1:ROUND_CUT];
  assign round_high_1 = shifted_sum[NSUM_W-1:ROUND_CUT] + count_wide[NSUM_W-1:ROUND_CUT] + 1'b1;
  assign rounded = {round_low[ROUND_CUT] ? round_high_1 : round_high_0, round_low[ROUND_CUT-1:0]} >> 1;
  assign limit = NSUM_W'(count_q) << QUOTIENT_W;
  assign too_large = (dividend_q >= limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= NOISE_IDLE;
      wait_q      <= '0;
      value_q     <= '0;
      done_q      <= 1'b0;
      saturated_q <= 1'b0;
    end else begin
      done_q      <= 1'b0;
      saturated_q <= 1'b0;
      unique case (state_q)
        NOISE_IDLE: begin
          if (start_i) begin
            if (use_register_i || (noise_count_i == '0)) begin
              value_q <= register_i;
              done_q  <= 1'b1;
            end else begin
              state_q <= NOISE_ROUND;
            end
          end
        end
        NOISE_ROUND: begin
          state_q <= NOISE_COMPARE;
        end
        NOISE_COMPARE: begin
          state_q <= NOISE_DECIDE;
        end
        NOISE_DECIDE: begin
          if (too_large_q) begin
            value_q     <= '1;
            done_q      <= 1'b1;
            saturated_q <= 1'b1;
            state_q     <= NOISE_IDLE;
          end else begin
            wait_q  <= WAIT_W'(DIVIDE_CYCLES - 1);
            state_q <= NOISE_DIVIDE;
          end
        end
        NOISE_DIVIDE: begin
          if (wait_q == '0) begin
            value_q <= quotient;
            done_q  <= 1'b1;
            state_q <= NOISE_IDLE;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        default: state_q <= NOISE_IDLE;
      endcase
    end
  end

  // Operands: the sums as they come, the rounded dividend, then its range
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sum_q    <= noise_sum_i;
      count_q  <= noise_count_i;
      count3_q <= (NCNT_W + 2)'(noise_count_i) + (NCNT_W + 2)'({noise_count_i, 1'b0});
    end
    if (state_q == NOISE_ROUND) begin
      dividend_q <= rounded;
    end
    if (state_q == NOISE_COMPARE) begin
      too_large_q <= too_large;
    end
  end

  // The divider's start is a register of its own, high in the decide cycle when the quotient fits,
  // because it selects the divider's first digit over all its remainder bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divide_start_q <= 1'b0;
    end else begin
      divide_start_q <= (state_q == NOISE_COMPARE) && !too_large;
    end
  end

  assign divide_start = divide_start_q;

  dh_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (NCNT_W),
      .QUOTIENT_W(QUOTIENT_W),
      .AUX_W     (1)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i(DIVIDEND_W'(dividend_q)),
      .divisor_i (count_q),
      .divisor3_i(count3_q),
      .aux_i     (1'b0),
      .quotient_o(quotient),
      .aux_o     (divider_aux)
  );

  assign done_o      = done_q;
  assign value_o     = value_q;
  assign saturated_o = saturated_q;

  `DH_ASSERT(DivideStartInDecide, divide_start |-> ((state_q == NOISE_DECIDE) && !too_large_q))
  `DH_ASSERT(StartWhenIdle, start_i |-> (state_q == NOISE_IDLE))
  `DH_ASSERT(DividendFits, divide_start |-> ((dividend_q >> DIVIDEND_W) == '0))

endmodule
