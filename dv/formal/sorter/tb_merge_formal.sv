// Formal harness: a merge node keeps exactly the OUT_LEN smallest keys of its two sorted lists
module tb_merge_formal
  import dh_pkg::*;
#(
    parameter int unsigned IN_LEN  = K_MAX,
    parameter int unsigned OUT_LEN = K_MAX
) (
    input logic                 clk_i,
    input dh_key_t [IN_LEN-1:0] a_i,
    input dh_key_t [IN_LEN-1:0] b_i
);

  localparam dh_key_t InvalidKey = '{valid: 1'b0, metric: '1, index: '1};
  localparam int unsigned CountW = 8;

  function automatic logic key_less(input dh_key_t x, input dh_key_t y);
    return {x.metric, x.index} < {y.metric, y.index};
  endfunction

  // Legal inputs: each list sorted, valid keys first and distinct, invalid keys normalized
  logic legal;

  always_comb begin
    legal = 1'b1;
    for (int i = 0; i < IN_LEN; i++) begin
      if (!a_i[i].valid && a_i[i] != InvalidKey) legal = 1'b0;
      if (!b_i[i].valid && b_i[i] != InvalidKey) legal = 1'b0;
      if (i > 0 && a_i[i].valid && !(a_i[i-1].valid && key_less(a_i[i-1], a_i[i]))) legal = 1'b0;
      if (i > 0 && b_i[i].valid && !(b_i[i-1].valid && key_less(b_i[i-1], b_i[i]))) legal = 1'b0;
      for (int j = 0; j < IN_LEN; j++) begin
        if (a_i[i].valid && b_i[j].valid && a_i[i] == b_i[j]) legal = 1'b0;
      end
    end
  end

  always_comb assume (legal);

  // Free constant: the watched key
  dh_key_t watch_q;

  always_ff @(posedge clk_i) watch_q <= watch_q;

  // Reference counts of the inputs, one cycle behind like the node's output
  logic [CountW-1:0] total_q;
  logic [CountW-1:0] ahead_q;
  logic              seen_q;
  logic              started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    logic [CountW-1:0] total;
    logic [CountW-1:0] ahead;
    logic              seen;
    total = '0;
    ahead = '0;
    seen  = 1'b0;
    for (int i = 0; i < IN_LEN; i++) begin
      if (a_i[i].valid) total = total + 1'b1;
      if (b_i[i].valid) total = total + 1'b1;
      if (a_i[i].valid && key_less(a_i[i], watch_q)) ahead = ahead + 1'b1;
      if (b_i[i].valid && key_less(b_i[i], watch_q)) ahead = ahead + 1'b1;
      if (a_i[i].valid && a_i[i] == watch_q) seen = 1'b1;
      if (b_i[i].valid && b_i[i] == watch_q) seen = 1'b1;
    end
    total_q   <= total;
    ahead_q   <= ahead;
    seen_q    <= seen;
    started_q <= 1'b1;
  end

  dh_key_t [OUT_LEN-1:0] merged;

  dh_merge_node #(
      .IN_LEN (IN_LEN),
      .OUT_LEN(OUT_LEN)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (1'b1),
      .en_i    (1'b1),
      .a_i     (a_i),
      .b_i     (b_i),
      .merged_o(merged)
  );

  // Sorted, as long as it should be, and holding every key that ranks below OUT_LEN
  logic [CountW-1:0] count;
  logic              ordered;
  logic              holds_watch;

  always_comb begin
    count = '0;
    ordered = 1'b1;
    holds_watch = 1'b0;
    for (int m = 0; m < OUT_LEN; m++) begin
      if (merged[m].valid) count = count + 1'b1;
      if (merged[m].valid && merged[m] == watch_q) holds_watch = 1'b1;
      if (!merged[m].valid && merged[m] != InvalidKey) ordered = 1'b0;
      if (m > 0 && merged[m].valid && !(merged[m-1].valid && key_less(
              merged[m-1], merged[m]
          ))) begin
        ordered = 1'b0;
      end
    end
  end

  // Checked in the same step as the values they read
  always_comb begin
    if (started_q) begin
      assert (ordered);
      assert (count == ((total_q < CountW'(OUT_LEN)) ? total_q : CountW'(OUT_LEN)));
      if (seen_q && ahead_q < CountW'(OUT_LEN)) assert (holds_watch);
    end
  end

endmodule
