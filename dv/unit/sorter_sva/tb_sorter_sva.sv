// Sorter harness in simulation with its concurrent assertions: random vectors into the folded and the
// root sorter, with every key of a vector watched
`timescale 1ns / 1ps

module tb_sorter_sva;
  import dh_pkg::*;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned DRAIN_CYCLES = 40;
  localparam int unsigned HARNESSES = 2;
  localparam int unsigned FOLDED_PAIRS = (K_MAX + 1) / 2;
  localparam int unsigned FOLDED_WATCHES = 2 * N_CHILD * FOLDED_PAIRS;
  localparam int unsigned ROOT_WATCHES = N_CHILD;

  logic                                      clk;
  logic                                      rst_n;

  // Folded harness ports
  logic                                      fold_valid;
  logic                                      fold_last;
  logic    [        SLOT_W-1:0]              fold_slot;
  logic    [        KREG_W-1:0]              fold_k;
  logic    [               1:0][ RANK_W-1:0] fold_rank;
  dh_key_t [               1:0][N_CHILD-1:0] fold_keys;
  dh_key_t [FOLDED_WATCHES-1:0]              fold_watch;
  logic                                      fold_accept;
  logic                                      fold_out_valid;

  // Root harness ports
  logic                                      root_valid;
  logic                                      root_last;
  logic    [        SLOT_W-1:0]              root_slot;
  logic    [        KREG_W-1:0]              root_k;
  logic    [               0:0][ RANK_W-1:0] root_rank;
  dh_key_t [               0:0][N_CHILD-1:0] root_keys;
  dh_key_t [  ROOT_WATCHES-1:0]              root_watch;
  logic                                      root_accept;
  logic                                      root_out_valid;

  dh_sorter_harness #(
      .ROOT   (1'b0),
      .WATCHES(FOLDED_WATCHES)
  ) u_folded (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (fold_valid),
      .last_i     (fold_last),
      .slot_i     (fold_slot),
      .k_i        (fold_k),
      .rank_i     (fold_rank),
      .keys_i     (fold_keys),
      .watch_i    (fold_watch),
      .accept_o   (fold_accept),
      .out_valid_o(fold_out_valid)
  );

  dh_sorter_harness #(
      .ROOT   (1'b1),
      .WATCHES(ROOT_WATCHES)
  ) u_root (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (root_valid),
      .last_i     (root_last),
      .slot_i     (root_slot),
      .k_i        (root_k),
      .rank_i     (root_rank),
      .keys_i     (root_keys),
      .watch_i    (root_watch),
      .accept_o   (root_accept),
      .out_valid_o(root_out_valid)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Settings
  int unsigned cycles;
  int unsigned seed;
  int unsigned start_pct;
  int unsigned gap_pct;
  int unsigned valid_pct;
  int unsigned metric_max;
  int unsigned k_random;
  int unsigned resets;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // One pending vector per harness
  typedef struct {
    bit                active;
    int unsigned       pairs;
    int unsigned       sent;
    logic [SLOT_W-1:0] slot;
    logic [KREG_W-1:0] k;
    logic [RANK_W-1:0] rank[FOLDED_PAIRS][2];
    dh_key_t           keys[FOLDED_PAIRS][2][N_CHILD];
  } vector_t;

  vector_t     pending[HARNESSES];
  int unsigned lists  [HARNESSES];
  int unsigned vectors[HARNESSES];

  function automatic logic [MET_W-1:0] draw_metric();
    if (metric_max == 0) return MET_W'($urandom);
    return MET_W'($urandom_range(metric_max));
  endfunction

  function automatic logic [KREG_W-1:0] draw_k();
    if (k_random == 0 && !chance(10)) return KREG_W'(K_MAX);
    // Mostly legal values, sometimes zero or beyond K_MAX
    if (chance(15)) return KREG_W'($urandom_range(2 ** KREG_W - 1));
    return KREG_W'($urandom_range(K_MAX, 1));
  endfunction

  // A new vector: pair count, lane ranks rising in arrival order, keys with arbitrary fields where invalid
  function automatic vector_t draw_vector(input bit root);
    vector_t     vector;
    int unsigned rate;
    bit          used   [2 ** RANK_W];
    int unsigned next;
    vector.active = 1'b1;
    vector.sent = 0;
    vector.pairs = root ? 1 : (chance(70) ? FOLDED_PAIRS : $urandom_range(FOLDED_PAIRS, 1));
    vector.slot = SLOT_W'($urandom);
    vector.k = draw_k();
    rate = chance(20) ? $urandom_range(100) : valid_pct;
    foreach (used[r]) used[r] = 1'b0;
    for (int i = 0; i < 2 * FOLDED_PAIRS; i++) begin
      logic [RANK_W-1:0] rank;
      do rank = RANK_W'($urandom); while (used[rank]);
      used[rank] = 1'b1;
    end
    // Drawn ranks handed out in ascending order
    next = 0;
    for (int p = 0; p < FOLDED_PAIRS; p++) begin
      for (int l = 0; l < 2; l++) begin
        logic [RANK_W-1:0] rank;
        while (!used[next]) next++;
        rank = RANK_W'(next);
        next++;
        vector.rank[p][l] = rank;
        for (int s = 0; s < N_CHILD; s++) begin
          dh_key_t key;
          key.valid = chance(rate);
          key.metric = draw_metric();
          key.index = key.valid ? {rank, SLOT16_W'(s)} : INDEX_W'($urandom);
          vector.keys[p][l][s] = key;
        end
      end
    end
    return vector;
  endfunction

  task automatic idle_inputs();
    fold_valid = 1'b0;
    fold_last  = 1'b0;
    fold_slot  = SLOT_W'($urandom);
    fold_k     = KREG_W'($urandom);
    fold_rank  = '0;
    fold_keys  = '0;
    fold_watch = '0;
    root_valid = 1'b0;
    root_last  = 1'b0;
    root_slot  = SLOT_W'($urandom);
    root_k     = KREG_W'($urandom);
    root_rank  = '0;
    root_keys  = '0;
    root_watch = '0;
  endtask

  // Inputs for one cycle from the pending vectors
  task automatic drive();
    idle_inputs();
    for (int h = 0; h < HARNESSES; h++) begin
      if (!pending[h].active && chance(start_pct)) pending[h] = draw_vector(h == 1);
    end
    if (pending[0].active && !chance(gap_pct)) begin
      int unsigned p = pending[0].sent;
      fold_valid = 1'b1;
      fold_last  = (p + 1 == pending[0].pairs);
      fold_slot  = pending[0].slot;
      fold_k     = pending[0].k;
      for (int l = 0; l < 2; l++) begin
        fold_rank[l] = pending[0].rank[p][l];
        for (int s = 0; s < N_CHILD; s++) fold_keys[l][s] = pending[0].keys[p][l][s];
      end
    end
    if (pending[0].active) begin
      for (int p = 0; p < FOLDED_PAIRS; p++) begin
        for (int l = 0; l < 2; l++) begin
          for (int s = 0; s < N_CHILD; s++) begin
            fold_watch[(p*2+l)*N_CHILD+s] = pending[0].keys[p][l][s];
          end
        end
      end
    end
    if (pending[1].active && !chance(gap_pct)) begin
      root_valid   = 1'b1;
      root_last    = 1'b1;
      root_slot    = pending[1].slot;
      root_k       = pending[1].k;
      root_rank[0] = pending[1].rank[0][0];
      for (int s = 0; s < N_CHILD; s++) begin
        root_keys[0][s] = pending[1].keys[0][0][s];
        root_watch[s]   = pending[1].keys[0][0][s];
      end
    end
  endtask

  // Pairs taken in this cycle, read before the edge
  task automatic advance();
    if (fold_accept) begin
      pending[0].sent++;
      if (pending[0].sent == pending[0].pairs) begin
        pending[0].active = 1'b0;
        vectors[0]++;
      end
    end
    if (root_accept) begin
      pending[1].active = 1'b0;
      vectors[1]++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && fold_out_valid) lists[0] <= lists[0] + 1;
    if (rst_n && root_out_valid) lists[1] <= lists[1] + 1;
  end

  initial begin
    int unsigned reset_at [$];
    int unsigned failures;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("start_pct=%d", start_pct)) start_pct = 80;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 90;
    if (!$value$plusargs("metric_max=%d", metric_max)) metric_max = 0;
    if (!$value$plusargs("k_random=%d", k_random)) k_random = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    void'($urandom(seed));

    for (int h = 0; h < HARNESSES; h++) begin
      pending[h].active = 1'b0;
      lists[h] = 0;
      vectors[h] = 0;
    end
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned index = 0; index < resets; index++) begin
      reset_at.push_back($urandom_range(cycles - 1, 1));
    end
    reset_at.sort();

    // Traffic, with resets in mid-traffic that drop the vectors in flight
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (reset_at.size() != 0 && reset_at[0] == cycle) begin
        void'(reset_at.pop_front());
        idle_inputs();
        rst_n = 1'b0;
        for (int h = 0; h < HARNESSES; h++) pending[h].active = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
      drive();
      #1;
      advance();
      @(negedge clk);
    end

    idle_inputs();
    repeat (DRAIN_CYCLES) @(negedge clk);
    failures = u_folded.failures + u_root.failures;
    for (int h = 0; h < HARNESSES; h++) begin
      $display("tb_sorter_sva: %s sorter: %0d vectors, %0d lists checked, %0d resets",
               (h == 0) ? "folded" : "root", vectors[h], lists[h], resets);
      if (lists[h] == 0) begin
        failures++;
        $error("tb_sorter_sva: no list left the %s sorter", (h == 0) ? "folded" : "root");
      end
    end
    if (failures == 0) begin
      $display("TEST PASSED (%0d lists checked)", lists[0] + lists[1]);
    end else begin
      $display("TEST FAILED (%0d failures)", failures);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    #(64'(CLK_HALF) * 2 * (64'(cycles) + DRAIN_CYCLES + 1000) + 1000);
    $error("tb_sorter_sva: watchdog expired");
    $finish;
  end

endmodule
