// Register file testbench, expected values typed from the interface specification
`timescale 1ns / 1ps

module tb_regs;
  import dh_pkg::*;
  import dh_reg_pkg::dh_events_t;
  import dh_reg_pkg::dh_bank_state_t;

  localparam int unsigned CLK_HALF = 5;

  logic                  clk;
  logic                  raw_rst_n;
  logic                  rst_n;
  logic           [11:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic           [31:0] pwdata;
  logic           [ 3:0] pstrb;
  logic           [ 2:0] pprot;
  logic           [31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  dh_cfg_t               cfg;
  dh_events_t            events;
  logic                  vec_in;
  logic                  vec_out;
  logic                  vec_err;
  logic                  set_commit;
  logic                  tone_drop;
  dh_bank_state_t        bank_state;
  logic                  irq;

  int unsigned           checks;
  int unsigned           errors;

  dh_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  dh_regs u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .cfg_o       (cfg),
      .events_i    (events),
      .vec_in_i    (vec_in),
      .vec_out_i   (vec_out),
      .vec_err_i   (vec_err),
      .set_commit_i(set_commit),
      .tone_drop_i (tone_drop),
      .bank_state_i(bank_state),
      .irq_o       (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Checks
  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%08h, expected 0x%08h", what, got, want);
    end
  endtask

  // Inputs change one time unit after the rising edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    pprot   = 3'b000;
    step();
    penable = 1'b1;
    #1;
    while (pready !== 1'b1) begin
      step();
    end
    rdata = prdata;
    err   = pslverr;
    step();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input logic want_err);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, rdata, err);
    check($sformatf("PSLVERR of write 0x%08h to 0x%03h", data, addr), 32'(err), 32'(want_err));
  endtask

  task automatic read_reg(input logic [11:0] addr, input logic [31:0] want, input logic want_err);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, addr, 32'h0, rdata, err);
    check($sformatf("read of 0x%03h", addr), rdata, want);
    check($sformatf("PSLVERR of read of 0x%03h", addr), 32'(err), 32'(want_err));
  endtask

  // Reset through the synchronizer, released just after a rising edge
  task automatic apply_reset();
    raw_rst_n = 1'b0;
    repeat (3) step();
    raw_rst_n = 1'b1;
    step();
    check("PREADY one edge after release", 32'(pready), 32'h0);
    step();
    check("PREADY two edges after release", 32'(pready), 32'h1);
  endtask

  task automatic idle_inputs();
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;
    events     = '0;
    vec_in     = 1'b0;
    vec_out    = 1'b0;
    vec_err    = 1'b0;
    set_commit = 1'b0;
    tone_drop  = 1'b0;
    bank_state = 4'h1;
  endtask

  // Reset values from the register table
  localparam logic [31:0] BUILD = {8'($clog2(N_TONES)), 8'(N_CAND), 8'(K_MAX), 8'(N_ANT)};

  task automatic check_reset_values();
    read_reg(12'h000, 32'h4448_4D31, 1'b0);
    read_reg(12'h004, 32'h0001_0000, 1'b0);
    read_reg(12'h008, BUILD, 1'b0);
    read_reg(12'h010, 32'h0, 1'b0);
    read_reg(12'h014, 32'(K_MAX), 1'b0);
    read_reg(12'h018, 32'd3277, 1'b0);
    read_reg(12'h01C, 32'd4915, 1'b0);
    read_reg(12'h020, 32'd1872, 1'b0);
    read_reg(12'h024, 32'd31, 1'b0);
    read_reg(12'h030, 32'h0, 1'b0);
    read_reg(12'h034, 32'h0, 1'b0);
    read_reg(12'h038, 32'h1, 1'b0);
    for (int a = 12'h040; a <= 12'h050; a += 4) begin
      read_reg(12'(a), 32'h0, 1'b0);
    end
    check("cfg modulation at reset", 32'(cfg.modulation), 32'h0);
    check("cfg k at reset", 32'(cfg.k), 32'(K_MAX));
    check("cfg t1 at reset", 32'(cfg.t1), 32'd3277);
    check("cfg t2 at reset", 32'(cfg.t2), 32'd4915);
    check("cfg tb at reset", 32'(cfg.tb), 32'd1872);
    check("cfg clip at reset", 32'(cfg.clip), 32'd31);
    check("irq at reset", 32'(irq), 32'h0);
  endtask

  // Address map, read-only and unmapped addresses
  task automatic test_map();
    logic [11:0] unmapped[8] = '{
        12'h00C,
        12'h028,
        12'h02C,
        12'h03C,
        12'h054,
        12'h100,
        12'hFFC,
        12'h011
    };
    logic [11:0] read_only[9] = '{
        12'h000,
        12'h004,
        12'h008,
        12'h038,
        12'h040,
        12'h044,
        12'h048,
        12'h04C,
        12'h050
    };
    check_reset_values();
    foreach (unmapped[i]) begin
      read_reg(unmapped[i], 32'h0, 1'b1);
      write_reg(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    foreach (read_only[i]) begin
      write_reg(read_only[i], 32'h5A5A_5A5A, 1'b1);
    end
    check_reset_values();
    bank_state = 4'hA;
    read_reg(12'h038, 32'hA, 1'b0);
    bank_state = 4'h1;

    // Unused bits read as zero, strobes ignored
    write_reg(12'h018, 32'h1234_ABCD, 1'b0);
    read_reg(12'h018, 32'h0000_ABCD, 1'b0);
    write_reg(12'h01C, 32'hFFFF_0001, 1'b0);
    read_reg(12'h01C, 32'h0000_0001, 1'b0);
    write_reg(12'h020, 32'h0000_FFFF, 1'b0);
    read_reg(12'h020, 32'h0000_FFFF, 1'b0);
    write_reg(12'h034, 32'hFFFF_FFFF, 1'b0);
    read_reg(12'h034, 32'h0000_00FF, 1'b0);
    check("cfg t1", 32'(cfg.t1), 32'h0000_ABCD);
    check("cfg t2", 32'(cfg.t2), 32'h0000_0001);
    check("cfg tb", 32'(cfg.tb), 32'h0000_FFFF);
  endtask

  // Legal and illegal values of MODULATION, K and CLIP
  task automatic test_legal();
    logic [31:0] mod_value;
    logic [31:0] mod_expect;

    // Every stream gets a distinct legal code
    mod_value = '0;
    for (int s = 0; s < N_ANT; s++) begin
      mod_value[4*s+:4] = 4'((s + 1) % 4);
    end
    write_reg(12'h010, mod_value, 1'b0);
    read_reg(12'h010, mod_value, 1'b0);
    for (int s = 0; s < N_ANT; s++) begin
      check($sformatf("cfg modulation of stream %0d", s), 32'(cfg.modulation[s]), 32'((s + 1) % 4));
    end
    mod_expect = mod_value;

    // Codes above 3 in any stream
    for (int s = 0; s < N_ANT; s++) begin
      for (int code = 4; code < 16; code += 5) begin
        logic [31:0] bad;
        bad = mod_value;
        bad[4*s+:4] = 4'(code);
        write_reg(12'h010, bad, 1'b1);
      end
    end

    // Nonzero bits for streams at or above N_ANT
    for (int s = N_ANT; s < 8; s++) begin
      write_reg(12'h010, mod_value | (32'h1 << (4 * s)), 1'b1);
    end
    read_reg(12'h010, mod_expect, 1'b0);
    write_reg(12'h010, 32'h0, 1'b0);
    read_reg(12'h010, 32'h0, 1'b0);

    // K from 1 to K_MAX
    write_reg(12'h014, 32'd0, 1'b1);
    write_reg(12'h014, 32'(K_MAX + 1), 1'b1);
    write_reg(12'h014, 32'd31, 1'b1);
    read_reg(12'h014, 32'(K_MAX), 1'b0);
    write_reg(12'h014, 32'd1, 1'b0);
    read_reg(12'h014, 32'd1, 1'b0);
    check("cfg k", 32'(cfg.k), 32'd1);
    write_reg(12'h014, 32'(K_MAX), 1'b0);
    read_reg(12'h014, 32'(K_MAX), 1'b0);

    // CLIP from 1 to 31
    write_reg(12'h024, 32'd0, 1'b1);
    read_reg(12'h024, 32'd31, 1'b0);
    write_reg(12'h024, 32'd1, 1'b0);
    read_reg(12'h024, 32'd1, 1'b0);
    check("cfg clip", 32'(cfg.clip), 32'd1);
    write_reg(12'h024, 32'd31, 1'b0);
    read_reg(12'h024, 32'd31, 1'b0);

    // A write takes effect at the edge that completes its access phase
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h014;
    pwdata  = 32'd3;
    step();
    penable = 1'b1;
    #1;
    check("K before the completing edge", 32'(cfg.k), 32'(K_MAX));
    step();
    check("K after the completing edge", 32'(cfg.k), 32'd3);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Sticky status, clear collisions and the interrupt
  task automatic test_status();
    dh_events_t ev;

    // Each event sets its own bit
    for (int b = 0; b < 8; b++) begin
      ev     = dh_events_t'(8'h1 << b);
      events = ev;
      step();
      events = '0;
      read_reg(12'h030, 32'h1 << b, 1'b0);
      write_reg(12'h030, 32'hFFFF_FFFF, 1'b0);
      read_reg(12'h030, 32'h0, 1'b0);
    end

    // Clearing some bits leaves the others
    events = dh_events_t'(8'hFF);
    step();
    events = '0;
    write_reg(12'h030, 32'h0000_00A5, 1'b0);
    read_reg(12'h030, 32'h0000_005A, 1'b0);

    // An event meeting a write of one keeps its bit; bit 1 is cleared
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h030;
    pwdata  = 32'h0000_0012;
    step();
    penable = 1'b1;
    events  = dh_events_t'(8'h10);
    step();
    psel    = 1'b0;
    penable = 1'b0;
    events  = '0;
    read_reg(12'h030, 32'h0000_0058, 1'b0);
    write_reg(12'h030, 32'h0000_00FF, 1'b0);
    read_reg(12'h030, 32'h0, 1'b0);

    // An event meeting a write of zero to its bit
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h030;
    pwdata  = 32'h0000_0000;
    step();
    penable = 1'b1;
    events  = dh_events_t'(8'h80);
    step();
    psel    = 1'b0;
    penable = 1'b0;
    events  = '0;
    read_reg(12'h030, 32'h0000_0080, 1'b0);
    write_reg(12'h030, 32'h0000_0080, 1'b0);

    // Interrupt rises the cycle after its enabled bit becomes one
    write_reg(12'h034, 32'h0000_0004, 1'b0);
    events = dh_events_t'(8'h02);
    step();
    events = '0;
    repeat (3) begin
      step();
      check("irq for a disabled bit", 32'(irq), 32'h0);
    end
    events = dh_events_t'(8'h04);
    step();
    events = '0;
    check("irq in the cycle the bit becomes one", 32'(irq), 32'h0);
    step();
    check("irq one cycle later", 32'(irq), 32'h1);
    write_reg(12'h030, 32'h0000_0004, 1'b0);
    step();
    check("irq after clear", 32'(irq), 32'h0);
    read_reg(12'h030, 32'h0000_0002, 1'b0);

    // Enabling a bit already set
    write_reg(12'h034, 32'h0000_0002, 1'b0);
    step();
    check("irq after enable", 32'(irq), 32'h1);
    write_reg(12'h034, 32'h0000_0000, 1'b0);
    step();
    check("irq after disable", 32'(irq), 32'h0);
  endtask

  // Counters against pulse tallies
  task automatic test_counters();
    int unsigned tally[5];
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (tally[i]) tally[i] = 0;
    for (int cycle = 0; cycle < 2000; cycle++) begin
      logic [4:0] pulses;
      pulses     = 5'($urandom());
      vec_in     = pulses[0];
      vec_out    = pulses[1];
      vec_err    = pulses[2];
      set_commit = pulses[3];
      tone_drop  = pulses[4];
      for (int c = 0; c < 5; c++) tally[c] += 32'(pulses[c]);
      step();
    end
    vec_in     = 1'b0;
    vec_out    = 1'b0;
    vec_err    = 1'b0;
    set_commit = 1'b0;
    tone_drop  = 1'b0;
    read_reg(12'h040, tally[0], 1'b0);
    read_reg(12'h044, tally[1], 1'b0);
    read_reg(12'h048, tally[2], 1'b0);
    read_reg(12'h04C, tally[3], 1'b0);
    read_reg(12'h050, tally[4], 1'b0);

    // Pulses in the setup and access cycles: the read sees only the first
    vec_in = 1'b1;
    read_reg(12'h040, tally[0] + 1, 1'b0);
    vec_in = 1'b0;
    read_reg(12'h040, tally[0] + 2, 1'b0);
  endtask

  // Reset in the middle of a write, and accesses around the end of reset
  task automatic test_reset();
    logic [31:0] rdata;
    logic        err;

    write_reg(12'h024, 32'd7, 1'b0);
    write_reg(12'h034, 32'h0000_0001, 1'b0);
    events = dh_events_t'(8'h01);
    vec_in = 1'b1;
    step();
    events = '0;
    vec_in = 1'b0;
    step();
    check("irq before reset", 32'(irq), 32'h1);

    // Reset lands in the access phase of a write; the write is abandoned
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h018;
    pwdata  = 32'd99;
    step();
    penable = 1'b1;
    #1;
    raw_rst_n = 1'b0;
    #1;
    check("PREADY low in reset", 32'(pready), 32'h0);
    check("irq low in reset", 32'(irq), 32'h0);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (3) step();

    // A setup phase during the last reset cycle completes in the first cycle after reset
    raw_rst_n = 1'b1;
    step();
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h024;
    #1;
    check("PREADY in the last reset cycle", 32'(pready), 32'h0);
    step();
    penable = 1'b1;
    #1;
    check("PREADY in the first cycle after reset", 32'(pready), 32'h1);
    check("read of CLIP completing in the first cycle after reset", prdata, 32'd31);
    check("PSLVERR of that read", 32'(pslverr), 32'h0);
    step();
    psel    = 1'b0;
    penable = 1'b0;
    check_reset_values();

    // A write whose setup phase is the first cycle after reset
    raw_rst_n = 1'b0;
    repeat (2) step();
    raw_rst_n = 1'b1;
    step();
    step();
    apb(1'b1, 12'h024, 32'd9, rdata, err);
    check("PSLVERR of the first write after reset", 32'(err), 32'h0);
    read_reg(12'h024, 32'd9, 1'b0);
  endtask

  initial begin
    string test_name;
    checks = 0;
    errors = 0;
    idle_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "map";
    apply_reset();
    case (test_name)
      "map": test_map();
      "legal": test_legal();
      "status": test_status();
      "counters": test_counters();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (2) step();
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    end
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "time-out");
  end

endmodule
