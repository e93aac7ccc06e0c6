// Unit test of the partial sorter, root and folded builds, against a full sort of every vector
module tb_kbest_sorter;
  import dh_pkg::*;

  localparam int unsigned IssueCycles = (K_MAX + 1) / 2;
  localparam int unsigned FoldedLatency = 7;
  localparam int unsigned RootLatency = 4;
  // A non-root layer reads a copy of the output slot per survivor rank
  localparam int unsigned FoldedSlotCopies = K_MAX;

  typedef struct {
    int unsigned       cycle;
    logic [SLOT_W-1:0] slot;
    int unsigned       count;
    dh_key_t           keys[$];
  } expect_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  // Folded sorter of a non-root layer
  logic                                        fold_in_valid;
  logic                                        fold_in_first;
  logic                                        fold_in_last;
  logic    [          SLOT_W-1:0]              fold_in_slot;
  logic    [          KREG_W-1:0]              fold_in_k;
  dh_key_t [                 1:0][N_CHILD-1:0] fold_in_keys;
  logic                                        fold_out_valid;
  logic    [FoldedSlotCopies-1:0][ SLOT_W-1:0] fold_out_slot;
  dh_key_t [           K_MAX-1:0]              fold_out_keys;

  dh_kbest_sorter #(
      .ROOT       (1'b0),
      .SLOT_COPIES(FoldedSlotCopies)
  ) u_folded (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fold_in_valid),
      .in_first_i (fold_in_first),
      .in_last_i  (fold_in_last),
      .in_slot_i  (fold_in_slot),
      .in_k_i     (fold_in_k),
      .in_keys_i  (fold_in_keys),
      .out_valid_o(fold_out_valid),
      .out_slot_o (fold_out_slot),
      .out_keys_o (fold_out_keys)
  );

  // Root sorter
  logic                              root_in_valid;
  logic    [SLOT_W-1:0]              root_in_slot;
  logic    [KREG_W-1:0]              root_in_k;
  dh_key_t [       0:0][N_CHILD-1:0] root_in_keys;
  logic                              root_out_valid;
  logic    [SLOT_W-1:0]              root_out_slot;
  dh_key_t [ K_MAX-1:0]              root_out_keys;

  dh_kbest_sorter #(
      .ROOT(1'b1)
  ) u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (root_in_valid),
      .in_first_i (root_in_valid),
      .in_last_i  (root_in_valid),
      .in_slot_i  (root_in_slot),
      .in_k_i     (root_in_k),
      .in_keys_i  (root_in_keys),
      .out_valid_o(root_out_valid),
      .out_slot_o (root_out_slot),
      .out_keys_o (root_out_keys)
  );

  // Test mode and counters
  string       mode;
  int unsigned seed;
  int unsigned vectors;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  expect_t     fold_expect[$];
  expect_t     root_expect[$];

  always @(posedge clk_i) cycle <= cycle + 1;

  // Reference: insertion sort of all valid keys by {metric, index}
  function automatic void reference_sort(input dh_key_t cands[$], input int unsigned k,
                                         output dh_key_t sorted[$], output int unsigned count);
    dh_key_t all[$];
    int unsigned limit;
    foreach (cands[c]) begin
      if (cands[c].valid) begin
        int pos = all.size();
        for (int p = 0; p < all.size(); p++) begin
          if ({cands[c].metric, cands[c].index} < {all[p].metric, all[p].index}) begin
            pos = p;
            break;
          end
        end
        all.insert(pos, cands[c]);
      end
    end
    limit  = (k < K_MAX) ? k : K_MAX;
    count  = (all.size() < limit) ? all.size() : limit;
    sorted = {};
    for (int i = 0; i < count; i++) sorted.push_back(all[i]);
  endfunction

  // Metric for one candidate by test mode
  function automatic logic [MET_W-1:0] draw_metric(input string how);
    case (how)
      "ties":  return MET_W'($urandom_range(3));
      "equal": return MET_W'(1234);
      "max":   return ($urandom_range(1) != 0) ? MET_MAX : MET_W'($urandom_range(2));
      default: return MET_W'($urandom);
    endcase
  endfunction

  // Valid probability in percent by test mode
  function automatic int unsigned draw_valid_rate(input string how);
    case (how)
      "invalid": return $urandom_range(100);
      "short":   return $urandom_range(8);
      default:   return ($urandom_range(9) == 0) ? $urandom_range(100) : 100;
    endcase
  endfunction

  function automatic string draw_kind();
    if (mode != "mixed") return mode;
    case ($urandom_range(
        5
    ))
      0: return "random";
      1: return "ties";
      2: return "equal";
      3: return "invalid";
      4: return "short";
      default: return "max";
    endcase
  endfunction

  function automatic logic [KREG_W-1:0] draw_k();
    if (mode == "kreg" || $urandom_range(3) == 0) begin
      // Mostly legal values, sometimes beyond K_MAX or zero
      if ($urandom_range(7) == 0) return KREG_W'($urandom_range(31));
      return KREG_W'($urandom_range(K_MAX, 1));
    end
    return KREG_W'(K_MAX);
  endfunction

  task automatic idle_inputs();
    fold_in_valid = 1'b0;
    fold_in_first = 1'b0;
    fold_in_last  = 1'b0;
    fold_in_keys  = 'x;
    fold_in_slot  = 'x;
    fold_in_k     = 'x;
    root_in_valid = 1'b0;
    root_in_keys  = 'x;
    root_in_slot  = 'x;
    root_in_k     = 'x;
  endtask

  // One vector into the folded sorter: pairs of survivors, 16 children each
  task automatic drive_folded(input logic [SLOT_W-1:0] slot, input int unsigned pairs,
                              input bit gaps, output int unsigned last_cycle);
    dh_key_t                  cands                        [$];
    string                    kind = draw_kind();
    int unsigned              rate = draw_valid_rate(kind);
    logic        [KREG_W-1:0] k = draw_k();
    expect_t                  item;
    for (int c = 0; c < pairs; c++) begin
      while (gaps && $urandom_range(
          3
      ) == 0) begin
        idle_inputs();
        @(negedge clk_i);
      end
      fold_in_valid = 1'b1;
      fold_in_first = (c == 0);
      fold_in_last  = (c == pairs - 1);
      fold_in_slot  = slot;
      fold_in_k     = k;
      for (int l = 0; l < 2; l++) begin
        for (int s = 0; s < N_CHILD; s++) begin
          dh_key_t key;
          key.valid  = ($urandom_range(99) < rate) && (2 * c + l < K_MAX || $urandom_range(1) == 0);
          key.metric = draw_metric(kind);
          key.index  = INDEX_W'(16 * (2 * c + l) + s);
          // Fields of invalid keys are arbitrary
          if (!key.valid && $urandom_range(1) == 0) begin
            key.metric = MET_W'($urandom);
            key.index  = INDEX_W'($urandom);
          end
          fold_in_keys[l][s] = key;
          cands.push_back(key);
        end
      end
      if (c == pairs - 1) begin
        last_cycle = cycle;
        item.cycle = cycle;
        item.slot  = slot;
        reference_sort(cands, k, item.keys, item.count);
        fold_expect.push_back(item);
      end
      @(negedge clk_i);
    end
    idle_inputs();
  endtask

  // One vector into the root sorter
  task automatic drive_root(input logic [SLOT_W-1:0] slot);
    dh_key_t                  cands                        [$];
    string                    kind = draw_kind();
    int unsigned              rate = draw_valid_rate(kind);
    logic        [KREG_W-1:0] k = draw_k();
    expect_t                  item;
    root_in_valid = 1'b1;
    root_in_slot  = slot;
    root_in_k     = k;
    for (int s = 0; s < N_CHILD; s++) begin
      dh_key_t key;
      key.valid = ($urandom_range(99) < rate);
      key.metric = draw_metric(kind);
      key.index = INDEX_W'(s);
      root_in_keys[0][s] = key;
      cands.push_back(key);
    end
    item.cycle = cycle;
    item.slot  = slot;
    reference_sort(cands, k, item.keys, item.count);
    root_expect.push_back(item);
  endtask

  // Compare one output list with its expectation
  task automatic check_list(input string name, input logic [SLOT_W-1:0] slot,
                            input dh_key_t [K_MAX-1:0] keys, ref expect_t queue[$],
                            input int unsigned latency);
    expect_t item;
    if (queue.size() == 0) begin
      $error("%s: output list with nothing expected", name);
      errors++;
      return;
    end
    item = queue.pop_front();
    checks++;
    if (cycle - item.cycle != latency) begin
      $error("%s: latency %0d, expected %0d", name, cycle - item.cycle, latency);
      errors++;
    end
    if (slot !== item.slot) begin
      $error("%s: slot %0d, expected %0d", name, slot, item.slot);
      errors++;
    end
    for (int m = 0; m < K_MAX; m++) begin
      checks++;
      if (m < item.count) begin
        if (keys[m].valid !== 1'b1 || keys[m].metric !== item.keys[m].metric ||
            keys[m].index !== item.keys[m].index) begin
          $error("%s slot %0d: position %0d holds %0b/%0d/%0d, expected %0d/%0d", name, slot, m,
                 keys[m].valid, keys[m].metric, keys[m].index, item.keys[m].metric,
                 item.keys[m].index);
          errors++;
        end
      end else if (keys[m].valid !== 1'b0) begin
        $error("%s slot %0d: position %0d valid, expected %0d entries", name, slot, m, item.count);
        errors++;
      end
    end
    // Distinct valid keys in ascending order, then only invalid entries
    for (int m = 1; m < K_MAX; m++) begin
      checks++;
      if (keys[m].valid && !(keys[m-1].valid &&
          {keys[m-1].metric, keys[m-1].index} < {keys[m].metric, keys[m].index})) begin
        $error("%s slot %0d: list invariant broken at position %0d", name, slot, m);
        errors++;
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && fold_out_valid) begin
      for (int c = 1; c < FoldedSlotCopies; c++) begin
        checks++;
        if (fold_out_slot[c] !== fold_out_slot[0]) begin
          $error("folded: slot copy %0d holds %0d, copy 0 holds %0d", c, fold_out_slot[c],
                 fold_out_slot[0]);
          errors++;
        end
      end
      check_list("folded", fold_out_slot[0], fold_out_keys, fold_expect, FoldedLatency);
    end
    if (rst_ni && root_out_valid) begin
      check_list("root", root_out_slot, root_out_keys, root_expect, RootLatency);
    end
  end

  // Drivers
  task automatic run_folded(input int unsigned count, input bit reset_midway);
    logic        [SLOT_W-1:0] slot = '0;
    int unsigned              last_cycle = 0;
    bit                       gaps = (mode == "gaps");
    for (int v = 0; v < count; v++) begin
      int unsigned pairs = IssueCycles;
      int unsigned earliest;
      if (mode == "short" || mode == "mixed" || gaps) begin
        if ($urandom_range(3) == 0) pairs = $urandom_range(IssueCycles, 1);
      end
      // As soon as the sorter allows: the folded tree takes a vector every other cycle, and
      // lists that are not held must stay one cycle after their last pair
      earliest = last_cycle + 2 - ((pairs >= 2 && IssueCycles >= VEC_II) ? 1 : 0);
      if (v == 0) earliest = 0;
      while (cycle < earliest || (mode == "spaced" && $urandom_range(3) != 0)) @(negedge clk_i);
      drive_folded(slot, pairs, gaps, last_cycle);
      slot++;
      if (reset_midway && v == count / 2) begin
        // Reset with vectors in flight: their results are dropped
        @(negedge clk_i);
        drive_folded(slot, pairs, 1'b0, last_cycle);
        repeat ($urandom_range(3)) @(negedge clk_i);
        rst_ni = 1'b0;
        fold_expect.delete();
        repeat (2) @(negedge clk_i);
        rst_ni = 1'b1;
        last_cycle = 0;
        reset_midway = 1'b0;
      end
    end
  endtask

  task automatic run_root(input int unsigned count);
    logic [SLOT_W-1:0] slot = '0;
    for (int v = 0; v < count; v++) begin
      drive_root(slot);
      slot++;
      @(negedge clk_i);
      root_in_valid = 1'b0;
      repeat ($urandom_range(2)) @(negedge clk_i);
    end
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%d", vectors)) vectors = 3000;
    void'($urandom(seed));
    idle_inputs();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    if (mode == "reset") begin
      mode = "mixed";
      run_folded(vectors, 1'b1);
    end else begin
      run_folded(vectors, 1'b0);
      if (mode != "gaps") run_root(vectors);
    end
    repeat (20) @(negedge clk_i);
    if (fold_expect.size() != 0 || root_expect.size() != 0) begin
      $error("%0d folded and %0d root lists never came out", fold_expect.size(),
             root_expect.size());
      errors++;
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
