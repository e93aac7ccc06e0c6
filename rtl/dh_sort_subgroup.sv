// Sorted list of one sorter subgroup, built by insertion two keys a cycle
`include "dh_assert.svh"

// Each cycle the two lanes deliver one key each and we insert both at once: both keys are compared with
// every list entry and with each other in one level, and every list slot then takes its old entry, the
// entry one or two places above, or one of the new keys. The first pair of a vector starts from an empty
// list. Invalid keys must arrive normalized (metric and index all ones). On a tie, list entries stay
// ahead of new keys and lane 0 stays ahead of lane 1, which only matters for invalid keys.
module dh_sort_subgroup
  import dh_pkg::*;
#(
    parameter int unsigned LEN  = K_MAX,
    // Keep a copy of the finished list for one more cycle
    parameter bit          HOLD = 1'b0
) (
    input  logic              clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              in_valid_i,
    input  logic              in_first_i,
    input  logic              in_last_i,
    input  dh_key_t [    1:0] in_keys_i,
    output dh_key_t [LEN-1:0] list_o,
    output dh_key_t [LEN-1:0] held_o
);

  localparam dh_key_t InvalidKey = '{valid: 1'b0, metric: '1, index: '1};

  // Smaller {metric, index} first, invalid last
  function automatic logic insert_before(input dh_key_t x, input dh_key_t y);
    return {~x.valid, x.metric, x.index} < {~y.valid, y.metric, y.index};
  endfunction

  function automatic logic list_sorted(input dh_key_t [LEN-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i + 1 < LEN; i++) begin
      if (insert_before(list[i+1], list[i])) ok = 1'b0;
      if (list[i+1].valid && !insert_before(list[i], list[i+1])) ok = 1'b0;
    end
    return ok;
  endfunction

  dh_key_t [LEN-1:0] list_q;
  dh_key_t [LEN-1:0] list_d;
  dh_key_t [LEN-1:0] base;

  // Old list, empty at the first pair
  always_comb begin
    for (int i = 0; i < LEN; i++) begin
      base[i] = in_first_i ? InvalidKey : list_q[i];
    end
  end

  // Comparisons
  logic [LEN-1:0] a_before;
  logic [LEN-1:0] b_before;
  logic           b_before_a;

  always_comb begin
    for (int i = 0; i < LEN; i++) begin
      a_before[i] = insert_before(in_keys_i[0], base[i]);
      b_before[i] = insert_before(in_keys_i[1], base[i]);
    end
    b_before_a = insert_before(in_keys_i[1], in_keys_i[0]);
  end

  // Slot select
  always_comb begin
    logic take_same;
    logic take_one_up;
    logic take_two_up;
    logic take_a;
    logic take_b;
    for (int m = 0; m < LEN; m++) begin
      take_same = !a_before[m] && !b_before[m];
      take_one_up = (m >= 1) && (a_before[m-1] ^ b_before[m-1]);
      take_two_up = (m >= 2) && a_before[m-2] && b_before[m-2];
      // Key a has m list entries ahead of it, or m - 1 and key b
      take_a = a_before[m] && ((m == 0) || !a_before[m-1]) && !b_before_a;
      take_b = b_before[m] && ((m == 0) || !b_before[m-1]) && b_before_a;
      if (m >= 1) begin
        take_a = take_a || (a_before[m-1] && ((m == 1) || !a_before[m-2]) && b_before_a);
        take_b = take_b || (b_before[m-1] && ((m == 1) || !b_before[m-2]) && !b_before_a);
      end
      list_d[m] = (base[m] & {$bits(dh_key_t) {take_same}}) |
          (in_keys_i[0] & {$bits(dh_key_t) {take_a}}) | (in_keys_i[1] & {$bits(dh_key_t) {take_b}});
      if (m >= 1) begin
        list_d[m] = list_d[m] | (base[m-1] & {$bits(dh_key_t) {take_one_up}});
      end
      if (m >= 2) begin
        list_d[m] = list_d[m] | (base[m-2] & {$bits(dh_key_t) {take_two_up}});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      list_q <= list_d;
    end
  end

  assign list_o = list_q;

  // Copy of the finished list
  if (HOLD) begin : g_hold
    dh_key_t [LEN-1:0] held_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_i && in_last_i) begin
        held_q <= list_d;
      end
    end

    assign held_o = held_q;
  end else begin : g_no_hold
    assign held_o = list_q;
  end

  // Vector open between its first and last pair
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (in_valid_i) begin
      open_q <= !in_last_i;
    end
  end

  `DH_ASSERT_KNOWN(ControlKnown, {in_valid_i, in_valid_i && in_first_i, in_valid_i && in_last_i})
  `DH_ASSERT(FirstOpensVector, in_valid_i |-> (in_first_i || open_q))
  `DH_ASSERT(NoFirstWhileOpen, in_valid_i && in_first_i |-> !open_q)
  `DH_ASSERT(InsertKeepsOrder, in_valid_i |-> list_sorted(list_d))

endmodule
