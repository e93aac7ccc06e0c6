// Formal harness: a subgroup keeps exactly the K_MAX smallest keys of the pairs it was given
module tb_subgroup_formal
  import dh_pkg::*;
(
    input logic                  clk_i,
    input logic [1:0]            free_valid_i,
    input logic [1:0][MET_W-1:0] free_metric_i
);

  localparam int unsigned StepW = 4;
  localparam int unsigned CountW = 8;
  localparam int unsigned MaxPairs = (K_MAX + 1) / 2 + 1;
  localparam dh_key_t InvalidKey = '{valid: 1'b0, metric: '1, index: '1};

  function automatic logic key_less(input dh_key_t x, input dh_key_t y);
    return {x.metric, x.index} < {y.metric, y.index};
  endfunction

  // Free constants
  logic    [StepW-1:0] pairs_q;
  dh_key_t             watch_q;

  always_ff @(posedge clk_i) begin
    pairs_q <= pairs_q;
    watch_q <= watch_q;
  end

  // Reset in step 0, pairs from step 1; the list starts from arbitrary contents, and invalid keys
  // carry any metric
  logic    [StepW-1:0] step_q = '0;
  logic    [StepW-1:0] pairs;
  logic                rst_n;
  logic                in_valid;
  logic                in_first;
  logic                in_last;
  dh_key_t [      1:0] in_keys;

  always_ff @(posedge clk_i) begin
    if (step_q != '1) step_q <= step_q + 1'b1;
  end

  always_comb begin
    pairs    = (pairs_q == '0 || pairs_q > StepW'(MaxPairs)) ? StepW'(MaxPairs) : pairs_q;
    rst_n    = (step_q != '0);
    in_valid = (step_q >= StepW'(1)) && (step_q <= pairs);
    in_first = (step_q == StepW'(1));
    in_last  = (step_q == pairs);
    for (int l = 0; l < 2; l++) begin
      in_keys[l].valid  = in_valid && free_valid_i[l];
      in_keys[l].metric = free_metric_i[l];
      in_keys[l].index  = {RANK_W'(2 * (int'(step_q) - 1) + l), SLOT16_W'(0)};
    end
  end

  dh_key_t [K_MAX-1:0] list;
  dh_key_t [K_MAX-1:0] held;

  dh_sort_subgroup #(
      .LEN (K_MAX),
      .HOLD(1'b0)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .in_keys_i  (in_keys),
      .load_i     (1'b0),
      .load_list_i('0),
      .list_o     (list)
  );

  // The same pairs into a subgroup that presents a copy of its finished list
  dh_sort_subgroup #(
      .LEN (K_MAX),
      .HOLD(1'b1)
  ) u_dut_held (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .in_keys_i  (in_keys),
      .load_i     (1'b0),
      .load_list_i('0),
      .list_o     (held)
  );

  // Reference counts, and the same one step later when the list holds their pairs
  logic [CountW-1:0] total_q;
  logic [CountW-1:0] ahead_q;
  logic              seen_q;
  logic [CountW-1:0] total_late_q;
  logic [CountW-1:0] ahead_late_q;
  logic              seen_late_q;

  always_ff @(posedge clk_i) begin
    total_late_q <= total_q;
    ahead_late_q <= ahead_q;
    seen_late_q  <= seen_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      total_q <= '0;
      ahead_q <= '0;
      seen_q  <= 1'b0;
    end else if (in_valid) begin
      total_q <= total_q + CountW'(in_keys[0].valid) + CountW'(in_keys[1].valid);
      ahead_q <= ahead_q + CountW'(in_keys[0].valid && key_less(
          in_keys[0], watch_q
      )) + CountW'(in_keys[1].valid && key_less(
          in_keys[1], watch_q
      ));
      seen_q  <= seen_q || (in_keys[0].valid && in_keys[0] == watch_q) ||
          (in_keys[1].valid && in_keys[1] == watch_q);
    end
  end

  // Two steps after each pair, the list, and the copy after the last
  logic [CountW-1:0] count;
  logic              ordered;
  logic              holds_watch;
  logic              normalized;

  always_comb begin
    count = '0;
    ordered = 1'b1;
    holds_watch = 1'b0;
    normalized = 1'b1;
    for (int m = 0; m < K_MAX; m++) begin
      if (!list[m].valid && list[m] != InvalidKey) normalized = 1'b0;
      if (list[m].valid) count = count + 1'b1;
      if (list[m].valid && list[m] == watch_q) holds_watch = 1'b1;
      if (m > 0 && list[m].valid && !(list[m-1].valid && key_less(list[m-1], list[m])))
        ordered = 1'b0;
    end
  end

  // Checked in the same step as the values they read
  always_comb begin
    if (step_q >= StepW'(3) && step_q <= pairs + StepW'(2)) begin
      assert (ordered);
      assert (normalized);
      assert (count == ((total_late_q < CountW'(K_MAX)) ? total_late_q : CountW'(K_MAX)));
      if (seen_late_q && ahead_late_q < CountW'(K_MAX)) assert (holds_watch);
    end
    if (step_q == pairs + StepW'(2)) assert (held == list);
  end

endmodule
