// Every tree layer, chained or fed directly, against the reference model's layer function
module tb_tree_layer;
  import dh_pkg::*;
  import dh_dpi_pkg::*;

  // Per-layer budgets within the block's 160 cycles; the root grew from 20 to 22 cycles when the child
  // generator was pipelined for 600 MHz
  localparam int unsigned RootBudget = 22;
  localparam int unsigned LayerBudget = 34;
  localparam int DefaultT1 = 3277;
  localparam int DefaultT2 = 4915;
  localparam int DefaultEdge = 1872;
  // Largest increment of one layer in the algorithm specification; a list from the root holds no metric
  // above twice this
  localparam longint MaxIncrement = 134217720;

  typedef struct {
    int unsigned       cycle;
    logic [SLOT_W-1:0] slot;
    dh_list_t          list;
  } pending_t;

  logic clk_i = 1'b0;
  logic rst_ni;

  // Reset falls before the first clock edge, so the RAM models never sample an unreset read enable
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end

  always #5 clk_i = ~clk_i;

  // Parameter write to every layer
  logic                                     param_valid;
  logic            [SLOT_W-1:0]             param_slot;
  dh_layer_param_t [ N_ANT-1:0]             param;

  // Layer inputs and outputs
  logic            [ N_ANT-1:0]             in_valid;
  logic            [ N_ANT-1:0][SLOT_W-1:0] in_slot;
  dh_list_t        [ N_ANT-1:0]             in_list;
  logic            [ N_ANT-1:0]             out_valid;
  logic            [ N_ANT-1:0][SLOT_W-1:0] out_slot;
  dh_list_t        [ N_ANT-1:0]             out_list;

  // Inputs driven by the testbench
  logic                                     drive_valid;
  logic            [SLOT_W-1:0]             drive_slot;
  dh_list_t        [ N_ANT-1:0]             drive_list;
  bit                                       chained;

  for (genvar layer = 0; layer < N_ANT; layer++) begin : g_layer
    if (layer == N_ANT - 1) begin : g_root_input
      assign in_valid[layer] = drive_valid;
      assign in_slot[layer]  = drive_slot;
      assign in_list[layer]  = drive_list[layer];
    end else begin : g_input
      assign in_valid[layer] = chained ? out_valid[layer+1] : drive_valid;
      assign in_slot[layer]  = chained ? out_slot[layer+1] : drive_slot;
      assign in_list[layer]  = chained ? out_list[layer+1] : drive_list[layer];
    end

    dh_tree_layer #(
        .LAYER(layer)
    ) u_layer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .param_valid_i(param_valid),
        .param_slot_i (param_slot),
        .param_i      (param[layer]),
        .list_valid_i (in_valid[layer]),
        .list_slot_i  (in_slot[layer]),
        .list_i       (in_list[layer]),
        .list_valid_o (out_valid[layer]),
        .list_slot_o  (out_slot[layer]),
        .list_o       (out_list[layer])
    );
  end

  // Test state
  string           mode;
  int unsigned     seed;
  int unsigned     vectors;
  int unsigned     checks = 0;
  int unsigned     errors = 0;
  int unsigned     cycle = 0;
  int              latency            [    N_ANT];
  int unsigned     short_lists = 0;
  longint          largest_metric = 0;
  dh_layer_param_t slot_param         [OUT_DEPTH] [N_ANT];
  pending_t        pending            [    N_ANT] [    $];

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic int rand_int(input int lo, input int hi);
    return lo + int'($urandom_range(32'(hi - lo)));
  endfunction

  function automatic int levels_of(input dh_mod_e modulation);
    return int'(axis_levels(modulation));
  endfunction

  function automatic logic signed [SYM_W-1:0] rand_level(input dh_mod_e modulation);
    return SYM_W'(2 * rand_int(0, levels_of(modulation) - 1) - (levels_of(modulation) - 1));
  endfunction

  // Grid factor a of a modulation
  function automatic real grid_factor(input dh_mod_e modulation);
    real m = real'(levels_of(modulation));
    return $sqrt(2.0 * (m * m - 1.0) / 3.0);
  endfunction

  function automatic logic signed [IQ_W-1:0] sat16(input real value);
    if (value > 32767.0) return 16'sd32767;
    if (value < -32768.0) return -16'sd32768;
    return IQ_W'($rtoi(value));
  endfunction

  // Full-scale component of either sign
  function automatic logic signed [IQ_W-1:0] full_scale();
    return ($urandom_range(1) != 0) ? 16'sd32767 : -16'sd32768;
  endfunction

  // Strongest channels the format carries (every element at -8 - 8j, a full-scale diagonal, or
  // full-scale elements of random signs) and full-scale y, so every layer's increment nears its bound
  task automatic strong_vector(inout dh_iq_t [N_ANT-1:0][N_ANT-1:0] h, inout dh_iq_t [N_ANT-1:0] y,
                               inout int nvar);
    int shape = rand_int(0, 2);
    for (int c = 0; c < N_ANT; c++) begin
      for (int r = 0; r < N_ANT; r++) begin
        case (shape)
          0: h[c][r] = '{re: -16'sd32768, im: -16'sd32768};
          1: h[c][r] = (r == c) ? '{re: -16'sd32768, im: -16'sd32768} : '0;
          default: h[c][r] = '{re: full_scale(), im: full_scale()};
        endcase
      end
    end
    for (int r = 0; r < N_ANT; r++) begin
      y[r].re = full_scale();
      y[r].im = full_scale();
    end
    nvar = (rand_int(0, 1) == 0) ? 65535 : rand_int(0, 65535);
  endtask

  // Random channel, transmitted symbols and noise; parameters of every layer from the model
  task automatic make_vector(output dh_layer_param_t [N_ANT-1:0] layer_param);
    dh_iq_t [N_ANT-1:0][N_ANT-1:0] h;
    dh_iq_t [N_ANT-1:0] y;
    dh_cfg_t cfg;
    dh_so_param_t so;
    logic [REC_W-1:0] rec;
    dh_mod_e stream_mod[N_ANT];
    real x_re[N_ANT];
    real x_im[N_ANT];
    int nvar;
    int err;
    real scale = (rand_int(0, 3) == 0) ? 12000.0 : 3000.0;
    real noise = real'(rand_int(0, 400));
    bit all_qpsk = (mode == "qpsk") || (mode == "strong" && rand_int(0, 1) == 0);
    cfg = '0;
    for (int s = 0; s < N_ANT; s++) begin
      stream_mod[s] = dh_mod_e'(rand_int(0, 3));
      if (all_qpsk) stream_mod[s] = DH_MOD_QPSK;
      cfg.modulation[s] = stream_mod[s];
      x_re[s] = real'(rand_level(stream_mod[s])) / grid_factor(stream_mod[s]);
      x_im[s] = real'(rand_level(stream_mod[s])) / grid_factor(stream_mod[s]);
    end
    cfg.k = KREG_W'(K_MAX);
    if (rand_int(0, 3) == 0) cfg.k = KREG_W'(rand_int(1, int'(K_MAX)));
    cfg.t1 = THR_W'(DefaultT1);
    cfg.t2 = THR_W'(DefaultT2);
    cfg.tb = THR_W'(DefaultEdge);
    if (rand_int(0, 4) == 0) begin
      cfg.t1 = THR_W'(rand_int(0, 8000));
      cfg.t2 = THR_W'(rand_int(0, 8000));
      cfg.tb = THR_W'(rand_int(0, 20000));
    end
    cfg.clip = 5'd31;
    for (int c = 0; c < N_ANT; c++) begin
      for (int r = 0; r < N_ANT; r++) begin
        h[c][r].re = sat16(scale * ($urandom_range(2000) / 1000.0 - 1.0));
        h[c][r].im = sat16(scale * ($urandom_range(2000) / 1000.0 - 1.0));
      end
    end
    // Occasional zero or repeated column
    if (rand_int(0, 15) == 0) h[rand_int(0, N_ANT-1)] = '0;
    if (rand_int(0, 15) == 0) h[1] = h[0];
    for (int r = 0; r < N_ANT; r++) begin
      real acc_re = noise * ($urandom_range(2000) / 1000.0 - 1.0);
      real acc_im = noise * ($urandom_range(2000) / 1000.0 - 1.0);
      for (int c = 0; c < N_ANT; c++) begin
        acc_re += real'(h[c][r].re) * x_re[c] - real'(h[c][r].im) * x_im[c];
        acc_im += real'(h[c][r].re) * x_im[c] + real'(h[c][r].im) * x_re[c];
      end
      y[r].re = sat16(acc_re);
      y[r].im = sat16(acc_im);
    end
    if (rand_int(0, 31) == 0) y = '0;
    nvar = rand_int(0, 3000);
    if (rand_int(0, 15) == 0) nvar = 0;
    if (mode == "strong") strong_vector(h, y, nvar);
    err = (rand_int(0, 19) == 0) ? rand_int(1, 3) : 0;
    dh_dpi_preproc(h, nvar, rec);
    dh_dpi_rotate(rec, y, cfg, err, layer_param, so);
  endtask

  // Input list of a non-root layer with random paths, in key order as a layer's output list is
  function automatic dh_list_t random_list(input int layer, input dh_layer_param_t [N_ANT-1:0] lp);
    dh_list_t list = '0;
    int unsigned kind = $urandom_range(4);
    int unsigned count = (kind == 0 || kind == 1) ? $urandom_range(K_MAX, 1) : K_MAX;
    logic [MET_W-1:0] metric[K_MAX];
    for (int r = 0; r < K_MAX; r++) begin
      case (kind)
        2: metric[r] = MET_W'($urandom_range(2));
        3: metric[r] = ($urandom_range(2) == 0) ? MET_MAX : MET_MAX - MET_W'($urandom_range(3000));
        4: metric[r] = MET_W'($urandom_range(2 * MaxIncrement));
        default: metric[r] = MET_W'($urandom_range(200000));
      endcase
    end
    metric.sort();
    for (int r = 0; r < K_MAX; r++) begin
      list[r].valid  = r < count;
      list[r].metric = metric[r];
      for (int j = layer + 1; j < N_ANT; j++) begin
        list[r].sym[j].re = rand_level(lp[j].modulation);
        list[r].sym[j].im = rand_level(lp[j].modulation);
      end
    end
    return list;
  endfunction

  // Output checks against the model
  task automatic check_output(input int layer);
    pending_t                           item;
    logic        [$bits(dh_list_t)-1:0] model_bits;
    dh_list_t                           model;
    dh_list_t                           got = out_list[layer];
    int                                 measured;
    int unsigned                        budget = (layer == N_ANT - 1) ? RootBudget : LayerBudget;
    bit                                 parents_distinct = 1'b1;
    if (pending[layer].size() == 0) begin
      $error("layer %0d: list out with no list in", layer);
      errors++;
      return;
    end
    item = pending[layer].pop_front();
    checks++;
    measured = int'(cycle - item.cycle);
    if (latency[layer] < 0) latency[layer] = measured;
    if (measured != latency[layer] || measured > int'(budget)) begin
      $error("layer %0d: latency %0d, earlier %0d, budget %0d", layer, measured, latency[layer],
             budget);
      errors++;
    end
    if (out_slot[layer] !== item.slot) begin
      $error("layer %0d: slot %0d, expected %0d", layer, out_slot[layer], item.slot);
      errors++;
    end
    dh_dpi_layer(slot_param[item.slot][layer], layer, item.list, model_bits);
    model = model_bits;
    if (!model[K_MAX-1].valid) short_lists++;
    for (int m = 0; m < K_MAX; m++) begin
      checks++;
      if (got[m].valid !== model[m].valid ||
          (model[m].valid && (got[m].metric !== model[m].metric || got[m].sym !== model[m].sym))) begin
        $error("layer %0d slot %0d position %0d: got %0b/%0d/%h, model %0b/%0d/%h", layer,
               item.slot, m, got[m].valid, got[m].metric, got[m].sym, model[m].valid,
               model[m].metric, model[m].sym);
        errors++;
      end
    end
    // Paths in metric order, then only invalid entries; distinct when the parents are
    for (int m = 1; m < K_MAX; m++) begin
      for (int p = 0; p < m; p++) begin
        if (item.list[m].valid && item.list[p].valid && item.list[m].sym == item.list[p].sym) begin
          parents_distinct = 1'b0;
        end
      end
    end
    // Metric range of the specification, for lists that started at the root
    for (int m = 0; m < K_MAX; m++) begin
      if ((chained || layer == N_ANT - 1) && got[m].valid) begin
        checks++;
        if (longint'(got[m].metric) > 2 * MaxIncrement) begin
          $error("layer %0d slot %0d position %0d: metric %0d above the bound %0d", layer,
                 item.slot, m, got[m].metric, 2 * MaxIncrement);
          errors++;
        end
        if (longint'(got[m].metric) > largest_metric) largest_metric = longint'(got[m].metric);
      end
    end
    for (int m = 1; m < K_MAX; m++) begin
      checks++;
      if (got[m].valid && !(got[m-1].valid && got[m-1].metric <= got[m].metric)) begin
        $error("layer %0d slot %0d: list order broken at %0d", layer, item.slot, m);
        errors++;
      end
      for (int p = 0; p < m; p++) begin
        if (parents_distinct && got[m].valid && got[p].valid && got[m].sym == got[p].sym) begin
          $error("layer %0d slot %0d: paths %0d and %0d repeat", layer, item.slot, p, m);
          errors++;
        end
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int layer = 0; layer < N_ANT; layer++) begin
        if (in_valid[layer]) begin
          pending[layer].push_back('{cycle: cycle, slot: in_slot[layer], list: in_list[layer]});
        end
        if (out_valid[layer]) begin
          check_output(layer);
        end
      end
    end
  end

  task automatic idle_inputs();
    param_valid = 1'b0;
    param_slot  = 'x;
    param       = 'x;
    drive_valid = 1'b0;
    drive_slot  = 'x;
    drive_list  = 'x;
  endtask

  // One vector: parameters to every layer, then the input lists a cycle later
  task automatic send_vector(input logic [SLOT_W-1:0] slot);
    dh_layer_param_t [N_ANT-1:0] lp;
    make_vector(lp);
    for (int layer = 0; layer < N_ANT; layer++) slot_param[slot][layer] = lp[layer];
    param_valid = 1'b1;
    param_slot  = slot;
    param       = lp;
    @(negedge clk_i);
    idle_inputs();
    drive_valid = 1'b1;
    drive_slot = slot;
    drive_list = '0;
    drive_list[N_ANT-1][0].valid = 1'b1;
    if (!chained) begin
      for (int layer = 0; layer < N_ANT - 1; layer++) drive_list[layer] = random_list(layer, lp);
    end
    @(negedge clk_i);
    idle_inputs();
  endtask

  task automatic run(input int unsigned count, input bit reset_midway);
    logic [SLOT_W-1:0] slot = '0;
    for (int v = 0; v < count; v++) begin
      int unsigned start = cycle;
      send_vector(slot);
      slot++;
      while (cycle - start < VEC_II) @(negedge clk_i);
      if (mode != "tight" && $urandom_range(3) == 0) repeat ($urandom_range(5)) @(negedge clk_i);
      if (reset_midway && v == count / 2) begin
        // Reset with vectors in every layer; their lists are dropped
        repeat ($urandom_range(30)) @(negedge clk_i);
        rst_ni = 1'b0;
        for (int layer = 0; layer < N_ANT; layer++) pending[layer].delete();
        repeat (3) @(negedge clk_i);
        rst_ni = 1'b1;
        slot = '0;
        reset_midway = 1'b0;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "chain";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%d", vectors)) vectors = 1500;
    void'($urandom(seed));
    for (int layer = 0; layer < N_ANT; layer++) latency[layer] = -1;
    chained = (mode != "direct");
    idle_inputs();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    // First vector in the first cycle after reset
    run(vectors, mode == "reset");
    repeat (LayerBudget * N_ANT + 20) @(negedge clk_i);
    for (int layer = 0; layer < N_ANT; layer++) begin
      if (pending[layer].size() != 0) begin
        $error("layer %0d: %0d lists never came out", layer, pending[layer].size());
        errors++;
      end
      $display("layer %0d latency %0d cycles", layer, latency[layer]);
    end
    $display("%0d lists shorter than K_MAX", short_lists);
    $display("largest metric kept in a list from the root: %0d", largest_metric);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
