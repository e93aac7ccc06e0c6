// Tests of tb_est_e2e, one task each, chosen by +test=NAME

// Mixed modulations through both blocks with random gaps and backpressure
task automatic test_e2e_smoke();
  fft_gap_pct = 10;
  llr_mode = READY_RANDOM;
  llr_pct = 70;
  est_default_config();
  detector_config();
  setup_map();
  packet(2, MOD_QPSK);
  packet(2, MOD_16QAM);
  packet(2, MOD_64QAM);
  packet(1, MOD_256QAM, CHAN_TAPS, 35.0);
  drain();
  $display("MEASURE commit latency max %0d cycles after TLAST", commit_latency_max);
  check_new_sets(0, 3);
  check_status();
endtask

// Packets back to back, each with its own channel: every vector, the first ones included, is detected
// with its own packet's set, and the bank alternates
task automatic test_e2e_new_set();
  int modulations[4] = '{MOD_16QAM, MOD_QPSK, MOD_64QAM, MOD_16QAM};
  fft_gap_pct = 0;
  llr_mode = READY_HIGH;
  est_default_config();
  detector_config();
  setup_map();
  for (int p = 0; p < 8; p++)
    packet(1 + p % 2, modulations[p%4], p % 3 == 0 ? CHAN_PER_TONE : CHAN_TAPS);
  drain();
  $display("MEASURE commit latency max %0d cycles after TLAST", commit_latency_max);
  for (int p = 0; p < 8; p++)
    $display(
        "packet %0d: %0d vectors, %0d with its own set, bank %0d",
        p,
        packet_accepted[p],
        packet_own_set[p],
        packet_bank[p]
    );
  check_new_sets(0, 7);
  check_status();
endtask

// The detector alone is reset after it has taken a set's TLAST beat and before its commit: the estimator
// times out, releases the packet's vectors (which the detector flags as having no set), and the next
// packet goes through
task automatic test_e2e_detector_reset();
  logic [31:0] data;
  int reset_delay = 8;
  fft_gap_pct = 0;
  llr_mode = READY_HIGH;
  est_default_config();
  detector_config();
  setup_map();
  packet(2, MOD_16QAM);
  packet(2, MOD_QPSK);
  packet(2, MOD_64QAM);
  packet(1, MOD_16QAM);

  // Inside the commit window of packet 1's set
  wait (set_tlast_seen == 2);
  repeat (reset_delay) @(posedge clk);
  check("commit of packet 1's set pending when the detector is reset", det_set_pending, 1);
  @(negedge clk);
  det_rst_n = 1'b0;
  repeat (4) @(negedge clk);
  det_rst_n = 1'b1;

  // An access in the first cycle after the reset ends
  det_read(dh_reg_pkg::REG_BANK_STATE, data);
  check("detector BANK_STATE active bank and set after its reset", data[1:0], 2'b01);
  detector_config();

  drain();
  $display("MEASURE %0d vectors lost in the detector's reset, commit latency max %0d",
           lost_in_reset, commit_latency_max);
  est_read(dh_est_reg_pkg::REG_CNT_TIMEOUTS, data);
  check("estimator TIMEOUTS", data, 1);
  est_read(dh_est_reg_pkg::REG_STATUS, data);
  check("estimator STATUS.COMMIT_TIMEOUT", data[dh_est_reg_pkg::ST_TIMEOUT], 1);
  check("vectors of packet 0 accepted", packet_accepted[0], packet_vectors[0]);
  check("vectors of packet 0 detected with its own set", packet_own_set[0], packet_vectors[0]);
  check("vectors of packet 1 accepted", packet_accepted[1], packet_vectors[1]);
  check("vectors of packet 1 flagged with no set", packet_no_set[1], packet_vectors[1]);
  check_new_sets(2, 3);
  check_status();
endtask

// The estimator alone is reset in the middle of packet 1's first data symbol: what it holds of packets 0 and
// 1 is lost, the input resumes in the middle of that symbol, and packets 2 and 3 go through with their own
// sets after the registers and the map are written again. The input is held at packet 2's first beat
// meanwhile, because the map is written only while the estimator holds no packet.
task automatic test_e2e_estimator_reset();
  logic [31:0] data;
  int first_bank;
  int packet_2_start = (N_LTF + 2 + N_LTF + 2) * N_TONES;
  fft_gap_pct = 0;
  llr_mode = READY_RANDOM;
  llr_pct = 80;
  est_default_config();
  detector_config();
  setup_map();
  packet(2, MOD_16QAM);
  packet(2, MOD_QPSK);
  packet(2, MOD_64QAM);
  packet(1, MOD_16QAM);
  fft_hold_at = packet_2_start;

  wait (fft_beats == (N_LTF + 2 + N_LTF) * N_TONES + N_TONES / 2);
  @(negedge clk);
  $display(
      "MEASURE estimator reset at cycle %0d with %0d sets sent, %0d vectors accepted, TUSER 0x%0h held",
      cycle, set_tlast_seen, vectors_accepted, s_fft_tuser);
  est_rst_n = 1'b0;
  repeat (3) @(negedge clk);
  est_rst_n = 1'b1;

  // An access in the first cycle after the reset ends, then the registers and the map again
  est_read(dh_est_reg_pkg::REG_ID, data);
  check("estimator ID after its reset", data, dh_est_reg_pkg::ID_VALUE);
  est_default_config();
  wait (fft_beats == packet_2_start);
  repeat (10) @(posedge clk);
  program_map();
  fft_hold_at = -1;

  drain();
  first_bank = packet_bank.exists(0) ? 1 : 0;
  $display("MEASURE packets 0 and 1: %0d and %0d vectors accepted, packet 2's set in bank %0d",
           packet_accepted.exists(0) ? packet_accepted[0] : 0, packet_accepted.exists(1
           ) ? packet_accepted[1] : 0, first_bank);
  check_new_sets(2, 3, first_bank);
  check_status();
endtask

// m_llr held back in bursts so that three packets are in flight and a first-symbol beat waits for a context
task automatic test_e2e_backpressure();
  int modulations[3] = '{MOD_QPSK, MOD_64QAM, MOD_16QAM};
  fft_gap_pct = 0;
  llr_mode = READY_BURSTS;
  llr_pct = 3;
  est_default_config();
  detector_config();
  setup_map();
  for (int p = 0; p < 7; p++) packet(1 + p % 2, modulations[p%3], CHAN_FLAT);
  drain();
  $display(
      "MEASURE s_fft stall cycles %0d, of them %0d on a first-symbol beat waiting for a context",
      fft_stalls, ctx_waits);
  check("a first-symbol beat waited for a context", ctx_waits > 0, 1);
  check_new_sets(0, 6);
  check_status();
endtask

// A long packet with a carrier ramp, phase noise and a slope that grows by 0.35 degrees a tone every symbol,
// so that the outer pilots of the 64-tone map (tone 21 from the centre) turn by about 0.13 rad more every
// symbol, as at 40 ppm in the 1,024-tone map. Beside the bit-exact checks, the hard decisions must get at
// least 99 % of the bits sent right at 30 dB: a loop that loses lock inverts whole symbols. With slope
// tracking off the first 120 symbols of the same packet must miss that bound, which shows that the check
// can tell. Every seventh
// data tone and both band edges are kept, so that a symbol takes about as many detector cycles as input
// cycles.
task automatic long_packet(input bit slope_on, input int n_data);
  real error_rate;
  hard_check = 1'b1;
  fft_gap_pct = 0;
  llr_mode = READY_HIGH;
  est_default_config(slope_on ? 'h1C : 'h18);
  detector_config();
  setup_map(7);
  packet(n_data, MOD_16QAM, CHAN_TAPS, 30.0, 10.0, 0.35, 1.0);
  drain();
  error_rate = hard_bits > 0 ? real'(hard_bit_errors) / real'(hard_bits) : 1.0;
  $display("MEASURE hard-decision bit errors %0d of %0d (rate %0.5f, bound 0.01)", hard_bit_errors,
           hard_bits, error_rate);
  check("hard decisions counted", hard_bits, n_data * data_tones * N_ANT * 4);
  if (slope_on) check("hard-decision bit error rate at most 1 %", error_rate <= 0.01, 1);
  else
    check("hard-decision bit error rate above 1 % with slope tracking off", error_rate > 0.01, 1);
  check_new_sets(0, 0);
  check_status();
endtask

task automatic run_test(input string name);
  case (name)
    "e2e_smoke": test_e2e_smoke();
    "e2e_new_set": test_e2e_new_set();
    "e2e_detector_reset": test_e2e_detector_reset();
    "e2e_estimator_reset": test_e2e_estimator_reset();
    "e2e_backpressure": test_e2e_backpressure();
    "e2e_long": long_packet(1'b1, 300);
    "e2e_long_slope_off": long_packet(1'b0, 120);
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
