// Soft-output unit testbench, every LLR beat compared with the C model
`timescale 1ns / 1ps

module tb_soft_out;
  import dh_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned ClkHalf = 5;
  localparam int unsigned DrainCycles = 200;

  typedef struct {
    logic [SLOT_W-1:0]     slot;
    logic [LLR_DATA_W-1:0] data;
    logic [LLR_KEEP_W-1:0] keep;
    dh_err_e               err;
    longint                list_cycle;
    int                    num_valid;
    bit                    is_perm;
    logic [LLR_W-2:0]      clip;
    bit                    repeats_previous;
  } expect_t;

  logic                          clk;
  logic                          rst_n;
  logic                          param_valid;
  logic         [    SLOT_W-1:0] param_slot;
  dh_so_param_t                  param;
  logic                          list_valid;
  logic         [    SLOT_W-1:0] list_slot;
  dh_list_t                      list;
  logic                          llr_valid;
  logic         [    SLOT_W-1:0] llr_slot;
  logic         [LLR_DATA_W-1:0] llr_data;
  logic         [LLR_KEEP_W-1:0] llr_keep;
  dh_err_e                       llr_err;

  dh_soft_out u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .param_valid_i(param_valid),
      .param_slot_i (param_slot),
      .param_i      (param),
      .list_valid_i (list_valid),
      .list_slot_i  (list_slot),
      .list_i       (list),
      .llr_valid_o  (llr_valid),
      .llr_slot_o   (llr_slot),
      .llr_data_o   (llr_data),
      .llr_keep_o   (llr_keep),
      .llr_err_o    (llr_err)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  // Test settings
  string                        test_name;
  int unsigned                  num_vectors;
  bit                           tight;
  int unsigned                  seed;

  // Bookkeeping
  longint                       cycle;
  int unsigned                  checks;
  int unsigned                  errors;
  int unsigned                  emitted;
  int unsigned                  single_path;
  int unsigned                  tie_vectors;
  int unsigned                  offset_pairs;
  logic        [LLR_DATA_W-1:0] previous_data;
  int                           latency_seen;
  bit                           large_case;
  expect_t                      expected      [$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input string what, input bit ok, input string detail);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s: %s", what, detail);
    end
  endtask

  function automatic logic [N_ANT-1:0][ANT_W-1:0] rand_perm(input bit any);
    int order[N_ANT];
    logic [N_ANT-1:0][ANT_W-1:0] perm;
    for (int i = 0; i < N_ANT; i++) order[i] = i;
    for (int i = N_ANT - 1; i > 0; i--) begin
      int j = $urandom_range(i, 0);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 0; i < N_ANT; i++) begin
      perm[i] = any ? ANT_W'($urandom_range(N_ANT - 1, 0)) : ANT_W'(order[i]);
    end
    return perm;
  endfunction

  // A random grid point of a modulation: odd values in -(M-1) .. M-1 on each axis
  function automatic dh_sym_t rand_symbol(input logic [1:0] modulation);
    dh_sym_t sym;
    int levels;
    levels = 2 << modulation;
    sym.re = SYM_W'(2 * $urandom_range(levels - 1, 0) - (levels - 1));
    sym.im = SYM_W'(2 * $urandom_range(levels - 1, 0) - (levels - 1));
    return sym;
  endfunction

  function automatic logic [19:0] ia2_of(input logic [1:0] modulation);
    return inv_energy(dh_mod_e'(modulation));
  endfunction

  // Parameters of one vector; realistic ones tie corr and inv_nvar to one noise variance
  function automatic dh_so_param_t make_param(input int n, output longint spread);
    dh_so_param_t p;
    bit realistic;
    longint nvar;
    realistic  = test_name != "random" || $urandom_range(3, 0) == 0;
    large_case = 1'b0;
    for (int s = 0; s < N_ANT; s++) begin
      p.modulation[s] = (test_name == "modulation") ? 2'((n / 8) % 4) : 2'($urandom_range(3, 0));
    end
    p.perm = rand_perm(test_name == "perm_any" && $urandom_range(1, 0) == 1);
    p.clip = (LLR_W - 1)'($urandom_range(31, 1));
    p.err  = DH_ERR_NONE;
    if (test_name == "errors" && $urandom_range(9, 0) < 4) p.err = dh_err_e'($urandom_range(3, 1));
    if (realistic) begin
      nvar = longint'($urandom_range(4000, 1));
      if ($urandom_range(15, 0) == 0) nvar = 0;
      p.inv_nvar = (nvar == 0) ? '1 : INVN_W'((longint'(1) << 22) / nvar);
      for (int i = 0; i < N_ANT; i++) begin
        logic [1:0] lmod;
        lmod = p.modulation[p.perm[i]];
        p.corr[i] = CORR_W'((nvar * longint'(ia2_of(lmod)) + (1 << 15)) >>> 16);
      end
      // Metric spread that puts most magnitudes between 1 and 31
      spread = (longint'(40) << 21) / ((p.inv_nvar == 0) ? 1 : longint'(p.inv_nvar));
      if (spread < 1) spread = 1;
    end else begin
      case ($urandom_range(
          7, 0
      ))
        0: p.inv_nvar = INVN_W'($urandom_range(2, 0));
        1: p.inv_nvar = '1;
        2: p.inv_nvar = INVN_W'($urandom_range(100, 1));
        default: p.inv_nvar = INVN_W'($urandom());
      endcase
      for (int i = 0; i < N_ANT; i++) p.corr[i] = CORR_W'($urandom());
      spread = longint'(MET_MAX);
      // Large distances: 256-QAM everywhere, corr near its top, edge and inner points only
      large_case = $urandom_range(3, 0) == 0;
      if (large_case) begin
        for (int s = 0; s < N_ANT; s++) p.modulation[s] = 2'(DH_MOD_256QAM);
        for (int i = 0; i < N_ANT; i++)
        p.corr[i] = CORR_W'((1 << CORR_W) - 1 - $urandom_range(255, 0));
        if ($urandom_range(1, 0) == 1) p.inv_nvar = INVN_W'($urandom_range(2, 1));
      end
    end
    return p;
  endfunction

  // A final list: valid paths first, then entries with random contents
  function automatic dh_list_t make_list(input dh_so_param_t p, input longint spread,
                                         output bit has_tie, output int num_valid);
    dh_list_t l;
    longint   base;
    has_tie = 1'b0;
    for (int e = 0; e < K_MAX; e++) begin
      logic [$bits(dh_surv_t)-1:0] bits;
      for (int b = 0; b < $bits(dh_surv_t); b += 32) bits[b+:32] = $urandom();
      l[e] = dh_surv_t'(bits);
      l[e].valid = 1'b0;
    end
    if (test_name == "few") begin
      num_valid = $urandom_range(3, 1);
    end else if ($urandom_range(7, 0) == 0) begin
      num_valid = $urandom_range(K_MAX, 1);
    end else begin
      num_valid = K_MAX;
    end
    base = longint'($urandom_range(MET_MAX, 0));
    if (base + spread > longint'(MET_MAX)) base = longint'(MET_MAX) - spread;
    if (base < 0) base = 0;
    for (int e = 0; e < num_valid; e++) begin
      l[e].valid  = 1'b1;
      l[e].metric = MET_W'(base + longint'($urandom()) % (spread + 1));
      for (int i = 0; i < N_ANT; i++) begin
        l[e].sym[i] = rand_symbol(p.modulation[p.perm[i]]);
        if (large_case) begin
          l[e].sym[i].re = ($urandom_range(1, 0) == 1) ? SYM_W'(15) : SYM_W'(1);
          l[e].sym[i].im = ($urandom_range(1, 0) == 1) ? SYM_W'(-15) : SYM_W'(-1);
        end
      end
    end
    // Ties: a later path repeats an earlier one's metric with mirrored symbols of equal energy
    if ((test_name == "ties" || $urandom_range(7, 0) == 0) && num_valid > 1) begin
      int copies;
      copies = $urandom_range(num_valid - 1, 1);
      for (int c = 0; c < copies; c++) begin
        int from;
        int to;
        from = $urandom_range(num_valid - 2, 0);
        to = $urandom_range(num_valid - 1, from + 1);
        l[to].metric = l[from].metric;
        for (int i = 0; i < N_ANT; i++) begin
          l[to].sym[i] = l[from].sym[i];
          if ($urandom_range(1, 0) == 1) l[to].sym[i].re = -l[from].sym[i].re;
          if ($urandom_range(1, 0) == 1) l[to].sym[i].im = -l[from].sym[i].im;
        end
      end
      has_tie = 1'b1;
    end
    return l;
  endfunction

  // The previous list with every valid metric moved by one amount that keeps them in range
  function automatic dh_list_t offset_list(input dh_list_t previous, input int num_valid);
    dh_list_t l;
    longint   low;
    longint   high;
    longint   offset;
    l    = previous;
    low  = longint'(MET_MAX);
    high = 0;
    for (int e = 0; e < num_valid; e++) begin
      if (longint'(l[e].metric) < low) low = longint'(l[e].metric);
      if (longint'(l[e].metric) > high) high = longint'(l[e].metric);
    end
    offset = -low + (longint'({$urandom(), $urandom()}) & 64'h7fff_ffff_ffff) %
        (longint'(MET_MAX) - high + low + 1);
    for (int e = 0; e < num_valid; e++) l[e].metric = MET_W'(longint'(l[e].metric) + offset);
    return l;
  endfunction

  function automatic bit is_permutation(input logic [N_ANT-1:0][ANT_W-1:0] perm);
    logic [N_ANT-1:0] seen;
    seen = '0;
    for (int i = 0; i < N_ANT; i++) seen[perm[i]] = 1'b1;
    return &seen;
  endfunction

  // One batch: each vector's parameters go in lead cycles before its list, lists VEC_II apart or more
  task automatic run_batch(input int unsigned count, input int unsigned reset_after);
    longint list_at[$];
    longint param_at[$];
    dh_so_param_t params[$];
    dh_list_t lists[$];
    int valid_counts[$];
    bit repeats[$];
    logic [SLOT_W-1:0] slots[$];
    longint t_list;
    int lead;
    int pi;
    int li;
    static logic [SLOT_W-1:0] next_slot = '0;

    @(negedge clk);
    case ($urandom_range(
        3, 0
    ))
      0: lead = 1;
      1: lead = 2;
      2: lead = int'($urandom_range(60, 3));
      default: lead = 100;
    endcase
    t_list = cycle + lead + 2 - VEC_II;
    for (int n = 0; n < count; n++) begin
      dh_so_param_t p;
      longint spread;
      bit has_tie;
      int num_valid;
      t_list = t_list + VEC_II +
          (tight ? 0 : (($urandom_range(3, 0) == 0) ? $urandom_range(5, 1) : 0));
      list_at.push_back(t_list);
      param_at.push_back(t_list - lead);
      if (test_name == "offset" && n % 2 == 1) begin
        // LLRs depend on metric differences alone, so the moved list must give the same beat
        p = params[n-1];
        num_valid = valid_counts[n-1];
        has_tie = 1'b0;
        params.push_back(p);
        lists.push_back(offset_list(lists[n-1], num_valid));
        repeats.push_back(1'b1);
      end else begin
        p = make_param(n, spread);
        params.push_back(p);
        lists.push_back(make_list(p, spread, has_tie, num_valid));
        repeats.push_back(1'b0);
      end
      valid_counts.push_back(num_valid);
      if (has_tie) tie_vectors++;
      slots.push_back(next_slot);
      next_slot = next_slot + 1'b1;
    end

    pi = 0;
    li = 0;
    while (li < count) begin
      param_valid = 1'b0;
      list_valid  = 1'b0;
      param_slot  = 'x;
      param       = 'x;
      list_slot   = 'x;
      list        = 'x;
      if (reset_after != 0 && li == int'(reset_after)) break;
      if (pi < count && param_at[pi] == cycle) begin
        param_valid = 1'b1;
        param_slot  = slots[pi];
        param       = params[pi];
        pi++;
      end
      if (list_at[li] == cycle) begin
        expect_t e;
        bit [LLR_DATA_W-1:0] data;
        bit [LLR_KEEP_W-1:0] keep;
        list_valid = 1'b1;
        list_slot  = slots[li];
        list       = lists[li];
        dh_dpi_soft_out(params[li], lists[li], data, keep);
        e.slot             = slots[li];
        e.data             = data;
        e.keep             = keep;
        e.err              = params[li].err;
        e.list_cycle       = cycle;
        e.num_valid        = valid_counts[li];
        e.clip             = params[li].clip;
        e.is_perm          = is_permutation(params[li].perm);
        e.repeats_previous = repeats[li];
        expected.push_back(e);
        li++;
      end
      @(negedge clk);
    end
    param_valid = 1'b0;
    list_valid  = 1'b0;
  endtask

  // Compare every beat with the oldest expected one
  always @(posedge clk) begin
    if (rst_n && llr_valid) begin
      emitted++;
      if (expected.size() == 0) begin
        check("unexpected output", 1'b0, $sformatf("slot %0d with nothing pending", llr_slot));
      end else begin
        expect_t e;
        int latency;
        e = expected.pop_front();
        latency = int'(cycle - e.list_cycle);
        check("slot", llr_slot == e.slot, $sformatf("got %0d, expected %0d", llr_slot, e.slot));
        check($sformatf("LLR data of slot %0d", e.slot), llr_data === e.data, $sformatf(
              "got %h, expected %h", llr_data, e.data));
        check($sformatf("TKEEP of slot %0d", e.slot), llr_keep === e.keep, $sformatf(
              "got %h, expected %h", llr_keep, e.keep));
        check($sformatf("error code of slot %0d", e.slot), llr_err === e.err, $sformatf(
              "got %0d, expected %0d", llr_err, e.err));
        if (e.repeats_previous) begin
          offset_pairs++;
          check($sformatf("LLRs of slot %0d with the previous list's metrics moved", e.slot),
                llr_data === previous_data, $sformatf("got %h, before %h", llr_data, previous_data
                ));
        end
        previous_data = llr_data;
        if (latency_seen < 0) latency_seen = latency;
        check("latency", latency == latency_seen && latency <= 12, $sformatf(
              "%0d cycles, first %0d", latency, latency_seen));
        // With a single path no bit has a counter-hypothesis, so every used lane carries the clip
        if (e.num_valid == 1 && e.err == DH_ERR_NONE && e.is_perm) begin
          bit all_clip;
          all_clip = 1'b1;
          for (int l = 0; l < LLR_KEEP_W; l++) begin
            logic signed [7:0] llr;
            llr = llr_data[l*8+:8];
            if (llr_keep[l] && llr != 8'(e.clip) && llr != -8'(e.clip)) all_clip = 1'b0;
          end
          single_path++;
          check($sformatf("clip on the single path of slot %0d", e.slot), all_clip, $sformatf(
                "data %h, clip %0d", llr_data, e.clip));
        end
      end
    end
  end

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (expected.size() != 0 && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    check("drain", expected.size() == 0, $sformatf("%0d beats never came", expected.size()));
    repeat (20) @(negedge clk);
  endtask

  initial begin
    int unsigned total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("vectors=%d", num_vectors)) num_vectors = 2000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    tight        = $test$plusargs("tight");

    checks       = 0;
    errors       = 0;
    emitted      = 0;
    single_path  = 0;
    tie_vectors  = 0;
    offset_pairs = 0;
    latency_seen = -1;
    cycle        = 0;
    param_valid  = 1'b0;
    list_valid   = 1'b0;
    rst_n        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "reset") begin
      // Reset with vectors in flight: they are lost, the next batch comes out whole
      run_batch(40, 25);
      repeat (3) @(negedge clk);
      rst_n = 1'b0;
      expected.delete();
      @(negedge clk);
      rst_n = 1'b1;
      total = emitted;
      run_batch(num_vectors, 0);
      drain();
      check("outputs after reset", emitted - total == num_vectors, $sformatf(
            "%0d outputs for %0d vectors", emitted - total, num_vectors));
    end else begin
      run_batch(num_vectors, 0);
      drain();
      check("output count", emitted == num_vectors, $sformatf(
            "%0d outputs for %0d vectors", emitted, num_vectors));
      if (test_name == "offset") begin
        check("offset pairs", offset_pairs == num_vectors / 2, $sformatf(
              "%0d pairs compared", offset_pairs));
      end
    end

    $display("latency %0d cycles from list to LLRs, %0d vectors with tied paths, %0d with one path",
             latency_seen, tie_vectors, single_path);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
