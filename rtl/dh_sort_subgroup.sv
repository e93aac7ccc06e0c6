// Sorted list of one sorter subgroup, built by insertion two keys a cycle
`include "dh_assert.svh"

// Insertion is split over two stages so that no compare feeds a select in the same cycle. The compare
// stage compares both new keys with every list entry, with the pair still in the insert stage (which is
// not in the list yet) and with each other. The insert stage counts the entries ahead of each new key,
// which gives its position, and every list slot takes its old entry, the entry one or two places above,
// or one of the new keys. Invalid keys are never inserted: they would only replace the invalid filler
// of the list, which is the same normalized key (metric and index all ones). Between two vectors the
// merge tree may load another subgroup's finished list into this one, so that a merge node reads both
// of its lists from one register.
module dh_sort_subgroup
  import dh_pkg::*;
#(
    parameter int unsigned LEN  = K_MAX,
    // Present a copy of the finished list, so that the next vector may start at once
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
    input  logic              load_i,
    input  dh_key_t [LEN-1:0] load_list_i,
    output dh_key_t [LEN-1:0] list_o
);

  localparam dh_key_t InvalidKey = '{valid: 1'b0, metric: '1, index: '1};
  // Ahead of a new key: the list, the pair in the insert stage and the other new key
  localparam int unsigned Ahead = LEN + 3;
  localparam int unsigned PosW = $clog2(Ahead + 1);

  // Smaller {metric, index} first, invalid last. Written as a tree of (less, equal) pairs, because
  // synthesis otherwise builds a ripple compare.
  function automatic logic insert_before(input dh_key_t x, input dh_key_t y);
    localparam int unsigned KeyW = $bits(dh_key_t);
    logic [KeyW-1:0] a;
    logic [KeyW-1:0] b;
    logic [KeyW-1:0] less;
    logic [KeyW-1:0] equal;
    int unsigned count;
    a = {~x.valid, x.metric, x.index};
    b = {~y.valid, y.metric, y.index};
    less = ~a & b;
    equal = ~(a ^ b);
    count = KeyW;
    for (int level = 0; level < $clog2(KeyW); level++) begin
      for (int i = 0; i < KeyW; i++) begin
        if (2 * i + 1 < count) begin
          less[i]  = less[2*i+1] | (equal[2*i+1] & less[2*i]);
          equal[i] = equal[2*i+1] & equal[2*i];
        end else if (2 * i < count) begin
          less[i]  = less[2*i];
          equal[i] = equal[2*i];
        end
      end
      count = (count + 1) / 2;
    end
    return less[0];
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

  function automatic dh_key_t gate_key(input dh_key_t key, input logic take);
    return key & {$bits(dh_key_t) {take}};
  endfunction

  function automatic logic [PosW-1:0] count_ones(input logic [Ahead-1:0] bits);
    logic [PosW-1:0] count;
    count = '0;
    for (int i = 0; i < Ahead; i++) begin
      count = count + PosW'(bits[i]);
    end
    return count;
  endfunction

  dh_key_t [LEN-1:0]            list_q;
  dh_key_t [LEN-1:0]            list_d;

  // Insert stage registers
  logic                         insert_valid_q;
  logic                         insert_first_q;
  dh_key_t [    1:0]            insert_keys_q;
  // Per new key, whether each list entry, each key of the insert stage and the other new key are ahead
  logic    [    1:0][Ahead-1:0] ahead_d;
  logic    [    1:0][Ahead-1:0] ahead_q;

  // ---------------------------------------------------------------------------------------------
  // Compare stage

  // The list holds earlier pairs of this vector unless the insert stage holds its first pair, and
  // the insert stage holds a pair of this vector whenever it is valid and this pair is not the first.
  logic                         list_counts;
  logic                         insert_counts;

  assign list_counts   = !in_first_i && !(insert_valid_q && insert_first_q);
  assign insert_counts = !in_first_i && insert_valid_q;

  // On equal keys list entries and the insert stage go ahead, and lane 0 ahead of lane 1
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < LEN; i++) begin
        ahead_d[l][i] = list_counts && !insert_before(in_keys_i[l], list_q[i]);
      end
      for (int k = 0; k < 2; k++) begin
        ahead_d[l][LEN+k] = insert_counts && !insert_before(in_keys_i[l], insert_keys_q[k]);
      end
    end
    ahead_d[0][LEN+2] = insert_before(in_keys_i[1], in_keys_i[0]);
    ahead_d[1][LEN+2] = !ahead_d[0][LEN+2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q <= 1'b0;
    end else begin
      insert_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      insert_first_q <= in_first_i;
      insert_keys_q  <= in_keys_i;
      ahead_q        <= ahead_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Insert stage

  // Positions, past the list for an invalid key
  logic    [    1:0][PosW-1:0] position;
  dh_key_t [LEN-1:0]           base;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      position[l] = insert_keys_q[l].valid ? count_ones(ahead_q[l]) : PosW'(LEN);
    end
    for (int i = 0; i < LEN; i++) begin
      base[i] = insert_first_q ? InvalidKey : list_q[i];
    end
  end

  // Slot select
  always_comb begin
    logic take_a;
    logic take_b;
    logic a_above;
    logic b_above;
    for (int m = 0; m < LEN; m++) begin
      take_a = (position[0] == PosW'(m));
      take_b = (position[1] == PosW'(m));
      a_above = (position[0] < PosW'(m));
      b_above = (position[1] < PosW'(m));
      list_d[m] = gate_key(insert_keys_q[0], take_a) | gate_key(insert_keys_q[1], take_b);
      list_d[m] = list_d[m] | gate_key(base[m], !take_a && !take_b && !a_above && !b_above);
      if (m >= 1) begin
        list_d[m] = list_d[m] | gate_key(base[m-1], !take_a && !take_b && (a_above ^ b_above));
      end
      if (m >= 2) begin
        list_d[m] = list_d[m] | gate_key(base[m-2], !take_a && !take_b && a_above && b_above);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_valid_q) begin
      list_q <= list_d;
    end else if (load_i && !HOLD) begin
      list_q <= load_list_i;
    end
  end

  // Presented list
  if (HOLD) begin : g_hold
    logic              insert_last_q;
    dh_key_t [LEN-1:0] held_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        insert_last_q <= in_last_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (insert_valid_q && insert_last_q) begin
        held_q <= list_d;
      end else if (load_i) begin
        held_q <= load_list_i;
      end
    end

    assign list_o = held_q;

    `DH_ASSERT(LoadAfterLastInsert, load_i |-> !(insert_valid_q && insert_last_q))
  end else begin : g_no_hold
    assign list_o = list_q;

    `DH_ASSERT(LoadBetweenVectors, load_i |-> !insert_valid_q)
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

  `DH_ASSERT_KNOWN(ControlKnown, {in_valid_i, in_valid_i && in_first_i, in_valid_i && in_last_i,
                                  load_i})
  `DH_ASSERT(FirstOpensVector, in_valid_i |-> (in_first_i || open_q))
  `DH_ASSERT(NoFirstWhileOpen, in_valid_i && in_first_i |-> !open_q)
  `DH_ASSERT(
      PositionsDistinct,
      insert_valid_q && insert_keys_q[0].valid && insert_keys_q[1].valid |-> position[0] != position[1])
  `DH_ASSERT(InsertKeepsOrder, insert_valid_q |-> list_sorted(list_d))

endmodule
