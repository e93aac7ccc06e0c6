// Vector ingress testbench, with the register file supplying the configuration over APB
`timescale 1ns / 1ps

module tb_vec_ingress;
  import dh_pkg::*;
  import dh_reg_pkg::dh_events_t;
  import dh_reg_pkg::dh_bank_state_t;

  localparam int unsigned CLK_HALF = 5;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [TONE_AW-1:0] tone;
    logic               bank;
    dh_err_e            err;
    dh_iq_t [N_ANT-1:0] y;
    dh_cfg_t            cfg;
    dh_ctx_t            ctx;
  } expect_t;

  logic                     clk;
  logic                     raw_rst_n;
  logic                     rst_n;

  // APB and configuration
  logic       [       11:0] paddr;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic       [       31:0] pwdata;
  logic       [       31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  dh_cfg_t                  cfg;
  logic                     irq;

  // Vector port and neighbours
  logic                     s_valid;
  logic                     s_ready;
  dh_iq_t     [  N_ANT-1:0] s_data;
  dh_y_user_t               s_user;
  logic                     s_last;
  logic                     credit_ok;
  logic       [ SLOT_W-1:0] alloc_slot;
  logic                     alloc;
  logic                     active_bank;
  logic                     active_valid;
  logic                     vec_valid;
  logic       [ SLOT_W-1:0] vec_slot;
  logic       [TONE_AW-1:0] vec_tone;
  logic                     vec_bank;
  dh_err_e                  vec_err;
  dh_iq_t     [  N_ANT-1:0] vec_y;
  dh_cfg_t                  vec_cfg;
  dh_ctx_t                  vec_ctx;
  logic                     vec_in;

  dh_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  dh_regs u_regs (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (4'hF),
      .pprot_i     (3'b000),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .cfg_o       (cfg),
      .events_i    (dh_events_t'('0)),
      .vec_in_i    (vec_in),
      .vec_out_i   (1'b0),
      .vec_err_i   (1'b0),
      .set_commit_i(1'b0),
      .tone_drop_i (1'b0),
      .bank_state_i(dh_bank_state_t'(4'h1)),
      .irq_o       (irq)
  );

  dh_vec_ingress u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_y_tvalid_i  (s_valid),
      .s_y_tready_o  (s_ready),
      .s_y_tdata_i   (s_data),
      .s_y_tuser_i   (s_user),
      .s_y_tlast_i   (s_last),
      .cfg_i         (cfg),
      .credit_ok_i   (credit_ok),
      .alloc_slot_i  (alloc_slot),
      .alloc_o       (alloc),
      .active_bank_i (active_bank),
      .active_valid_i(active_valid),
      .vec_valid_o   (vec_valid),
      .vec_slot_o    (vec_slot),
      .vec_tone_o    (vec_tone),
      .vec_bank_o    (vec_bank),
      .vec_err_o     (vec_err),
      .vec_y_o       (vec_y),
      .vec_cfg_o     (vec_cfg),
      .ctx_o         (vec_ctx),
      .vec_in_o      (vec_in)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Testbench state
  int unsigned checks;
  int unsigned errors;
  int unsigned now;
  int unsigned accepted;
  int          last_accept;
  logic        in_reset;
  logic        expect_valid;
  expect_t     expected;
  dh_cfg_t     shadow;
  dh_cfg_t     shadow_next;
  logic        shadow_update;
  int unsigned credits;
  int unsigned apb_phase;
  int unsigned valid_pct;
  int unsigned credit_pct;
  int unsigned apb_pct;
  int unsigned return_pct;
  logic        bank_random;

  task automatic check(input string what, input logic [255:0] got, input logic [255:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("cycle %0d, %s: got 0x%0h, expected 0x%0h", now, what, got, want);
    end
  endtask

  // Configuration values after reset, from the register table
  function automatic dh_cfg_t reset_cfg();
    dh_cfg_t c;
    c.modulation = '0;
    c.k          = KREG_W'(K_MAX);
    c.t1         = 16'd3277;
    c.t2         = 16'd4915;
    c.tb         = 16'd1872;
    c.clip       = 5'd31;
    return c;
  endfunction

  function automatic dh_y_user_t random_user();
    dh_y_user_t u;
    u.tag = 16'($urandom());
    // Mostly valid tones, some at or above N_TONES
    u.tone = ($urandom_range(0, 9) == 0) ? 12'($urandom_range(N_TONES, 4095)) :
        12'($urandom_range(0, N_TONES - 1));
    return u;
  endfunction

  task automatic new_beat();
    for (int a = 0; a < N_ANT; a++) s_data[a] = $urandom();
    s_user = random_user();
    s_last = 1'($urandom());
  endtask

  // Start an APB write of a random register; the shadow follows only legal values
  task automatic start_write();
    int          pick;
    logic [31:0] value;
    logic        legal;
    pick        = $urandom_range(0, 5);
    legal       = 1'b1;
    shadow_next = shadow;
    case (pick)
      0: begin
        paddr = 12'h010;
        value = '0;
        for (int s = 0; s < N_ANT; s++) value[4*s+:4] = 4'($urandom_range(0, 3));
        if ($urandom_range(0, 7) == 0) begin
          value[3:0] = 4'($urandom_range(4, 15));
          legal = 1'b0;
        end
        for (int s = 0; s < N_ANT; s++) shadow_next.modulation[s] = value[4*s+:2];
      end
      1: begin
        paddr = 12'h014;
        value = 32'($urandom_range(0, K_MAX + 1));
        legal = (value >= 1) && (value <= K_MAX);
        shadow_next.k = value[KREG_W-1:0];
      end
      2: begin
        paddr = 12'h018;
        value = 32'($urandom_range(0, 65535));
        shadow_next.t1 = value[15:0];
      end
      3: begin
        paddr = 12'h01C;
        value = 32'($urandom_range(0, 65535));
        shadow_next.t2 = value[15:0];
      end
      4: begin
        paddr = 12'h020;
        value = 32'($urandom_range(0, 65535));
        shadow_next.tb = value[15:0];
      end
      default: begin
        paddr = 12'h024;
        value = 32'($urandom_range(0, 31));
        legal = (value != 0);
        shadow_next.clip = value[4:0];
      end
    endcase
    if (!legal) shadow_next = shadow;
    pwdata    = value;
    pwrite    = 1'b1;
    psel      = 1'b1;
    penable   = 1'b0;
    apb_phase = 1;
  endtask

  task automatic idle_inputs();
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    s_valid      = 1'b0;
    s_data       = '0;
    s_user       = '0;
    s_last       = 1'b0;
    credit_ok    = 1'b0;
    alloc_slot   = '0;
    active_bank  = 1'b1;
    active_valid = 1'b0;
    apb_phase    = 0;
  endtask

  // One cycle; inputs change one time unit after the rising edge
  task automatic cycle(input logic want_valid, input logic give_credit, input logic want_write);
    logic accept;

    // Outputs of the previous acceptance
    check("vec_valid", 256'(vec_valid), 256'(expect_valid));
    check("vec_in", 256'(vec_in), 256'(expect_valid));
    if (expect_valid && vec_valid) begin
      check("vec_slot", 256'(vec_slot), 256'(expected.slot));
      check("vec_tone", 256'(vec_tone), 256'(expected.tone));
      check("vec_bank", 256'(vec_bank), 256'(expected.bank));
      check("vec_err", 256'(vec_err), 256'(expected.err));
      check("vec_y", 256'(vec_y), 256'(expected.y));
      check("vec_cfg", 256'(vec_cfg), 256'(expected.cfg));
      check("ctx", 256'(vec_ctx), 256'(expected.ctx));
    end
    expect_valid = 1'b0;

    // APB: access phase after setup
    if (apb_phase == 1) begin
      penable   = 1'b1;
      apb_phase = 2;
    end else if (apb_phase == 2) begin
      psel      = 1'b0;
      penable   = 1'b0;
      apb_phase = 0;
    end
    if (apb_phase == 0 && want_write && !in_reset) start_write();

    // Neighbours
    credit_ok = give_credit;
    if (bank_random && $urandom_range(0, 15) == 0) active_bank = ~active_bank;
    if (bank_random && $urandom_range(0, 15) == 0) active_valid = ~active_valid;

    // AXI4-Stream source holds its beat until taken
    if (!s_valid) begin
      if (want_valid) begin
        s_valid = 1'b1;
        new_beat();
      end
    end
    #1;

    // Ready follows credit, pacing and reset
    accept = s_valid && s_ready;
    check("s_y_tready", 256'(s_ready),
          256'(!in_reset && credit_ok && (last_accept < 0 || now - last_accept >= VEC_II)));
    check("alloc", 256'(alloc), 256'(accept));
    if (accept) begin
      expected.slot = alloc_slot;
      expected.tone = s_user.tone[TONE_AW-1:0];
      expected.bank = active_bank;
      expected.err  = !active_valid ? DH_ERR_NO_SET :
                      (32'(s_user.tone) >= N_TONES) ? DH_ERR_TONE : DH_ERR_NONE;
      expected.y = s_data;
      // A write completing at this edge is not seen
      expected.cfg = shadow;
      expected.ctx = '{last: s_last, bank: active_bank, tag: s_user.tag, tone: s_user.tone};
      expect_valid = 1'b1;
      last_accept = int'(now);
      accepted++;
    end

    @(posedge clk);
    #1;
    now++;
    if (accept) begin
      alloc_slot = alloc_slot + 1'b1;
      s_valid    = 1'b0;
      if (want_valid) begin
        s_valid = 1'b1;
        new_beat();
      end
    end
    if (apb_phase == 2 && !in_reset) shadow = shadow_next;
  endtask

  task automatic apply_reset();
    raw_rst_n = 1'b0;
    in_reset  = 1'b1;
    #1;
    check("s_y_tready in reset", 256'(s_ready), 256'h0);
    repeat (3) cycle(1'b1, 1'b1, 1'b0);
    raw_rst_n = 1'b1;
    // The internal reset releases on the second edge
    cycle(1'b1, 1'b1, 1'b0);
    cycle(1'b1, 1'b1, 1'b0);
    in_reset     = 1'b0;
    expect_valid = 1'b0;
    last_accept  = -1;
    shadow       = reset_cfg();
    psel         = 1'b0;
    penable      = 1'b0;
    apb_phase    = 0;
  endtask

  // Held valid and credit: one acceptance every VEC_II cycles
  task automatic test_sustained();
    int unsigned first;
    int unsigned start;
    active_valid = 1'b1;
    active_bank  = 1'b0;
    first        = accepted;
    start        = now;
    for (int i = 0; i < 100 * VEC_II; i++) cycle(1'b1, 1'b1, 1'b0);
    check("acceptances in 100 intervals", 256'(accepted - first), 256'd100);
    check("first acceptance in the first cycle after reset", 256'(start), 256'(now - 100 * VEC_II));
  endtask

  // A fixed number of credits admits exactly that many vectors
  task automatic test_credit();
    active_valid = 1'b1;
    credits      = 3;
    for (int i = 0; i < 200; i++) begin
      cycle(1'b1, credits > 0, 1'b0);
      if (expect_valid) credits--;
    end
    check("vectors accepted on three credits", 256'(accepted), 256'd3);
    for (int i = 0; i < 20; i++) cycle(1'b1, 1'b0, 1'b0);
    credits = 1;
    for (int i = 0; i < 40; i++) begin
      cycle(1'b1, credits > 0, 1'b0);
      if (expect_valid) credits--;
    end
    check("vectors accepted after one more credit", 256'(accepted), 256'd4);
  endtask

  // A register write completing at the acceptance edge is seen by the next vector only
  task automatic test_collision();
    active_valid = 1'b1;
    for (int trial = 0; trial < 50; trial++) begin
      dh_cfg_t old_cfg;
      int unsigned offset;
      // Wait for an acceptance, then place the access phase on the next one or near it
      while (!expect_valid) cycle(1'b1, 1'b1, 1'b0);
      offset = $urandom_range(VEC_II - 3, VEC_II - 1);
      for (int i = 0; i < offset; i++) cycle(1'b1, 1'b1, 1'b0);
      old_cfg = shadow;
      cycle(1'b1, 1'b1, 1'b1);
      cycle(1'b1, 1'b1, 1'b0);
      if (offset == VEC_II - 2) begin
        check("acceptance in the access cycle", 256'(expect_valid), 256'h1);
        check("vector at the write's completing edge uses the old value", 256'(expected.cfg),
              256'(old_cfg));
      end
      cycle(1'b1, 1'b1, 1'b0);
    end
    for (int i = 0; i < 4 * VEC_II; i++) cycle(1'b1, 1'b1, 1'b0);
  endtask

  // Random valid, credit, bank and register traffic
  task automatic run_random(input int unsigned cycles);
    bank_random = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      cycle(($urandom_range(1, 100) <= valid_pct), ($urandom_range(1, 100) <= credit_pct),
            ($urandom_range(1, 100) <= apb_pct));
    end
  endtask

  task automatic test_reset(input int unsigned cycles);
    for (int round = 0; round < 6; round++) begin
      run_random(cycles / 6 + $urandom_range(0, 7));
      apply_reset();
    end
    run_random(cycles / 6);
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    int unsigned cycles;
    checks       = 0;
    errors       = 0;
    now          = 0;
    accepted     = 0;
    last_accept  = -1;
    expect_valid = 1'b0;
    bank_random  = 1'b0;
    shadow       = reset_cfg();
    idle_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 10000;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("credit_pct=%d", credit_pct)) credit_pct = 80;
    apb_pct    = 10;
    return_pct = 0;
    void'($urandom(seed));
    // Power-on reset: a random start state only clears on the first clocks, so checks start after them
    raw_rst_n = 1'b1;
    #1;
    raw_rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    apply_reset();
    case (test_name)
      "sustained": test_sustained();
      "credit": test_credit();
      "collision": test_collision();
      "random": run_random(cycles);
      "reset": test_reset(cycles);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    cycle(1'b0, 1'b0, 1'b0);
    cycle(1'b0, 1'b0, 1'b0);
    if (accepted == 0) begin
      errors++;
      $error("no vector was accepted");
    end
    if (errors == 0 && checks > 0) begin
      $display("%0d vectors accepted", accepted);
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
