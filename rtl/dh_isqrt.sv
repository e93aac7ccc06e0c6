// Square root rounded up, by radix-4 digit recurrence
//
// We run the recurrence on x - 1, four bits at a time from the top, and choose each root digit (0
// to 3) from three parallel trial subtractions, so the state holds floor(sqrt(x - 1)). The result
// is that plus one, the smallest integer whose square is at least x, and it is kept beside the
// state by on-the-fly conversion, as is three times each, which removes a multiply from the trial of
// digit 3 and gives the caller 3 * root for a following radix-4 divider. The first digit is formed
// in the start cycle from the top four bits alone, so the trial subtractions read only registers,
// and root_o is valid RADICAND_W / 4 cycles after start_i and holds until the next start.
`include "dh_assert.svh"

module dh_isqrt #(
    parameter  int unsigned RADICAND_W = 36,
    parameter  int unsigned AUX_W      = 1,
    localparam int unsigned ROOT_W     = RADICAND_W / 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [RADICAND_W-1:0] radicand_i,
    input  logic [     AUX_W-1:0] aux_i,
    output logic [    ROOT_W-1:0] root_o,
    output logic [    ROOT_W+1:0] root3_o,
    output logic [     AUX_W-1:0] aux_o
);

  localparam int unsigned STEPS = RADICAND_W / 4;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  localparam int unsigned REM_W = ROOT_W + 2;
  localparam int unsigned TRIAL_W = REM_W + 5;
  // Largest radicand whose rounded-up root fits ROOT_W bits
  localparam logic [RADICAND_W-1:0] RADICAND_MAX =
      RADICAND_W'({ROOT_W{1'b1}}) * RADICAND_W'({ROOT_W{1'b1}});

  logic [     REM_W-1:0] rem_q;
  logic [    ROOT_W-1:0] root_q;
  logic [    ROOT_W+1:0] root3_q;
  logic [    ROOT_W-1:0] up_q;
  logic [    ROOT_W+1:0] up3_q;
  // 8 (3 root) + 9, the subtrahend of the trial of digit 3
  logic [   TRIAL_W-1:0] trial3_sub_q;
  logic [RADICAND_W-1:0] radicand_q;
  logic [     AUX_W-1:0] aux_q;
  logic [   COUNT_W-1:0] count_q;

  logic [RADICAND_W-1:0] below;
  logic [           3:0] first_bits;
  logic [           1:0] first_digit;
  logic [     REM_W-1:0] next_rem;
  logic [    ROOT_W-1:0] next_root;
  logic [    ROOT_W+1:0] next_root3;
  logic [    ROOT_W-1:0] next_up;
  logic [    ROOT_W+1:0] next_up3;
  logic [   TRIAL_W-1:0] next_trial3_sub;
  logic [           3:0] step_bits;
  logic [   TRIAL_W-1:0] shifted;
  logic [   TRIAL_W-1:0] trial1;
  logic [   TRIAL_W-1:0] trial2;
  logic [   TRIAL_W-1:0] trial3;
  logic [    ROOT_W+1:0] root3_base;

  // First digit, from the top four bits of x - 1 alone
  assign below      = radicand_i - RADICAND_W'(1);
  assign first_bits = below[RADICAND_W-1-:4];

  always_comb begin
    if (first_bits >= 4'd9) begin
      first_digit = 2'd3;
    end else if (first_bits >= 4'd4) begin
      first_digit = 2'd2;
    end else if (first_bits != 4'd0) begin
      first_digit = 2'd1;
    end else begin
      first_digit = 2'd0;
    end
  end

  // Trial subtractions of 8q+1, 16q+4 and 24q+9 on the running state
  assign step_bits  = radicand_q[RADICAND_W-1-:4];
  assign root3_base = {root3_q[ROOT_W-1:0], 2'b00};

  always_comb begin
    shifted = TRIAL_W'({rem_q, step_bits});
    trial1  = shifted - TRIAL_W'({root_q, 3'b001});
    trial2  = shifted - TRIAL_W'({root_q, 4'b0100});
    trial3  = shifted - trial3_sub_q;
  end

  // The next subtrahend 8 (3 root) + 9 is {3 root + 1, 001}
  function automatic logic [TRIAL_W-1:0] trial3_sub(input logic [ROOT_W+1:0] root3_next_plus1);
    return TRIAL_W'({root3_next_plus1, 3'b001});
  endfunction

  // Digit selection; the first digit is taken in the start cycle. The root plus one takes the next
  // digit up, or after a digit 3 the earlier root plus one shifted, so it needs no carry chain.
  always_comb begin
    if (start_i) begin
      next_rem        = REM_W'(first_bits - 4'(first_digit * first_digit));
      next_root       = ROOT_W'(first_digit);
      next_root3      = (ROOT_W + 2)'(3 * first_digit);
      next_trial3_sub = trial3_sub((ROOT_W + 2)'(3 * first_digit + 1));
      next_up         = ROOT_W'(first_digit + 3'd1);
      next_up3        = (ROOT_W + 2)'(3 * first_digit + 3);
    end else if (!trial3[TRIAL_W-1]) begin
      next_rem        = REM_W'(trial3);
      next_root       = {root_q[ROOT_W-3:0], 2'd3};
      next_root3      = root3_base + (ROOT_W + 2)'(9);
      next_trial3_sub = trial3_sub(root3_base + (ROOT_W + 2)'(10));
      next_up         = {up_q[ROOT_W-3:0], 2'd0};
      next_up3        = {up3_q[ROOT_W-1:0], 2'b00};
    end else if (!trial2[TRIAL_W-1]) begin
      next_rem        = REM_W'(trial2);
      next_root       = {root_q[ROOT_W-3:0], 2'd2};
      next_root3      = root3_base + (ROOT_W + 2)'(6);
      next_trial3_sub = trial3_sub(root3_base + (ROOT_W + 2)'(7));
      next_up         = {root_q[ROOT_W-3:0], 2'd3};
      next_up3        = root3_base + (ROOT_W + 2)'(9);
    end else if (!trial1[TRIAL_W-1]) begin
      next_rem        = REM_W'(trial1);
      next_root       = {root_q[ROOT_W-3:0], 2'd1};
      next_root3      = {root3_q[ROOT_W-1:0], 2'b11};
      next_trial3_sub = trial3_sub(root3_base + (ROOT_W + 2)'(4));
      next_up         = {root_q[ROOT_W-3:0], 2'd2};
      next_up3        = root3_base + (ROOT_W + 2)'(6);
    end else begin
      next_rem        = REM_W'(shifted);
      next_root       = {root_q[ROOT_W-3:0], 2'd0};
      next_root3      = root3_base;
      next_trial3_sub = trial3_sub(root3_base + (ROOT_W + 2)'(1));
      next_up         = {root_q[ROOT_W-3:0], 2'd1};
      next_up3        = {root3_q[ROOT_W-1:0], 2'b11};
    end
  end

  // Step counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= COUNT_W'(STEPS - 1);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Recurrence state
  always_ff @(posedge clk_i) begin
    if (start_i || (count_q != '0)) begin
      rem_q        <= next_rem;
      root_q       <= next_root;
      root3_q      <= next_root3;
      trial3_sub_q <= next_trial3_sub;
      up_q         <= next_up;
      up3_q        <= next_up3;
    end
    if (start_i) begin
      radicand_q <= {below[RADICAND_W-5:0], 4'b0000};
      aux_q      <= aux_i;
    end else if (count_q != '0) begin
      radicand_q <= {radicand_q[RADICAND_W-5:0], 4'b0000};
    end
  end

  assign root_o  = up_q;
  assign root3_o = up3_q;
  assign aux_o   = aux_q;

  `DH_ASSERT(StartWhenIdle, start_i |-> (count_q == '0))
  `DH_ASSERT(RadicandInRange, start_i |-> ((radicand_i != '0) && (radicand_i <= RADICAND_MAX)))
  `DH_ASSERT(RootTripled,
             ((count_q == COUNT_W'(1)) && !start_i) |=> (root3_q == (ROOT_W + 2)'(3 * root_q)))
  `DH_ASSERT(
      RoundedUp,
      ((count_q == COUNT_W'(1)) && !start_i) |=> ((up_q == root_q + 1'b1) && (up3_q == (ROOT_W + 2)'(3 * up_q))))

endmodule
