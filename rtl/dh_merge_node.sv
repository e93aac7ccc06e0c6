// Merge of two sorted key lists, keeping the OUT_LEN smallest
`include "dh_assert.svh"

// We merge by rank: element i of list A is compared with elements 0..OUT_LEN-1-i of list B in one
// comparator level, and the two comparison bits on either side of an element tell whether it lands in
// a given output slot, so each slot is an AND-OR select of its candidates. Invalid keys must arrive
// normalized (metric and index all ones) so that they compare equal, and ties go to list B, which keeps
// the selection one-hot for any input.
module dh_merge_node
  import dh_pkg::*;
#(
    parameter int unsigned IN_LEN        = K_MAX,
    parameter int unsigned OUT_LEN       = K_MAX,
    // Every slot in list B is below every slot in list A, so the keys compare without their slot
    parameter bit          B_SLOTS_BELOW = 1'b0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  en_i,
    input  dh_key_t [ IN_LEN-1:0] a_i,
    input  dh_key_t [ IN_LEN-1:0] b_i,
    output dh_key_t [OUT_LEN-1:0] merged_o
);

  localparam int unsigned KeyWidth = $bits(dh_key_t);

  function automatic logic in_sorted(input dh_key_t [IN_LEN-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i + 1 < IN_LEN; i++) begin
      if (key_before(list[i+1], list[i])) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic out_sorted(input dh_key_t [OUT_LEN-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i + 1 < OUT_LEN; i++) begin
      if (key_before(list[i+1], list[i])) ok = 1'b0;
    end
    return ok;
  endfunction

  // Equal keys without their slot still go to B, which then holds the smaller index
  function automatic dh_key_t compare_key(input dh_key_t key);
    dh_key_t result;
    result = key;
    if (B_SLOTS_BELOW) result.index[SLOT16_W-1:0] = '0;
    return result;
  endfunction

  // Comparator triangle
  logic [IN_LEN-1:0][IN_LEN-1:0] a_first;

  always_comb begin
    a_first = '0;
    for (int i = 0; i < IN_LEN; i++) begin
      for (int j = 0; j < IN_LEN; j++) begin
        if (i + j < OUT_LEN) begin
          a_first[i][j] = key_before(compare_key(a_i[i]), compare_key(b_i[j]));
        end
      end
    end
  end

  // Slot select
  logic [OUT_LEN-1:0][KeyWidth-1:0] merged_d;

  always_comb begin
    logic after_prev;
    logic before_next;
    merged_d = '0;
    for (int m = 0; m < OUT_LEN; m++) begin
      // A[i] lands at m when exactly m - i entries of B precede it
      for (int i = 0; i <= m && i < IN_LEN; i++) begin
        after_prev  = 1'b1;
        before_next = 1'b1;
        if (m - i > IN_LEN) begin
          after_prev = 1'b0;
        end else if (m > i) begin
          after_prev = !a_first[i][m-i-1];
        end
        if (m - i < IN_LEN) begin
          before_next = a_first[i][m-i];
        end
        merged_d[m] = merged_d[m] | (a_i[i] & {KeyWidth{after_prev & before_next}});
      end
      // B[j] lands at m when exactly m - j entries of A precede it
      for (int j = 0; j <= m && j < IN_LEN; j++) begin
        after_prev  = 1'b1;
        before_next = 1'b1;
        if (m - j > IN_LEN) begin
          after_prev = 1'b0;
        end else if (m > j) begin
          after_prev = a_first[m-j-1][j];
        end
        if (m - j < IN_LEN) begin
          before_next = !a_first[m-j][j];
        end
        merged_d[m] = merged_d[m] | (b_i[j] & {KeyWidth{after_prev & before_next}});
      end
    end
  end

  dh_key_t [OUT_LEN-1:0] merged_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      merged_q <= merged_d;
    end
  end

  assign merged_o = merged_q;

  `DH_ASSERT(InputASorted, en_i |-> in_sorted(a_i))
  `DH_ASSERT(InputBSorted, en_i |-> in_sorted(b_i))
  `DH_ASSERT(OutputSorted, en_i |-> out_sorted(merged_d))
  `DH_ASSERT_KNOWN(EnableKnown, en_i)

endmodule
