// Child generator of every layer against the reference model, one survivor per cycle
module tb_child_gen;
  import dh_pkg::*;
  import tb_child_gen_pkg::*;

  localparam int unsigned ClockPeriod = 10;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [RANK_W-1:0] in_rank;
  dh_surv_t [N_ANT-1:0] in_surv;
  logic [MET_W-1:0] in_base;
  dh_layer_param_t [N_ANT-1:0] in_param;
  logic [N_ANT-1:0] out_valid;
  dh_children_t [N_ANT-1:0] out_children;

  scoreboard board;
  planner plans;
  bit valid_history_q[$];
  int unsigned fallbacks_by_layer[N_ANT];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  for (genvar layer = 0; layer < N_ANT; layer++) begin : gen_dut
    dh_child_gen #(
        .LAYER  (layer),
        .LATENCY(Latency)
    ) u_dut (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .in_valid_i    (in_valid),
        .in_rank_i     (in_rank),
        .in_surv_i     (in_surv[layer]),
        .in_base_i     (in_base),
        .param_i       (in_param[layer]),
        .out_valid_o   (out_valid[layer]),
        .out_children_o(out_children[layer])
    );

    // All four clusters removed, which the fallback test must reach
    initial fallbacks_by_layer[layer] = 0;
    always @(posedge clk) begin
      if (rst_n && u_dut.u_cluster.valid_q[5] && &u_dut.u_cluster.removed_q) begin
        fallbacks_by_layer[layer] <= fallbacks_by_layer[layer] + 1;
      end
    end
  end

  // One cycle: check what left the pipeline, then present the next survivor
  task automatic step(input stim_t stim);
    bit expected_valid;
    @(negedge clk);
    expected_valid = valid_history_q.pop_front();
    for (int layer = 0; layer < N_ANT; layer++) begin
      board.checks++;
      if (out_valid[layer] !== expected_valid) begin
        board.report(layer, $sformatf(
                     "out_valid_o %b, expected %b", out_valid[layer], expected_valid));
      end else if (out_valid[layer]) begin
        board.check_output(layer, out_children[layer]);
      end
    end

    in_valid = stim.valid;
    in_rank  = stim.rank;
    in_base  = stim.base;
    for (int layer = 0; layer < N_ANT; layer++) begin
      in_surv[layer]  = layer_survivor(stim, layer);
      in_param[layer] = stim.param[layer];
    end
    if (stim.valid) board.expect_survivor(stim);
    valid_history_q.push_back(stim.valid);
  endtask

  // Reset drops whatever is in flight
  task automatic apply_reset();
    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    for (int layer = 0; layer < N_ANT; layer++) begin
      board.checks++;
      if (out_valid[layer] !== 1'b0) board.report(layer, "out_valid_o high in reset");
    end
    board.flush();
    valid_history_q.delete();
    for (int cycle = 0; cycle < Latency; cycle++) valid_history_q.push_back(1'b0);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    string test_name;
    int unsigned fallbacks_seen;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    board    = new(test_name);
    plans    = new();
    in_surv  = '0;
    in_param = '0;
    in_rank  = '0;
    apply_reset();

    case (test_name)
      "modulations": plans.test_modulations();
      "points": plans.test_points();
      "fallback": plans.test_fallback();
      "far": plans.test_far();
      "gain": plans.test_gain();
      "qpsk_weak": plans.test_qpsk_weak();
      "edge_ratio": plans.test_edge_ratio();
      "saturation": plans.test_saturation();
      "random": plans.test_random(20000);
      "vectors": plans.test_vectors(1500);
      "reset": plans.test_reset();
      default: board.report(-1, $sformatf("unknown test %s", test_name));
    endcase
    for (int cycle = 0; cycle <= Latency; cycle++) plans.plan(idle_stim());

    while (plans.plan_q.size() != 0) begin
      stim_t stim;
      stim = plans.plan_q.pop_front();
      if (stim.reset) apply_reset();
      else step(stim);
    end

    for (int layer = 0; layer < N_ANT; layer++) begin
      board.checks++;
      if (board.expect_q[layer].size() != 0) begin
        board.report(layer, $sformatf("%0d outputs never came", board.expect_q[layer].size()));
      end
    end

    // The test must have reached the cases it is named after
    fallbacks_seen = 0;
    for (int layer = 0; layer < N_ANT; layer++) fallbacks_seen += fallbacks_by_layer[layer];
    board.checks++;
    if (board.outputs_seen == 0) board.report(-1, "no output checked");
    if (test_name == "fallback" && fallbacks_seen == 0) begin
      board.report(-1, "no cluster fallback reached");
    end
    if (test_name == "saturation" && board.saturations_seen == 0) begin
      board.report(-1, "no metric saturated");
    end
    if (test_name == "gain" && (board.grown_seen == 0 || board.dropped_seen == 0)) begin
      board.report(-1, "gain classes did not both grow and drop a corner");
    end

    $display(
        "%s: %0d outputs, %0d fallbacks, %0d saturated metrics, %0d grown, %0d dropped corners",
        test_name, board.outputs_seen, fallbacks_seen, board.saturations_seen, board.grown_seen,
        board.dropped_seen);
    if (board.errors == 0 && board.checks > 0) begin
      $display("TEST PASSED (%0d checks)", board.checks);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", board.errors, board.checks);
      $error("%s failed", test_name);
    end
    $finish;
  end

endmodule
