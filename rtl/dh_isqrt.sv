// Integer square root by radix-4 digit recurrence
//
// We take the radicand four bits at a time from the top and choose each root digit (0 to 3) from
// three parallel trial subtractions, so the result is exactly floor(sqrt(x)). Three times the
// partial root is kept alongside, which removes a multiply from the trial of digit 3 and gives the
// caller 3 * root for a following radix-4 divider. The first digit is formed in the start cycle,
// so root_o is valid RADICAND_W / 4 cycles after start_i and holds until the next start.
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

  logic [     REM_W-1:0] rem_q;
  logic [    ROOT_W-1:0] root_q;
  logic [    ROOT_W+1:0] root3_q;
  logic [RADICAND_W-1:0] radicand_q;
  logic [     AUX_W-1:0] aux_q;
  logic [   COUNT_W-1:0] count_q;

  logic [     REM_W-1:0] step_rem;
  logic [    ROOT_W-1:0] step_root;
  logic [    ROOT_W+1:0] step_root3;
  logic [     REM_W-1:0] next_rem;
  logic [    ROOT_W-1:0] next_root;
  logic [    ROOT_W+1:0] next_root3;
  logic [           3:0] step_bits;
  logic [RADICAND_W-1:0] step_radicand;
  logic [   TRIAL_W-1:0] shifted;
  logic [   TRIAL_W-1:0] trial1;
  logic [   TRIAL_W-1:0] trial2;
  logic [   TRIAL_W-1:0] trial3;

  // Step operands: fresh at start, else the running state
  always_comb begin
    if (start_i) begin
      step_rem      = '0;
      step_root     = '0;
      step_root3    = '0;
      step_radicand = radicand_i;
    end else begin
      step_rem      = rem_q;
      step_root     = root_q;
      step_root3    = root3_q;
      step_radicand = radicand_q;
    end
    step_bits = step_radicand[RADICAND_W-1-:4];
  end

  // Trial subtractions of 8q+1, 16q+4 and 24q+9
  always_comb begin
    shifted = TRIAL_W'({step_rem, step_bits});
    trial1  = shifted - TRIAL_W'({step_root, 3'b001});
    trial2  = shifted - TRIAL_W'({step_root, 4'b0100});
    trial3  = shifted - TRIAL_W'({step_root3, 3'b000}) - TRIAL_W'(9);
  end

  // Digit selection
  always_comb begin
    if (!trial3[TRIAL_W-1]) begin
      next_rem   = REM_W'(trial3);
      next_root  = {step_root[ROOT_W-3:0], 2'd3};
      next_root3 = {step_root3[ROOT_W-1:0], 2'b00} + (ROOT_W + 2)'(9);
    end else if (!trial2[TRIAL_W-1]) begin
      next_rem   = REM_W'(trial2);
      next_root  = {step_root[ROOT_W-3:0], 2'd2};
      next_root3 = {step_root3[ROOT_W-1:0], 2'b00} + (ROOT_W + 2)'(6);
    end else if (!trial1[TRIAL_W-1]) begin
      next_rem   = REM_W'(trial1);
      next_root  = {step_root[ROOT_W-3:0], 2'd1};
      next_root3 = {step_root3[ROOT_W-1:0], 2'b11};
    end else begin
      next_rem   = REM_W'(shifted);
      next_root  = {step_root[ROOT_W-3:0], 2'd0};
      next_root3 = {step_root3[ROOT_W-1:0], 2'b00};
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
      rem_q      <= next_rem;
      root_q     <= next_root;
      root3_q    <= next_root3;
      radicand_q <= {step_radicand[RADICAND_W-5:0], 4'b0000};
    end
    if (start_i) begin
      aux_q <= aux_i;
    end
  end

  assign root_o  = root_q;
  assign root3_o = root3_q;
  assign aux_o   = aux_q;

  `DH_ASSERT(StartWhenIdle, start_i |-> (count_q == '0))
  `DH_ASSERT(RootTripled,
             ((count_q == COUNT_W'(1)) && !start_i) |=> (root3_q == (ROOT_W + 2)'(3 * root_q)))

endmodule
