// Tests of tb_est_top, one task each, chosen by +test=NAME

task automatic report_measurements();
  $display(
      "MEASURE s_fft stall cycles %0d, m_chan gaps while ready %0d, m_y gaps within a symbol %0d",
      fft_stalls, chan_gaps, y_gaps);
  $display(
      "MEASURE channel latency max %0d (target %0d), m_y latency max %0d (target %0d), gap between symbols max %0d (target %0d)",
      chan_latency_max, CHAN_LATENCY_MAX, y_latency_max, Y_LATENCY_MAX, y_symbol_gap_max,
      Y_SYMBOL_GAP_MAX);
  if (chan_gaps != 0)
    fail($sformatf("m_chan idle for %0d cycles within sets while ready", chan_gaps));
  if (y_gaps != 0) fail($sformatf("m_y idle for %0d cycles within symbols while ready", y_gaps));
  if (chan_latency_max > CHAN_LATENCY_MAX) fail("channel latency above its target");
  if (y_latency_max > Y_LATENCY_MAX) fail("m_y latency above its target");
  if (y_symbol_gap_max > Y_SYMBOL_GAP_MAX) fail("m_y gap between symbols above its target");
  if (chan_latency_max < 0 || y_latency_max < 0) fail("no latency was measured");
endtask

// Packets of the generator's current map, each with its own tag
int next_tag = 0;
task automatic packets(input int count, input int n_data, input int modulation,
                       input int channel = CHAN_TAPS, input real snr_db = 30.0,
                       input real phase_step = 0.0, input real slope_step = 0.0,
                       input real walk = 0.0);
  for (int p = 0; p < count; p++) begin
    est_gen_packet(tag_of(next_tag), n_data, modulation, channel, snr_db, 0.5, phase_step,
                   slope_step, walk);
    next_tag++;
  end
endtask

task automatic raw_training(input int tag, input int source);
  for (int n = 0; n < N_LTF; n++)
    est_gen_symbol(FLAG_TRAIN | (n == 0 ? FLAG_FIRST : 0), tag, source, FAULT_NONE, 0);
endtask

task automatic test_smoke();
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(2, 4, MOD_QPSK);
  drain();
  check_status();
endtask

task automatic test_modulations();
  traffic_knobs(20, READY_RANDOM, 60, READY_BURSTS, 50);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  for (int mod = MOD_BPSK; mod <= MOD_1024QAM; mod++) packets(1, 5, mod, CHAN_TAPS, 25.0 + 2 * mod);
  drain();
  check_status();
endtask

// Smoothing off, then every tap length, and a filter whose own tap is zero
task automatic test_smoothing();
  int settings[8][2] = '{
      '{'h1C, 'h01020304},
      '{'h1D, 'h00000001},
      '{'h1D, 'h00000101},
      '{'h1D, 'h00010203},
      '{'h1D, 'h01020304},
      '{'h1D, 'hFFFFFFFF},
      '{'h1D, 'h01000000},
      '{'h1D, 'h00FF0001}
  };
  traffic_knobs(10, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  foreach (settings[i]) begin
    configure(settings[i][0], settings[i][1], 0, (default_stream_signs() << 16) | 4, 'h0202,
              'h0100);
    packets(1, 2, MOD_16QAM, CHAN_TAPS);
    wait_input_done();
  end
  drain();
  check_status();
endtask

// Data on the band edges and beside DC, then sparse training so that some windows hold no trained tone
task automatic test_band_edges();
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_EDGES, TRAIN_ALL, 0, -1);
  packets(1, 3, MOD_64QAM, CHAN_TAPS);
  drain();
  setup_map(MAP_EDGES, TRAIN_SPARSE, 0, -1);
  packets(1, 2, MOD_QPSK, CHAN_TAPS);
  wait_input_done();
  configure('h1C, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  packets(1, 2, MOD_QPSK, CHAN_TAPS);
  drain();
  check_status();
endtask

// Every second tone trained, with smoothing on and off
task automatic test_training_2x();
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_SECOND, 1, -1);
  packets(1, 3, MOD_16QAM, CHAN_TAPS);
  wait_input_done();
  configure('h1C, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  packets(1, 3, MOD_16QAM, CHAN_TAPS);
  wait_input_done();
  configure('h1D, 'h00000102, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  packets(1, 3, MOD_16QAM, CHAN_TAPS);
  drain();
  check_status();
endtask

// Noise variance from the register (no noise tone, or NOISE_REG), measured, and saturated
task automatic test_noise();
  traffic_knobs(0, READY_RANDOM, 90, READY_RANDOM, 90);
  configure('h1D, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h1234);
  setup_map(MAP_STANDARD, TRAIN_ALL, 0, -1);
  packets(1, 2, MOD_QPSK, CHAN_FLAT, 20.0);
  drain();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  configure('h1F, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'hFEDC);
  packets(1, 2, MOD_QPSK, CHAN_FLAT, 20.0);
  wait_input_done();
  configure('h1D, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  packets(1, 2, MOD_QPSK, CHAN_FLAT, 5.0);
  packets(1, 2, MOD_QPSK, CHAN_FLAT, 40.0);
  raw_training(tag_of(90), RAW_EXTREME);
  est_gen_symbol(0, tag_of(90), RAW_RANDOM, FAULT_NONE, 0);
  drain();
  check_status();
endtask

// No pilot in the map, then pilots whose window holds no trained tone
task automatic test_zero_pilots();
  traffic_knobs(10, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, 0);
  packets(1, 4, MOD_16QAM, CHAN_TAPS, 30.0, 5.0);
  drain();
  void'(est_gen_tmap(MAP_STANDARD, TRAIN_ALL, 1, -1));
  for (int k = 0; k < N_TONES; k++)
    if ((est_gen_tmap_entry(k) & 3) == 2) void'(est_gen_set_tmap_entry(k, 2));
  close_open_packet();
  program_tmap();
  configure('h1C, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  packets(1, 3, MOD_16QAM, CHAN_TAPS);
  drain();
  check_status();
endtask

// Long packets with a carrier ramp, a growing slope and phase noise; the loop's options changed per packet
task automatic test_long_ramp();
  int n_data = (N_TONES >= 1024) ? 40 : 300;
  traffic_knobs(5, READY_RANDOM, 90, READY_BURSTS, 70);
  configure('h1D, 'h01020304, 'h00A5, (default_stream_signs() << 16) | 17, 'h0302, 'h0100);
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, n_data, MOD_16QAM, CHAN_TAPS, 30.0, 10.0, 0.018, 1.0);
  wait_input_done();
  configure('h11, 'h01020304, 'h0003, (default_stream_signs() << 16) | 0, 'h0000, 'h0100);
  packets(1, n_data / 4, MOD_QPSK, CHAN_FLAT, 30.0, -7.0, 0.0, 1.0);
  wait_input_done();
  configure('h0D, 'h01020304, 'h0000, (default_stream_signs() << 16) | 126, 'h1717, 'h0100);
  packets(1, n_data / 4, MOD_64QAM, CHAN_TAPS, 35.0, 3.0, -0.01, 0.5);
  drain();
  check_status();
endtask

// Back-to-back packets with every output ready: throughput and latency against their targets
task automatic test_back_to_back();
  traffic_knobs(0, READY_HIGH, 100, READY_HIGH, 100);
  measure = 1'b1;
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(N_TONES >= 1024 ? 3 : 6, N_TONES >= 1024 ? 4 : 8, MOD_256QAM, CHAN_TAPS, 35.0, 2.0);
  drain();
  check_status();
endtask

// Input at the detector's symbol rate and both outputs at its pace: the input never stalls
task automatic test_detector_pace();
  int period;
  traffic_knobs(0, READY_PACED, 100, READY_PACED, 100);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  period = (N_ANT == 8 ? 16 : 8) * N_TONES;
  fft_symbol_period = period;
  packets(N_TONES >= 1024 ? 3 : 8, N_TONES >= 1024 ? 3 : 10, MOD_16QAM, CHAN_TAPS, 30.0, 1.0);
  drain(8_000_000);
  $display("MEASURE s_fft stall cycles at the detector's pace %0d (target 0)", fft_stalls);
  check("s_fft stall cycles at the detector's pace", fft_stalls, 0);
  check_status();
endtask

// Three packets in flight while m_y is held back: a first-symbol beat waits for a context
task automatic test_three_in_flight();
  traffic_knobs(0, READY_RANDOM, 50, READY_BURSTS, 3);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  for (int p = 0; p < 6; p++) packets(1, 1 + p % 3, MOD_QPSK, CHAN_FLAT);
  drain(4_000_000);
  $display(
      "MEASURE s_fft stall cycles %0d, of them %0d on a first-symbol beat waiting for a context",
      fft_stalls, ctx_waits);
  check("a first-symbol beat waited for a context", ctx_waits > 0, 1);
  check_status();
endtask

// Packets without data symbols, first, between and last
task automatic test_no_data_packet();
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 0, MOD_QPSK);
  packets(1, 3, MOD_QPSK);
  packets(2, 0, MOD_QPSK);
  packets(1, 2, MOD_QPSK);
  packets(1, 0, MOD_QPSK);
  wait_input_done();
  repeat (20) @(posedge clk);
  write_reg(REG_CMD, 1);
  drain();
  check_status();
endtask

// Tone order faults on data and training symbols, and a first beat that is not tone 0
task automatic test_err_tone_order();
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_QPSK);
  drain();
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TONE_ORDER, N_TONES / 3);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TONE_ORDER, N_TONES - 1);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_FIRST_TONE, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  // A training symbol out of order makes its packet bad
  est_gen_symbol(FLAG_TRAIN | FLAG_FIRST, tag_of(40), RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(FLAG_TRAIN, tag_of(40), RAW_RANDOM, FAULT_TONE_ORDER, 7);
  for (int n = 2; n < N_LTF; n++) est_gen_symbol(FLAG_TRAIN, tag_of(40), RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, tag_of(40), RAW_RANDOM, FAULT_NONE, 0);
  // The first training symbol out of order
  est_gen_symbol(FLAG_TRAIN | FLAG_FIRST, tag_of(41), RAW_RANDOM, FAULT_FIRST_TONE, 0);
  est_gen_symbol(0, tag_of(41), RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 2, MOD_QPSK);
  drain();
  check_status();
endtask

// Early and missing TLAST on data and training symbols
task automatic test_err_tlast();
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 1, MOD_QPSK);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TLAST_EARLY, N_TONES / 2);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TLAST_EARLY, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TLAST_MISSING, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TLAST_MISSING, 5);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TLAST_EARLY, N_TONES - 2);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(FLAG_TRAIN | FLAG_FIRST, tag_of(50), RAW_RANDOM, FAULT_TLAST_EARLY, 3);
  for (int n = 1; n < N_LTF; n++) est_gen_symbol(FLAG_TRAIN, tag_of(50), RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, tag_of(50), RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(FLAG_TRAIN | FLAG_FIRST, tag_of(51), RAW_RANDOM, FAULT_NONE, 0);
  for (int n = 1; n < N_LTF; n++)
    est_gen_symbol(FLAG_TRAIN, tag_of(51), RAW_RANDOM,
                   (n == N_LTF - 1) ? FAULT_TLAST_MISSING : FAULT_NONE, 2);
  est_gen_symbol(0, tag_of(51), RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 2, MOD_QPSK);
  drain();
  check_status();
endtask

// Too few and too many training symbols
task automatic test_err_training_count();
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  for (int n = 0; n < N_LTF - 1; n++)
    est_gen_symbol(FLAG_TRAIN | (n == 0 ? FLAG_FIRST : 0), tag_of(60), RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, tag_of(60), RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, tag_of(60), RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 2, MOD_QPSK);
  est_gen_symbol(FLAG_TRAIN, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(FLAG_TRAIN, 0, RAW_RANDOM, FAULT_NONE, 0);
  raw_training(tag_of(61), RAW_RANDOM);
  est_gen_symbol(FLAG_TRAIN, tag_of(61), RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 1, MOD_QPSK);
  drain();
  check_status();
endtask

// A first-symbol flag on a data symbol, and symbols with no packet open
task automatic test_err_flags();
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(FLAG_TRAIN, 0, RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 2, MOD_QPSK);
  est_gen_symbol(FLAG_FIRST, tag_of(70), RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(FLAG_TRAIN, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TLAST_EARLY, 9);
  packets(1, 2, MOD_QPSK);
  drain();
  check_status();
endtask

// Tone map writes while a packet is held are refused and leave TMAP_INDEX; after the traffic they are taken
task automatic test_tmap_held();
  logic [31:0] index;
  traffic_knobs(0, READY_RANDOM, 80, READY_RANDOM, 20);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  write_reg(REG_TMAP_INDEX, 5);
  packets(1, 6, MOD_QPSK);
  while (fft_beats < N_TONES / 2) @(posedge clk);
  expect_write(REG_TMAP_DATA, 1, 1'b1);
  expect_read(REG_TMAP_INDEX, 5);
  while (fft_beats < N_LTF * N_TONES + N_TONES) @(posedge clk);
  expect_write(REG_TMAP_DATA, 'h5, 1'b1);
  wait_input_done();
  expect_write(REG_TMAP_DATA, 'h5, 1'b1);
  expect_read(REG_TMAP_INDEX, 5);
  drain();
  expect_write(REG_TMAP_DATA, 'h5, 1'b1);
  write_reg(REG_CMD, 1);
  repeat (50) @(posedge clk);
  expect_write(REG_TMAP_DATA, est_gen_tmap_entry(5), 1'b0);
  expect_read(REG_TMAP_INDEX, 6);
  packets(1, 1, MOD_QPSK);
  drain();
  check_status();
endtask

// Register writes during a packet apply from the next packet's first beat
task automatic test_reg_snapshot();
  int start;
  traffic_knobs(10, READY_RANDOM, 70, READY_RANDOM, 70);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 3, MOD_16QAM, CHAN_TAPS, 30.0, 4.0, 0.01);
  start = fft_beats;
  while (fft_beats < start + 3) @(posedge clk);
  configure('h02, 'h00000003, 'h0009, (32'h1 << 16) | 60, 'h0501, 'h0777);
  wait_input_done();
  packets(1, 3, MOD_16QAM, CHAN_TAPS, 30.0, 4.0, 0.01);
  start = fft_beats;
  while (fft_beats < start + N_LTF * N_TONES + 5) @(posedge clk);
  configure('h1D, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
  wait_input_done();
  packets(1, 2, MOD_16QAM, CHAN_TAPS);
  drain();
  check_status();
endtask

// Commit timing: never (time-out), on the last edge of the window, one edge late, tied high, random pulses
task automatic test_commit_timeout();
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  commit_mode = COMMIT_NEVER;
  packets(2, 2, MOD_QPSK);
  drain();
  write_reg(REG_COMMIT_TIMEOUT, 40);
  packets(2, 2, MOD_QPSK);
  drain();
  commit_mode = COMMIT_PULSE;
  commit_min  = 40;
  commit_max  = 40;
  packets(2, 2, MOD_QPSK);
  drain();
  commit_min = 41;
  commit_max = 41;
  packets(2, 2, MOD_QPSK);
  drain();
  commit_min = 1;
  commit_max = 1;
  packets(2, 2, MOD_QPSK);
  drain();
  commit_mode = COMMIT_RANDOM;
  packets(3, 2, MOD_QPSK);
  drain();
  check_status();
endtask

task automatic test_commit_tied();
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  commit_mode = COMMIT_TIED;
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(3, 3, MOD_QPSK);
  drain();
  check_status();
endtask

// CMD.CLOSE with no symbol in progress, within a data symbol, and with no packet open
task automatic test_close();
  int start;
  traffic_knobs(0, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_QPSK);
  wait_input_done();
  write_reg(REG_CMD, 1);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  wait_input_done();
  write_reg(REG_CMD, 1);
  packets(1, 2, MOD_QPSK);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  start = fft_beats;
  while (fft_beats < start + (N_LTF + 2) * N_TONES + 5) @(posedge clk);
  check("a symbol is in progress at the close", dh_est_dpi_in_symbol(), 1);
  write_reg(REG_CMD, 1);
  drain();
  check_status();
endtask

// CMD.CLOSE while the open packet is still in training
task automatic test_close_in_training();
  int start;
  traffic_knobs(0, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_QPSK);
  start = fft_beats;
  fft_enable = 1'b0;
  est_gen_clear();
  raw_training(tag_of(80), RAW_RANDOM);
  fft_enable = 1'b1;
  while (fft_beats < start + N_TONES + 3) @(posedge clk);
  pause_input();
  check("the packet is in training at the close", dh_est_dpi_packets(), 0);
  write_reg(REG_CMD, 1);
  fft_enable = 1'b1;
  wait_input_done();
  packets(1, 2, MOD_QPSK);
  drain();

  // Within a training symbol that is not the last: the packet is discarded after its TLAST
  start = fft_beats;
  raw_training(tag_of(81), RAW_RANDOM);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  while (fft_beats < start + N_TONES / 2) @(posedge clk);
  check("a training symbol is in progress at the close", dh_est_dpi_in_symbol(), 1);
  write_reg(REG_CMD, 1);
  drain();

  // Within the last training symbol: the set is sent and the packet ends
  start = fft_beats;
  raw_training(tag_of(82), RAW_RANDOM);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  while (fft_beats < start + (N_LTF - 1) * N_TONES + N_TONES / 2) @(posedge clk);
  check("the last training symbol is in progress at the close", dh_est_dpi_in_symbol(), 1);
  write_reg(REG_CMD, 1);
  packets(1, 1, MOD_QPSK);
  drain();
  check_status();
endtask

// Training that drives the channel to full scale: in the 2x2 build the LS mean of the first stream
// reaches 32767.5 and saturates, with and without smoothing
task automatic test_h_saturation();
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  for (int round = 0; round < 2; round++) begin
    if (round == 1)
      configure('h1C, 'h01020304, 0, (default_stream_signs() << 16) | 4, 'h0202, 'h0100);
    for (int n = 0; n < N_LTF; n++) est_gen_full_scale_training(n, tag_of(96 + round));
    est_gen_symbol(0, 0, RAW_EXTREME, FAULT_NONE, 0);
    est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
    wait_input_done();
  end
  drain();
  check_status();
endtask

// STATUS writes of one while input events set the same bits: one-beat symbols with no packet open, each
// setting NO_PACKET and TLAST at its beat
task automatic test_status_race();
  traffic_knobs(30, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  for (int n = 0; n < 300; n++) est_gen_symbol(0, 0, RAW_RANDOM, FAULT_TLAST_EARLY, 0);
  while (est_gen_pending() > 0) write_reg(REG_STATUS, (est_gen_random(2) ? 'h0A : 'h02));
  drain();
  $display("MEASURE STATUS writes at the edge of an input event: %0d", status_races);
  check("a STATUS write met an event at one edge", status_races > 0, 1);
  check_status();
endtask


// CMD.CLOSE after a packet went bad: the bad packet has already ended, so its symbols stay dropped
task automatic test_close_bad_packet();
  traffic_knobs(0, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 1, MOD_QPSK);
  est_gen_symbol(FLAG_FIRST, 0, RAW_RANDOM, FAULT_NONE, 0);
  pause_input();
  write_reg(REG_CMD, 1);
  fft_enable = 1'b1;
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 1, MOD_QPSK);
  drain();
  check_status();
endtask

// A new packet while the previous one is still in training: the unfinished one is discarded
task automatic test_restart_in_training();
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  for (int n = 0; n < N_LTF - 1; n++)
    est_gen_symbol(FLAG_TRAIN | (n == 0 ? FLAG_FIRST : 0), tag_of(85), RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 2, MOD_QPSK);
  est_gen_symbol(FLAG_TRAIN | FLAG_FIRST, tag_of(86), RAW_RANDOM, FAULT_NONE, 0);
  packets(1, 2, MOD_QPSK);
  drain();
  check_status();
endtask

// Reset of the estimator in training, with data waiting, then an APB access and a beat in the first cycle
task automatic test_reset();
  int start;
  traffic_knobs(5, READY_RANDOM, 60, READY_RANDOM, 30);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(2, 4, MOD_QPSK);
  start = fft_beats;
  while (fft_beats < start + N_TONES + N_TONES / 2) @(posedge clk);
  reset_pulse();
  pause_input();
  default_config();
  program_tmap();
  fft_enable = 1'b1;
  while (dh_est_dpi_y_pending() == 0 && est_gen_pending() > 0) @(posedge clk);
  repeat (est_gen_random(40)) @(posedge clk);
  reset_pulse(5);
  pause_input();
  default_config();
  program_tmap();
  fft_enable = 1'b1;
  drain();
  check_status();

  // Access phase and a first-symbol beat in the first cycle after reset
  fft_enable = 1'b0;
  est_gen_clear();
  packets(1, 2, MOD_QPSK);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= REG_ID;
  fft_enable = 1'b1;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  check("pready in the first cycle after reset", pready, 1);
  check("s_fft_tready in the first cycle after reset", s_fft_tready, 1);
  check("ID read in the first cycle after reset", prdata, ID_VALUE);
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  wait_input_done();
  drain();
  check_status();

  // An APB write cut by reset in its access phase is abandoned
  fork
    begin
      logic [31:0] rdata;
      logic err;
      apb(1'b1, REG_NOISE_VAR, 'h4321, rdata, err);
    end
  join_none
  @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  repeat (3) @(posedge clk);
  commit_timeout_reg = 256;
  expect_read(REG_NOISE_VAR, 'h100);

  // The tone map is null again, so the packet above sent nothing; program it and run one more
  check("no m_chan beat from a null map", dh_est_dpi_chan_pending(), 0);
  default_config();
  program_tmap();
  packets(1, 2, MOD_QPSK);
  drain();
  check_status();
endtask

// Reset values, legality, read-only and unmapped addresses, W1C and the interrupt
task automatic test_registers();
  logic [31:0] data;
  expect_read(REG_ID, ID_VALUE);
  expect_read(REG_VERSION, VERSION_VALUE);
  expect_read(REG_BUILD, N_ANT | (N_SLOTS << 8) | (N_TONES << 16));
  expect_read(REG_CTRL, 'h1D);
  expect_read(REG_CMD, 0);
  expect_read(REG_TAPS, 'h01020304);
  expect_read(REG_NOISE_VAR, 'h100);
  expect_read(REG_PILOT_SIGNS, 0);
  expect_read(REG_PILOT_CFG, (default_stream_signs() << 16) | 4);
  expect_read(REG_LOOP_GAIN, 'h0202);
  expect_read(REG_COMMIT_TIMEOUT, 256);
  expect_read(REG_TMAP_INDEX, 0);
  expect_read(REG_TMAP_DATA, 0);
  expect_read(REG_TMAP_COUNT, 0);
  expect_read(REG_STATUS, 0);
  expect_read(REG_IRQ_ENABLE, 0);
  for (int a = REG_CNT_SETS; a <= REG_LAST_SLOPE; a += 4) expect_read(a, 0);

  // Fields, widths and legality
  expect_write(REG_CTRL, 'hFFFF_FFE2, 1'b0);
  expect_read(REG_CTRL, 'h02);
  expect_write(REG_TAPS, 0, 1'b1);
  expect_read(REG_TAPS, 'h01020304);
  expect_write(REG_TAPS, 'h0100_0000, 1'b0);
  expect_write(REG_NOISE_VAR, 'hABCD_1234, 1'b0);
  expect_read(REG_NOISE_VAR, 'h1234);
  expect_write(REG_PILOT_SIGNS, 'h1234_5678, 1'b0);
  expect_read(REG_PILOT_SIGNS, 'h5678);
  expect_write(REG_PILOT_CFG, 'h00FF_007F, 1'b1);
  expect_write(REG_PILOT_CFG, 'hFFFF_FF7E, 1'b0);
  expect_read(REG_PILOT_CFG, ((32'h1 << N_ANT) - 1) << 16 | 'h7E);
  expect_write(REG_LOOP_GAIN, 'h0018, 1'b1);
  expect_write(REG_LOOP_GAIN, 'h1800, 1'b1);
  expect_write(REG_LOOP_GAIN, 'hFFFF_1717, 1'b0);
  expect_read(REG_LOOP_GAIN, 'h1717);
  expect_write(REG_COMMIT_TIMEOUT, 0, 1'b1);
  expect_write(REG_COMMIT_TIMEOUT, 'h1_0000, 1'b1);
  expect_write(REG_COMMIT_TIMEOUT, 'h1_0001, 1'b0);
  expect_read(REG_COMMIT_TIMEOUT, 1);
  write_reg(REG_COMMIT_TIMEOUT, 256);
  expect_write(REG_IRQ_ENABLE, 'hFFFF_FFFF, 1'b0);
  expect_read(REG_IRQ_ENABLE, 'h1FF);

  // Read-only and unmapped addresses
  foreach (STATUS_REGS[i])
    if (STATUS_REGS[i] != REG_STATUS && STATUS_REGS[i] != REG_TMAP_INDEX)
      expect_write(STATUS_REGS[i], 'h55, 1'b1);
  expect_write(REG_ID, 0, 1'b1);
  expect_write(REG_VERSION, 0, 1'b1);
  expect_write(REG_BUILD, 0, 1'b1);
  expect_write(REG_CMD, 0, 1'b0);
  expect_read('h06C, 0, 1'b1);
  expect_read('hFFC, 0, 1'b1);
  expect_write('h06C, 1, 1'b1);
  expect_write('h800, 1, 1'b1);
  expect_read(REG_ID, ID_VALUE);

  // Tone map window: legality, increment and wrap, the pilot limit
  expect_write(REG_TMAP_INDEX, N_TONES, 1'b1);
  expect_write(REG_TMAP_INDEX, N_TONES - 1, 1'b0);
  expect_write(REG_TMAP_DATA, 'h03, 1'b1);
  expect_write(REG_TMAP_DATA, 'h0C, 1'b1);
  expect_read(REG_TMAP_INDEX, N_TONES - 1);
  expect_write(REG_TMAP_DATA, 'hFFFF_FFF5, 1'b0);
  expect_read(REG_TMAP_INDEX, 0);
  write_reg(REG_TMAP_INDEX, N_TONES - 1);
  expect_read(REG_TMAP_DATA, 'h15);
  expect_read(REG_TMAP_INDEX, N_TONES - 1);
  write_reg(REG_TMAP_INDEX, 0);
  for (int m = 0; m < MAX_PILOTS; m++) expect_write(REG_TMAP_DATA, 'h06, 1'b0);
  expect_write(REG_TMAP_DATA, 'h06, 1'b1);
  expect_write(REG_TMAP_DATA, 'h01, 1'b0);
  expect_read(REG_TMAP_COUNT, (MAX_PILOTS << 16) | 2);
  write_reg(REG_TMAP_INDEX, 3);
  expect_write(REG_TMAP_DATA, 'h02, 1'b0);
  write_reg(REG_TMAP_INDEX, 3);
  expect_write(REG_TMAP_DATA, 'h00, 1'b0);
  write_reg(REG_TMAP_INDEX, MAX_PILOTS + 1);
  expect_write(REG_TMAP_DATA, 'h12, 1'b0);
  expect_read(REG_TMAP_COUNT, (MAX_PILOTS << 16) | 2);

  // Events, W1C and irq_o: a data symbol with no packet open, a training symbol with none
  expect_write(REG_IRQ_ENABLE, 0, 1'b0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  est_gen_symbol(FLAG_TRAIN, 0, RAW_RANDOM, FAULT_TONE_ORDER, 2);
  drain();
  expect_read(REG_STATUS, 'h09);
  check("irq_o with no enable", irq, 0);
  write_reg(REG_IRQ_ENABLE, 'h08);
  @(posedge clk);
  check("irq_o enabled", irq, 1);
  expect_write(REG_STATUS, 'h01, 1'b0);
  expect_read(REG_STATUS, 'h08);
  @(posedge clk);
  check("irq_o after clearing another bit", irq, 1);
  expect_write(REG_STATUS, 'hFFFF_FFF8, 1'b0);
  expect_read(REG_STATUS, 0);
  @(posedge clk);
  check("irq_o after clearing", irq, 0);
  expect_read(REG_CNT_DROPPED, 2);
  check_status();
endtask

// Addresses that are not a multiple of four are not mapped
task automatic test_apb_unaligned();
  expect_read('h001, 0, 1'b1);
  expect_read('h00E, 0, 1'b1);
  expect_write('h00D, 'h00, 1'b1);
  expect_write('h016, 'h00, 1'b1);
  expect_read(REG_CTRL, 'h1D);
  expect_read(REG_TAPS, 'h01020304);
endtask

// Purely random samples: random maps, taps and settings, saturation, and random faults
task automatic test_random_corner();
  traffic_knobs(15, READY_RANDOM, 60, READY_RANDOM, 60);
  commit_mode = COMMIT_RANDOM;
  for (int round = 0; round < 4; round++) begin
    int ctrl = est_gen_random(32);
    int taps = est_gen_random(
        256
    ) | (est_gen_random(
        256
    ) << 8) | (est_gen_random(
        256
    ) << 16) | (est_gen_random(
        256
    ) << 24);
    if (taps == 0) taps = 1;
    configure(ctrl, taps, est_gen_random(65536), (est_gen_random(256) << 16) | est_gen_random(127),
              est_gen_random(24) | (est_gen_random(24) << 8), est_gen_random(65536));
    setup_map(round == 0 ? MAP_EDGES : MAP_RANDOM, est_gen_random(3), est_gen_random(2),
              est_gen_random(17));
    for (int p = 0; p < 3; p++) begin
      raw_training(tag_of(100 + round * 4 + p), (p == 1) ? RAW_EXTREME : RAW_RANDOM);
      for (int n = 0; n < 3; n++) begin
        int fault = (est_gen_random(6) == 0) ? 1 + est_gen_random(4) : FAULT_NONE;
        est_gen_symbol(0, 0, (n == 1) ? RAW_EXTREME : RAW_RANDOM, fault, est_gen_random(N_TONES));
      end
    end
    if (round == 1) begin
      packets(1, 2, MOD_256QAM, CHAN_PER_TONE, 10.0);
      est_gen_symbol(FLAG_TRAIN, 0, RAW_ZERO, FAULT_NONE, 0);
    end
    drain();
  end
  check_status();
endtask

// One, two, three and sixteen pilots, then three adjacent pilots (Q of 2) under random samples
task automatic test_pilot_counts();
  int counts[4] = '{1, 2, 3, 16};
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  foreach (counts[i]) begin
    setup_map(MAP_STANDARD, TRAIN_ALL, 1, counts[i]);
    packets(1, 3, MOD_16QAM, CHAN_TAPS, 30.0, 12.0, 0.05);
  end
  void'(est_gen_tmap(MAP_STANDARD, TRAIN_ALL, 1, 0));
  for (int k = N_TONES / 4; k < N_TONES / 4 + 3; k++) void'(est_gen_set_tmap_entry(k, 'h06));
  close_open_packet();
  program_tmap();
  raw_training(tag_of(95), RAW_RANDOM);
  for (int n = 0; n < 8; n++) est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  drain();
  check_status();
endtask

// Maps without data tones: empty sets and data symbols without vectors, then pilots alone
task automatic test_empty_map();
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_EMPTY, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_QPSK);
  packets(1, 0, MOD_QPSK);
  drain();
  void'(est_gen_tmap(MAP_STANDARD, TRAIN_ALL, 1, -1));
  for (int k = 0; k < N_TONES; k++)
    if ((est_gen_tmap_entry(k) & 3) == 1)
      void'(est_gen_set_tmap_entry(k, est_gen_tmap_entry(k) & 'h1C));
  close_open_packet();
  program_tmap();
  packets(1, 3, MOD_QPSK, CHAN_TAPS, 30.0, 5.0);
  drain();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_QPSK);
  drain();
  check_status();
endtask

// Random packets, faults, settings, closes and output pacing, many in a row
task automatic test_random_mix();
  int rounds = (N_TONES >= 1024) ? 6 : 40;
  traffic_knobs(est_gen_random(30), READY_RANDOM, 30 + est_gen_random(70), READY_BURSTS,
                20 + est_gen_random(60));
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  for (int round = 0; round < rounds; round++) begin
    int choice = est_gen_random(14);
    case (choice)
      0: begin
        configure(est_gen_random(32), 1 + est_gen_random(32'h7FFF_FFFF), est_gen_random(65536),
                  (est_gen_random(256) << 16) | est_gen_random(127), est_gen_random(24
                  ) | (est_gen_random(24) << 8), est_gen_random(65536));
      end
      1:
      est_gen_symbol(est_gen_random(2) ? FLAG_TRAIN : 0, 0, RAW_RANDOM, 1 + est_gen_random(4),
                     est_gen_random(N_TONES));
      2: est_gen_symbol(FLAG_FIRST, tag_of(round), RAW_RANDOM, FAULT_NONE, 0);
      3: begin
        wait_input_done();
        write_reg(REG_CMD, 1);
      end
      4: begin
        commit_mode = est_gen_random(4);
        commit_min  = 1 + est_gen_random(100);
        commit_max  = commit_min + est_gen_random(200);
      end
      5: begin
        for (int n = 0; n < 1 + est_gen_random(N_LTF); n++)
        est_gen_symbol(FLAG_TRAIN | (n == 0 ? FLAG_FIRST : 0), tag_of(round), RAW_RANDOM,
                       FAULT_NONE, 0);
        est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
      end
      6:
      traffic_knobs(est_gen_random(50), est_gen_random(3), 10 + est_gen_random(90), est_gen_random(3
                    ), 5 + est_gen_random(95));
      7: begin
        // Packets without data symbols, then one with data, which takes a context that one of them held
        packets(2 + est_gen_random(2), 0, MOD_QPSK, est_gen_random(3));
        packets(1, 1 + est_gen_random(3), est_gen_random(6), est_gen_random(3),
                10.0 + est_gen_random(30), est_gen_random(20) - 10.0, 0.01, 0.5);
      end
      8: begin
        // Every data symbol malformed and dropped, so the packet has no data
        int count = 1 + est_gen_random(3);
        packets(1, 0, MOD_QPSK, est_gen_random(3));
        for (int n = 0; n < count; n++) begin
          int fault = 1 + est_gen_random(4);
          int position = est_gen_random(fault == FAULT_TLAST_EARLY ? N_TONES - 1 : N_TONES);
          est_gen_symbol(0, 0, RAW_RANDOM, fault, position);
        end
      end
      default:
      packets(1, est_gen_random(6), est_gen_random(6), est_gen_random(3), 10.0 + est_gen_random(30),
              est_gen_random(20) - 10.0, 0.01, 0.5);
    endcase
  end
  commit_mode = COMMIT_PULSE;
  commit_min  = 20;
  commit_max  = 160;
  drain(4_000_000);
  check_status();
endtask

// Full-size map of the default build
task automatic test_full_size();
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  configure('h1D, 'h01020304, 'h5A5A, (default_stream_signs() << 16) | 9, 'h0202, 'h0100);
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(2, 3, MOD_256QAM, CHAN_TAPS, 35.0, 10.0, 0.003, 1.0);
  drain();
  check_status();
endtask

// Context of a set, by its number since reset
function automatic int context_of_set(input int index);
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
  if (!dh_est_dpi_packet_info(
          index, ctx, tag, n_pilots, kbar, q_zero, inv_q, q_bits, nvar, noise_sum, noise_count
      ))
    return -1;
  return ctx;
endfunction

// Cycles of the packet openings and set TLAST beats, from the first opening, and the context of each set
task automatic report_contexts();
  string text = "MEASURE packets opened at cycles";
  foreach (packet_opened_at[i])
    text = {text, $sformatf(" %0d", packet_opened_at[i] - packet_opened_at[0])};
  text = {text, ", set TLAST beats at"};
  foreach (set_sent_at[i]) text = {text, $sformatf(" %0d", set_sent_at[i] - packet_opened_at[0])};
  text = {text, ", contexts of the sets"};
  for (int p = 0; p < dh_est_dpi_packets(); p++)
    text = {text, $sformatf(" %0d", context_of_set(p))};
  $display("%s", text);
endtask

// Two packets without data symbols, then one with a data symbol, back to back at one beat a cycle with
// commit tied high. The third packet's first beat comes when context 0 is about to be freed, near the end
// of the first packet's channel pass.
task automatic test_context_reuse_no_data();
  traffic_knobs(0, READY_HIGH, 100, READY_HIGH, 100);
  commit_mode = COMMIT_TIED;
  default_config();
  setup_map(MAP_SPREAD, TRAIN_ALL, 1, -1);
  packets(2, 0, MOD_16QAM, CHAN_TAPS, 30.0);
  packets(1, 1, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  drain(50_000);
  report_contexts();
  check("packets opened", packet_opened_at.size(), 3);
  check("second packet opened one training length after the first",
        packet_opened_at[1] - packet_opened_at[0], N_LTF * N_TONES);
  check("third packet in context 0", context_of_set(2), 0);
  check_status();
endtask

// Packets of 2 and 0 data symbols, one discarded after its first training symbol, then one of 2, back to
// back with commit tied high: the last packet takes the context of the packet without data symbols
task automatic test_context_reuse_discarded();
  traffic_knobs(0, READY_HIGH, 100, READY_HIGH, 100);
  commit_mode = COMMIT_TIED;
  default_config();
  setup_map(MAP_SPREAD, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  packets(1, 0, MOD_16QAM, CHAN_TAPS, 30.0);
  est_gen_symbol(FLAG_TRAIN | FLAG_FIRST, tag_of(next_tag), RAW_RANDOM, FAULT_NONE, 0);
  next_tag++;
  packets(1, 2, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  drain(60_000);
  report_contexts();
  check("packets opened", packet_opened_at.size(), 4);
  check("sets", dh_est_dpi_packets(), 3);
  check("last packet in context 1", context_of_set(2), 1);
  check_status();
endtask

// A register write, then a tone map write, at the edge that accepts a first-symbol beat
task automatic same_edge_write(input logic [ADDR_W-1:0] addr, input logic [31:0] value,
                               input bit refused);
  bit [SAMPLES_W-1:0] data;
  int user;
  int last;
  fft_manual = 1'b1;
  void'(est_gen_next(data, user, last));
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= addr;
  pwdata <= value;
  @(posedge clk);
  penable <= 1'b1;
  s_fft_tvalid <= 1'b1;
  s_fft_tdata <= data;
  s_fft_tuser <= user[FFT_USER_W-1:0];
  s_fft_tlast <= last[0];
  @(posedge clk);
  check("first-symbol beat accepted at the write's edge", s_fft_tready, 1);
  check("write completes at the beat's edge", pready, 1);
  check("PSLVERR of the write at the beat's edge", pslverr, refused);
  psel <= 1'b0;
  penable <= 1'b0;
  s_fft_tvalid <= 1'b0;
  #0.2;
  fft_manual = 1'b0;
endtask

// CMD.CLOSE at the edge that accepts a data symbol's first beat: the symbol belongs to the packet
task automatic test_close_same_edge();
  traffic_knobs(0, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 1, MOD_QPSK);
  wait_input_done();
  repeat (5) @(posedge clk);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  same_edge_write(REG_CMD, 1, 1'b0);
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  drain();
  check_status();
endtask

// A COMMIT_TIMEOUT write at the edge that accepts a set's TLAST beat: the set keeps the old value, so
// with no commit its vectors wait the old 256 cycles, not the new 30
task automatic test_timeout_same_edge();
  traffic_knobs(0, READY_MANUAL, 0, READY_HIGH, 100);
  commit_mode = COMMIT_NEVER;
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_QPSK);

  // Every beat of the set but the TLAST beat, the last few one at a time
  while (dh_est_dpi_chan_pending() == 0) @(posedge clk);
  while (dh_est_dpi_chan_pending() > 4) begin
    manual_ready = 1'b1;
    @(posedge clk);
    #0.1;
  end
  manual_ready = 1'b0;
  repeat (3) @(posedge clk);
  while (dh_est_dpi_chan_pending() > 1) begin
    #0.1;
    manual_ready = 1'b1;
    @(posedge clk);
    #0.1;
    manual_ready = 1'b0;
    repeat (2) @(posedge clk);
  end
  while (!(m_chan_tvalid && m_chan_tlast)) @(posedge clk);

  // The write's access phase and the TLAST beat's ready in one cycle
  #0.1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = REG_COMMIT_TIMEOUT;
  pwdata = 30;
  manual_ready = 1'b1;
  @(posedge clk);
  #0.1;
  penable = 1'b1;
  manual_ready = 1'b0;
  @(posedge clk);
  check("TLAST accepted at the write's edge", m_chan_tvalid && m_chan_tready && m_chan_tlast, 1);
  check("write completes at the TLAST edge", pready, 1);
  #0.1;
  psel = 1'b0;
  penable = 1'b0;
  commit_timeout_reg = 256;
  drain();
  check_status();
endtask

task automatic test_same_edge();
  traffic_knobs(0, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  packets(1, 2, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  same_edge_write(REG_CTRL, 'h11, 1'b0);
  drain();
  packets(1, 2, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  same_edge_write(REG_TAPS, 'h00000001, 1'b0);
  drain();
  packets(1, 2, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  same_edge_write(REG_PILOT_CFG, 'h00030000 | 77, 1'b0);
  drain();
  write_reg(REG_CMD, 1);
  repeat (50) @(posedge clk);
  write_reg(REG_TMAP_INDEX, 9);
  packets(1, 2, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  same_edge_write(REG_TMAP_DATA, 'h01, 1'b1);
  expect_read(REG_TMAP_INDEX, 9);
  packets(1, 1, MOD_16QAM, CHAN_TAPS, 30.0, 3.0);
  drain();
  check_status();
endtask

// Data symbols whose rotated parts land on the ends of the 16-bit range: -32768, -32767 and 32767 leave
// unsaturated and uncounted, while -32769, 32768 and beyond saturate and count once a beat. The phase is zero
// without pilots, then set by one pilot at several angles, among them a quarter turn.
task automatic test_y_saturation();
  int pilots[6][2] = '{
      '{7000, 4000},
      '{-3000, 7500},
      '{-6000, -5000},
      '{8000, -200},
      '{5000, 5000},
      '{0, 8000}
  };
  traffic_knobs(5, READY_RANDOM, 80, READY_RANDOM, 80);
  configure('h00, 'h01020304, 0, default_stream_signs() << 16, 'h0202, 'h0100);
  for (int round = 0; round <= $size(pilots); round++) begin
    if (round <= 1) setup_map(MAP_STANDARD, TRAIN_ALL, 0, round);
    for (int with_saturation = 0; with_saturation < 2; with_saturation++) begin
      int tag = tag_of(next_tag);
      int phase;
      int exact_minimum;
      int saturated;
      logic [31:0] count_before;
      logic [31:0] status;
      read_reg(REG_CNT_SATURATION, count_before);
      write_reg(REG_STATUS, 32'(1) << ST_SATURATION);
      saturated = est_gen_rotation_edges(
          tag,
          8192,
          round == 0 ? 0 : pilots[round-1][0],
          round == 0 ? 0 : pilots[round-1][1],
          with_saturation,
          phase,
          exact_minimum
      );
      next_tag++;
      check("rotation edge symbol built", saturated >= 0, 1);
      check("parts landing exactly on -32768", exact_minimum > 0, 1);
      check("saturating beats", saturated > 0, with_saturation);
      drain();
      expect_read(REG_LAST_PHASE, phase);
      expect_read(REG_CNT_SATURATION, count_before + saturated);
      read_reg(REG_STATUS, status);
      check("STATUS.SATURATION", status[ST_SATURATION], saturated > 0);
    end
  end
  check_status();
endtask

// Waits, at most limit cycles, until the driver has no beat left; it returns at a falling edge, where the
// driver's last assignments have settled
task automatic wait_input_within(input int limit);
  int start = cycle;
  do @(negedge clk); while ((est_gen_pending() > 0 || s_fft_tvalid) && cycle - start <= limit);
  if (est_gen_pending() > 0 || s_fft_tvalid)
    fail($sformatf("input not taken in %0d cycles", limit));
endtask

// A data symbol at one beat a cycle, with a CMD.CLOSE write whose access phase completes at the edge that
// accepts beat position of the symbol
task automatic symbol_with_close(input int position);
  bit [SAMPLES_W-1:0] data;
  int user;
  int last;
  wait_input_within(200_000);
  fft_manual = 1'b1;
  est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  @(posedge clk);
  if (position == 0) begin
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= REG_CMD;
    pwdata <= 1;
    @(posedge clk);
  end
  for (int n = 0; n < N_TONES; n++) begin
    void'(est_gen_next(data, user, last));
    s_fft_tvalid <= 1'b1;
    s_fft_tdata  <= data;
    s_fft_tuser  <= user[FFT_USER_W-1:0];
    s_fft_tlast  <= last[0];
    if (n + 1 == position) begin
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b1;
      paddr <= REG_CMD;
      pwdata <= 1;
    end
    if (n == position) penable <= 1'b1;
    @(negedge clk);
    check($sformatf("beat %0d of the closing symbol taken at once", n), s_fft_tready, 1);
    if (n == position) check("close completes at the beat's edge", psel && penable && pready, 1);
    @(posedge clk);
    if (n == position) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end
  end
  s_fft_tvalid <= 1'b0;
  #0.2;
  fft_manual = 1'b0;
endtask

// CMD.CLOSE within a data symbol, at its first beat and at its TLAST beat, so that the symbol and the end
// of its packet are queued together. Each later packet takes a context that such an end must free, and a
// tone map write after the traffic must be taken.
task automatic test_close_symbol_end();
  int positions[3] = '{N_TONES / 2, N_TONES - 1, 0};
  traffic_knobs(0, READY_RANDOM, 80, READY_RANDOM, 80);
  default_config();
  setup_map(MAP_STANDARD, TRAIN_ALL, 1, -1);
  foreach (positions[i]) begin
    packets(1, 1 + i % 2, MOD_QPSK, CHAN_TAPS, 30.0, 3.0);
    symbol_with_close(positions[i]);
    est_gen_symbol(0, 0, RAW_RANDOM, FAULT_NONE, 0);
  end
  for (int p = 0; p < 3; p++) begin
    packets(1, 1 + p, MOD_QPSK, CHAN_TAPS, 30.0, 3.0);
    wait_input_within(200_000);
    write_reg(REG_CMD, 1);
  end
  drain();
  write_reg(REG_TMAP_INDEX, 7);
  expect_write(REG_TMAP_DATA, est_gen_tmap_entry(7), 1'b0);
  expect_read(REG_TMAP_INDEX, 8);
  check_status();
endtask

task automatic run_test(input string name);
  case (name)
    "smoke": test_smoke();
    "modulations": test_modulations();
    "smoothing": test_smoothing();
    "band_edges": test_band_edges();
    "training_2x": test_training_2x();
    "noise": test_noise();
    "zero_pilots": test_zero_pilots();
    "long_ramp": test_long_ramp();
    "back_to_back": test_back_to_back();
    "detector_pace": test_detector_pace();
    "three_in_flight": test_three_in_flight();
    "no_data_packet": test_no_data_packet();
    "err_tone_order": test_err_tone_order();
    "err_tlast": test_err_tlast();
    "err_training_count": test_err_training_count();
    "err_flags": test_err_flags();
    "tmap_held": test_tmap_held();
    "reg_snapshot": test_reg_snapshot();
    "commit_timeout": test_commit_timeout();
    "commit_tied": test_commit_tied();
    "close": test_close();
    "close_in_training": test_close_in_training();
    "close_bad_packet": test_close_bad_packet();
    "restart_in_training": test_restart_in_training();
    "reset": test_reset();
    "registers": test_registers();
    "same_edge": test_same_edge();
    "close_same_edge": test_close_same_edge();
    "timeout_same_edge": test_timeout_same_edge();
    "random_corner": test_random_corner();
    "full_size": test_full_size();
    "context_reuse_no_data": test_context_reuse_no_data();
    "context_reuse_discarded": test_context_reuse_discarded();
    "empty_map": test_empty_map();
    "pilot_counts": test_pilot_counts();
    "h_saturation": test_h_saturation();
    "status_race": test_status_race();
    "random_mix": test_random_mix();
    "apb_unaligned": test_apb_unaligned();
    "y_saturation": test_y_saturation();
    "close_symbol_end": test_close_symbol_end();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
