// End-to-end testbench: the channel estimator feeding the detector, against both reference models chained
`timescale 1ns / 1ps

module tb_est_e2e;

  import dh_est_pkg::SAMPLES_W;
  import dh_est_pkg::N_LTF;
  import dh_est_pkg::dh_est_fft_user_t;
  import dh_est_pkg::dh_est_chan_user_t;
  import dh_est_pkg::dh_est_y_user_t;
  import dh_pkg::N_ANT;
  import dh_pkg::N_TONES;
  import dh_pkg::K_MAX;
  import dh_pkg::VEC_II;
  import dh_pkg::CHAN_II;
  import dh_pkg::LLR_DATA_W;
  import dh_pkg::LLR_KEEP_W;
  import dh_pkg::dh_cfg_t;
  import dh_pkg::dh_llr_user_t;
  import dh_est_dpi_pkg::*;
  import dh_dpi_pkg::*;
  import est_top_gen_pkg::*;
  import est_e2e_gen_pkg::*;

  localparam int unsigned ADDR_W = dh_est_reg_pkg::ADDR_W;
  localparam int unsigned DATA_W = dh_est_reg_pkg::DATA_W;
  localparam int unsigned FFT_USER_W = $bits(dh_est_fft_user_t);
  localparam int unsigned CHAN_USER_W = $bits(dh_est_chan_user_t);
  localparam int unsigned Y_USER_W = $bits(dh_est_y_user_t);
  localparam int unsigned LLR_USER_W = $bits(dh_llr_user_t);
  localparam int MAX_ERRORS = 20;

  // Ready styles of m_llr
  localparam int READY_RANDOM = 0;
  localparam int READY_HIGH = 1;
  localparam int READY_BURSTS = 2;

  // From a set's TLAST beat to its commit: the detector's 160 cycles (320 for 8 antennas) and the commit
  // cycle (the detector's interface specification, Channel sets and banks)
  localparam int COMMIT_BOUND = ((N_ANT > 4) ? 320 : 160) + 1;

  // Tone map entries
  localparam int KIND_DATA = 1;
  localparam int NULL_NOISE_TONE = 'h10;

  // TUSER flags of s_fft
  localparam int FLAG_TRAIN = 1 << 12;
  localparam int FLAG_FIRST = 1 << 13;

  // Detector register reset values
  localparam int DET_K_RESET = K_MAX;
  localparam int DET_GAIN_LOW_RESET = 3277;
  localparam int DET_GAIN_HIGH_RESET = 4915;
  localparam int DET_EDGE_RESET = 1872;
  localparam int DET_CLIP_RESET = 31;

  logic clk;
  logic est_rst_n;
  logic det_rst_n;

  // Estimator input
  logic s_fft_tvalid;
  logic s_fft_tready;
  logic [SAMPLES_W-1:0] s_fft_tdata;
  logic [FFT_USER_W-1:0] s_fft_tuser;
  logic s_fft_tlast;

  // Estimator to detector
  logic chan_tvalid;
  logic chan_tready;
  logic [SAMPLES_W-1:0] chan_tdata;
  logic [CHAN_USER_W-1:0] chan_tuser;
  logic chan_tlast;
  logic y_tvalid;
  logic y_tready;
  logic [SAMPLES_W-1:0] y_tdata;
  logic [Y_USER_W-1:0] y_tuser;
  logic y_tlast;
  logic commit;

  // Detector output
  logic llr_tvalid;
  logic llr_tready;
  logic [LLR_DATA_W-1:0] llr_tdata;
  logic [LLR_KEEP_W-1:0] llr_tkeep;
  logic [LLR_USER_W-1:0] llr_tuser;
  logic llr_tlast;

  // Registers
  logic [ADDR_W-1:0] est_paddr;
  logic est_psel;
  logic est_penable;
  logic est_pwrite;
  logic [DATA_W-1:0] est_pwdata;
  logic [DATA_W-1:0] est_prdata;
  logic est_pready;
  logic est_pslverr;
  logic est_irq;
  logic [ADDR_W-1:0] det_paddr;
  logic det_psel;
  logic det_penable;
  logic det_pwrite;
  logic [DATA_W-1:0] det_pwdata;
  logic [DATA_W-1:0] det_prdata;
  logic det_pready;
  logic det_pslverr;
  logic det_irq;

  dh_est_top u_est (
      .clk_i          (clk),
      .rst_ni         (est_rst_n),
      .s_fft_tvalid_i (s_fft_tvalid),
      .s_fft_tready_o (s_fft_tready),
      .s_fft_tdata_i  (s_fft_tdata),
      .s_fft_tuser_i  (s_fft_tuser),
      .s_fft_tlast_i  (s_fft_tlast),
      .m_chan_tvalid_o(chan_tvalid),
      .m_chan_tready_i(chan_tready),
      .m_chan_tdata_o (chan_tdata),
      .m_chan_tuser_o (chan_tuser),
      .m_chan_tlast_o (chan_tlast),
      .m_y_tvalid_o   (y_tvalid),
      .m_y_tready_i   (y_tready),
      .m_y_tdata_o    (y_tdata),
      .m_y_tuser_o    (y_tuser),
      .m_y_tlast_o    (y_tlast),
      .commit_i       (commit),
      .paddr_i        (est_paddr),
      .psel_i         (est_psel),
      .penable_i      (est_penable),
      .pwrite_i       (est_pwrite),
      .pwdata_i       (est_pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (est_prdata),
      .pready_o       (est_pready),
      .pslverr_o      (est_pslverr),
      .irq_o          (est_irq)
  );

  dh_mimo_top u_det (
      .clk_i          (clk),
      .rst_ni         (det_rst_n),
      .s_y_tvalid_i   (y_tvalid),
      .s_y_tready_o   (y_tready),
      .s_y_tdata_i    (y_tdata),
      .s_y_tuser_i    (y_tuser),
      .s_y_tlast_i    (y_tlast),
      .s_chan_tvalid_i(chan_tvalid),
      .s_chan_tready_o(chan_tready),
      .s_chan_tdata_i (chan_tdata),
      .s_chan_tuser_i (chan_tuser),
      .s_chan_tlast_i (chan_tlast),
      .m_llr_tvalid_o (llr_tvalid),
      .m_llr_tready_i (llr_tready),
      .m_llr_tdata_o  (llr_tdata),
      .m_llr_tkeep_o  (llr_tkeep),
      .m_llr_tuser_o  (llr_tuser),
      .m_llr_tlast_o  (llr_tlast),
      .paddr_i        (det_paddr),
      .psel_i         (det_psel),
      .penable_i      (det_penable),
      .pwrite_i       (det_pwrite),
      .pwdata_i       (det_pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (det_prdata),
      .pready_o       (det_pready),
      .pslverr_o      (det_pslverr),
      .irq_o          (det_irq),
      .chan_commit_o  (commit)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Each block's reset as its synchronizer releases it
  logic [1:0] est_sync_q;
  logic [1:0] det_sync_q;
  always @(posedge clk or negedge est_rst_n) begin
    if (!est_rst_n) est_sync_q <= 2'b00;
    else est_sync_q <= {est_sync_q[0], 1'b1};
  end
  always @(posedge clk or negedge det_rst_n) begin
    if (!det_rst_n) det_sync_q <= 2'b00;
    else det_sync_q <= {det_sync_q[0], 1'b1};
  end
  wire est_in_reset = !est_sync_q[1];
  wire det_in_reset = !det_sync_q[1];

  // Bench random numbers, apart from the generator's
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
  int max_cycles = 3_000_000;
  int fft_gap_pct = 0;
  bit fft_enable = 1'b1;
  int fft_hold_at = -1;  // input beat (from 0) that the driver does not offer while set
  int fft_offered = 0;
  int llr_mode = READY_HIGH;
  int llr_pct = 100;
  int commit_timeout_reg = 256;
  bit hard_check = 1'b0;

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
    if (got != expected)
      fail($sformatf("%s: got %0d (0x%0h), expected %0d (0x%0h)", name, got, got, expected, expected
           ));
  endfunction

  // s_fft driver with random gaps
  initial begin
    s_fft_tvalid = 1'b0;
    s_fft_tdata  = '0;
    s_fft_tuser  = '0;
    s_fft_tlast  = 1'b0;
  end

  always @(posedge clk) begin : fft_driver
    bit [SAMPLES_W-1:0] data;
    int user;
    int last;
    bit gap;
    if (!s_fft_tvalid || s_fft_tready) begin
      gap = (fft_gap_pct > 0) && (rand_below(100) < fft_gap_pct);
      if (fft_enable && fft_offered != fft_hold_at && !gap && est_gen_pending() > 0) begin
        void'(est_gen_next(data, user, last));
        fft_offered++;
        s_fft_tvalid <= 1'b1;
        s_fft_tdata  <= data;
        s_fft_tuser  <= user[FFT_USER_W-1:0];
        s_fft_tlast  <= last[0];
      end else begin
        s_fft_tvalid <= 1'b0;
      end
    end
  end

  // m_llr ready
  int llr_burst = 0;
  always @(posedge clk) begin
    case (llr_mode)
      READY_HIGH: llr_tready <= 1'b1;
      READY_BURSTS: begin
        if (llr_burst == 0) llr_burst = 200 + rand_below(1500);
        llr_burst--;
        llr_tready <= (llr_burst > 600) ? 1'b1 : (rand_below(100) < llr_pct);
      end
      default: llr_tready <= rand_below(100) < llr_pct;
    endcase
  end
  initial llr_tready = 1'b0;

  // Packets as generated, numbered from their tags, because the estimator numbers its sets again after
  // a reset
  localparam int TAG_BASE = 'hE200;
  int packet_modulation[$];
  int packet_vectors[$];

  function automatic int packet_of_tag(input int tag);
    int packet = tag - TAG_BASE;
    return (packet >= 0 && packet < packet_modulation.size()) ? packet : -1;
  endfunction

  // Generated packet of the estimator's set number
  function automatic int packet_of_set(input int set);
    int ctx;
    int tag;
    int n_pilots;
    int kbar;
    int q_zero;
    int inv_q;
    int q_bits;
    int nvar;
    longint noise_sum;
    int noise_count;
    if (set < 0 || !dh_est_dpi_packet_info(
            set, ctx, tag, n_pilots, kbar, q_zero, inv_q, q_bits, nvar, noise_sum, noise_count
        ))
      return -1;
    return packet_of_tag(tag);
  endfunction

  // Detector modulation code of a generator modulation
  function automatic int detector_code(input int modulation);
    case (modulation)
      MOD_16QAM: return 1;
      MOD_64QAM: return 2;
      MOD_256QAM: return 3;
      default: return 0;
    endcase
  endfunction

  // MODULATION value with every stream at one modulation
  function automatic logic [31:0] modulation_value(input int modulation);
    logic [31:0] value = '0;
    for (int s = 0; s < N_ANT; s++) value[4*s+:4] = 4'(detector_code(modulation));
    return value;
  endfunction

  // Detector register model, for the configuration snapshot of each vector
  logic [31:0] det_modulation;
  int det_k;
  int det_t1;
  int det_t2;
  int det_tb;
  int det_clip;
  int det_status;

  function automatic bit [$bits(dh_cfg_t)-1:0] det_cfg_bits();
    dh_cfg_t cfg;
    for (int s = 0; s < N_ANT; s++) cfg.modulation[s] = det_modulation[4*s+:2];
    cfg.k = det_k[4:0];
    cfg.t1 = det_t1[15:0];
    cfg.t2 = det_t2[15:0];
    cfg.tb = det_tb[15:0];
    cfg.clip = det_clip[4:0];
    return cfg;
  endfunction

  // Vectors accepted by the detector and not yet out
  typedef struct {
    int tone;
    int tag;
    bit last;
    bit bank;
    bit set_valid;
    int packet;
    int index;  // data vector number since the generator's record was cleared
  } vector_t;
  vector_t inflight[$];
  int modulation_requests[$];

  // Bank and set state of the detector, from chan_commit_o
  bit det_set_pending;
  int det_tlast_cycle;
  int det_pending_packet;
  bit det_active_bank;
  bit det_set_valid;
  int det_active_packet;
  int det_commits;
  int det_vec_out;
  int packet_bank[int];
  int packet_own_set[int];  // vectors of a packet accepted while its own set was active
  int packet_accepted[int];
  int packet_no_set[int];  // beats of a packet that left with error code 1
  int commit_latency_max = 0;
  int lost_in_reset = 0;
  int set_tlast_seen = 0;  // m_chan TLAST beats accepted, for the tests' timing
  int last_tlast_packet = -1;
  int vectors_accepted = 0;

  // Hard decisions against the levels sent
  int hard_bits = 0;
  int hard_bit_errors = 0;

  task automatic det_reset_state();
    det_modulation = '0;
    det_k = DET_K_RESET;
    det_t1 = DET_GAIN_LOW_RESET;
    det_t2 = DET_GAIN_HIGH_RESET;
    det_tb = DET_EDGE_RESET;
    det_clip = DET_CLIP_RESET;
    det_status = 0;
    det_set_pending = 1'b0;
    det_active_bank = 1'b1;
    det_set_valid = 1'b0;
    det_active_packet = -1;
    det_commits = 0;
    det_vec_out = 0;
    lost_in_reset += inflight.size();
    inflight.delete();
    dh_dpi_reset();
  endtask

  always @(negedge det_rst_n) det_reset_state();
  always @(negedge est_rst_n) dh_est_dpi_reset();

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

  // m_chan beat against the estimator's model; the model's beat goes on to the detector's model
  task automatic chan_beat(input int tlast_allowed);
    bit [SAMPLES_W-1:0] data;
    int user;
    int last;
    int packet;
    if (!tlast_allowed && chan_tlast)
      fail("m_chan TLAST accepted before the previous packet's last m_y beat");
    checks++;
    if (det_set_pending)
      fail("channel beat accepted by the detector between a TLAST beat and its commit");
    if (!dh_est_dpi_chan_pop(data, user, last, packet)) begin
      fail($sformatf(
           "unexpected m_chan beat tone %0d column %0d", chan_tuser[11:0], chan_tuser[14:12]));
      data   = chan_tdata;
      user   = 32'(chan_tuser);
      last   = 32'(chan_tlast);
      packet = -1;
    end else begin
      packet = packet_of_set(packet);
      if (chan_tdata !== data || chan_tuser !== user[CHAN_USER_W-1:0] || chan_tlast !== last[0]) begin
        fail($sformatf(
             "m_chan beat of set %0d: got tone %0d col %0d nvar %0d last %0b%s, expected tone %0d col %0d nvar %0d last %0d%s",
             packet,
             chan_tuser[11:0],
             chan_tuser[14:12],
             chan_tuser[30:15],
             chan_tlast,
             samples_text(
                 chan_tdata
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
    end
    dh_dpi_chan_beat(data, user, last);
    if (last[0]) begin
      det_set_pending = 1'b1;
      det_tlast_cycle = cycle;
      det_pending_packet = packet;
      set_tlast_seen++;
      last_tlast_packet = packet;
      modulation_requests.push_back(packet);
    end
  endtask

  // m_y beat against the estimator's model; the model's beat goes on to the detector's model
  task automatic y_beat(input int released);
    bit [SAMPLES_W-1:0] data;
    int user;
    int last;
    int packet;
    int symbol;
    vector_t vector;
    checks++;
    if (!released) fail("m_y beat accepted before its packet's set was committed or timed out");
    if (!dh_est_dpi_y_pop(data, user, last, packet, symbol)) begin
      fail($sformatf("unexpected m_y beat tone %0d tag 0x%0h", y_tuser[11:0], y_tuser[27:12]));
      data   = y_tdata;
      user   = 32'(y_tuser);
      last   = 32'(y_tlast);
      packet = -1;
    end else begin
      packet = packet_of_tag((user >> 12) & 'hFFFF);
      if (y_tdata !== data || y_tuser !== user[Y_USER_W-1:0] || y_tlast !== last[0]) begin
        fail($sformatf(
             "m_y beat of symbol %0d (packet %0d): got tone %0d tag 0x%0h last %0b%s, expected tone %0d tag 0x%0h last %0d%s",
             symbol,
             packet,
             y_tuser[11:0],
             y_tuser[27:12],
             y_tlast,
             samples_text(
                 y_tdata
             ),
             user & 'hFFF,
             (user >> 12) & 'hFFFF,
             last,
             samples_text(
                 data
             )
             ));
      end
    end

    // A vector is detected with its own packet's set: that set is the active one at acceptance
    if (!packet_accepted.exists(packet)) begin
      packet_accepted[packet] = 0;
      packet_own_set[packet]  = 0;
      packet_no_set[packet]   = 0;
    end
    if (packet_accepted[packet] == 0 && packet >= 0 && packet < packet_modulation.size() && det_set_valid)
      check($sformatf("detector MODULATION at the first vector of packet %0d", packet),
            det_modulation, modulation_value(packet_modulation[packet]));
    packet_accepted[packet]++;
    if (det_set_valid) begin
      checks++;
      if (det_active_packet != packet)
        fail($sformatf(
             "vector %0d of packet %0d accepted while the detector's active set is packet %0d's",
             packet_accepted[packet] - 1,
             packet,
             det_active_packet
             ));
      else packet_own_set[packet]++;
    end

    dh_dpi_vector(data, user, last, det_cfg_bits());
    vector.tone = user & 'hFFF;
    vector.tag = (user >> 12) & 'hFFFF;
    vector.last = last[0];
    vector.bank = det_active_bank;
    vector.set_valid = det_set_valid;
    vector.packet = packet;
    vector.index = vectors_accepted;
    inflight.push_back(vector);
    vectors_accepted++;
  endtask

  // m_llr beat against the detector's model and the bench's record of the vector
  task automatic llr_beat();
    bit [LLR_DATA_W-1:0] data;
    bit [LLR_KEEP_W-1:0] keep;
    int user;
    int last;
    vector_t vector;
    logic [1:0] code = llr_tuser[30:29];
    det_vec_out++;
    if (inflight.size() == 0) begin
      fail("m_llr beat with no vector outstanding");
      return;
    end
    vector = inflight.pop_front();
    checks++;
    if (dh_dpi_expect(data, keep, user, last) == 0) begin
      fail("m_llr beat but the detector's model expects none");
    end else if (llr_tdata !== data || llr_tkeep !== keep || llr_tuser !== user[LLR_USER_W-1:0] ||
                 llr_tlast !== last[0]) begin
      fail($sformatf(
           "m_llr beat of packet %0d tone %0d: got tuser 0x%08h tlast %0b keep 0x%h data 0x%h, expected tuser 0x%08h tlast %0d keep 0x%h data 0x%h",
           vector.packet,
           vector.tone,
           llr_tuser,
           llr_tlast,
           llr_tkeep,
           llr_tdata,
           user,
           last,
           keep,
           data
           ));
    end
    checks++;
    if (llr_tuser[11:0] !== 12'(vector.tone) || llr_tuser[27:12] !== 16'(vector.tag) ||
        llr_tlast !== vector.last)
      fail($sformatf(
           "m_llr order: tone %0d tag 0x%0h, next vector accepted was tone %0d tag 0x%0h",
           llr_tuser[11:0],
           llr_tuser[27:12],
           vector.tone,
           vector.tag
           ));
    check($sformatf("bank bit of packet %0d tone %0d", vector.packet, vector.tone), llr_tuser[28],
          vector.bank);
    check($sformatf("error code of packet %0d tone %0d", vector.packet, vector.tone), code,
          vector.set_valid ? 0 : 1);
    if (code == 2'd1 && packet_no_set.exists(vector.packet)) packet_no_set[vector.packet]++;

    // Hard decisions: lane 8s+b of a stream with m bits an axis is bit b, I bits first, Gray labels
    if (hard_check && code == 2'd0 && vector.index < e2e_gen_recorded()) begin
      for (int s = 0; s < N_ANT; s++) begin
        for (int axis = 0; axis < 2; axis++) begin
          int side = e2e_gen_side(vector.index, s, axis);
          int level = e2e_gen_level(vector.index, s, axis);
          int bits = $clog2(side);
          int label = level ^ (level >> 1);
          for (int b = 0; b < bits; b++) begin
            bit sent = (label >> (bits - 1 - b)) & 1;
            hard_bits++;
            if (llr_tdata[8*(8*s+axis*bits+b)+7] != sent) hard_bit_errors++;
          end
        end
      end
    end
  endtask

  logic [31:0] est_rdata_q;
  logic est_err_q;
  logic [31:0] det_rdata_q;
  logic det_err_q;

  task automatic est_apb_complete();
    int rdata;
    int err;
    est_rdata_q = est_prdata;
    est_err_q = est_pslverr;
    err = dh_est_dpi_apb(32'(est_pwrite), 32'(est_paddr), est_pwdata, rdata);
    checks++;
    if (est_pslverr !== err[0])
      fail($sformatf(
           "estimator APB %s 0x%03h data 0x%08h: PSLVERR %0b, expected %0d",
           est_pwrite ? "write" : "read",
           est_paddr,
           est_pwdata,
           est_pslverr,
           err
           ));
    if (!est_pwrite && est_prdata !== rdata)
      fail($sformatf(
           "estimator APB read 0x%03h: got 0x%08h, expected 0x%08h", est_paddr, est_prdata, rdata));
  endtask

  // Only legal writes of the registers that the bench programs reach the detector
  task automatic det_apb_complete();
    det_rdata_q = det_prdata;
    det_err_q   = det_pslverr;
    if (!det_pwrite) return;
    checks++;
    if (det_pslverr !== 1'b0)
      fail($sformatf("detector APB write 0x%03h data 0x%08h refused", det_paddr, det_pwdata));
    case (det_paddr)
      dh_reg_pkg::REG_MODULATION: det_modulation = det_pwdata;
      dh_reg_pkg::REG_K: det_k = det_pwdata[4:0];
      dh_reg_pkg::REG_CLIP: det_clip = det_pwdata[4:0];
      dh_reg_pkg::REG_STATUS: begin
        det_status |= dh_dpi_status_events();
        det_status &= ~det_pwdata[7:0];
      end
      default: ;
    endcase
  endtask

  // Port stability
  logic prev_chan_hold = 1'b0;
  logic [SAMPLES_W+CHAN_USER_W:0] prev_chan_payload;
  logic prev_y_hold = 1'b0;
  logic [SAMPLES_W+Y_USER_W:0] prev_y_payload;
  logic prev_llr_hold = 1'b0;
  logic [LLR_DATA_W+LLR_KEEP_W+LLR_USER_W:0] prev_llr_payload;
  logic fft_in_symbol = 1'b0;
  int fft_beats = 0;
  int chan_beats = 0;
  int y_beats = 0;
  int llr_beats = 0;
  int ctx_waits = 0;
  int fft_stalls = 0;

  // Port events of one rising edge, in the order that each model takes them
  always @(posedge clk) begin : monitor
    int y_ok;
    int tlast_ok;
    int flags;
    int latency;
    cycle++;

    // The detector's commit comes first: a vector accepted in the commit cycle uses the new set
    if (!det_in_reset && commit) begin
      latency = cycle - det_tlast_cycle;
      checks++;
      if (!det_set_pending) begin
        fail("chan_commit_o without a set ended by TLAST");
      end else begin
        if (latency > commit_latency_max) commit_latency_max = latency;
        if (latency > COMMIT_BOUND)
          fail($sformatf("commit %0d cycles after TLAST, bound %0d", latency, COMMIT_BOUND));
        dh_dpi_commit();
        det_active_bank = !det_active_bank;
        det_set_valid = 1'b1;
        det_active_packet = det_pending_packet;
        packet_bank[det_pending_packet] = det_active_bank;
        det_commits++;
      end
      det_set_pending = 1'b0;
    end

    if (!est_in_reset) begin
      y_ok = dh_est_dpi_y_released();
      tlast_ok = dh_est_dpi_chan_tlast_allowed();
      if (y_tvalid && y_tready) begin
        y_beat(y_ok);
        y_beats++;
        last_progress = cycle;
      end
      dh_est_dpi_clock(32'(commit && !det_in_reset));
      if (chan_tvalid && chan_tready) begin
        chan_beat(tlast_ok);
        chan_beats++;
        last_progress = cycle;
      end
      if (s_fft_tvalid && !s_fft_tready) begin
        fft_stalls++;
        if (!fft_in_symbol && s_fft_tuser[12] && s_fft_tuser[13] && dh_est_dpi_next_ctx_busy())
          ctx_waits++;
      end
      if (s_fft_tvalid && s_fft_tready) begin
        flags = dh_est_dpi_fft_beat(s_fft_tdata, 32'(s_fft_tuser), 32'(s_fft_tlast));
        if (flags & BEAT_CTX_HELD)
          fail("a first-symbol beat was accepted while its context was still held");
        fft_in_symbol = !s_fft_tlast;
        fft_beats++;
        last_progress = cycle;
      end else if (fft_in_symbol && !s_fft_tready) begin
        fail("s_fft_tready_o low within a symbol");
      end
      if (est_psel && est_penable && est_pready) est_apb_complete();
    end else begin
      fft_in_symbol = 1'b0;
      if (cycle > 1 && (s_fft_tready || chan_tvalid || y_tvalid || est_pready))
        fail("estimator outputs active in reset");
    end

    if (!det_in_reset) begin
      if (det_psel && det_penable && det_pready) det_apb_complete();
      if (llr_tvalid && llr_tready) begin
        llr_beat();
        llr_beats++;
        last_progress = cycle;
      end
    end else if (cycle > 1 && (y_tready || chan_tready || llr_tvalid || commit || det_pready)) begin
      fail("detector outputs active in reset");
    end

    // AXI4-Stream stability of the three streams between the blocks and out
    if (prev_chan_hold && (!chan_tvalid || prev_chan_payload !== {chan_tdata, chan_tuser, chan_tlast}))
      fail("m_chan beat dropped or changed before it was accepted");
    if (prev_y_hold && (!y_tvalid || prev_y_payload !== {y_tdata, y_tuser, y_tlast}))
      fail("m_y beat dropped or changed before it was accepted");
    if (prev_llr_hold && !det_in_reset &&
        (!llr_tvalid || prev_llr_payload !== {llr_tdata, llr_tkeep, llr_tuser, llr_tlast}))
      fail("m_llr beat dropped or changed before it was accepted");
    // A reset of the detector alone leaves the estimator's beats waiting, so they stay checked through it
    prev_chan_hold = !est_in_reset && chan_tvalid && !(chan_tready && !det_in_reset);
    prev_chan_payload = {chan_tdata, chan_tuser, chan_tlast};
    prev_y_hold = !est_in_reset && y_tvalid && !(y_tready && !det_in_reset);
    prev_y_payload = {y_tdata, y_tuser, y_tlast};
    prev_llr_hold = !det_in_reset && llr_tvalid && !llr_tready;
    prev_llr_payload = {llr_tdata, llr_tkeep, llr_tuser, llr_tlast};

    // Watchdog: traffic pending and nothing moving
    if ((est_gen_pending() > 0 || s_fft_tvalid || dh_est_dpi_y_pending() > 0 || dh_est_dpi_chan_pending() > 0 ||
         inflight.size() > 0) && cycle - last_progress > 4 * commit_timeout_reg + 20_000) begin
      fail($sformatf(
           "no progress for %0d cycles: %0d m_chan and %0d m_y beats expected, %0d vectors in the detector, %0d input beats left",
           cycle - last_progress,
           dh_est_dpi_chan_pending(),
           dh_est_dpi_y_pending(),
           inflight.size(),
           est_gen_pending()
           ));
      last_progress = cycle;
    end
    if (cycle >= max_cycles) begin
      fail($sformatf("cycle limit of %0d reached", max_cycles));
      $finish;
    end
  end

  // APB requesters
  initial begin
    est_psel = 1'b0;
    est_penable = 1'b0;
    est_pwrite = 1'b0;
    est_paddr = '0;
    est_pwdata = '0;
    det_psel = 1'b0;
    det_penable = 1'b0;
    det_pwrite = 1'b0;
    det_paddr = '0;
    det_pwdata = '0;
  end

  task automatic est_apb(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err);
    est_psel <= 1'b1;
    est_penable <= 1'b0;
    est_pwrite <= write;
    est_paddr <= addr;
    est_pwdata <= wdata;
    @(posedge clk);
    est_penable <= 1'b1;
    do @(posedge clk); while (!est_pready && est_rst_n);
    est_psel <= 1'b0;
    est_penable <= 1'b0;
    #0.2;
    rdata = est_rdata_q;
    err   = est_err_q;
  endtask

  // The detector's bus is shared by the test and the modulation updates, so one transfer at a time
  bit det_bus_busy = 1'b0;
  task automatic det_apb(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err);
    while (det_bus_busy) @(posedge clk);
    det_bus_busy = 1'b1;
    det_psel <= 1'b1;
    det_penable <= 1'b0;
    det_pwrite <= write;
    det_paddr <= addr;
    det_pwdata <= wdata;
    @(posedge clk);
    det_penable <= 1'b1;
    do @(posedge clk); while (!det_pready && det_rst_n);
    det_psel <= 1'b0;
    det_penable <= 1'b0;
    #0.2;
    rdata = det_rdata_q;
    err = det_err_q;
    det_bus_busy = 1'b0;
  endtask

  task automatic est_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    est_apb(1'b1, addr, data, rdata, err);
    if (addr == dh_est_reg_pkg::REG_COMMIT_TIMEOUT && !err) commit_timeout_reg = data[15:0];
  endtask

  task automatic est_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic err;
    est_apb(1'b0, addr, 0, data, err);
  endtask

  task automatic det_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    det_apb(1'b1, addr, data, rdata, err);
  endtask

  task automatic det_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic err;
    det_apb(1'b0, addr, 0, data, err);
    checks++;
    if (err !== 1'b0) fail($sformatf("detector APB read 0x%03h refused", addr));
  endtask

  // The detector's modulation follows the packets: it is written when a packet's set TLAST is accepted,
  // which is before the packet's first vector, because the estimator holds that vector for the commit

  initial begin : modulation_writer
    int packet;
    logic [31:0] value;
    forever begin
      @(posedge clk);
      while (modulation_requests.size() > 0) begin
        packet = modulation_requests.pop_front();
        if (packet >= 0 && packet < packet_modulation.size()) begin
          value = modulation_value(packet_modulation[packet]);
          if (value != det_modulation) det_write(dh_reg_pkg::REG_MODULATION, value);
        end
      end
    end
  end

  // Configuration
  task automatic est_configure(input int ctrl, input int taps, input int pilot_signs,
                               input int pilot_cfg, input int loop_gain, input int noise_var);
    est_write(dh_est_reg_pkg::REG_CTRL, ctrl);
    est_write(dh_est_reg_pkg::REG_TAPS, taps);
    est_write(dh_est_reg_pkg::REG_PILOT_SIGNS, pilot_signs);
    est_write(dh_est_reg_pkg::REG_PILOT_CFG, pilot_cfg);
    est_write(dh_est_reg_pkg::REG_LOOP_GAIN, loop_gain);
    est_write(dh_est_reg_pkg::REG_NOISE_VAR, noise_var);
    est_gen_pilot_config(ctrl, pilot_signs, pilot_cfg & 'h7F, (pilot_cfg >> 16) & 'hFF);
  endtask

  function automatic int default_stream_signs();
    return (N_ANT == 2) ? 'h00 : (N_ANT == 4) ? 'h08 : 'h88;
  endfunction

  task automatic est_default_config(input int ctrl = 'h1D);
    est_configure(ctrl, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  endtask

  // The standard map, or with keep_every above 1 only every so many of its data tones and the last one kept
  // (the others become null noise tones), so that a long packet costs fewer detector cycles a symbol
  int data_tones = 0;
  task automatic setup_map(input int keep_every = 1);
    int ordinal = 0;
    int last_data = -1;
    void'(est_gen_tmap(MAP_STANDARD, TRAIN_ALL, 1, -1));
    data_tones = est_gen_data_tones();
    if (keep_every > 1) begin
      for (int k = 0; k < N_TONES; k++) if ((est_gen_tmap_entry(k) & 3) == KIND_DATA) last_data = k;
      data_tones = 0;
      for (int k = 0; k < N_TONES; k++) begin
        if ((est_gen_tmap_entry(k) & 3) == KIND_DATA) begin
          if (ordinal % keep_every == 0 || k == last_data) data_tones++;
          else void'(est_gen_set_tmap_entry(k, NULL_NOISE_TONE));
          ordinal++;
        end
      end
    end
    program_map();
  endtask

  task automatic program_map();
    est_write(dh_est_reg_pkg::REG_TMAP_INDEX, 0);
    for (int k = 0; k < N_TONES; k++)
      est_write(dh_est_reg_pkg::REG_TMAP_DATA, est_gen_tmap_entry(k));
  endtask

  // One packet of the current map; its modulation is written to the detector before its vectors
  int next_tag = 0;
  task automatic packet(input int n_data, input int modulation, input int channel = CHAN_TAPS,
                        input real snr_db = 30.0, input real phase_step = 0.0,
                        input real slope_step = 0.0, input real walk = 0.0);
    e2e_gen_packet((TAG_BASE + next_tag) & 16'hFFFF, n_data, modulation, channel, snr_db, 0.5,
                   phase_step, slope_step, walk, 32'(hard_check));
    packet_modulation.push_back(modulation);
    packet_vectors.push_back(n_data * data_tones);
    next_tag++;
  endtask

  // Waits until every input beat is in and every expected beat has left, then lets the commit window pass
  task automatic drain(input int limit = 2_500_000);
    int start = cycle;
    while (est_gen_pending() > 0 || s_fft_tvalid || dh_est_dpi_y_pending() > 0 || dh_est_dpi_chan_pending() > 0 ||
           inflight.size() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("traffic did not drain in %0d cycles", limit));
        return;
      end
    end
    repeat (commit_timeout_reg + 100) @(posedge clk);
  endtask

  // The estimator's STATUS, counters and last values, each compared with its model by the read itself
  localparam logic [ADDR_W-1:0] EST_STATUS_REGS[12] = '{
      dh_est_reg_pkg::REG_STATUS,
      dh_est_reg_pkg::REG_CNT_SETS,
      dh_est_reg_pkg::REG_CNT_SYMBOLS,
      dh_est_reg_pkg::REG_CNT_DROPPED,
      dh_est_reg_pkg::REG_CNT_BAD_PACKETS,
      dh_est_reg_pkg::REG_CNT_TIMEOUTS,
      dh_est_reg_pkg::REG_CNT_NO_TRAINED,
      dh_est_reg_pkg::REG_CNT_SATURATION,
      dh_est_reg_pkg::REG_CNT_NO_PILOT,
      dh_est_reg_pkg::REG_LAST_NOISE,
      dh_est_reg_pkg::REG_LAST_PHASE,
      dh_est_reg_pkg::REG_LAST_SLOPE
  };

  task automatic check_status();
    logic [31:0] data;
    int expected;
    bit [LLR_DATA_W-1:0] llr_data;
    bit [LLR_KEEP_W-1:0] llr_keep;
    int user;
    int last;
    foreach (EST_STATUS_REGS[i]) begin
      est_read(EST_STATUS_REGS[i], data);
      $display("estimator register 0x%03h = 0x%08h", EST_STATUS_REGS[i], data);
    end

    // The detector's counters against its model
    det_read(dh_reg_pkg::REG_VEC_IN, data);
    check("detector VEC_IN", data, dh_dpi_counter(0));
    det_read(dh_reg_pkg::REG_VEC_ERR, data);
    check("detector VEC_ERR", data, dh_dpi_counter(1));
    det_read(dh_reg_pkg::REG_SETS, data);
    check("detector SETS", data, dh_dpi_counter(2));
    det_read(dh_reg_pkg::REG_TONES_DROPPED, data);
    check("detector TONES_DROPPED", data, dh_dpi_counter(3));
    det_read(dh_reg_pkg::REG_VEC_OUT, data);
    check("detector VEC_OUT", data, det_vec_out);
    det_read(dh_reg_pkg::REG_BANK_STATE, data);
    check("detector BANK_STATE", data, dh_dpi_bank_state());
    det_status |= dh_dpi_status_events();
    det_read(dh_reg_pkg::REG_STATUS, data);
    check("detector STATUS", data, det_status);
    check("detector model calls out of protocol order", dh_dpi_counter(5), 0);

    // Nothing left over on either side
    check("m_chan beats expected and never sent", dh_est_dpi_chan_pending(), 0);
    check("m_y beats expected and never sent", dh_est_dpi_y_pending(), 0);
    check("vectors that never came out of the detector", inflight.size(), 0);
    check("m_llr beats expected and never sent", dh_dpi_expect(llr_data, llr_keep, user, last), 0);
    check("estimator irq_o with no interrupt enabled", est_irq, 0);
  endtask

  // Every packet's vectors were detected with its own set, whose bank alternates from first_bank
  task automatic check_new_sets(input int first_packet, input int last_packet,
                                input int first_bank = 0);
    for (int p = first_packet; p <= last_packet; p++) begin
      int accepted = packet_accepted.exists(p) ? packet_accepted[p] : 0;
      int own = packet_own_set.exists(p) ? packet_own_set[p] : 0;
      check($sformatf("vectors of packet %0d accepted", p), accepted, packet_vectors[p]);
      check($sformatf("vectors of packet %0d detected with its own set", p), own, accepted);
      check($sformatf("packet %0d has at least 20 vectors", p), accepted >= 20, 1);
      check($sformatf("bank of packet %0d's set", p), packet_bank.exists(p) ? packet_bank[p] : -1,
            (p - first_packet + first_bank) % 2);
    end
  endtask

  task automatic detector_config();
    det_write(dh_reg_pkg::REG_K, K_MAX);
  endtask

  // Tests
  `include "est_e2e_tests.svh"

  initial begin
    est_rst_n = 1'b1;
    det_rst_n = 1'b1;
    dh_est_dpi_reset();
    det_reset_state();
    #0.5;
    est_rst_n = 1'b0;
    det_rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "e2e_smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    bench_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101);
    if (bench_state == 0) bench_state = 1;
    est_gen_seed(seed);
    e2e_gen_record_clear();
    repeat (3) @(negedge clk);
    est_rst_n = 1'b1;
    det_rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run_test(test_name);
    $display(
        "%s: %0d input beats, %0d m_chan beats, %0d m_y beats, %0d m_llr beats, %0d checks, %0d cycles",
        test_name, fft_beats, chan_beats, y_beats, llr_beats, checks, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED %s", test_name);
    else $display("ERROR: test %s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
