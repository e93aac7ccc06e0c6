// Partial sorter of one tree layer: the K_MAX smallest {metric, index} keys of a vector
`include "dh_assert.svh"

// A non-root layer delivers two survivors' children a cycle. Child slot s goes to subgroup g(s) of the
// interleaved mapping (even slots to subgroups 0..7, odd slots to 8..15), where each subgroup keeps its
// own sorted list by insertion over two stages. After the last pair a folded merge tree (4, 2, 1 and 1
// nodes, each node used on two consecutive cycles) keeps the K_MAX smallest keys, and positions at or
// after the vector's k are marked invalid. The root has a single survivor, so its 16 keys go straight into a small unfolded
// tree whose lists grow 1, 2, 4, 8 entries per level.
module dh_kbest_sorter
  import dh_pkg::*;
#(
    parameter  bit          ROOT        = 1'b0,
    // Register copies of the output slot, one per group of the slot's readers
    parameter  int unsigned SLOT_COPIES = 1,
    localparam int unsigned LANES       = ROOT ? 1 : 2
) (
    input  logic                                   clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   in_valid_i,
    input  logic                                   in_first_i,
    input  logic                                   in_last_i,
    input  logic    [     SLOT_W-1:0]              in_slot_i,
    input  logic    [     KREG_W-1:0]              in_k_i,
    input  dh_key_t [      LANES-1:0][N_CHILD-1:0] in_keys_i,
    output logic                                   out_valid_o,
    output logic    [SLOT_COPIES-1:0][ SLOT_W-1:0] out_slot_o,
    output dh_key_t [      K_MAX-1:0]              out_keys_o
);

  localparam dh_key_t InvalidKey = '{valid: 1'b0, metric: '1, index: '1};
  localparam int unsigned Groups = N_CHILD;
  localparam int unsigned HalfGroups = Groups / 2;
  localparam int unsigned IssueCycles = (K_MAX + 1) / 2;
  // With a pair every cycle of the vector interval, the lists of the next vector start before the
  // second half of the first merge level has read them, so the first half presents a copy.
  localparam bit NeedHold = !ROOT && (IssueCycles >= VEC_II);
  // Cycles from the last pair to the sorted list
  localparam int unsigned Latency = ROOT ? 4 : 7;

  // Vector tag pipeline. The last slot stage is copied per group of readers, and synthesis must not merge
  // the copies back, because the layer's list reads select on this slot and one register would drive
  // them all.
  logic    [    Latency-1:0]             stage_q;
  logic    [    Latency-2:0][SLOT_W-1:0] slot_q;
  (* keep *)logic    [SLOT_COPIES-1:0][SLOT_W-1:0] out_slot_q;
  logic    [    Latency-1:0][KREG_W-1:0] k_q;
  logic                                  vector_done;
  dh_key_t [      K_MAX-1:0]             final_keys;

  assign vector_done = in_valid_i && in_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Latency-2:0], vector_done};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q     <= {slot_q[Latency-3:0], in_slot_i};
    out_slot_q <= {SLOT_COPIES{slot_q[Latency-2]}};
    k_q        <= {k_q[Latency-2:0], in_k_i};
  end

  if (ROOT) begin : g_root
    localparam int unsigned Len1 = (K_MAX < 2) ? K_MAX : 2;
    localparam int unsigned Len2 = (K_MAX < 4) ? K_MAX : 4;
    localparam int unsigned Len3 = (K_MAX < 8) ? K_MAX : 8;

    dh_key_t [7:0][Len1-1:0] level1;
    dh_key_t [3:0][Len2-1:0] level2;
    dh_key_t [1:0][Len3-1:0] level3;
    dh_key_t [N_CHILD-1:0] keys;

    // Normalized input keys
    always_comb begin
      for (int s = 0; s < N_CHILD; s++) begin
        keys[s] = in_keys_i[0][s].valid ? in_keys_i[0][s] : InvalidKey;
      end
    end

    // Level 1: pairs of single keys
    for (genvar n = 0; n < 8; n++) begin : g_level1
      dh_merge_node #(
          .IN_LEN (1),
          .OUT_LEN(Len1)
      ) u_node (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .en_i    (in_valid_i),
          .a_i     (keys[2*n]),
          .b_i     (keys[2*n+1]),
          .merged_o(level1[n])
      );
    end

    // Level 2
    for (genvar n = 0; n < 4; n++) begin : g_level2
      dh_merge_node #(
          .IN_LEN (Len1),
          .OUT_LEN(Len2)
      ) u_node (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .en_i    (stage_q[0]),
          .a_i     (level1[2*n]),
          .b_i     (level1[2*n+1]),
          .merged_o(level2[n])
      );
    end

    // Level 3
    for (genvar n = 0; n < 2; n++) begin : g_level3
      dh_merge_node #(
          .IN_LEN (Len2),
          .OUT_LEN(Len3)
      ) u_node (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .en_i    (stage_q[1]),
          .a_i     (level2[2*n]),
          .b_i     (level2[2*n+1]),
          .merged_o(level3[n])
      );
    end

    // Level 4
    dh_merge_node #(
        .IN_LEN (Len3),
        .OUT_LEN(K_MAX)
    ) u_level4 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (stage_q[2]),
        .a_i     (level3[0]),
        .b_i     (level3[1]),
        .merged_o(final_keys)
    );

    // A whole vector every cycle
    `DH_ASSERT(RootWholeVector, in_valid_i |-> in_first_i && in_last_i)
  end else begin : g_folded
    dh_key_t [Groups-1:0][K_MAX-1:0] group_list;
    dh_key_t [       3:0][K_MAX-1:0] level1;
    dh_key_t [       1:0][K_MAX-1:0] level2;
    dh_key_t [ K_MAX-1:0]            level3;
    dh_key_t [ K_MAX-1:0]            level3_prev_q;

    // Subgroups, interleaved by child slot. Level 1 reads subgroups 0..7 in the first cycle, and then
    // each of them takes the list of subgroup g + 8, so no select sits in front of the comparators.
    for (genvar g = 0; g < Groups; g++) begin : g_group
      localparam int unsigned Slot = (g < HalfGroups) ? 2 * g : 2 * (g - HalfGroups) + 1;
      localparam bit Lower = (g < HalfGroups);

      logic                load;
      dh_key_t [K_MAX-1:0] load_list;

      if (Lower) begin : g_lower
        assign load      = stage_q[1];
        assign load_list = group_list[g+HalfGroups];
      end else begin : g_upper
        assign load      = 1'b0;
        assign load_list = '0;
      end

      dh_sort_subgroup #(
          .LEN        (K_MAX),
          .HOLD       (NeedHold && Lower),
          .SLOT       (Slot),
          .LOADED_SLOT(Slot + 1)
      ) u_subgroup (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (in_valid_i),
          .in_first_i (in_first_i),
          .in_last_i  (in_last_i),
          .in_keys_i  ({in_keys_i[LANES-1][Slot], in_keys_i[0][Slot]}),
          .load_i     (load),
          .load_list_i(load_list),
          .list_o     (group_list[g])
      );
    end

    // Up to level 3 the lower list of each node holds the lower slots, so it goes to input B. Level 4
    // meets even and odd slots, and compares whole keys.

    // Level 1
    for (genvar n = 0; n < 4; n++) begin : g_level1
      dh_merge_node #(
          .IN_LEN       (K_MAX),
          .OUT_LEN      (K_MAX),
          .B_SLOTS_BELOW(1'b1)
      ) u_node (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .en_i    (stage_q[1] || stage_q[2]),
          .a_i     (group_list[2*n+1]),
          .b_i     (group_list[2*n]),
          .merged_o(level1[n])
      );
    end

    // Level 2
    for (genvar n = 0; n < 2; n++) begin : g_level2
      dh_merge_node #(
          .IN_LEN       (K_MAX),
          .OUT_LEN      (K_MAX),
          .B_SLOTS_BELOW(1'b1)
      ) u_node (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .en_i    (stage_q[2] || stage_q[3]),
          .a_i     (level1[2*n+1]),
          .b_i     (level1[2*n]),
          .merged_o(level2[n])
      );
    end

    // Level 3
    dh_merge_node #(
        .IN_LEN       (K_MAX),
        .OUT_LEN      (K_MAX),
        .B_SLOTS_BELOW(1'b1)
    ) u_level3 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (stage_q[3] || stage_q[4]),
        .a_i     (level2[1]),
        .b_i     (level2[0]),
        .merged_o(level3)
    );

    always_ff @(posedge clk_i) begin
      if (stage_q[4]) begin
        level3_prev_q <= level3;
      end
    end

    // Level 4: both halves of the vector
    dh_merge_node #(
        .IN_LEN (K_MAX),
        .OUT_LEN(K_MAX)
    ) u_level4 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (stage_q[5]),
        .a_i     (level3_prev_q),
        .b_i     (level3),
        .merged_o(final_keys)
    );

    // A vector every other cycle at most, and lists not held stay one cycle after their last pair
    `DH_ASSERT(MergeTreeFree, vector_done |-> !stage_q[0])
    if (!NeedHold) begin : g_read_twice
      `DH_ASSERT(ListsReadTwice, stage_q[0] |-> !in_valid_i)
    end
  end

  // K register
  always_comb begin
    for (int m = 0; m < K_MAX; m++) begin
      out_keys_o[m] = final_keys[m];
      out_keys_o[m].valid = final_keys[m].valid && (m < int'(k_q[Latency-1]));
    end
  end

  assign out_valid_o = stage_q[Latency-1];
  assign out_slot_o  = out_slot_q;

  function automatic logic list_ok(input dh_key_t [K_MAX-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i + 1 < K_MAX; i++) begin
      if (list[i+1].valid && !(list[i].valid && key_before(list[i], list[i+1]))) ok = 1'b0;
    end
    return ok;
  endfunction

  `DH_ASSERT_KNOWN(InputControlKnown, {
                   in_valid_i, in_valid_i && in_first_i, in_valid_i && in_last_i})
  `DH_ASSERT_KNOWN(OutputValidKnown, out_valid_o)
  `DH_ASSERT(OutputInKeyOrder, out_valid_o |-> list_ok(out_keys_o))
  // The copies are unknown until the first vector leaves, so only a delivered slot is compared
  `DH_ASSERT(SlotCopiesAgree, out_valid_o |-> out_slot_q == {SLOT_COPIES{out_slot_q[0]}})
  `DH_COVER(ShortList, out_valid_o && !out_keys_o[K_MAX-1].valid)

endmodule
