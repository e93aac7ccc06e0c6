// Shifting FIFO whose head is a register, so the reader sees no read mux
`include "dh_assert.svh"

module dh_est_channel_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  logic               pop_i,
    output logic               valid_o,
    output logic [  WIDTH-1:0] data_o,
    output logic [COUNT_W-1:0] count_o
);

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [COUNT_W-1:0] count_q;
  logic [DEPTH-1:0] at_count;
  logic [DEPTH-1:0] below_count;

  // The write lands at the count, or one lower with a pop; both places decode from the register alone
  for (genvar i = 0; i < DEPTH; i++) begin : g_place
    assign at_count[i]    = (count_q == COUNT_W'(i));
    assign below_count[i] = (count_q == COUNT_W'(i + 1));
  end

  // Occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  // Entries move one place towards the head on a pop
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push_i && (pop_i ? below_count[i] : at_count[i])) begin
        entry_q[i] <= data_i;
      end else if (pop_i && (i + 1 < DEPTH)) begin
        entry_q[i] <= entry_q[(i+1)%DEPTH];
      end
    end
  end

  assign valid_o = (count_q != '0);
  assign data_o  = entry_q[0];
  assign count_o = count_q;

  `DH_ASSERT(NoOverflow, push_i |-> ((32'(count_q) < DEPTH) || pop_i))
  `DH_ASSERT(NoUnderflow, pop_i |-> (count_q != '0))
  `DH_ASSERT(CountInRange, 32'(count_q) <= DEPTH)

endmodule
