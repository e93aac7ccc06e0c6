// Sorted list of one sorter subgroup, built by insertion two keys a cycle
`include "dh_assert.svh"

// Insertion is split over two stages so that no compare feeds a select in the same cycle. The compare
// stage compares both new keys with every list entry, with the pair still in the insert stage (which is
// not in the list yet) and with each other. The insert stage turns these bits into each new key's
// position, and every list slot takes its old entry, the entry one or two places above, or one of the
// new keys. Invalid keys are never inserted: they would only replace the invalid filler of the list,
// which is the same normalized key (metric and index all ones). Between two vectors the merge tree may
// load another subgroup's finished list into this one, so that a merge node reads both of its lists
// from one register.
//
// Every key of a subgroup carries the subgroup's own slot, and the pairs of a vector arrive in rank
// order with lane 0 first, so a key that arrives later has the larger index. The compares therefore
// read only the valid bit and the metric, and on equal metrics the earlier key goes ahead. The list
// keeps the rank of each entry, and the slot is put back at the output.
module dh_sort_subgroup
  import dh_pkg::*;
#(
    parameter int unsigned LEN         = K_MAX,
    // Present a copy of the finished list, so that the next vector may start at once
    parameter bit          HOLD        = 1'b0,
    // Child slot of the keys given to this subgroup, and of the lists loaded into it
    parameter int unsigned SLOT        = 0,
    parameter int unsigned LOADED_SLOT = 0
) (
    input  logic              clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              in_valid_i,
    input  logic              in_first_i,
    input  logic              in_last_i,
    // The slot field of the keys is implied by SLOT and LOADED_SLOT
    /* verilator lint_off UNUSEDSIGNAL */
    input  dh_key_t [    1:0] in_keys_i,
    input  logic              load_i,
    input  dh_key_t [LEN-1:0] load_list_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output dh_key_t [LEN-1:0] list_o
);

  // List entry: the key without its slot
  typedef struct packed {
    logic              valid;
    logic [MET_W-1:0]  metric;
    logic [RANK_W-1:0] rank;
  } entry_t;

  localparam entry_t InvalidEntry = '{valid: 1'b0, metric: '1, rank: '1};
  // Ahead of a new key: the list, the pair in the insert stage and the other new key
  localparam int unsigned Ahead = LEN + 3;
  localparam int unsigned ExtraW = 2;

  function automatic entry_t to_entry(input dh_key_t key);
    return '{valid: key.valid, metric: key.metric, rank: key.index[INDEX_W-1-:RANK_W]};
  endfunction

  function automatic dh_key_t to_key(input entry_t entry, input logic loaded);
    dh_key_t key;
    key.valid  = entry.valid;
    key.metric = entry.metric;
    key.index  = {entry.rank, loaded ? SLOT16_W'(LOADED_SLOT) : SLOT16_W'(SLOT)};
    // Normalized filler. Its rank is stored as all ones, so no gate sits in front of the compares.
    if (!entry.valid) key.index[SLOT16_W-1:0] = '1;
    return key;
  endfunction

  // Arrival order breaks ties, so the index takes no part
  function automatic logic metric_before(input logic x_valid, input logic [MET_W-1:0] x_metric,
                                         input logic y_valid, input logic [MET_W-1:0] y_metric);
    return key_before(
        '{valid: x_valid, metric: x_metric, index: '0},
        '{valid: y_valid, metric: y_metric, index: '0}
    );
  endfunction

  function automatic logic list_sorted(input entry_t [LEN-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i + 1 < LEN; i++) begin
      if (key_before(to_key(list[i+1], 1'b0), to_key(list[i], 1'b0))) ok = 1'b0;
      if (list[i+1].valid && !key_before(to_key(list[i], 1'b0), to_key(list[i+1], 1'b0))) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic filler_normalized(input entry_t [LEN-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < LEN; i++) begin
      if (!list[i].valid && list[i] != InvalidEntry) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic entry_t gate_entry(input entry_t entry, input logic take);
    return entry & {$bits(entry_t) {take}};
  endfunction

  entry_t [LEN-1:0]            list_q;
  entry_t [LEN-1:0]            list_d;

  // Insert stage registers
  logic                        insert_valid_q;
  logic                        insert_first_q;
  entry_t [    1:0]            insert_q;
  // Per new key, whether each list entry, each key of the insert stage and the other new key are ahead
  logic   [    1:0][Ahead-1:0] ahead_d;
  logic   [    1:0][Ahead-1:0] ahead_q;

  // ---------------------------------------------------------------------------------------------
  // Compare stage

  // The list holds earlier pairs of this vector unless the insert stage holds its first pair, and
  // the insert stage holds a pair of this vector whenever it is valid and this pair is not the first.
  logic                        list_counts;
  logic                        insert_counts;

  assign list_counts   = !in_first_i && !(insert_valid_q && insert_first_q);
  assign insert_counts = !in_first_i && insert_valid_q;

  // On equal metrics list entries and the insert stage go ahead, and lane 0 ahead of lane 1
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < LEN; i++) begin
        ahead_d[l][i] = list_counts && !metric_before(in_keys_i[l].valid, in_keys_i[l].metric,
                                                      list_q[i].valid, list_q[i].metric);
      end
      for (int k = 0; k < 2; k++) begin
        ahead_d[l][LEN+k] = insert_counts && !metric_before(in_keys_i[l].valid, in_keys_i[l].metric,
                                                            insert_q[k].valid, insert_q[k].metric);
      end
    end
    ahead_d[0][LEN+2] = metric_before(in_keys_i[1].valid, in_keys_i[1].metric, in_keys_i[0].valid,
                                      in_keys_i[0].metric);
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
      insert_q[0]    <= to_entry(in_keys_i[0]);
      insert_q[1]    <= to_entry(in_keys_i[1]);
      ahead_q        <= ahead_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Insert stage

  // The list entries ahead of a new key form a thermometer code, so the key's position is at or past
  // slot m exactly when the entry m - 1 - extra is ahead, where extra counts the other keys ahead. This
  // takes no adder in front of the slot select. An invalid key lands past the list.
  logic   [    1:0][ExtraW-1:0] extra;
  logic   [    1:0][     LEN:0] at_or_past;
  logic   [    1:0][   LEN-1:0] taken;
  entry_t [LEN-1:0]             base;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      extra[l] = ExtraW'(ahead_q[l][LEN]) + ExtraW'(ahead_q[l][LEN+1]) + ExtraW'(ahead_q[l][LEN+2]);
      for (int m = 0; m <= LEN; m++) begin
        at_or_past[l][m] = !insert_q[l].valid || (m <= int'(extra[l]));
        for (int e = 0; e < 4; e++) begin
          if (m > e && extra[l] == ExtraW'(e)) begin
            at_or_past[l][m] = at_or_past[l][m] || ahead_q[l][(m>e)?m-e-1 : 0];
          end
        end
      end
      for (int m = 0; m < LEN; m++) begin
        taken[l][m] = at_or_past[l][m] && !at_or_past[l][m+1];
      end
    end
    for (int i = 0; i < LEN; i++) begin
      base[i] = insert_first_q ? InvalidEntry : list_q[i];
    end
  end

  // Slot select
  always_comb begin
    logic take_a;
    logic take_b;
    logic a_above;
    logic b_above;
    for (int m = 0; m < LEN; m++) begin
      take_a = taken[0][m];
      take_b = taken[1][m];
      a_above = !at_or_past[0][m];
      b_above = !at_or_past[1][m];
      list_d[m] = gate_entry(insert_q[0], take_a) | gate_entry(insert_q[1], take_b);
      list_d[m] = list_d[m] | gate_entry(base[m], !take_a && !take_b && !a_above && !b_above);
      if (m >= 1) begin
        list_d[m] = list_d[m] | gate_entry(base[m-1], !take_a && !take_b && (a_above ^ b_above));
      end
      if (m >= 2) begin
        list_d[m] = list_d[m] | gate_entry(base[m-2], !take_a && !take_b && a_above && b_above);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_valid_q) begin
      list_q <= list_d;
    end else if (load_i && !HOLD) begin
      for (int i = 0; i < LEN; i++) begin
        list_q[i] <= to_entry(load_list_i[i]);
      end
    end
  end

  // Presented list
  if (HOLD) begin : g_hold
    logic             insert_last_q;
    entry_t [LEN-1:0] held_q;
    logic             held_loaded_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        insert_last_q <= in_last_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (insert_valid_q && insert_last_q) begin
        held_q        <= list_d;
        held_loaded_q <= 1'b0;
      end else if (load_i) begin
        for (int i = 0; i < LEN; i++) begin
          held_q[i] <= to_entry(load_list_i[i]);
        end
        held_loaded_q <= 1'b1;
      end
    end

    always_comb begin
      for (int i = 0; i < LEN; i++) begin
        list_o[i] = to_key(held_q[i], held_loaded_q);
      end
    end

    `DH_ASSERT(LoadAfterLastInsert, load_i |-> !(insert_valid_q && insert_last_q))
  end else begin : g_no_hold
    logic loaded_q;
    // Valid bits of the presented list, loaded with those of the list. The merge node's comparators
    // and selects read this copy and the compare stage reads the list, and synthesis must not merge
    // the two, because one register would drive both.
    (* keep *) logic [LEN-1:0] out_valid_q;

    always_ff @(posedge clk_i) begin
      if (insert_valid_q) begin
        loaded_q <= 1'b0;
      end else if (load_i) begin
        loaded_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < LEN; i++) begin
        if (insert_valid_q) begin
          out_valid_q[i] <= list_d[i].valid;
        end else if (load_i) begin
          out_valid_q[i] <= load_list_i[i].valid;
        end
      end
    end

    always_comb begin
      for (int i = 0; i < LEN; i++) begin
        list_o[i] = to_key('{valid: out_valid_q[i], metric: list_q[i].metric, rank: list_q[i].rank},
                           loaded_q);
      end
    end

    for (genvar i = 0; i < LEN; i++) begin : g_valid_copy
      `DH_ASSERT(ValidCopyAgrees,
                 $past(insert_valid_q || load_i) |-> out_valid_q[i] == list_q[i].valid)
    end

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
      KeySlot0,
      in_valid_i && in_keys_i[0].valid |-> (in_keys_i[0].index[SLOT16_W-1:0] == SLOT16_W'(SLOT)))
  `DH_ASSERT(
      KeySlot1,
      in_valid_i && in_keys_i[1].valid |-> (in_keys_i[1].index[SLOT16_W-1:0] == SLOT16_W'(SLOT)))
  `DH_ASSERT(
      LoadedSlot,
      load_i && load_list_i[0].valid |-> (load_list_i[0].index[SLOT16_W-1:0] == SLOT16_W'(LOADED_SLOT)))
  `DH_ASSERT(ListAheadThermometer0,
             insert_valid_q |-> ((ahead_q[0][LEN-1:0] >> 1) & ~ahead_q[0][LEN-1:0]) == '0)
  `DH_ASSERT(ListAheadThermometer1,
             insert_valid_q |-> ((ahead_q[1][LEN-1:0] >> 1) & ~ahead_q[1][LEN-1:0]) == '0)
  `DH_ASSERT(PositionsDistinct, insert_valid_q |-> (taken[0] & taken[1]) == '0)
  // A later key with a smaller index would be placed after an equal metric and break this order
  `DH_ASSERT(InsertKeepsOrder, insert_valid_q |-> list_sorted(list_d))
  `DH_ASSERT(FillerKeepsRank, insert_valid_q |-> filler_normalized(list_d))

endmodule
