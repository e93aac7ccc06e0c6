// Sorter harness: the whole partial sorter, root or folded, against key counts kept by the harness
`include "dh_assert.svh"

// Free inputs are shaped into legal sorter traffic: a vector's pairs open with its first pair and close
// with its last, at most MAX_PAIRS of them with gaps of any length in between, and the cycle after a last
// pair stays idle where the sorter asks for it. A valid key's index is 16 rank + slot, with ranks rising
// in arrival order within a vector as the tree layer issues them, so keys are unique, and invalid keys
// carry any fields.
// For each watched key the harness counts the vector's valid keys and those ahead of the watched key,
// and LATENCY cycles after the last pair the output list must hold exactly min(k, K_MAX, count) valid
// keys with every watched key of rank r below that at position r, which fixes the whole list.
module dh_sorter_harness
  import dh_pkg::*;
#(
    parameter  bit          ROOT            = 1'b0,
    parameter  int unsigned LATENCY         = ROOT ? 4 : 7,
    parameter  int unsigned MAX_PAIRS       = ROOT ? 1 : (K_MAX + 1) / 2,
    parameter  bit          IDLE_AFTER_LAST = !ROOT && ((K_MAX + 1) / 2 < VEC_II),
    parameter  int unsigned WATCHES         = 1,
    // Proof stages asserted here: 0 subgroups, 1 to 3 merge levels, 4 final merge, 5 output. The stage
    // before FIRST_STAGE is assumed, and its lists are cut from their logic by the proof script.
    parameter  int unsigned FIRST_STAGE     = 0,
    parameter  int unsigned LAST_STAGE      = 5,
    // Subgroups whose lists stage 0 checks: LIST_PAIR and LIST_PAIR + 8, or all of them past 7
    parameter  int unsigned LIST_PAIR       = 8,
    localparam int unsigned LANES           = ROOT ? 1 : 2
) (
    input  logic                               clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               valid_i,
    input  logic                               last_i,
    input  logic    [ SLOT_W-1:0]              slot_i,
    input  logic    [ KREG_W-1:0]              k_i,
    input  logic    [  LANES-1:0][ RANK_W-1:0] rank_i,
    input  dh_key_t [  LANES-1:0][N_CHILD-1:0] keys_i,
    // Sampled with a vector's first pair
    input  dh_key_t [WATCHES-1:0]              watch_i,
    output logic                               accept_o,
    output logic                               out_valid_o
);

  localparam int unsigned KEYS = LANES * N_CHILD;
  localparam int unsigned COUNT_W = $clog2(KEYS * MAX_PAIRS + 1);
  localparam int unsigned PAIR_W = $clog2(MAX_PAIRS + 1);
  localparam int unsigned RANKS = LANES * MAX_PAIRS;

  localparam int unsigned GROUPS = N_CHILD;
  localparam int unsigned HALF = GROUPS / 2;

  typedef struct packed {
    logic [COUNT_W-1:0] ahead;
    logic               seen;
  } watch_count_t;

  // Keys of one vector counted per subgroup, so that each list of the sorter has counts to match
  typedef struct packed {
    logic [COUNT_W-1:0]         total;
    watch_count_t [WATCHES-1:0] watch;
  } counts_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [KREG_W-1:0]     k;
    counts_t [GROUPS-1:0]  groups;
    dh_key_t [WATCHES-1:0] key;
  } expect_t;

  // Child slot of each subgroup in the interleaved mapping of the algorithm specification
  function automatic int unsigned group_slot(input int unsigned g);
    return (g < HALF) ? 2 * g : 2 * (g - HALF) + 1;
  endfunction

  // Counts of the subgroups first .. first + count - 1
  function automatic counts_t counts_sum(input counts_t [GROUPS-1:0] groups, input int unsigned first,
                                         input int unsigned count);
    counts_t sum;
    sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (g >= first && g < first + count) begin
        sum.total = sum.total + groups[g].total;
        for (int w = 0; w < WATCHES; w++) begin
          sum.watch[w].ahead = sum.watch[w].ahead + groups[g].watch[w].ahead;
          sum.watch[w].seen  = sum.watch[w].seen || groups[g].watch[w].seen;
        end
      end
    end
    return sum;
  endfunction

  // Strictly before in key order, both keys valid
  function automatic logic key_less(input dh_key_t x, input dh_key_t y);
    return {x.metric, x.index} < {y.metric, y.index};
  endfunction

  function automatic logic key_same(input dh_key_t x, input dh_key_t y);
    return (x.metric == y.metric) && (x.index == y.index);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Traffic shaping

  logic                               open_q;
  logic    [ PAIR_W-1:0]              pairs_q;
  logic                               idle_q;
  logic    [ SLOT_W-1:0]              slot_q;
  logic    [ KREG_W-1:0]              k_q;
  logic    [  RANKS-1:0][ RANK_W-1:0] ranks_q;
  dh_key_t [WATCHES-1:0]              watch_q;

  logic                               in_valid;
  logic                               in_first;
  logic                               in_last;
  logic    [ SLOT_W-1:0]              in_slot;
  logic    [ KREG_W-1:0]              in_k;
  dh_key_t [  LANES-1:0][N_CHILD-1:0] in_keys;
  dh_key_t [WATCHES-1:0]              watch;

  always_comb begin
    in_valid = rst_ni && valid_i && !(IDLE_AFTER_LAST && idle_q);
    in_first = in_valid && !open_q;
    in_last  = in_valid && (last_i || (32'(pairs_q) + 1 >= MAX_PAIRS));
    in_slot  = open_q ? slot_q : slot_i;
    in_k     = open_q ? k_q : k_i;
    watch    = open_q ? watch_q : watch_i;
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < N_CHILD; s++) begin
        in_keys[l][s] = keys_i[l][s];
        if (keys_i[l][s].valid) in_keys[l][s].index = {rank_i[l], SLOT16_W'(s)};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      pairs_q <= '0;
      idle_q  <= 1'b0;
    end else begin
      idle_q <= in_valid && in_last;
      if (in_valid) begin
        open_q  <= !in_last;
        pairs_q <= in_last ? '0 : pairs_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      slot_q  <= in_slot;
      k_q     <= in_k;
      watch_q <= watch;
      for (int l = 0; l < LANES; l++) begin
        ranks_q[32'(pairs_q)*LANES+l] <= rank_i[l];
      end
    end
  end

  // Ranks of the lanes of one vector differ
  logic ranks_distinct;
  logic ranks_ascending;

  always_comb begin
    ranks_distinct = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int m = l + 1; m < LANES; m++) begin
        if (rank_i[l] == rank_i[m]) ranks_distinct = 1'b0;
      end
      for (int r = 0; r < RANKS; r++) begin
        if (r < 32'(pairs_q) * LANES && !in_first && rank_i[l] == ranks_q[r]) ranks_distinct = 1'b0;
      end
    end
  end

  // Ranks rise in arrival order within a vector, lane 0 before lane 1
  always_comb begin
    ranks_ascending = 1'b1;
    for (int l = 1; l < LANES; l++) begin
      if (rank_i[l] <= rank_i[l-1]) ranks_ascending = 1'b0;
    end
    for (int r = 0; r < RANKS; r++) begin
      if (!in_first && r + 1 == 32'(pairs_q) * LANES && rank_i[0] <= ranks_q[r]) ranks_ascending = 1'b0;
    end
  end

  assign accept_o = in_valid;

  // ---------------------------------------------------------------------------------------------
  // Reference counts

  counts_t [GROUPS-1:0] group_sum;
  counts_t [GROUPS-1:0] group_acc_q;
  expect_t              finished;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum[g] = in_first ? '0 : group_acc_q[g];
      for (int l = 0; l < LANES; l++) begin
        if (in_keys[l][group_slot(g)].valid) begin
          group_sum[g].total = group_sum[g].total + 1'b1;
          for (int w = 0; w < WATCHES; w++) begin
            if (key_less(in_keys[l][group_slot(g)], watch[w])) begin
              group_sum[g].watch[w].ahead = group_sum[g].watch[w].ahead + 1'b1;
            end
            if (key_same(in_keys[l][group_slot(g)], watch[w])) group_sum[g].watch[w].seen = 1'b1;
          end
        end
      end
    end
    finished.slot   = in_slot;
    finished.k      = in_k;
    finished.groups = group_sum;
    finished.key    = watch;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) group_acc_q <= group_sum;
  end

  // Expected lists, LATENCY cycles after their last pair
  logic    [LATENCY-1:0] expect_valid_q;
  expect_t [LATENCY-1:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LATENCY-2:0], in_valid && in_last};
    end
  end

  always_ff @(posedge clk_i) begin
    expect_q <= {expect_q[LATENCY-2:0], finished};
  end

  // ---------------------------------------------------------------------------------------------
  // Sorter

  logic                 out_valid;
  logic    [SLOT_W-1:0] out_slot;
  dh_key_t [ K_MAX-1:0] out_keys;

  dh_kbest_sorter #(
      .ROOT(ROOT)
  ) u_sorter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .in_slot_i  (in_slot),
      .in_k_i     (in_k),
      .in_keys_i  (in_keys),
      .out_valid_o(out_valid),
      .out_slot_o (out_slot),
      .out_keys_o (out_keys)
  );

  assign out_valid_o = out_valid;

  // ---------------------------------------------------------------------------------------------
  // Checks on the list that leaves

  logic                  due_valid;
  expect_t               due;
  counts_t               due_counts;
  logic    [COUNT_W-1:0] list_length;
  logic                  length_ok;
  logic                  order_ok;
  logic    [WATCHES-1:0] watch_ok;

  assign due_valid  = expect_valid_q[LATENCY-1];
  assign due        = expect_q[LATENCY-1];
  assign due_counts = counts_sum(due.groups, 0, GROUPS);

  always_comb begin
    logic [COUNT_W-1:0] limit;
    limit = (32'(due.k) < K_MAX) ? COUNT_W'(due.k) : COUNT_W'(K_MAX);
    list_length = (due_counts.total < limit) ? due_counts.total : limit;
    length_ok = 1'b1;
    order_ok = 1'b1;
    for (int m = 0; m < K_MAX; m++) begin
      if (out_keys[m].valid != (m < 32'(list_length))) length_ok = 1'b0;
      if (m > 0 && out_keys[m].valid && !key_less(out_keys[m-1], out_keys[m])) order_ok = 1'b0;
    end
    for (int w = 0; w < WATCHES; w++) begin
      watch_ok[w] = 1'b1;
      if (due_counts.watch[w].seen && due_counts.watch[w].ahead < list_length) begin
        for (int m = 0; m < K_MAX; m++) begin
          if (32'(due_counts.watch[w].ahead) == m && !(out_keys[m].valid && key_same(
                  out_keys[m], due.key[w]
              ))) begin
            watch_ok[w] = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    // The sorter's input contract: ranks rise in arrival order, which breaks ties of equal metrics
    if (in_valid) assume (ranks_ascending);
    if (in_valid) assume (ranks_distinct);
  end

  // Properties, one expression each
  always_comb begin
    if (started_q && rst_ni) begin
      // Harness state, stated so that induction starts from consistent counts
      assert (32'(pairs_q) < MAX_PAIRS);
      assert (open_q == (pairs_q != '0));
      if (LAST_STAGE >= 5) begin
        // A list leaves exactly LATENCY cycles after the last pair of each vector, with its slot
        assert (out_valid == due_valid);
        assert (!due_valid || (out_slot == due.slot));
        // min(k, K_MAX, count) valid keys, then invalid ones
        assert (!due_valid || length_ok);
        // Valid keys in strictly ascending order
        assert (!due_valid || order_ok);
        // Every watched key of rank r below the length sits at position r
        assert (!due_valid || (&watch_ok));
      end
    end
  end

  // Helper invariants of the folded schedule. The solver does not decide the output property over the
  // whole tree in one step, so we also assert what each list register holds on each cycle after a
  // vector's last pair, in terms of per-subgroup counts of the first watched key. Each is proved like
  // the output property and then helps the later steps. They follow the interleaved subgroup mapping
  // and the merge schedule, so a change of schedule needs them changed too.
  if (!ROOT) begin : g_schedule
    localparam dh_key_t INVALID_KEY = '{valid: 1'b0, metric: '1, index: '1};

    // Child slots of the subgroups first .. first + count - 1
    function automatic logic [N_CHILD-1:0] slots_of(input int unsigned first, input int unsigned count);
      logic [N_CHILD-1:0] slots;
      slots = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (g >= first && g < first + count) slots[group_slot(g)] = 1'b1;
      end
      return slots;
    endfunction

    // Sorted, normalized, min(K_MAX, count) long, keys only from the scope's slots, the first watched
    // key at its rank, and as many keys ahead of it as the scope has up to the length. The last clause
    // keeps the claim inductive through a merge, since it holds for only one watched key.
    function automatic logic list_holds(input dh_key_t [K_MAX-1:0] list, input counts_t scope,
                                        input logic [N_CHILD-1:0] slots, input dh_key_t key);
      logic               ok;
      logic [COUNT_W-1:0] length;
      logic [COUNT_W-1:0] less;
      length = (scope.total < COUNT_W'(K_MAX)) ? scope.total : COUNT_W'(K_MAX);
      less = '0;
      ok = 1'b1;
      for (int m = 0; m < K_MAX; m++) begin
        if (list[m].valid && key_less(list[m], key)) less = less + 1'b1;
        if (list[m].valid != (m < 32'(length))) ok = 1'b0;
        if (list[m].valid && !slots[list[m].index[SLOT16_W-1:0]]) ok = 1'b0;
        if (!list[m].valid && list[m] != INVALID_KEY) ok = 1'b0;
        if (m > 0 && list[m].valid && !key_less(list[m-1], list[m])) ok = 1'b0;
        if (scope.watch[0].seen && 32'(scope.watch[0].ahead) == m && !(list[m].valid && key_same(
                list[m], key
            ))) begin
          ok = 1'b0;
        end
      end
      if (less != ((scope.watch[0].ahead < length) ? scope.watch[0].ahead : length)) ok = 1'b0;
      return ok;
    endfunction

    function automatic logic counts_possible(input counts_t counts, input int unsigned g, input dh_key_t key,
                                             input int unsigned pairs);
      return (32'(counts.total) <= LANES * pairs) &&
          (32'(counts.watch[0].ahead) + 32'(counts.watch[0].seen) <= 32'(counts.total)) &&
          (!counts.watch[0].seen || (32'(key.index[SLOT16_W-1:0]) == group_slot(g)));
    endfunction

    function automatic logic stage_holds(input dh_key_t [K_MAX-1:0] list, input int unsigned stage,
                                         input int unsigned first, input int unsigned count);
      return list_holds(
          list,
          counts_sum(
              expect_q[stage].groups, first, count
          ),
          slots_of(
              first, count
          ),
          expect_q[stage].key[0]
      );
    endfunction

    logic [GROUPS-1:0] subgroups_ok;
    logic [  HALF-1:0] loaded_ok;
    logic [       3:0] level1_first_ok;
    logic [       3:0] level1_second_ok;
    logic [       1:0] level2_first_ok;
    logic [       1:0] level2_second_ok;
    logic              level3_first_ok;
    logic              level3_second_ok;
    logic              level3_held_ok;
    logic              final_ok;

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        subgroups_ok[g] = stage_holds(u_sorter.g_folded.group_list[g], 1, g, 1);
      end
      for (int g = 0; g < HALF; g++) begin
        loaded_ok[g] = stage_holds(u_sorter.g_folded.group_list[g], 2, g + HALF, 1);
      end
      for (int n = 0; n < 4; n++) begin
        level1_first_ok[n]  = stage_holds(u_sorter.g_folded.level1[n], 2, 2 * n, 2);
        level1_second_ok[n] = stage_holds(u_sorter.g_folded.level1[n], 3, HALF + 2 * n, 2);
      end
      for (int n = 0; n < 2; n++) begin
        level2_first_ok[n]  = stage_holds(u_sorter.g_folded.level2[n], 3, 4 * n, 4);
        level2_second_ok[n] = stage_holds(u_sorter.g_folded.level2[n], 4, HALF + 4 * n, 4);
      end
      level3_first_ok  = stage_holds(u_sorter.g_folded.level3, 4, 0, HALF);
      level3_second_ok = stage_holds(u_sorter.g_folded.level3, 5, HALF, HALF);
      level3_held_ok   = stage_holds(u_sorter.g_folded.level3_prev_q, 5, 0, HALF);
      final_ok         = stage_holds(u_sorter.final_keys, 6, 0, GROUPS);
    end

    logic [4:0] stage_ok;

    logic [GROUPS-1:0] checked_groups;

    always_comb begin
      checked_groups = '1;
      if (LIST_PAIR < HALF) begin
        checked_groups = '0;
        checked_groups[LIST_PAIR] = 1'b1;
        checked_groups[LIST_PAIR+HALF] = 1'b1;
      end
    end

    assign stage_ok[0] = (!expect_valid_q[1] || (&(subgroups_ok | ~checked_groups))) &&
        (!expect_valid_q[2] || (&(loaded_ok | ~checked_groups[HALF-1:0])));
    assign stage_ok[1] = (!expect_valid_q[2] || (&level1_first_ok)) &&
        (!expect_valid_q[3] || (&level1_second_ok));
    assign stage_ok[2] = (!expect_valid_q[3] || (&level2_first_ok)) &&
        (!expect_valid_q[4] || (&level2_second_ok));
    assign stage_ok[3] = (!expect_valid_q[4] || level3_first_ok) &&
        (!expect_valid_q[5] || (level3_second_ok && level3_held_ok));
    assign stage_ok[4] = !expect_valid_q[6] || final_ok;

    always_comb begin
      if (started_q && rst_ni) begin
        // The sorter's vector pipeline runs with the harness's
        assert (u_sorter.stage_q == expect_valid_q);
        for (int i = 0; i + 1 < LATENCY; i++) begin
          assert (!expect_valid_q[i] || (u_sorter.slot_q[i] == expect_q[i].slot));
        end
        assert (!expect_valid_q[LATENCY-1] || (u_sorter.out_slot_q[0] == expect_q[LATENCY-1].slot));
        for (int i = 0; i < LATENCY; i++) begin
          assert (!expect_valid_q[i] || (u_sorter.k_q[i] == expect_q[i].k));
        end
        // Counts that keys can give: at most a key per lane and pair, the watched key behind its count,
        // and seen only in its subgroup
        for (int g = 0; g < GROUPS; g++) begin
          assert (!open_q || counts_possible(group_acc_q[g], g, watch_q[0], 32'(pairs_q)));
          for (int i = 0; i < LATENCY; i++) begin
            assert (!expect_valid_q[i] ||
                    counts_possible(expect_q[i].groups[g], g, expect_q[i].key[0], MAX_PAIRS));
          end
        end
        for (int stage = 0; stage < 5; stage++) begin
          if (stage >= FIRST_STAGE && stage <= LAST_STAGE) assert (stage_ok[stage]);
          if (stage + 1 == FIRST_STAGE) assume (stage_ok[stage]);
        end
      end
    end
  end

`else

  // The same properties as concurrent assertions for the simulators
  int unsigned failures = 0;

  LaneRanksDistinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid |-> ranks_distinct)
  else begin
    failures++;
    $error("%m: two lanes of one vector share a rank");
  end

  LaneRanksAscending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid |-> ranks_ascending)
  else begin
    failures++;
    $error("%m: ranks of one vector out of arrival order");
  end

  ListOnTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == due_valid)
  else begin
    failures++;
    $error("%m: out_valid %0b, expected %0b", out_valid, due_valid);
  end

  ListSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_valid |-> (out_slot == due.slot))
  else begin
    failures++;
    $error("%m: list of slot %0d, expected slot %0d", out_slot, due.slot);
  end

  ListLength :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_valid |-> length_ok)
  else begin
    failures++;
    $error("%m: list length wrong, expected %0d valid keys", list_length);
  end

  ListOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_valid |-> order_ok)
  else begin
    failures++;
    $error("%m: valid keys out of order");
  end

  for (genvar w = 0; w < WATCHES; w++) begin : g_watch
    WatchedKeyAtRank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) due_valid |-> watch_ok[w])
    else begin
      failures++;
      $error("%m: key %0d/%0d of rank %0d missing from its position", due.key[w].metric, due.key[w].index,
             due_counts.watch[w].ahead);
    end
  end

  `DH_COVER(FullList, out_valid && out_keys[K_MAX-1].valid)
  `DH_COVER(ShortList, out_valid && out_keys[0].valid && !out_keys[K_MAX-1].valid)

`endif

endmodule
