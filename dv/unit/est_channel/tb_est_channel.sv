// Channel pass testbench: training groups from a slot model, every output against the C model
`timescale 1ns / 1ps

module tb_est_channel;
  import dh_pkg::IQ_W;
  import dh_pkg::TONE_W;
  import dh_pkg::COL_W;
  import dh_pkg::NVAR_W;
  import dh_pkg::dh_iq_t;
  import dh_est_pkg::*;
  import dh_est_dpi_pkg::*;

  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned LatencyLimit = 128;
  localparam int unsigned TagW = 16;
  localparam int unsigned HoldMax = 600;

  // Model registers the bench reads back
  localparam int RegCtrl = 'h00C;
  localparam int RegCmd = 'h010;
  localparam int RegTaps = 'h014;
  localparam int RegNoiseVar = 'h018;
  localparam int RegPilotCfg = 'h020;
  localparam int RegTmapIndex = 'h02C;
  localparam int RegTmapData = 'h030;
  localparam int RegSets = 'h040;
  localparam int RegNoTrained = 'h054;
  localparam int RegSaturation = 'h058;

  typedef struct {
    bit [SAMPLES_W-1:0] tdata;
    int                 tuser;
    bit                 last;
    int                 packet;
  } beat_t;

  typedef struct {
    int                 packet;
    int                 index;
    int                 tone;
    bit [GREF_BITS-1:0] gref;
  } pilot_t;

  typedef struct {
    int                 packet;
    int                 ctx;
    int                 n_pilots;
    int                 kbar;
    int                 q_zero;
    int                 inv_q;
    int                 q_bits;
    int                 nvar;
    int                 beats;
    dh_est_train_desc_t desc;
    dh_est_cfg_t        cfg;
  } packet_t;

  // Settings of one packet
  typedef struct {
    bit             smooth;
    bit             noise_reg;
    bit [15:0]      noise_var;
    bit [3:0][7:0]  taps;
    bit [N_ANT-1:0] stream_signs;
    int             sample_mode;
  } setting_t;

  typedef enum int {
    SAMPLES_FULL,
    SAMPLES_MODERATE,
    SAMPLES_TINY,
    SAMPLES_EXTREME
  } sample_mode_e;

  logic                                                               clk;
  logic                                                               rst_n;

  // DUT ports
  logic                                                               train_valid;
  logic                                                               train_ready;
  dh_est_train_desc_t                                                 train_desc;
  dh_est_cfg_t        [                    N_CTX-1:0]                 ctx_cfg;
  logic               [                    N_CTX-1:0]                 ctx_busy;
  logic                                                               ctx_oldest;
  dh_est_tmap_wr_t                                                    tmap_wr;
  dh_est_train_e                                                      tmap_train;
  logic                                                               rd_en;
  logic               [                    N_LTF-1:0][SLOT_IDX_W-1:0] rd_index;
  logic               [                  TONE_AW-1:0]                 rd_addr;
  dh_est_slot_word_t  [                    N_LTF-1:0]                 rd_data;
  logic               [                  N_SLOTS-1:0]                 slot_release;
  logic                                                               m_chan_tvalid;
  logic                                                               m_chan_tready;
  logic               [                SAMPLES_W-1:0]                 m_chan_tdata;
  logic               [$bits(dh_est_chan_user_t)-1:0]                 m_chan_tuser;
  logic                                                               m_chan_tlast;
  dh_est_pilot_wr_t                                                   pilot_wr;
  dh_est_packet_t                                                     packet;
  logic                                                               set_sent;
  logic                                                               set_sent_ctx;
  logic                                                               set_empty;
  dh_est_channel_ev_t                                                 ev;

  dh_est_channel dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .train_valid_i  (train_valid),
      .train_ready_o  (train_ready),
      .train_desc_i   (train_desc),
      .ctx_cfg_i      (ctx_cfg),
      .ctx_busy_i     (ctx_busy),
      .ctx_oldest_i   (ctx_oldest),
      .tmap_wr_i      (tmap_wr),
      .tmap_busy_i    (1'b0),
      .tmap_train_o   (tmap_train),
      .rd_en_o        (rd_en),
      .rd_index_o     (rd_index),
      .rd_addr_o      (rd_addr),
      .rd_data_i      (rd_data),
      .slot_release_o (slot_release),
      .m_chan_tvalid_o(m_chan_tvalid),
      .m_chan_tready_i(m_chan_tready),
      .m_chan_tdata_o (m_chan_tdata),
      .m_chan_tuser_o (m_chan_tuser),
      .m_chan_tlast_o (m_chan_tlast),
      .pilot_wr_o     (pilot_wr),
      .packet_o       (packet),
      .set_sent_o     (set_sent),
      .set_sent_ctx_o (set_sent_ctx),
      .set_empty_o    (set_empty),
      .ev_o           (ev)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Bench state
  string                           test_name;
  longint                          cycle;
  int                              errors;
  int                              checks;
  int                              ready_percent;
  int                              hold_enable;
  int                              packets_made;
  int                              tag_next;
  bit                [        4:0] tmap_model       [N_TONES];
  bit                [        4:0] tmap_dut         [N_TONES];
  bit                              tmap_model_valid;
  bit                              tmap_dut_valid;
  int                              latency_worst;
  int                              latency_count;
  longint                          pass_cycles;
  longint                          pass_beats;

  beat_t                           beat_q           [      $];
  pilot_t                          pilot_q          [      $];
  packet_t                         packet_q         [      $];
  int                              nvar_q           [      $];
  packet_t                         group_q          [      $];
  packet_t                         active_q         [      $];
  dh_est_tmap_wr_t                 tmap_wr_q        [      $];

  // Slot model
  dh_est_slot_word_t               slot_mem         [N_SLOTS] [N_TONES];
  bit                [N_SLOTS-1:0] slot_owned;

  // Events seen
  int                              ev_no_trained;
  int                              ev_saturation;
  int                              ev_sets;
  int                              beats_seen;
  int                              pilots_seen;
  int                              packets_seen;

  // Context state driven by the bench; a finished packet's context stays held a while, as if its data
  // were still leaving
  bit                              busy             [  N_CTX];
  longint                          free_at          [  N_CTX];
  longint                          order            [  N_CTX];
  longint                          opened;

  task automatic fail(input string message);
    errors++;
    $display("ERROR: [%0d] %s", cycle, message);
  endtask

  task automatic check(input bit ok, input string message);
    checks++;
    if (!ok) begin
      fail(message);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Slot reads: request registered, memory, data registered
  typedef struct {
    bit                             en;
    bit [N_LTF-1:0][SLOT_IDX_W-1:0] index;
    bit [TONE_AW-1:0]               addr;
  } read_req_t;

  read_req_t read_pipe[SLOT_RD_LAT-1];

  always @(posedge clk) begin
    read_pipe[0] <= '{en: rd_en, index: rd_index, addr: rd_addr};
    for (int i = 1; i < SLOT_RD_LAT - 1; i++) begin
      read_pipe[i] <= read_pipe[i-1];
    end
    if (read_pipe[SLOT_RD_LAT-2].en) begin
      for (int n = 0; n < N_LTF; n++) begin
        rd_data[n] <= slot_mem[read_pipe[SLOT_RD_LAT-2].index[n]][read_pipe[SLOT_RD_LAT-2].addr];
      end
    end
  end

  // Contexts as the ingress and data pass would show them
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_busy[c] = busy[c];
    end
    if (busy[0] && busy[1]) begin
      ctx_oldest = (order[1] < order[0]);
    end else begin
      ctx_oldest = busy[1];
    end
  end

  // Tone map driver, one write per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      tmap_wr.we <= 1'b0;
    end else if (tmap_wr_q.size() != 0) begin
      tmap_wr <= tmap_wr_q.pop_front();
    end else begin
      tmap_wr.we <= 1'b0;
    end
  end

  // m_chan backpressure
  always @(posedge clk) begin
    m_chan_tready <= ($urandom_range(99) < ready_percent);
  end

  // Tone maps
  function automatic bit [4:0] entry(input int kind, input int train, input bit noise);
    return 5'(kind | (train << 2) | (int'(noise) << 4));
  endfunction

  function automatic int count_kind(input bit [4:0] map[N_TONES], input int kind);
    int n = 0;
    for (int k = 0; k < N_TONES; k++) begin
      n += (int'(map[k][1:0]) == kind);
    end
    return n;
  endfunction

  // Random map: runs of trained and untrained tones, data and nulls, up to max_pilots pilots
  task automatic random_map(output bit [4:0] map[N_TONES], input int max_pilots,
                            input int untrained_percent, input bit noise_tones);
    int pilots;
    int run;
    bit trained_run;
    pilots = 0;
    run = 0;
    trained_run = 1'b1;
    for (int k = 0; k < N_TONES; k++) begin
      int kind;
      int train;
      bit noise;
      if (run == 0) begin
        trained_run = ($urandom_range(99) >= untrained_percent);
        run = $urandom_range(trained_run ? 24 : 8, 1);
      end
      run--;
      case ($urandom_range(
          19
      ))
        0, 1, 2: kind = DH_EST_KIND_NULL;
        3: kind = (pilots < max_pilots) ? DH_EST_KIND_PILOT : DH_EST_KIND_DATA;
        default: kind = DH_EST_KIND_DATA;
      endcase
      if (kind == DH_EST_KIND_PILOT) begin
        pilots++;
      end
      train = trained_run ? $urandom_range(2, 1) : DH_EST_TRAIN_NONE;
      noise = noise_tones && (train == DH_EST_TRAIN_NONE) && (kind == DH_EST_KIND_NULL)
          && $urandom_range(1);
      map[k] = entry(kind, train, noise);
    end
  endtask

  // 802.11ax-like maps: HE 80 MHz (996 tones, 16 pilots) for 1024 tones, the 802.11a layout for 64
  task automatic standard_map(output bit [4:0] map[N_TONES]);
    int half = N_TONES / 2;
    int band_edge = (N_TONES == 1024) ? 500 : 26;
    int dc = (N_TONES == 1024) ? 2 : 0;
    int pilot_sc[$];
    if (N_TONES == 1024) begin
      pilot_sc = '{24, 92, 158, 226, 266, 334, 400, 468};
    end else begin
      pilot_sc = '{7, 21};
    end
    for (int k = 0; k < N_TONES; k++) begin
      int sc = k - half;
      int mag = (sc < 0) ? -sc : sc;
      if (mag > band_edge) begin
        map[k] = entry(DH_EST_KIND_NULL, DH_EST_TRAIN_NONE, 1'b1);
      end else if (mag <= dc) begin
        map[k] = entry(DH_EST_KIND_NULL, DH_EST_TRAIN_NONE, 1'b0);
      end else begin
        int kind = DH_EST_KIND_DATA;
        foreach (pilot_sc[i]) begin
          if (mag == pilot_sc[i]) begin
            kind = DH_EST_KIND_PILOT;
          end
        end
        map[k] = entry(kind, $urandom_range(2, 1), 1'b0);
      end
    end
  endtask

  // Edge cases: trained data at both band edges, an untrained centre with trained neighbours, isolated
  // data tones with no trained tone within three, untrained runs of every length up to 7
  task automatic edge_map(output bit [4:0] map[N_TONES], input int n_pilots);
    int pilots = 0;
    int k = 0;
    for (int t = 0; t < N_TONES; t++) begin
      map[t] = entry(DH_EST_KIND_DATA, $urandom_range(2, 1), 1'b0);
    end
    while (k < N_TONES) begin
      int gap = $urandom_range(7, 1);
      int trained = $urandom_range(5, 1);
      k += trained;
      for (int g = 0; g < gap && k < N_TONES - 1; g++) begin
        map[k] = entry($urandom_range(3) == 0 ? DH_EST_KIND_NULL : DH_EST_KIND_DATA,
                       DH_EST_TRAIN_NONE, 1'b0);
        k++;
      end
    end
    map[0] = entry(DH_EST_KIND_DATA, DH_EST_TRAIN_PLUS, 1'b0);
    map[N_TONES-1] = entry(DH_EST_KIND_DATA, DH_EST_TRAIN_MINUS, 1'b0);
    map[N_TONES/2] = entry(DH_EST_KIND_NULL, DH_EST_TRAIN_NONE, 1'b0);
    // An isolated data tone: seven untrained tones around it
    for (int t = N_TONES / 4 - 3; t <= N_TONES / 4 + 3; t++) begin
      map[t] = entry(DH_EST_KIND_NULL, DH_EST_TRAIN_NONE, 1'b0);
    end
    map[N_TONES/4] = entry(DH_EST_KIND_DATA, DH_EST_TRAIN_NONE, 1'b0);
    // Pilots spread over the band, one of them on the edge
    while (pilots < n_pilots) begin
      int t = (pilots == 0) ? 1 : $urandom_range(N_TONES - 1);
      if (map[t][1:0] != DH_EST_KIND_PILOT) begin
        map[t][1:0] = DH_EST_KIND_PILOT;
        pilots++;
      end
    end
  endtask

  // Settings: the tap sets go round every tap length, the register default, full scale and a zero centre
  int setting_count;

  function automatic setting_t random_setting(input int sample_mode);
    setting_t s;
    int       choice;
    choice = setting_count % 8;
    setting_count++;
    s.smooth = (choice != 7);
    s.noise_reg = ($urandom_range(4) == 0);
    s.noise_var = 16'($urandom);
    s.stream_signs = N_ANT'($urandom);
    s.sample_mode = sample_mode;
    case (choice)
      0: s.taps = {8'($urandom_range(255, 1)), 8'($urandom), 8'($urandom), 8'($urandom)};
      1: s.taps = {8'd0, 8'd0, 8'd0, 8'($urandom_range(255, 1))};
      2: s.taps = {8'd0, 8'd0, 8'($urandom_range(255, 1)), 8'($urandom_range(255, 1))};
      3: s.taps = {8'd0, 8'($urandom_range(255, 1)), 8'($urandom), 8'($urandom_range(255, 1))};
      4: s.taps = {8'd255, 8'd255, 8'd255, 8'd255};
      5: s.taps = {8'($urandom_range(255, 1)), 8'($urandom), 8'($urandom), 8'd0};
      6: s.taps = {8'd1, 8'd2, 8'd3, 8'd4};
      default: s.taps = {8'($urandom), 8'($urandom), 8'($urandom), 8'($urandom)};
    endcase
    if (s.taps == '0) begin
      s.taps[0] = 8'd1;
    end
    return s;
  endfunction

  function automatic dh_iq_t sample (input int mode);
    dh_iq_t y;
    case (mode)
      SAMPLES_MODERATE: begin
        y.re = 16'($urandom_range(8191)) - 16'd4096;
        y.im = 16'($urandom_range(8191)) - 16'd4096;
      end
      SAMPLES_TINY: begin
        y.re = 16'($urandom_range(6)) - 16'd3;
        y.im = 16'($urandom_range(6)) - 16'd3;
      end
      SAMPLES_EXTREME: begin
        y.re = $urandom_range(1) ? 16'sh7fff : 16'sh8000;
        y.im = $urandom_range(1) ? 16'sh7fff : 16'sh8000;
      end
      default: begin
        y.re = 16'($urandom);
        y.im = 16'($urandom);
      end
    endcase
    return y;
  endfunction

  // Samples that push column s of tone k to full scale: each symbol at the extreme of P[s][n] L
  function automatic dh_est_samples_t aligned_samples(input int n, input int train, input int s);
    dh_est_samples_t y;
    bit positive;
    positive = (dh_est_pkg::p_minus(s, n) == 1'b0) ^ (train == DH_EST_TRAIN_MINUS);
    for (int r = 0; r < N_ANT; r++) begin
      y[r].re = positive ? 16'sh7fff : 16'sh8000;
      y[r].im = (r % 2 == 0) ? (positive ? 16'sh8000 : 16'sh7fff) : 16'($urandom);
    end
    return y;
  endfunction

  task automatic model_write(input int addr, input int data);
    int rdata;
    int error;
    error = dh_est_dpi_apb(1, addr, data, rdata);
    if (error != 0) begin
      fail($sformatf("model refused a write of 0x%0h to 0x%0h", data, addr));
    end
  endtask

  function automatic int model_read(input int addr);
    int rdata;
    void'(dh_est_dpi_apb(0, addr, 0, rdata));
    return rdata;
  endfunction

  // Tone map into the model, and queued for the DUT: all null first, so no step exceeds 16 pilots
  task automatic load_map(input bit [4:0] map[N_TONES]);
    bit same;
    same = tmap_model_valid;
    for (int k = 0; k < N_TONES; k++) begin
      same &= (tmap_model[k] == map[k]);
    end
    if (!same) begin
      model_write(RegTmapIndex, 0);
      for (int k = 0; k < N_TONES; k++) begin
        model_write(RegTmapData, 0);
      end
      model_write(RegTmapIndex, 0);
      for (int k = 0; k < N_TONES; k++) begin
        model_write(RegTmapData, int'(map[k]));
        tmap_model[k] = map[k];
      end
      tmap_model_valid = 1'b1;
    end
  endtask

  // Slots for a new group, from those not owned
  function automatic bit pick_slots(output bit [N_LTF-1:0][SLOT_IDX_W-1:0] slots);
    int free[$];
    for (int i = 0; i < N_SLOTS; i++) begin
      if (!slot_owned[i]) begin
        free.push_back(i);
      end
    end
    if (free.size() < N_LTF) begin
      return 1'b0;
    end
    free.shuffle();
    for (int n = 0; n < N_LTF; n++) begin
      slots[n] = SLOT_IDX_W'(free[n]);
      slot_owned[free[n]] = 1'b1;
    end
    return 1'b1;
  endfunction

  // One packet through the model, its training words into the slots and every expected output queued
  task automatic make_packet(input setting_t s, input bit [4:0] map[N_TONES], output packet_t p);
    bit [N_LTF-1:0][SLOT_IDX_W-1:0] slots;
    int index;
    int tag;
    int ctx;
    int sat_tone;
    int sat_col;
    longint noise_sum;
    int noise_count;
    int pilot_tone;
    bit [GREF_BITS-1:0] gref;
    beat_t beat;

    load_map(map);
    model_write(RegCtrl, 'h1C | int'(s.smooth) | (int'(s.noise_reg) << 1));
    model_write(RegTaps, int'(s.taps));
    model_write(RegNoiseVar, int'(s.noise_var));
    model_write(RegPilotCfg, 4 | (int'(s.stream_signs) << 16));

    // Slots free up as the DUT's earlier passes release them
    while (!pick_slots(
        slots
    )) begin
      @(posedge clk);
    end
    tag = tag_next;
    tag_next = (tag_next + 1) % (1 << TagW);
    sat_tone = $urandom_range(N_TONES - 1);
    sat_col = $urandom_range(N_ANT - 1);
    for (int n = 0; n < N_LTF; n++) begin
      for (int k = 0; k < N_TONES; k++) begin
        dh_est_samples_t y;
        int tuser;
        for (int r = 0; r < N_ANT; r++) begin
          y[r] = sample (s.sample_mode);
        end
        if ((s.sample_mode == SAMPLES_EXTREME) && (k % 5 != 1)) begin
          y = aligned_samples(n, int'(map[k][3:2]), (k == sat_tone) ? sat_col : (k % N_ANT));
        end
        tuser = k | (1 << 12) | (((n == 0) && (k == 0)) ? (1 << 13) : 0) | (tag << 14);
        void'(dh_est_dpi_fft_beat(y, tuser, int'(k == N_TONES - 1)));
        slot_mem[slots[n]][k] = '{tone: TONE_AW'(k), samples: y};
      end
    end

    index = dh_est_dpi_packets() - 1;
    p.packet = packets_made++;
    void'(dh_est_dpi_packet_info(
        index,
        ctx,
        tag,
        p.n_pilots,
        p.kbar,
        p.q_zero,
        p.inv_q,
        p.q_bits,
        p.nvar,
        noise_sum,
        noise_count
    ));
    p.ctx   = ctx;
    p.beats = 0;
    for (int m = 0; m < p.n_pilots; m++) begin
      pilot_t pilot;
      void'(dh_est_dpi_pilot_ref(index, m, pilot_tone, gref));
      pilot = '{packet: p.packet, index: m, tone: pilot_tone, gref: gref};
      pilot_q.push_back(pilot);
    end
    while (dh_est_dpi_chan_pending() != 0) begin
      int tuser;
      int tlast;
      int set;
      void'(dh_est_dpi_chan_pop(beat.tdata, tuser, tlast, set));
      beat.tuser  = tuser;
      beat.last   = (tlast != 0);
      beat.packet = p.packet;
      beat_q.push_back(beat);
      p.beats++;
    end
    packet_q.push_back(p);
    nvar_q.push_back(p.nvar);

    // The model's packet is released by a commit and ended by CMD.CLOSE, so the next map can load
    dh_est_dpi_clock(1);
    model_write(RegCmd, 1);
    if (dh_est_dpi_busy() != 0) begin
      fail("model still holds a packet after its close");
    end

    p.desc = '{
        slots: slots,
        ctx: ctx[0],
        noise_sum: NSUM_W'(noise_sum),
        noise_count: NCNT_W'(noise_count)
    };
    p.cfg = '0;
    p.cfg.smooth_en = s.smooth;
    p.cfg.noise_reg = s.noise_reg;
    p.cfg.slope_en = 1'b1;
    p.cfg.pilot_rot_en = 1'b1;
    p.cfg.polarity_en = 1'b1;
    p.cfg.taps = s.taps;
    p.cfg.noise_var = s.noise_var;
    p.cfg.polarity_offset = 7'd4;
    p.cfg.stream_signs = s.stream_signs;
    p.cfg.phase_shift = 5'd2;
    p.cfg.slope_shift = 5'd2;
  endtask

  // The DUT's tone map follows the model's, written while no packet is held
  task automatic sync_dut_map();
    bit same;
    same = tmap_dut_valid;
    for (int k = 0; k < N_TONES; k++) begin
      same &= (tmap_dut[k] == tmap_model[k]);
    end
    if (same) begin
      return;
    end
    wait_idle();
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < N_TONES; k++) begin
        dh_est_tmap_wr_t w;
        w.we = 1'b1;
        w.index = TONE_AW'(k);
        w.entry = (pass == 0) ? '0 : dh_est_tmap_t'(tmap_model[k]);
        tmap_wr_q.push_back(w);
      end
    end
    while (tmap_wr_q.size() != 0) begin
      @(posedge clk);
    end
    @(posedge clk);
    tmap_dut = tmap_model;
    tmap_dut_valid = 1'b1;
    check_readback();
  endtask

  // TMAP read-back at a few indices, with tmap_wr's index and no write
  task automatic check_readback();
    for (int i = 0; i < 8; i++) begin
      int k = (i == 0) ? 0 : (i == 1) ? N_TONES - 1 : $urandom_range(N_TONES - 1);
      tmap_wr.we <= 1'b0;
      tmap_wr.index <= TONE_AW'(k);
      @(posedge clk);
      @(posedge clk);
      #0.1;
      check(tmap_train == dh_est_train_e'(tmap_model[k][3:2]), $sformatf(
            "TRAIN read-back of tone %0d: %0d, expected %0d", k, tmap_train, tmap_model[k][3:2]));
    end
  endtask

  task automatic wait_idle();
    while ((group_q.size() != 0) || (active_q.size() != 0) || busy[0] || busy[1]) begin
      @(posedge clk);
    end
  endtask

  // Hand a packet's group to the DUT, its context taken as the ingress would
  task automatic submit(input packet_t p);
    while (busy[p.ctx]) begin
      @(posedge clk);
    end
    busy[p.ctx] = 1'b1;
    free_at[p.ctx] = 0;
    order[p.ctx] = ++opened;
    // Written at once: no group of this context is in flight, and the group below must find it
    ctx_cfg[p.ctx] = p.cfg;
    group_q.push_back(p);
  endtask

  // Group driver
  longint present_cycle;
  longint first_beat_cycle;
  bit     waiting_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      train_valid   <= 1'b0;
      waiting_first <= 1'b0;
    end else begin
      if (train_valid && train_ready) begin
        check(ctx_cfg[train_desc.ctx] == group_q[0].cfg, "configuration snapshot not in place");
        if ((active_q.size() == 0) && (ready_percent == 100)) begin
          present_cycle <= cycle;
          waiting_first <= 1'b1;
        end
        active_q.push_back(group_q.pop_front());
      end
      if (group_q.size() != 0) begin
        train_valid <= 1'b1;
        train_desc  <= group_q[0].desc;
      end else begin
        train_valid <= 1'b0;
      end
    end
  end

  // Latency: from the group offered to the first beat, with an idle pass and m_chan ready
  always @(posedge clk) begin
    if (rst_n) begin
      if (waiting_first && m_chan_tvalid) begin
        int latency;
        latency = int'(cycle - present_cycle);
        waiting_first <= 1'b0;
        latency_count++;
        if (latency > latency_worst) begin
          latency_worst = latency;
        end
        check(latency <= LatencyLimit, $sformatf("first beat %0d cycles after the group", latency));
      end
    end
  end


  always @(posedge clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (busy[c] && (free_at[c] != 0) && (cycle >= free_at[c])) begin
        busy[c] = 1'b0;
        free_at[c] = 0;
      end
    end
  end

  // Output checks
  bit     tlast_offered;
  int     pass_packet;
  bit     pass_sent;
  bit     pass_constants;
  bit     pass_released;
  bit     last_read_seen;
  longint pass_first_beat;
  int     set_beats;

  task automatic finish_pass_if_done();
    packet_t p;
    if (active_q.size() == 0) begin
      return;
    end
    p = active_q[0];
    if (pass_sent && pass_constants && pass_released) begin
      int ctx = p.ctx;
      int hold = hold_enable ? $urandom_range(HoldMax) : 0;
      void'(active_q.pop_front());
      pass_sent = 1'b0;
      pass_constants = 1'b0;
      pass_released = 1'b0;
      last_read_seen = 1'b0;
      free_at[ctx] = cycle + hold;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      packet_t p;
      bit      have_pass;
      have_pass = (active_q.size() != 0);
      if (have_pass) begin
        p = active_q[0];
      end

      // Second ordering rule
      if (m_chan_tvalid && m_chan_tlast && !tlast_offered && have_pass) begin
        int other;
        other = 1 - p.ctx;
        check(!(busy[other] && (order[other] < order[p.ctx])),
              "TLAST offered while the other context holds an older packet");
      end
      tlast_offered <= m_chan_tvalid && m_chan_tlast && !m_chan_tready;

      // Beats
      if (m_chan_tvalid && m_chan_tready) begin
        beat_t expected;
        beats_seen++;
        if (beat_q.size() == 0) begin
          fail("m_chan beat with none expected");
        end else begin
          expected = beat_q.pop_front();
          check(m_chan_tdata == expected.tdata, $sformatf(
                "m_chan data of tone %0d column %0d: %h, expected %h",
                expected.tuser & 'hFFF,
                (expected.tuser >> 12) & 7,
                m_chan_tdata,
                expected.tdata
                ));
          check(int'(m_chan_tuser) == expected.tuser, $sformatf(
                "m_chan TUSER %h, expected %h", m_chan_tuser, expected.tuser));
          check(m_chan_tlast == expected.last, $sformatf(
                "m_chan TLAST %0d, expected %0d at tone %0d",
                m_chan_tlast,
                expected.last,
                expected.tuser & 'hFFF
                ));
          check(have_pass && (expected.packet == p.packet), "m_chan beat outside its pass");
        end
        check(set_sent == m_chan_tlast, "set_sent not at the TLAST acceptance");
        if (set_beats == 0) begin
          pass_first_beat = cycle;
        end
        set_beats++;
        if (m_chan_tlast) begin
          if (ready_percent == 100) begin
            pass_cycles += cycle - pass_first_beat + 1;
            pass_beats += set_beats;
          end
          set_beats = 0;
        end
      end

      // Pilot references
      if (pilot_wr.we) begin
        pilot_t expected;
        pilots_seen++;
        if (pilot_q.size() == 0) begin
          fail("pilot reference with none expected");
        end else begin
          expected = pilot_q.pop_front();
          check(have_pass && (expected.packet == p.packet) && (pilot_wr.ctx == p.ctx),
                "pilot reference outside its pass");
          check(int'(pilot_wr.index) == expected.index, $sformatf(
                "pilot index %0d, expected %0d", pilot_wr.index, expected.index));
          check(int'(pilot_wr.tone) == expected.tone, $sformatf(
                "pilot tone %0d, expected %0d", pilot_wr.tone, expected.tone));
          for (int r = 0; r < N_ANT; r++) begin
            int re_exp;
            int im_exp;
            int re_got;
            int im_got;
            re_exp = int'(expected.gref[64*r+:32]);
            im_exp = int'(expected.gref[64*r+32+:32]);
            re_got = int'($signed(pilot_wr.gref[r][0]));
            im_got = int'($signed(pilot_wr.gref[r][1]));
            check((re_got == re_exp) && (im_got == im_exp), $sformatf(
                  "g of pilot %0d antenna %0d: (%0d, %0d), expected (%0d, %0d)",
                  expected.index,
                  r,
                  re_got,
                  im_got,
                  re_exp,
                  im_exp
                  ));
          end
        end
      end

      // Packet constants
      if (packet.valid) begin
        packet_t expected;
        packets_seen++;
        if (packet_q.size() == 0) begin
          fail("packet constants with none expected");
        end else begin
          expected = packet_q.pop_front();
          check(have_pass && (expected.packet == p.packet) && (int'(packet.ctx) == expected.ctx),
                "packet constants outside their pass");
          check(int'(packet.n_pilots) == expected.n_pilots, $sformatf(
                "N_P %0d, expected %0d", packet.n_pilots, expected.n_pilots));
          check(int'(packet.kbar) == expected.kbar, $sformatf(
                "kbar %0d, expected %0d", packet.kbar, expected.kbar));
          check(int'(packet.q_zero) == expected.q_zero, $sformatf(
                "q_zero %0d, expected %0d", packet.q_zero, expected.q_zero));
          if (!expected.q_zero) begin
            check(int'(packet.inv_q) == expected.inv_q, $sformatf(
                  "invQ %0d, expected %0d", packet.inv_q, expected.inv_q));
            check(int'(packet.q_bits) == expected.q_bits, $sformatf(
                  "b %0d, expected %0d", packet.q_bits, expected.q_bits));
          end
          check(pilot_q.size() == 0 || pilot_q[0].packet != expected.packet,
                "packet constants before all its pilot references");
        end
        pass_constants = 1'b1;
      end

      // Set sent
      if (set_sent) begin
        ev_sets++;
        check(have_pass && (int'(set_sent_ctx) == p.ctx), "set_sent of the wrong context");
        check(set_empty == (have_pass && (p.beats == 0)), "set_empty does not match the tone map");
        if (set_empty) begin
          check(pass_constants, "empty set sent before its constants");
        end
        pass_sent = 1'b1;
      end

      // Slot reads and release
      if (rd_en) begin
        check(have_pass, "slot read outside a pass");
        if (have_pass) begin
          check(rd_index == p.desc.slots, "slot read of slots outside the group");
          check(!pass_released, "slot read after the release");
          if (int'(rd_addr) == N_TONES - 1) begin
            last_read_seen = 1'b1;
          end
        end
      end
      if (slot_release != '0) begin
        bit [N_SLOTS-1:0] mask;
        mask = '0;
        if (have_pass) begin
          for (int n = 0; n < N_LTF; n++) begin
            mask[p.desc.slots[n]] = 1'b1;
          end
        end
        check(have_pass && (slot_release == mask) && !pass_released, $sformatf(
              "slot release %b, group %b, pass %0d, released %0d",
              slot_release,
              mask,
              have_pass,
              pass_released
              ));
        check(last_read_seen, "slots released before the last tone was read");
        slot_owned &= ~slot_release;
        pass_released = 1'b1;
      end

      // Events
      if (ev.no_trained) ev_no_trained++;
      if (ev.saturation) ev_saturation++;
      if (ev.noise_valid) begin
        if (nvar_q.size() == 0) begin
          fail("noise variance with none expected");
        end else begin
          int expected;
          expected = nvar_q.pop_front();
          check(int'(ev.noise) == expected, $sformatf("noise %0d, expected %0d", ev.noise, expected
                ));
        end
      end
      if (m_chan_tvalid) begin
        check(int'(m_chan_tuser[30:15]) == (have_pass ? packet_nvar(p.packet) : -1),
              "m_chan noise is not the set's");
      end

      finish_pass_if_done();
    end
  end

  // Noise variance of a bench packet still in flight
  int nvar_of_packet[int];

  function automatic int packet_nvar(input int number);
    return nvar_of_packet.exists(number) ? nvar_of_packet[number] : -2;
  endfunction

  // Runs
  task automatic run_packets(input int count, input int map_kind, input int sample_mode,
                             input bit back_to_back);
    bit [4:0] map[N_TONES];
    for (int i = 0; i < count; i++) begin
      packet_t  p;
      setting_t s;
      if (!back_to_back || (i == 0)) begin
        case (map_kind)
          0: random_map(map, $urandom_range(16), $urandom_range(40), $urandom_range(3) != 0);
          1: standard_map(map);
          2: edge_map(map, (i % 3 == 0) ? 0 : (i % 3 == 1) ? 1 : 16);
          default: begin
            for (int k = 0; k < N_TONES; k++) begin
              map[k] = entry(
                  (k % 3 == 0) ? DH_EST_KIND_PILOT * int'(k < 48) : DH_EST_KIND_NULL,
                  $urandom_range(
                      2
                  ),
                  1'b0
              );
            end
          end
        endcase
        // A new map waits until the DUT holds no packet
        wait_idle();
      end
      s = random_setting(sample_mode);
      make_packet(s, map, p);
      nvar_of_packet[p.packet] = p.nvar;
      sync_dut_map();
      submit(p);
      if (!back_to_back) begin
        wait_idle();
      end
    end
    wait_idle();
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    #0.1;
    check(!m_chan_tvalid && !packet.valid && !pilot_wr.we && !rd_en && (slot_release == '0),
          "outputs active in reset");
    rst_n <= 1'b1;
  endtask

  // Reset in the middle of a pass: the bench and the model start again from reset
  task automatic reset_in_pass();
    bit [4:0] map[N_TONES];
    packet_t p;
    setting_t s;
    standard_map(map);
    s = random_setting(SAMPLES_FULL);
    make_packet(s, map, p);
    nvar_of_packet[p.packet] = p.nvar;
    sync_dut_map();
    submit(p);
    repeat ($urandom_range(N_TONES * N_ANT / 2, 20)) @(posedge clk);
    reset_dut($urandom_range(5, 1));
    beat_q.delete();
    pilot_q.delete();
    packet_q.delete();
    nvar_q.delete();
    group_q.delete();
    active_q.delete();
    tmap_wr_q.delete();
    busy[0] = 1'b0;
    busy[1] = 1'b0;
    free_at[0] = 0;
    free_at[1] = 0;
    slot_owned = '0;
    set_beats = 0;
    pass_sent = 1'b0;
    pass_constants = 1'b0;
    pass_released = 1'b0;
    last_read_seen = 1'b0;
    tmap_dut_valid = 1'b0;
    tmap_model_valid = 1'b0;
    dh_est_dpi_reset();
    ev_no_trained = 0;
    ev_saturation = 0;
    ev_sets = 0;
    // The DUT's map is null again after reset
    for (int k = 0; k < N_TONES; k++) begin
      tmap_model[k] = '0;
    end
    tmap_model_valid = 1'b1;
    tmap_dut = tmap_model;
    tmap_dut_valid = 1'b1;
    check_readback();
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  initial begin
    int seed;
    int packets;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("packets=%d", packets)) packets = 8;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    train_valid = 1'b0;
    train_desc = '0;
    ctx_cfg = '0;
    tmap_wr = '0;
    m_chan_tready = 1'b0;
    ready_percent = 100;
    hold_enable = 0;
    setting_count = 0;
    slot_owned = '0;
    busy[0] = 1'b0;
    busy[1] = 1'b0;
    free_at[0] = 0;
    free_at[1] = 0;
    set_beats = 0;
    dh_est_dpi_reset();
    for (int k = 0; k < N_TONES; k++) begin
      tmap_model[k] = '0;
      tmap_dut[k]   = '0;
    end
    tmap_model_valid = 1'b1;
    tmap_dut_valid   = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "standard": begin
        // Latency and throughput on the standard map with m_chan always ready
        run_packets(2, 1, SAMPLES_FULL, 1'b0);
        ready_percent = 60;
        run_packets(2, 1, SAMPLES_MODERATE, 1'b0);
      end
      "random": begin
        ready_percent = 70;
        run_packets(packets, 0, SAMPLES_FULL, 1'b0);
        ready_percent = 25;
        run_packets(2, 0, SAMPLES_TINY, 1'b0);
      end
      "edges": begin
        ready_percent = 80;
        run_packets(packets, 2, SAMPLES_MODERATE, 1'b0);
        run_packets(1, 3, SAMPLES_FULL, 1'b0);
      end
      "saturate": begin
        ready_percent = 90;
        run_packets(packets, 0, SAMPLES_EXTREME, 1'b0);
      end
      "backtoback": begin
        ready_percent = 85;
        hold_enable   = 1;
        run_packets(packets, 0, SAMPLES_FULL, 1'b1);
        ready_percent = 100;
        run_packets(3, 1, SAMPLES_MODERATE, 1'b1);
      end
      "reset": begin
        ready_percent = 75;
        run_packets(1, 0, SAMPLES_FULL, 1'b0);
        reset_in_pass();
        run_packets(2, 1, SAMPLES_FULL, 1'b0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (50) @(posedge clk);
    check(beat_q.size() == 0, $sformatf("%0d m_chan beats never came", beat_q.size()));
    check(pilot_q.size() == 0, $sformatf("%0d pilot references never came", pilot_q.size()));
    check(packet_q.size() == 0, $sformatf("%0d packet constants never came", packet_q.size()));
    check(nvar_q.size() == 0, $sformatf("%0d noise variances never came", nvar_q.size()));
    check(ev_no_trained == model_read(RegNoTrained), $sformatf(
          "NO_TRAINED events %0d, model %0d", ev_no_trained, model_read(RegNoTrained)));
    check(ev_saturation == model_read(RegSaturation), $sformatf(
          "SATURATION events %0d, model %0d", ev_saturation, model_read(RegSaturation)));
    check(ev_sets == model_read(RegSets), $sformatf(
          "SET_SENT events %0d, model %0d", ev_sets, model_read(RegSets)));

    $display(
        "%s: %0d beats, %0d pilot references, %0d packets, %0d no-trained and %0d saturation events",
        test_name, beats_seen, pilots_seen, packets_seen, ev_no_trained, ev_saturation);
    if (pass_cycles != 0) begin
      $display("m_chan with ready high: %0d beats in %0d cycles from first beat to TLAST",
               pass_beats, pass_cycles);
    end
    if (latency_count != 0) begin
      $display("worst latency from group to first beat: %0d cycles over %0d passes (limit %0d)",
               latency_worst, latency_count, LatencyLimit);
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
