// Top-level testbench of the channel estimator against its reference model
`timescale 1ns / 1ps

module tb_est_top;

  import dh_est_pkg::*;
  import dh_est_reg_pkg::*;
  import dh_est_dpi_pkg::*;
  import est_top_gen_pkg::*;

  localparam int unsigned FFT_USER_W = $bits(dh_est_fft_user_t);
  localparam int unsigned CHAN_USER_W = $bits(dh_est_chan_user_t);
  localparam int unsigned Y_USER_W = $bits(dh_est_y_user_t);
  localparam int MAX_ERRORS = 20;

  // Consumer commit styles
  localparam int COMMIT_PULSE = 0;
  localparam int COMMIT_TIED = 1;
  localparam int COMMIT_NEVER = 2;
  localparam int COMMIT_RANDOM = 3;

  // Ready styles
  localparam int READY_RANDOM = 0;
  localparam int READY_HIGH = 1;
  localparam int READY_BURSTS = 2;
  localparam int READY_PACED = 3;
  localparam int READY_MANUAL = 4;

  // Targets of the interface specification (Latency, Data vectors)
  localparam int CHAN_LATENCY_MAX = 128;
  localparam int Y_LATENCY_MAX = 256;
  localparam int Y_SYMBOL_GAP_MAX = 16;

  // TUSER flags of s_fft
  localparam int FLAG_TRAIN = 1 << 12;
  localparam int FLAG_FIRST = 1 << 13;

  logic clk;
  logic rst_n;

  logic s_fft_tvalid;
  logic s_fft_tready;
  logic [SAMPLES_W-1:0] s_fft_tdata;
  logic [FFT_USER_W-1:0] s_fft_tuser;
  logic s_fft_tlast;
  logic m_chan_tvalid;
  logic m_chan_tready;
  logic [SAMPLES_W-1:0] m_chan_tdata;
  logic [CHAN_USER_W-1:0] m_chan_tuser;
  logic m_chan_tlast;
  logic m_y_tvalid;
  logic m_y_tready;
  logic [SAMPLES_W-1:0] m_y_tdata;
  logic [Y_USER_W-1:0] m_y_tuser;
  logic m_y_tlast;
  logic commit;
  logic [ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [DATA_W-1:0] pwdata;
  logic [DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  dh_est_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_fft_tvalid_i (s_fft_tvalid),
      .s_fft_tready_o (s_fft_tready),
      .s_fft_tdata_i  (s_fft_tdata),
      .s_fft_tuser_i  (s_fft_tuser),
      .s_fft_tlast_i  (s_fft_tlast),
      .m_chan_tvalid_o(m_chan_tvalid),
      .m_chan_tready_i(m_chan_tready),
      .m_chan_tdata_o (m_chan_tdata),
      .m_chan_tuser_o (m_chan_tuser),
      .m_chan_tlast_o (m_chan_tlast),
      .m_y_tvalid_o   (m_y_tvalid),
      .m_y_tready_i   (m_y_tready),
      .m_y_tdata_o    (m_y_tdata),
      .m_y_tuser_o    (m_y_tuser),
      .m_y_tlast_o    (m_y_tlast),
      .commit_i       (commit),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Clock, and the estimator's reset as its synchronizer releases it
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [1:0] sync_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end
  wire in_reset = !sync_q[1];

  always @(negedge rst_n) dh_est_dpi_reset();

  // Bench random numbers, apart from the generator's so that traffic shape and contents vary alone
  int unsigned bench_state = 32'h1234_5678;
  function automatic int rand_below(input int n);
    bench_state ^= bench_state << 13;
    bench_state ^= bench_state >> 17;
    bench_state ^= bench_state << 5;
    return (n <= 1) ? 0 : int'(bench_state % n);
  endfunction

  // Knobs
  string test_name;
  int seed = 1;
  int max_cycles = 4_000_000;
  int fft_gap_pct = 0;
  int fft_symbol_period = 0;
  bit fft_enable = 1'b1;
  int chan_mode = READY_HIGH;
  int chan_pct = 100;
  int y_mode = READY_HIGH;
  int y_pct = 100;
  int commit_mode = COMMIT_PULSE;
  int commit_min = 20;
  int commit_max = 160;
  bit measure = 1'b0;
  bit apb_check_data = 1'b1;
  bit apb_check_err = 1'b1;
  int commit_timeout_reg = 256;

  // Results
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int last_progress = 0;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR: %s (cycle %0d)", text, cycle);
    if (errors >= MAX_ERRORS) begin
      $display("ERROR: %0d errors, stopping", errors);
      $finish;
    end
  endfunction

  function automatic void check(input string name, input longint got, input longint expected);
    checks++;
    if (got != expected) fail($sformatf("%s: got 0x%0h, expected 0x%0h", name, got, expected));
  endfunction

  // s_fft driver with random gaps, or a fixed symbol period
  int symbol_start = 0;
  initial begin
    s_fft_tvalid = 1'b0;
    s_fft_tdata  = '0;
    s_fft_tuser  = '0;
    s_fft_tlast  = 1'b0;
  end

  // A pause request takes effect at the end of the symbol being driven
  bit fft_pause = 1'b0;
  bit fft_manual = 1'b0;
  bit driven_in_symbol = 1'b0;

  always @(posedge clk) begin : fft_driver
    bit [SAMPLES_W-1:0] data;
    int user;
    int last;
    bit gap;
    if (s_fft_tvalid && s_fft_tready) driven_in_symbol = !s_fft_tlast;
    if (!fft_manual && (!s_fft_tvalid || s_fft_tready)) begin
      if (fft_pause && !driven_in_symbol) begin
        fft_enable = 1'b0;
        fft_pause  = 1'b0;
      end
      gap = (fft_gap_pct > 0) && (rand_below(100) < fft_gap_pct);
      if (fft_symbol_period > 0 && (!s_fft_tvalid || s_fft_tlast) && cycle - symbol_start < fft_symbol_period)
        gap = 1'b1;
      if (fft_enable && !gap && est_gen_pending() > 0) begin
        void'(est_gen_next(data, user, last));
        if (fft_symbol_period > 0 && (!s_fft_tvalid || s_fft_tlast)) symbol_start = cycle;
        s_fft_tvalid <= 1'b1;
        s_fft_tdata  <= data;
        s_fft_tuser  <= user[FFT_USER_W-1:0];
        s_fft_tlast  <= last[0];
      end else begin
        s_fft_tvalid <= 1'b0;
      end
    end
  end

  // Output ready: random, held high, bursts of held high, or the detector's pacing
  bit manual_ready = 1'b0;
  int chan_burst = 0;
  int y_burst = 0;
  function automatic bit ready_value(input int mode, input int pct, inout int burst,
                                     input int period, input int beats);
    case (mode)
      READY_HIGH: return 1'b1;
      READY_BURSTS: begin
        if (burst == 0) burst = 200 + rand_below(1500);
        burst--;
        return (burst > 600) ? 1'b1 : (rand_below(100) < pct);
      end
      READY_PACED: return (cycle % period) < beats;
      READY_MANUAL: return manual_ready;
      default: return rand_below(100) < pct;
    endcase
  endfunction

  initial begin
    m_chan_tready = 1'b0;
    m_y_tready = 1'b0;
    commit = 1'b0;
  end

  // The detector's pace: a channel tone every CHAN_II cycles, a vector every 8 (16 for 8 antennas)
  localparam int PACE_CHAN = (N_ANT == 8) ? 128 : 16;
  localparam int PACE_Y = (N_ANT == 8) ? 16 : 8;

  always @(posedge clk) begin
    m_chan_tready <= ready_value(chan_mode, chan_pct, chan_burst, PACE_CHAN, N_ANT);
    m_y_tready <= ready_value(y_mode, y_pct, y_burst, PACE_Y, 1);
  end

  // The consumer's commit
  int commit_countdown = 0;
  always @(posedge clk) begin
    int delay;
    case (commit_mode)
      COMMIT_TIED:   commit <= 1'b1;
      COMMIT_NEVER:  commit <= 1'b0;
      COMMIT_RANDOM: commit <= rand_below(100) < 2;
      default: begin
        commit <= 1'b0;
        if (!in_reset && m_chan_tvalid && m_chan_tready && m_chan_tlast) begin
          delay = commit_min + rand_below(commit_max - commit_min + 1);
          if (delay <= 1) commit <= 1'b1;
          else commit_countdown = delay - 1;
        end else if (commit_countdown > 0) begin
          commit_countdown--;
          if (commit_countdown == 0) commit <= 1'b1;
        end
      end
    endcase
  end

  // Measurements
  int fft_stalls = 0;
  int chan_gaps = 0;
  int y_gaps = 0;
  int chan_latency_max = -1;
  int y_latency_max = -1;
  int y_symbol_gap_max = -1;
  int set_queued_at = -1;
  bit chan_in_set = 1'b0;
  bit y_in_symbol = 1'b0;
  int y_last_beat_at = -1;
  int y_last_packet = -1;
  int y_long_gaps = 0;
  int y_head_symbol = -1;
  int y_head_released_at = -1;
  int y_prev_symbol_queued_at = 0;
  int symbol_queued_at[int];

  // Stream checks against the model, in edge order
  logic fft_in_symbol = 1'b0;
  logic prev_chan_valid = 1'b0;
  logic prev_chan_ready = 1'b0;
  logic [SAMPLES_W+CHAN_USER_W:0] prev_chan_payload;
  logic prev_y_valid = 1'b0;
  logic prev_y_ready = 1'b0;
  logic [SAMPLES_W+Y_USER_W:0] prev_y_payload;
  logic prev_fft_valid = 1'b0;
  logic prev_fft_ready = 1'b0;
  logic [31:0] apb_rdata_q;
  logic apb_err_q;
  int chan_beats = 0;
  int y_beats = 0;
  int fft_beats = 0;
  int ctx_waits = 0;
  int status_races = 0;
  int packet_opened_at[$];
  int set_sent_at[$];

  // Each half is copied to a signed variable first, because Verilator printed $signed of an indexed part
  // select as a wide unsigned value
  function automatic string samples_text(input logic [SAMPLES_W-1:0] s);
    string t = "";
    logic signed [15:0] re;
    logic signed [15:0] im;
    for (int r = 0; r < N_ANT; r++) begin
      re = s[32*r+:16];
      im = s[32*r+16+:16];
      t  = {t, $sformatf(" (%0d,%0d)", re, im)};
    end
    return t;
  endfunction

  task automatic check_chan_beat(input int tlast_allowed);
    bit [SAMPLES_W-1:0] data;
    int user;
    int last;
    int packet;
    if (!tlast_allowed && m_chan_tlast)
      fail("m_chan TLAST accepted before the previous packet's last m_y beat");
    if (!dh_est_dpi_chan_pop(data, user, last, packet)) begin
      fail($sformatf(
           "unexpected m_chan beat tone %0d column %0d", m_chan_tuser[11:0], m_chan_tuser[14:12]));
      return;
    end
    checks++;
    if (m_chan_tdata !== data || m_chan_tuser !== user[CHAN_USER_W-1:0] || m_chan_tlast !== last[0]) begin
      fail($sformatf(
           "m_chan beat %0d of set %0d: got tone %0d col %0d nvar %0d last %0b%s, expected tone %0d col %0d nvar %0d last %0d%s",
           chan_beats,
           packet,
           m_chan_tuser[11:0],
           m_chan_tuser[14:12],
           m_chan_tuser[30:15],
           m_chan_tlast,
           samples_text(
               m_chan_tdata
           ),
           user & 'hFFF,
           (user >> 12) & 7,
           (user >> 15) & 'hFFFF,
           last,
           samples_text(
               data
           )
           ));
    end
    chan_beats++;
    if (m_chan_tlast) set_sent_at.push_back(cycle);
    if (!chan_in_set && set_queued_at >= 0) begin
      if (cycle - set_queued_at > chan_latency_max) chan_latency_max = cycle - set_queued_at;
      set_queued_at = -1;
    end
    chan_in_set = !last[0];
  endtask

  task automatic check_y_beat(input int released);
    bit [SAMPLES_W-1:0] data;
    int user;
    int last;
    int packet;
    int symbol;
    int start;
    int gap;
    if (!released) fail("m_y beat accepted before its packet's set was committed or timed out");
    if (!dh_est_dpi_y_pop(data, user, last, packet, symbol)) begin
      fail($sformatf("unexpected m_y beat tone %0d tag 0x%0h", m_y_tuser[11:0], m_y_tuser[27:12]));
      return;
    end
    checks++;
    if (m_y_tdata !== data || m_y_tuser !== user[Y_USER_W-1:0] || m_y_tlast !== last[0]) begin
      fail($sformatf(
           "m_y beat of symbol %0d (packet %0d): got tone %0d tag 0x%0h last %0b%s, expected tone %0d tag 0x%0h last %0d%s",
           symbol,
           packet,
           m_y_tuser[11:0],
           m_y_tuser[27:12],
           m_y_tlast,
           samples_text(
               m_y_tdata
           ),
           user & 'hFFF,
           (user >> 12) & 'hFFFF,
           last,
           samples_text(
               data
           )
           ));
    end
    y_beats++;
    if (!y_in_symbol) begin
      // First beat of a symbol: latency from its last input beat and release, and the gap after the last
      start = symbol_queued_at.exists(symbol) ? symbol_queued_at[symbol] : cycle;
      if (y_head_symbol == symbol && y_head_released_at > start) start = y_head_released_at;
      if (cycle - start > y_latency_max) y_latency_max = cycle - start;
      if (y_last_beat_at >= 0 && y_last_packet == packet && symbol_queued_at.exists(
              symbol
          ) && symbol_queued_at[symbol] + Y_LATENCY_MAX < y_last_beat_at) begin
        gap = cycle - y_last_beat_at - 1;
        if (gap > y_symbol_gap_max) y_symbol_gap_max = gap;
        if (measure && gap > Y_SYMBOL_GAP_MAX && y_long_gaps++ < 5)
          $display(
              "NOTE m_y idle for %0d cycles before symbol %0d, queued at cycle %0d (cycle %0d)",
              gap,
              symbol,
              symbol_queued_at[symbol],
              cycle
          );
      end
      symbol_queued_at.delete(symbol);
    end
    y_in_symbol = !last[0];
    if (last[0]) begin
      y_last_beat_at = cycle;
      y_last_packet  = packet;
    end
  endtask

  task automatic fft_beat();
    int flags;
    int symbols_before = dh_est_dpi_symbols();
    int chan_before = dh_est_dpi_chan_pending();
    flags = dh_est_dpi_fft_beat(s_fft_tdata, 32'(s_fft_tuser), 32'(s_fft_tlast));
    if (flags & BEAT_CTX_HELD)
      fail("a first-symbol beat was accepted while its context was still held");
    if (flags & BEAT_OPENS) packet_opened_at.push_back(cycle);
    if (dh_est_dpi_symbols() > symbols_before) symbol_queued_at[symbols_before] = cycle;
    if (chan_before == 0 && dh_est_dpi_chan_pending() > 0 && !chan_in_set) set_queued_at = cycle;
    fft_beats++;
    fft_in_symbol = !s_fft_tlast;
  endtask

  task automatic apb_complete();
    int rdata;
    int err;
    err = dh_est_dpi_apb(32'(pwrite), 32'(paddr), pwdata, rdata);
    checks++;
    if (apb_check_err && pslverr !== err[0])
      fail($sformatf(
           "APB %s 0x%03h data 0x%08h: PSLVERR %0b, expected %0d",
           pwrite ? "write" : "read",
           paddr,
           pwdata,
           pslverr,
           err
           ));
    if (!pwrite && apb_check_data && prdata !== rdata)
      fail($sformatf("APB read 0x%03h: got 0x%08h, expected 0x%08h", paddr, prdata, rdata));
    if (pwrite && paddr == REG_STATUS && s_fft_tvalid && s_fft_tready) status_races++;
    apb_rdata_q = prdata;
    apb_err_q   = pslverr;
  endtask

  always @(posedge clk) begin : monitor
    int y_ok;
    int tlast_ok;
    int user;
    int last;
    int packet;
    int symbol;
    cycle++;
    if (in_reset) begin
      // The first edge is left out: from a random start state with the internal reset already low, the
      // flops of the units clear at that edge rather than at the falling edge of rst_ni
      if (cycle > 1 && (s_fft_tready || m_chan_tvalid || m_y_tvalid || pready || irq))
        fail($sformatf(
             "outputs in reset: s_fft_tready %0b m_chan_tvalid %0b m_y_tvalid %0b pready %0b irq %0b",
             s_fft_tready,
             m_chan_tvalid,
             m_y_tvalid,
             pready,
             irq
             ));
      fft_in_symbol = 1'b0;
      chan_in_set   = 1'b0;
      y_in_symbol   = 1'b0;
      y_head_symbol = -1;
      set_queued_at = -1;
      symbol_queued_at.delete();
      packet_opened_at.delete();
      set_sent_at.delete();
      prev_chan_valid = 1'b0;
      prev_y_valid = 1'b0;
      prev_fft_valid = 1'b0;
      last_progress = cycle;
    end else begin
      y_ok = dh_est_dpi_y_released();
      tlast_ok = dh_est_dpi_chan_tlast_allowed();

      // Head of the m_y queue, for the latency measurement
      if (!y_in_symbol && dh_est_dpi_y_peek(user, last, packet, symbol)) begin
        if (symbol != y_head_symbol) begin
          y_head_symbol = symbol;
          y_head_released_at = -1;
        end
        if (y_ok && y_head_released_at < 0) y_head_released_at = cycle;
      end

      // Gaps while ready
      if (m_y_tready && !m_y_tvalid && y_in_symbol) y_gaps++;
      if (m_chan_tready && !m_chan_tvalid && chan_in_set && dh_est_dpi_chan_peek(
              user, last, packet
          ) && !last) begin
        chan_gaps++;
        if (measure && chan_gaps <= 5)
          $display(
              "NOTE m_chan idle while ready before tone %0d column %0d of set %0d (cycle %0d)",
              user & 'hFFF,
              (user >> 12) & 7,
              packet,
              cycle
          );
      end
      if (s_fft_tvalid && !s_fft_tready) begin
        fft_stalls++;
        if (!fft_in_symbol && s_fft_tuser[12] && s_fft_tuser[13] && dh_est_dpi_next_ctx_busy())
          ctx_waits++;
      end

      if (m_y_tvalid && m_y_tready) begin
        check_y_beat(y_ok);
        last_progress = cycle;
      end
      dh_est_dpi_clock(32'(commit));
      if (m_chan_tvalid && m_chan_tready) begin
        check_chan_beat(tlast_ok);
        last_progress = cycle;
      end
      if (s_fft_tvalid && s_fft_tready) begin
        fft_beat();
        last_progress = cycle;
      end else if (fft_in_symbol && !s_fft_tready) begin
        fail("s_fft_tready_o low within a symbol");
      end
      if (psel && penable && pready) apb_complete();

      // AXI4-Stream stability
      if (prev_chan_valid && !prev_chan_ready &&
          (!m_chan_tvalid || prev_chan_payload !== {m_chan_tdata, m_chan_tuser, m_chan_tlast}))
        fail("m_chan beat dropped or changed before it was accepted");
      if (prev_y_valid && !prev_y_ready &&
          (!m_y_tvalid || prev_y_payload !== {m_y_tdata, m_y_tuser, m_y_tlast}))
        fail("m_y beat dropped or changed before it was accepted");
      prev_chan_valid = m_chan_tvalid;
      prev_chan_ready = m_chan_tready;
      prev_chan_payload = {m_chan_tdata, m_chan_tuser, m_chan_tlast};
      prev_y_valid = m_y_tvalid;
      prev_y_ready = m_y_tready;
      prev_y_payload = {m_y_tdata, m_y_tuser, m_y_tlast};

      // Watchdog: traffic pending and nothing moving
      if ((est_gen_pending() > 0 || s_fft_tvalid || dh_est_dpi_y_pending() > 0 ||
           dh_est_dpi_chan_pending() > 0) && cycle - last_progress > 4 * commit_timeout_reg + 50_000) begin
        fail($sformatf(
             "no progress for %0d cycles: %0d m_chan and %0d m_y beats expected, %0d input beats left",
             cycle - last_progress,
             dh_est_dpi_chan_pending(),
             dh_est_dpi_y_pending(),
             est_gen_pending()
             ));
        last_progress = cycle;
      end
    end
    if (cycle >= max_cycles) begin
      fail($sformatf("cycle limit of %0d reached", max_cycles));
      $finish;
    end
  end

  // APB requester
  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  end

  task automatic apb(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready && rst_n);
    psel <= 1'b0;
    penable <= 1'b0;
    #0.2;
    rdata = apb_rdata_q;
    err   = apb_err_q;
    if (!rst_n) begin
      rdata = 'x;
      err   = 1'bx;
    end
  endtask

  task automatic write_reg(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    if (addr == REG_COMMIT_TIMEOUT && !err) commit_timeout_reg = data[15:0];
  endtask

  // A write whose outcome the specification states directly, checked beside the model
  task automatic expect_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                              input bit refused);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    check($sformatf("PSLVERR of write 0x%03h <- 0x%08h", addr, data), err, refused);
    if (addr == REG_COMMIT_TIMEOUT && !err) commit_timeout_reg = data[15:0];
  endtask

  task automatic read_reg(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit compare = 1'b1);
    logic err;
    bit   saved = apb_check_data;
    apb_check_data = compare;
    apb(1'b0, addr, 0, data, err);
    apb_check_data = saved;
  endtask

  task automatic expect_read(input logic [ADDR_W-1:0] addr, input logic [31:0] value,
                             input bit refused = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, 0, rdata, err);
    check($sformatf("read 0x%03h", addr), rdata, value);
    check($sformatf("PSLVERR of read 0x%03h", addr), err, refused);
  endtask

  // Configuration
  task automatic program_tmap();
    write_reg(REG_TMAP_INDEX, 0);
    for (int k = 0; k < N_TONES; k++) write_reg(REG_TMAP_DATA, est_gen_tmap_entry(k));
  endtask

  task automatic configure(input int ctrl, input int taps, input int pilot_signs,
                           input int pilot_cfg, input int loop_gain, input int noise_var);
    write_reg(REG_CTRL, ctrl);
    write_reg(REG_TAPS, taps);
    write_reg(REG_PILOT_SIGNS, pilot_signs);
    write_reg(REG_PILOT_CFG, pilot_cfg);
    write_reg(REG_LOOP_GAIN, loop_gain);
    write_reg(REG_NOISE_VAR, noise_var);
    est_gen_pilot_config(ctrl, pilot_signs, pilot_cfg & 'h7F, (pilot_cfg >> 16) & 'hFF);
  endtask

  function automatic int default_stream_signs();
    return (N_ANT == 2) ? 'h00 : (N_ANT == 4) ? 'h08 : 'h88;
  endfunction

  task automatic default_config();
    configure('h1D, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  endtask

  // A new map needs the estimator idle, so an open packet is closed first
  task automatic close_open_packet();
    drain();
    if (dh_est_dpi_busy()) begin
      write_reg(REG_CMD, 1);
      repeat (50) @(posedge clk);
    end
  endtask

  task automatic setup_map(input int style, input int training, input int noise, input int pilots);
    close_open_packet();
    void'(est_gen_tmap(style, training, noise, pilots));
    program_tmap();
  endtask

  localparam logic [ADDR_W-1:0] EVENT_REGS[9] = '{
      REG_STATUS,
      REG_CNT_SETS,
      REG_CNT_SYMBOLS,
      REG_CNT_DROPPED,
      REG_CNT_BAD_PACKETS,
      REG_CNT_TIMEOUTS,
      REG_CNT_NO_TRAINED,
      REG_CNT_SATURATION,
      REG_CNT_NO_PILOT
  };

  // STATUS and the counters against the model at a drained point, so that a bit raised without its event
  // shows even where a later event of the test would set it
  task automatic check_events();
    logic [31:0] data;
    foreach (EVENT_REGS[i]) read_reg(EVENT_REGS[i], data);
  endtask

  // Waits until every input beat is in and every expected output has left, then lets the commit window and
  // the release of the last context pass
  task automatic drain(input int limit = 2_000_000);
    int start = cycle;
    while (est_gen_pending() > 0 || s_fft_tvalid || dh_est_dpi_y_pending() > 0 || dh_est_dpi_chan_pending() > 0)
    begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("traffic did not drain in %0d cycles", limit));
        return;
      end
    end
    repeat (commit_timeout_reg + 100) @(posedge clk);
    check_events();
  endtask

  // Stops the input at the end of the symbol in progress
  task automatic pause_input();
    fft_pause = 1'b1;
    while (fft_enable) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic wait_input_done();
    while (est_gen_pending() > 0 || s_fft_tvalid) @(posedge clk);
  endtask

  localparam logic [ADDR_W-1:0] STATUS_REGS[14] = '{
      REG_STATUS,
      REG_CNT_SETS,
      REG_CNT_SYMBOLS,
      REG_CNT_DROPPED,
      REG_CNT_BAD_PACKETS,
      REG_CNT_TIMEOUTS,
      REG_CNT_NO_TRAINED,
      REG_CNT_SATURATION,
      REG_CNT_NO_PILOT,
      REG_LAST_NOISE,
      REG_LAST_PHASE,
      REG_LAST_SLOPE,
      REG_TMAP_COUNT,
      REG_TMAP_INDEX
  };

  // STATUS, counters, last values and irq_o against the model, after traffic has drained
  task automatic check_status();
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] enable;
    int rdata;
    void'(dh_est_dpi_apb(0, 32'(REG_STATUS), 0, rdata));
    status = rdata;
    void'(dh_est_dpi_apb(0, 32'(REG_IRQ_ENABLE), 0, rdata));
    enable = rdata;
    foreach (STATUS_REGS[i]) begin
      read_reg(STATUS_REGS[i], data);
      $display("register 0x%03h = 0x%08h", STATUS_REGS[i], data);
    end
    check("irq_o", irq, |(status & enable));
  endtask

  task automatic reset_pulse(input int cycles = 3);
    commit_timeout_reg = 256;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic traffic_knobs(input int gap, input int chan, input int chan_p, input int y,
                               input int y_p);
    fft_gap_pct = gap;
    chan_mode = chan;
    chan_pct = chan_p;
    y_mode = y;
    y_pct = y_p;
  endtask

  function automatic int tag_of(input int n);
    return (16'hA500 + n) & 16'hFFFF;
  endfunction

  // Tests
  `include "est_top_tests.svh"

  // Reset falls before the first clock edge, so that the flops of a random start state are cleared
  // asynchronously, as they would be in silicon
  initial begin
    rst_n = 1'b1;
    dh_est_dpi_reset();
    #0.5;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    bench_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101);
    if (bench_state == 0) bench_state = 1;
    est_gen_seed(seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run_test(test_name);
    if (measure) report_measurements();
    $display("%s: %0d input beats, %0d m_chan beats, %0d m_y beats, %0d checks, %0d cycles",
             test_name, fft_beats, chan_beats, y_beats, checks, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED %s", test_name);
    else $display("ERROR: test %s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
