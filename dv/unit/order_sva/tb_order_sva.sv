// Order harness in simulation with its concurrent assertions: random vectors, backpressure and resets,
// once with the proof's fixed 20-cycle datapath and once with a datapath of random delay from 1 to 40
`timescale 1ns / 1ps

module tb_order_sva;
  import dh_pkg::*;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned DRAIN_CYCLES = 600;
  localparam int unsigned HARNESSES = 2;

  logic                        clk;
  logic                        raw_rst_n;
  logic                        rst_n;
  logic        [HARNESSES-1:0] s_y_tvalid;
  logic        [HARNESSES-1:0] s_y_tlast;
  logic        [HARNESSES-1:0] s_y_tready;
  logic        [HARNESSES-1:0] release_delay;
  logic        [HARNESSES-1:0] m_llr_tready;
  logic        [HARNESSES-1:0] m_llr_tvalid;
  logic        [HARNESSES-1:0] accept;
  logic        [HARNESSES-1:0] pop;

  int unsigned                 cycles;
  int unsigned                 valid_pct;
  int unsigned                 ready_pct;
  int unsigned                 release_pct;
  int unsigned                 resets;
  int unsigned                 seed;
  int unsigned                 checks;
  int unsigned                 accepted            [HARNESSES];
  int unsigned                 popped              [HARNESSES];
  int unsigned                 since_reset_accepted[HARNESSES];
  int unsigned                 since_reset_popped  [HARNESSES];
  int unsigned                 stall_left          [HARNESSES];
  bit                          draining;

  dh_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  dh_order_harness #(
      .LATENCY_MIN(20),
      .LATENCY_MAX(20)
  ) u_fixed (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_y_tvalid_i  (s_y_tvalid[0]),
      .s_y_tlast_i   (s_y_tlast[0]),
      .release_i     (release_delay[0]),
      .m_llr_tready_i(m_llr_tready[0]),
      .s_y_tready_o  (s_y_tready[0]),
      .m_llr_tvalid_o(m_llr_tvalid[0]),
      .accept_o      (accept[0]),
      .pop_o         (pop[0])
  );

  dh_order_harness #(
      .LATENCY_MIN(1),
      .LATENCY_MAX(40)
  ) u_bounded (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_y_tvalid_i  (s_y_tvalid[1]),
      .s_y_tlast_i   (s_y_tlast[1]),
      .release_i     (release_delay[1]),
      .m_llr_tready_i(m_llr_tready[1]),
      .s_y_tready_o  (s_y_tready[1]),
      .m_llr_tvalid_o(m_llr_tvalid[1]),
      .accept_o      (accept[1]),
      .pop_o         (pop[1])
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Traffic
  always @(posedge clk) begin
    for (int unsigned index = 0; index < HARNESSES; index++) begin
      if (!s_y_tvalid[index] || s_y_tready[index]) begin
        s_y_tvalid[index] <= !draining && chance(valid_pct);
        s_y_tlast[index]  <= chance(50);
      end
      release_delay[index] <= chance(release_pct);
      if (draining) begin
        m_llr_tready[index] <= 1'b1;
      end else if (stall_left[index] != 0) begin
        stall_left[index]   <= stall_left[index] - 1;
        m_llr_tready[index] <= 1'b0;
      end else if (chance(1)) begin
        stall_left[index]   <= $urandom_range(200, 20);
        m_llr_tready[index] <= 1'b0;
      end else begin
        m_llr_tready[index] <= chance(ready_pct);
      end
    end
  end

  // Check count: every pop is checked for order, payload and origin, every cycle for the ready rule
  always @(posedge clk) begin
    int unsigned evaluated;
    evaluated = 0;
    for (int unsigned index = 0; index < HARNESSES; index++) begin
      if (rst_n) begin
        evaluated += 1 + (pop[index] ? 3 : 0);
        if (accept[index]) begin
          accepted[index]             <= accepted[index] + 1;
          since_reset_accepted[index] <= since_reset_accepted[index] + 1;
        end
        if (pop[index]) begin
          popped[index]             <= popped[index] + 1;
          since_reset_popped[index] <= since_reset_popped[index] + 1;
        end
      end else begin
        since_reset_accepted[index] <= 0;
        since_reset_popped[index]   <= 0;
      end
    end
    checks <= checks + evaluated;
  end

  task automatic pulse_reset();
    @(negedge clk);
    raw_rst_n = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    raw_rst_n = 1'b1;
  endtask

  initial begin
    int unsigned reset_at [$];
    int unsigned failures;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 60;
    if (!$value$plusargs("release_pct=%d", release_pct)) release_pct = 30;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    void'($urandom(seed));

    s_y_tvalid = '0;
    s_y_tlast = '0;
    release_delay = '0;
    m_llr_tready = '0;
    draining = 1'b0;
    checks = 0;
    for (int unsigned index = 0; index < HARNESSES; index++) begin
      stall_left[index] = 0;
      accepted[index] = 0;
      popped[index] = 0;
      since_reset_accepted[index] = 0;
      since_reset_popped[index] = 0;
    end

    // An edge on the raw reset clears the synchronizer whatever its power-up state
    raw_rst_n = 1'b1;
    #1;
    raw_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    raw_rst_n = 1'b1;

    // Traffic with resets at random cycles
    for (int unsigned index = 0; index < resets; index++) begin
      reset_at.push_back($urandom_range(cycles - 1, 1));
    end
    reset_at.sort();
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (reset_at.size() != 0 && reset_at[0] == cycle) begin
        void'(reset_at.pop_front());
        pulse_reset();
      end else begin
        @(negedge clk);
      end
    end

    // Drain, then every vector accepted since the last reset has left
    draining = 1'b1;
    repeat (DRAIN_CYCLES) @(negedge clk);
    failures = u_fixed.failures + u_bounded.failures;
    for (int unsigned index = 0; index < HARNESSES; index++) begin
      if (since_reset_popped[index] != since_reset_accepted[index]) begin
        failures++;
        $error("tb_order_sva: harness %0d: %0d vectors accepted since reset, %0d beats left",
               index, since_reset_accepted[index], since_reset_popped[index]);
      end
      if (popped[index] == 0 || accepted[index] == 0) begin
        failures++;
        $error("tb_order_sva: harness %0d: no traffic (%0d accepted, %0d beats)", index,
               accepted[index], popped[index]);
      end
      $display("tb_order_sva: harness %0d: %0d accepted, %0d beats, %0d resets", index,
               accepted[index], popped[index], resets);
    end
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d failures)", failures);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    #(64'(CLK_HALF) * 2 * (64'(cycles) + DRAIN_CYCLES + 1000) + 1000);
    $error("tb_order_sva: watchdog expired");
    $finish;
  end

endmodule
