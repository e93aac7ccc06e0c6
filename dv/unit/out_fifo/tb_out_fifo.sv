// Output buffer testbench: a scoreboard in acceptance order against the AXI4-Stream beats
`timescale 1ns / 1ps

module tb_out_fifo;
  import dh_pkg::*;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned DEPTH = 32;
  localparam int unsigned MAX_LATENCY = 3;

  typedef struct packed {
    dh_ctx_t               ctx;
    dh_err_e               err;
    logic [LLR_KEEP_W-1:0] keep;
    logic [LLR_DATA_W-1:0] data;
  } vector_t;

  typedef struct {
    int unsigned       due;
    logic [SLOT_W-1:0] slot;
    vector_t           vector;
  } pending_t;

  logic                          clk;
  logic                          raw_rst_n;
  logic                          rst_n;
  logic                          credit_ok;
  logic         [    SLOT_W-1:0] alloc_slot;
  logic                          alloc;
  logic                          ctx_valid;
  logic         [    SLOT_W-1:0] ctx_slot;
  dh_ctx_t                       ctx;
  logic                          llr_valid;
  logic         [    SLOT_W-1:0] llr_slot;
  logic         [LLR_DATA_W-1:0] llr_data;
  logic         [LLR_KEEP_W-1:0] llr_keep;
  dh_err_e                       llr_err;
  logic                          tvalid;
  logic                          tready;
  logic         [LLR_DATA_W-1:0] tdata;
  logic         [LLR_KEEP_W-1:0] tkeep;
  dh_llr_user_t                  tuser;
  logic                          tlast;
  logic                          vec_out;

  dh_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  dh_out_fifo u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .credit_ok_o   (credit_ok),
      .alloc_slot_o  (alloc_slot),
      .alloc_i       (alloc),
      .ctx_valid_i   (ctx_valid),
      .ctx_slot_i    (ctx_slot),
      .ctx_i         (ctx),
      .llr_valid_i   (llr_valid),
      .llr_slot_i    (llr_slot),
      .llr_data_i    (llr_data),
      .llr_keep_i    (llr_keep),
      .llr_err_i     (llr_err),
      .m_llr_tvalid_o(tvalid),
      .m_llr_tready_i(tready),
      .m_llr_tdata_o (tdata),
      .m_llr_tkeep_o (tkeep),
      .m_llr_tuser_o (tuser),
      .m_llr_tlast_o (tlast),
      .vec_out_o     (vec_out)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Scoreboard and traffic state
  int unsigned                                                checks;
  int unsigned                                                errors;
  int unsigned                                                now;
  vector_t                                                    expect_q       [$];
  pending_t                                                   pending        [$];
  logic                                                       ctx_next_valid;
  logic        [                                  SLOT_W-1:0] ctx_next_slot;
  dh_ctx_t                                                    ctx_next;
  logic        [                                  SLOT_W-1:0] last_slot;
  logic                                                       have_last_slot;
  int unsigned                                                outstanding;
  int unsigned                                                allocated;
  int unsigned                                                popped;
  int unsigned                                                vec_out_pulses;
  logic                                                       stall_seen;
  logic        [LLR_DATA_W+LLR_KEEP_W+$bits(dh_llr_user_t):0] stalled_beat;

  // Traffic knobs
  int unsigned                                                ready_pct;
  int unsigned                                                alloc_pct;
  int unsigned                                                ooo;
  int unsigned                                                llr_min;
  int unsigned                                                llr_max;

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("cycle %0d, %s: got 0x%0h, expected 0x%0h", now, what, got, want);
    end
  endtask

  task automatic check_true(input string what, input logic cond);
    checks++;
    if (cond !== 1'b1) begin
      errors++;
      $error("cycle %0d, %s", now, what);
    end
  endtask

  function automatic vector_t random_vector();
    vector_t v;
    for (int w = 0; w < LLR_DATA_W; w += 32) v.data[w+:32] = $urandom();
    for (int w = 0; w < LLR_KEEP_W; w += 32) v.keep[w+:32] = $urandom();
    v.err      = dh_err_e'($urandom_range(0, 3));
    v.ctx.last = 1'($urandom());
    v.ctx.bank = 1'($urandom());
    v.ctx.tag  = 16'($urandom());
    v.ctx.tone = 12'($urandom());
    return v;
  endfunction

  task automatic clear_traffic();
    expect_q.delete();
    pending.delete();
    ctx_next_valid = 1'b0;
    have_last_slot = 1'b0;
    outstanding    = 0;
    stall_seen     = 1'b0;
  endtask

  task automatic idle_inputs();
    alloc     = 1'b0;
    ctx_valid = 1'b0;
    ctx_slot  = '0;
    ctx       = '0;
    llr_valid = 1'b0;
    llr_slot  = '0;
    llr_data  = '0;
    llr_keep  = '0;
    llr_err   = DH_ERR_NONE;
    tready    = 1'b0;
  endtask

  task automatic apply_reset();
    raw_rst_n = 1'b0;
    idle_inputs();
    clear_traffic();
    repeat (3) @(posedge clk);
    #1;
    check("TVALID in reset", 64'(tvalid), 64'h0);
    raw_rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    check("TVALID after reset", 64'(tvalid), 64'h0);
    check("credit after reset", 64'(credit_ok), 64'h1);
  endtask

  // One cycle of traffic; inputs change one time unit after the rising edge
  task automatic cycle(input logic want_alloc, input logic want_ready);
    // Credit follows the entries allocated and not yet sent
    check("credit_ok against the entries in use", 64'(credit_ok), 64'(outstanding < DEPTH));

    // Output handshake and stability
    tready = want_ready;
    if (stall_seen) begin
      check_true("TVALID dropped before TREADY", tvalid);
      check("beat changed before TREADY", {tdata, tkeep, tuser, tlast}, stalled_beat);
    end
    if (tvalid && tready) begin
      if (expect_q.size() == 0) begin
        errors++;
        $error("cycle %0d: beat with nothing expected", now);
      end else begin
        vector_t v;
        v = expect_q.pop_front();
        check("TDATA", tdata[63:0], v.data[63:0]);
        check("TDATA all lanes", 64'(tdata == v.data), 64'h1);
        check("TKEEP", 64'(tkeep), 64'(v.keep));
        check("TUSER", 64'(tuser), 64'({v.err, v.ctx.bank, v.ctx.tag, v.ctx.tone}));
        check("TLAST", 64'(tlast), 64'(v.ctx.last));
      end
      outstanding--;
      popped++;
    end
    stall_seen     = tvalid && !tready;
    stalled_beat   = {tdata, tkeep, tuser, tlast};

    // Context one cycle after acceptance
    ctx_valid      = ctx_next_valid;
    ctx_slot       = ctx_next_slot;
    ctx            = ctx_next;
    ctx_next_valid = 1'b0;

    // Acceptance
    alloc          = want_alloc && credit_ok;
    if (alloc) begin
      pending_t p;
      if (have_last_slot) begin
        check("slot order", 64'(alloc_slot), 64'(SLOT_W'(last_slot + 1'b1)));
      end
      last_slot      = alloc_slot;
      have_last_slot = 1'b1;
      p.vector       = random_vector();
      p.slot         = alloc_slot;
      p.due          = now + ((ooo != 0) ? $urandom_range(llr_min, llr_max) : llr_min);
      expect_q.push_back(p.vector);
      pending.push_back(p);
      ctx_next_valid = 1'b1;
      ctx_next_slot  = alloc_slot;
      ctx_next       = p.vector.ctx;
      outstanding++;
      allocated++;
    end

    // At most one LLR write per cycle, earliest due first or any due one when out of order
    llr_valid = 1'b0;
    begin
      int pick;
      pick = -1;
      foreach (pending[i]) begin
        if (pending[i].due <= now && (pick < 0 || (ooo != 0 && $urandom_range(0, 1) == 1))) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        llr_valid = 1'b1;
        llr_slot  = pending[pick].slot;
        llr_data  = pending[pick].vector.data;
        llr_keep  = pending[pick].vector.keep;
        llr_err   = pending[pick].vector.err;
        pending.delete(pick);
      end
    end

    @(posedge clk);
    #1;
    now++;
    if (vec_out) vec_out_pulses++;
  endtask

  task automatic drain(input int unsigned limit);
    int unsigned spent;
    spent = 0;
    while ((outstanding > 0 || pending.size() > 0) && spent < limit) begin
      cycle(1'b0, ($urandom_range(1, 100) <= ready_pct));
      spent++;
    end
    check("entries left after drain", 64'(outstanding), 64'h0);
    repeat (2) cycle(1'b0, 1'b1);
  endtask

  // LLR write to TVALID with an empty buffer and TREADY high
  task automatic test_latency();
    int unsigned write_cycle;
    int unsigned worst;
    worst   = 0;
    llr_min = 6;
    for (int trial = 0; trial < 8; trial++) begin
      cycle(1'b1, 1'b1);
      while (!llr_valid) cycle(1'b0, 1'b1);
      write_cycle = now - 1;
      cycle(1'b0, 1'b1);
      while (!tvalid && now < write_cycle + 20) cycle(1'b0, 1'b1);
      check_true(
          $sformatf(
          "TVALID within %0d cycles of the LLR write (took %0d)", MAX_LATENCY, now - write_cycle),
          (now - write_cycle) <= MAX_LATENCY);
      if (now - write_cycle > worst) worst = now - write_cycle;
      drain(100);
    end
    $display("measured latency from LLR write to TVALID: %0d cycles", worst);
  endtask

  // Written entries leave one per cycle with TREADY held high
  task automatic test_stream();
    int unsigned first;
    llr_min = 4;
    for (int i = 0; i < 40; i++) cycle(1'b1, 1'b0);
    check("entries held with TREADY low", 64'(outstanding), 64'(DEPTH));
    while (pending.size() > 0) cycle(1'b0, 1'b0);
    repeat (3) cycle(1'b0, 1'b0);
    first = popped;
    for (int i = 0; i < DEPTH; i++) begin
      check_true("TVALID on every cycle of the stream", tvalid);
      cycle(1'b0, 1'b1);
    end
    check("beats in DEPTH consecutive cycles", 64'(popped - first), 64'(DEPTH));

    // Steady state: one acceptance per cycle and one beat per cycle
    for (int i = 0; i < 200; i++) cycle(1'b1, 1'b1);
    drain(200);
  endtask

  // The pool holds exactly DEPTH entries, and a credit returns with each beat
  task automatic test_full();
    llr_min = 5;
    for (int i = 0; i < 100; i++) cycle(1'b1, 1'b0);
    check("entries allocated with TREADY low", 64'(allocated), 64'(DEPTH));
    check("credit with a full pool", 64'(credit_ok), 64'h0);
    cycle(1'b1, 1'b1);
    check("credit after one beat", 64'(credit_ok), 64'h1);
    cycle(1'b1, 1'b0);
    check("credit after its reuse", 64'(credit_ok), 64'h0);
    for (int i = 0; i < 50; i++) cycle(1'b1, 1'b0);
    check("entries allocated in total", 64'(allocated), 64'(DEPTH + 1));
    ready_pct = 100;
    drain(200);
  endtask

  // Random acceptance, LLR delays and backpressure
  task automatic run_random(input int unsigned vectors);
    int unsigned target;
    target = allocated + vectors;
    while (allocated < target) begin
      cycle(($urandom_range(1, 100) <= alloc_pct), ($urandom_range(1, 100) <= ready_pct));
    end
  endtask

  // Reset with entries waiting, in flight and on the port
  task automatic test_reset(input int unsigned vectors);
    for (int round = 0; round < 4; round++) begin
      run_random(vectors / 4);
      check_true("traffic in flight at reset", outstanding > 0);
      apply_reset();
      // First cycle after reset: an acceptance is taken at once
      run_random(vectors / 4);
      drain(20000);
    end
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    int unsigned vectors;
    checks = 0;
    errors = 0;
    now = 0;
    allocated = 0;
    popped = 0;
    vec_out_pulses = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("ooo=%d", ooo)) ooo = 0;
    if (!$value$plusargs("vectors=%d", vectors)) vectors = 1000;
    void'($urandom(seed));
    alloc_pct = 60;
    llr_min   = 4;
    llr_max   = 60;
    // Power-on reset must be an edge, or a random start state survives to the first clock
    raw_rst_n = 1'b1;
    #1;
    apply_reset();
    case (test_name)
      "latency": test_latency();
      "stream": test_stream();
      "full": test_full();
      "random": begin
        run_random(vectors);
        drain(vectors * 200);
      end
      "reset": test_reset(vectors);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    check("vec_out pulses against beats", 64'(vec_out_pulses), 64'(popped));
    check_true("beats were sent", popped > 0);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    end
    $finish;
  end

  initial begin
    #100ms;
    $fatal(1, "time-out");
  end

endmodule
