// Top-level tests, selected by name
package dh_tb_test_pkg;

  import dh_pkg::*;
  import dh_reg_pkg::*;
  import dh_dpi_pkg::*;
  import dh_tb_pkg::*;
  import dh_tb_scoreboard_pkg::*;
  import dh_tb_env_pkg::*;
  import dh_tb_register_test_pkg::*;

  // Exact ML decisions (dv/cmodel/dh_ml_search.c): the ML bit of each used lane, and a mask of the lanes
  // whose ML decision wins by more than the rounding of the datapath can move
  import "DPI-C" function void dh_dpi_ml_bits(
    input int h_re[N_ANT*N_ANT],
    input int h_im[N_ANT*N_ANT],
    input int y_re[N_ANT],
    input int y_im[N_ANT],
    input int modulation[N_ANT],
    output bit [LLR_KEEP_W-1:0] bits,
    output bit [LLR_KEEP_W-1:0] mask
  );

  class dh_tb_tests extends dh_tb_register_tests;

    function new(virtual dh_tb_ctrl_if ctrl, virtual dh_tb_stream_if y_vif,
                 virtual dh_tb_stream_if chan_vif, virtual dh_tb_llr_if llr_vif,
                 virtual dh_tb_apb_if apb_vif);
      super.new(ctrl, y_vif, chan_vif, llr_vif, apb_vif);
    endfunction

    function int unsigned k_small();
      return (K_MAX < 4) ? K_MAX : 4;
    endfunction

    function int unsigned k_full();
      return (K_MAX < 12) ? K_MAX : 12;
    endfunction

    task run(string name);
      case (name)
        "smoke_qpsk_k4": smoke_qpsk_k4();
        "qpsk_k4_backpressure": qpsk_k4_backpressure();
        "throughput_qpsk": throughput_qpsk();
        "throughput_256qam": throughput_256qam();
        "default_k12_mixed": default_k12_mixed();
        "bank_swap_in_flight": bank_swap_in_flight();
        "errors_vector": errors_vector();
        "errors_channel": errors_channel();
        "reset_mid_traffic": reset_mid_traffic();
        "registers": registers();
        "corner_channels": corner_channels();
        "far_estimate": far_estimate();
        "cluster_sizing": cluster_sizing();
        "credit_limit": credit_limit();
        "commit_after_drop": commit_after_drop();
        "status_races": status_races();
        "reset_random": reset_random();
        "config_at_acceptance": config_at_acceptance();
        "qam256_edges": qam256_edges();
        "strongest_channel": strongest_channel();
        "register_decode": register_decode();
        "tone_range": tone_range();
        "commit_readers": commit_readers();
        "commit_last_record": commit_last_record();
        "chan_fields": chan_fields();
        "throughput_chan_storm": throughput_chan_storm();
        "datapath_extremes": datapath_extremes();
        "apb_back_to_back": apb_back_to_back();
        default: $fatal(1, "unknown test '%s'", name);
      endcase
      finish();
    endtask

    task smoke_qpsk_k4();
      power_on();
      configure(k_small(), uniform_modulation(0));
      queue_set(0, 4);
      wait_commits(1);
      queue_vectors(8, 0, 4);
      drain();
      check_counters();
      sb.check(sb.vec_out == 8 && sb.err_seen[0] == 8,
               $sformatf("%0d beats, %0d without error, expected 8 and 8", sb.vec_out, sb.err_seen[0]));
      check_status(8'h80);
    endtask

    task qpsk_k4_backpressure();
      power_on();
      configure(k_small(), uniform_modulation(0));
      y_drv.valid_percent = 60;
      y_drv.gap_max = 10;
      chan_drv.valid_percent = 70;
      chan_drv.gap_max = 4;
      queue_set(0, 16);
      wait_commits(1);
      sink.ready_percent = 50;
      sink.stall_permille = 4;
      sink.stall_max = 150;
      for (int round = 0; round < 4; round++) begin
        queue_vectors(150, 0, 16);
        queue_set(0, 16);
        wait_y_backlog(20);
      end
      drain();
      check_counters();
      sb.check(sb.vec_out == 600 && sb.err_seen[0] == 600,
               $sformatf("%0d beats, %0d without error, expected 600", sb.vec_out, sb.err_seen[0]));
    endtask

    task throughput_qpsk();
      throughput(0);
    endtask

    task throughput_256qam();
      throughput(3);
    endtask

    // Acceptance intervals and latency with the output never stalled, across set commits
    task throughput(int m);
      int unsigned tones = (N_ANT > 4) ? 8 : 32;
      int unsigned vectors = (N_ANT > 4) ? 300 : 400;
      int unsigned commits_before;
      longint unsigned first;
      longint unsigned last;
      real per_vector;
      real latency_mean;
      power_on();
      configure(k_full(), uniform_modulation(m));
      sink.always_ready();
      queue_set(0, tones);
      wait_commits(1);
      commits_before = sb.commits;
      sb.measure_on = 1'b1;
      sb.y_ready_strict = 1'b1;
      queue_vectors(vectors, 0, tones);
      cycles(40);
      queue_set(0, tones);
      queue_set(0, tones);
      drain();
      sb.measure_on = 1'b0;
      sb.y_ready_strict = 1'b0;
      check_counters();
      sb.check(sb.measure_accepts.size() == vectors, $sformatf("%0d acceptances measured, expected %0d",
                                                               sb.measure_accepts.size(), vectors));
      first = sb.measure_accepts[0];
      last = sb.measure_accepts[sb.measure_accepts.size()-1];
      sb.check(sb.commits - commits_before == 2 && sb.last_commit_cycle < last,
               "the two set commits did not fall inside the measured window");
      per_vector = real'(last - first) / real'(sb.measure_accepts.size() - 1);
      latency_mean = (sb.latency_count > 0) ? real'(sb.latency_sum) / real'(sb.latency_count) : 0.0;
      $display("MEASURE throughput_cycles_per_vector=%0.3f modulation=%0d", per_vector, m);
      $display("MEASURE acceptance_interval_max=%0d", sb.interval_max);
      $display("MEASURE latency_max=%0d latency_mean=%0.2f", sb.latency_max, latency_mean);
      $display("MEASURE commit_after_tlast_max=%0d", sb.commit_latency_max);
      sb.check(per_vector <= real'(VEC_II), $sformatf("throughput %0.3f cycles per vector, target %0d",
                                                       per_vector, VEC_II));
      sb.check(sb.interval_max <= VEC_II, $sformatf("an acceptance gap of %0d cycles, VEC_II is %0d",
                                                     sb.interval_max, VEC_II));
      sb.check(sb.latency_count == vectors, $sformatf("%0d latencies measured", sb.latency_count));
      sb.check(sb.latency_max <= LATENCY_TARGET, $sformatf("latency %0d cycles, target %0d", sb.latency_max,
                                                            LATENCY_TARGET));
    endtask

    task default_k12_mixed();
      power_on();
      configure(k_full(), mixed_modulation());
      y_drv.valid_percent = 80;
      y_drv.gap_max = 12;
      chan_drv.valid_percent = 80;
      chan_drv.gap_max = 6;
      queue_set(0, 24);
      wait_commits(1);
      sink.ready_percent = 70;
      sink.stall_permille = 3;
      sink.stall_max = 100;
      for (int round = 0; round < 4; round++) begin
        queue_vectors(60, 0, 24);
        if (round == 1) queue_set(0, 24);
        wait_y_backlog(15);
        // Configuration changes while vectors stream
        modulation = mixed_modulation();
        write(REG_MODULATION, modulation_word(modulation));
        if (round == 2) begin
          write(REG_GAIN_LOW, 32'd5000);
          write(REG_GAIN_HIGH, 32'd6000);
          write(REG_EDGE, 32'd4000);
          write(REG_CLIP, 32'd17);
        end
        if (round == 3) write(REG_K, $urandom_range(K_MAX, 1));
      end
      queue_vectors(60, 0, 24);
      drain();
      check_counters();
      sb.check(sb.vec_out == 300 && sb.err_seen[0] == 300,
               $sformatf("%0d beats, %0d without error, expected 300", sb.vec_out, sb.err_seen[0]));
    endtask

    // Sets back to back while vectors stream; alternate sets write different tones, so
    // the bank a vector reads decides whether it is flagged unwritten. Random s_y gaps move
    // the acceptance phase until vectors have met commit cycles.
    task bank_swap_in_flight();
      dh_tb_mod_t mods;
      int unsigned tones = (N_ANT > 4) ? 3 : 6;
      int unsigned sets_queued = 0;
      bit more_sets = 1'b1;
      for (int s = 0; s < N_ANT; s++) mods[s] = s % 2;
      power_on();
      configure(k_small(), mods);
      sink.always_ready();
      queue_set(0, tones);
      wait_commits(1);
      y_drv.valid_percent = 80;
      y_drv.gap_max = 12;
      sb.y_ready_strict = 1'b1;
      while ((more_sets || sb.commits < sets_queued + 1) && sb.errors < 50) begin
        if (more_sets && chan_drv.backlog() < tones * N_ANT) begin
          queue_set((sets_queued % 2 == 0) ? tones / 2 : 0, tones);
          sets_queued++;
          more_sets = sets_queued < 48 && (sets_queued < 8 || sb.accept_in_commit_cycle < 2);
        end
        if (y_drv.backlog() < 4) queue_vectors(8, 0, tones + tones / 2);
        @(posedge ctrl.clk);
      end
      sb.y_ready_strict = 1'b0;
      sb.check(sb.y_ready_misses == 0, "s_y_tready_o fell around set loads and commits");
      sb.check(sb.accept_in_commit_cycle > 0,
               $sformatf("no vector accepted in a chan_commit_o cycle over %0d commits", sets_queued));
      // Same again with backpressure on the output
      sink.ready_percent = 40;
      for (int s = 0; s < 4; s++) queue_set((s % 2 == 0) ? tones / 2 : 0, tones);
      while (sb.commits < sets_queued + 5 && sb.errors < 50) begin
        if (y_drv.backlog() < 4) queue_vectors(8, 0, tones + tones / 2);
        @(posedge ctrl.clk);
      end
      drain();
      check_counters();
      $display("MEASURE sets=%0d vectors_in_commit_cycle=%0d vectors_within_vec_ii_after_commit=%0d", sb.commits,
               sb.accept_in_commit_cycle, sb.accept_near_commit);
      sb.check(sb.err_seen[3] > 0 && sb.err_seen[0] > 0, "both outcomes of the bank choice were not reached");
    endtask

    task errors_vector();
      logic [31:0] value;
      power_on();
      configure(k_small(), mixed_modulation());
      write(REG_IRQ_ENABLE, 32'h0000_0007);

      // No set yet
      queue_vectors(3, 0, 4);
      drain();
      sb.check(sb.err_seen[1] == 3, $sformatf("%0d vectors with code 1, expected 3", sb.err_seen[1]));
      check_counters();
      check_status(8'h01);
      sb.check(apb_vif.irq === 1'b1, "irq_o low with VEC_NO_SET enabled");

      // Partial set of tones 0 to 2 in the first bank
      queue_set(0, 3);
      wait_commits(1);
      queue_vector(1);
      queue_vector(5);
      queue_vector(N_TONES);
      queue_vector(4095);
      queue_vector(N_TONES - 1);
      queue_vector(2);
      drain();
      sb.check(sb.err_seen[2] == 2 && sb.err_seen[3] == 2 && sb.err_seen[0] == 2,
               $sformatf("codes 0/2/3 seen %0d/%0d/%0d, expected 2/2/2", sb.err_seen[0], sb.err_seen[2],
                         sb.err_seen[3]));
      check_counters();
      check_status(8'h87);

      // Second bank holds tones 5 and 6 only
      queue_set(5, 2);
      wait_commits(2);
      queue_vector(5);
      queue_vector(0);
      drain();
      sb.check(sb.err_seen[3] == 3 && sb.err_seen[0] == 3, "second bank: tone 0 not flagged or tone 5 flagged");

      // A new set in the first bank clears its written bits: tone 1 is gone
      queue_set(0, 1);
      wait_commits(3);
      queue_vector(1);
      queue_vector(0);
      drain();
      sb.check(sb.err_seen[3] == 4 && sb.err_seen[0] == 4, "written bits not cleared when a set starts loading");

      // A set stopped half way: loading shows, vectors keep the active bank
      for (int t = 0; t < 4; t++) queue_tone(8 + t, random_tone(random_nvar()), 1'b0);
      wait_chan_backlog(0);
      cycles(80);
      read(REG_BANK_STATE, value);
      sb.check(value[2] == 1'b1 && value[3] == 1'b0, $sformatf("BANK_STATE 0x%h while a set loads", value));
      queue_vector(0);
      queue_vector(9);
      wait_y_backlog(0);
      // Both vectors leave within this at the latency of any build (up to 320 cycles in 8x8)
      cycles((LATENCY_TARGET > 160) ? 2 * LATENCY_TARGET : 200);
      sb.check(sb.outstanding() == 0, "vectors held while a set is loading");
      queue_tone(12, random_tone(random_nvar()), 1'b1);
      wait_commits(4);
      queue_vector(9);
      queue_vector(1);
      drain();
      check_counters();

      // Clear by writing one
      write(REG_STATUS, 32'h0000_0007);
      check_status(8'h80);
      cycles(3);
      sb.check(apb_vif.irq === 1'b0, "irq_o still high after its STATUS bits were cleared");
      write(REG_STATUS, 32'h0000_0000);
      check_status(8'h80);
      write(REG_STATUS, 32'h0000_0080);
      check_status(8'h00);
      check_counters();
    endtask

    task errors_channel();
      dh_tb_tone_t tone;
      int unsigned dropped = 0;
      power_on();
      configure(k_small(), mixed_modulation());

      // Beats before column 0
      tone = random_tone(random_nvar());
      for (int c = 1; c < N_ANT; c++) chan_drv.push(chan_beat(tone, 9, c, 1'b0));
      // Good tone 0
      queue_tone(0, random_tone(random_nvar()), 1'b0);
      // Out of order columns in tone 1
      tone = random_tone(random_nvar());
      chan_drv.push(chan_beat(tone, 1, 0, 1'b0));
      for (int c = 2; c < N_ANT; c++) chan_drv.push(chan_beat(tone, 1, c, 1'b0));
      dropped++;
      // Good tone 2
      queue_tone(2, random_tone(random_nvar()), 1'b0);
      // Tone index changes at column 1
      tone = random_tone(random_nvar());
      chan_drv.push(chan_beat(tone, 3, 0, 1'b0));
      for (int c = 1; c < N_ANT; c++) chan_drv.push(chan_beat(tone, 4, c, 1'b0));
      dropped++;
      // Tone index out of range
      tone = random_tone(random_nvar());
      for (int c = 0; c < N_ANT; c++) chan_drv.push(chan_beat(tone, N_TONES + 5, c, 1'b0));
      dropped++;
      // Good tone 5
      queue_tone(5, random_tone(random_nvar()), 1'b0);
      // TLAST before the last column ends the set
      tone = random_tone(random_nvar());
      for (int c = 0; c < N_ANT - 1; c++) chan_drv.push(chan_beat(tone, 6, c, c == N_ANT - 2));
      dropped++;
      wait_commits(1);
      queue_vector(0);
      queue_vector(2);
      queue_vector(5);
      queue_vector(1);
      queue_vector(3);
      queue_vector(4);
      queue_vector(6);
      queue_vector(N_TONES + 5);
      drain();
      check_counters();
      sb.check(dh_dpi_tones_dropped() == dropped, $sformatf("model dropped %0d tones, the test counts %0d",
                                                            dh_dpi_tones_dropped(), dropped));
      sb.check(sb.err_seen[0] == 3 && sb.err_seen[3] == 4 && sb.err_seen[2] == 1,
               $sformatf("codes 0/2/3 seen %0d/%0d/%0d, expected 3/1/4", sb.err_seen[0], sb.err_seen[2],
                         sb.err_seen[3]));
      check_status(8'hFE);

      // A set that starts mid-tone, repeats a tone (the last one wins) and ends normally
      write(REG_STATUS, 32'h0000_00FF);
      tone = random_tone(random_nvar());
      chan_drv.push(chan_beat(tone, 7, N_ANT - 1, 1'b0));
      queue_tone(7, random_tone(random_nvar()), 1'b0);
      queue_tone(8, random_tone(random_nvar()), 1'b0);
      queue_tone(7, random_tone(random_nvar()), 1'b1);
      wait_commits(2);
      queue_vector(7);
      queue_vector(8);
      queue_vector(0);
      drain();
      check_counters();
      check_status(8'h8C);

      // TLAST on a beat discarded while waiting for column 0
      queue_tone(10, random_tone(random_nvar()), 1'b0);
      tone = random_tone(random_nvar());
      chan_drv.push(chan_beat(tone, 11, 1, 1'b1));
      wait_commits(3);
      queue_vector(10);
      queue_vector(11);
      drain();
      check_counters();
    endtask

    task reset_mid_traffic();
      bit apb_finished;
      bit slverr;
      bit done;
      logic [31:0] rdata;
      power_on();
      configure(k_small(), mixed_modulation());
      queue_set(0, 8);
      wait_commits(1);

      // Reset with vectors in flight, an APB write in its access phase and a set loading
      sink.ready_percent = 60;
      queue_vectors(60, 0, 8);
      queue_set(0, 8);
      cycles(150);
      apb_finished = 1'b0;
      fork
        begin
          apb.access(1'b1, REG_K, 32'd1, rdata, slverr, done);
          apb_finished = 1'b1;
        end
      join_none
      negedges(2);
      #1;
      ctrl.rst_n = 1'b0;
      y_drv.flush();
      chan_drv.flush();
      while (!apb_finished) @(negedge ctrl.clk);
      sb.check(!done, "an APB write completed across a reset");

      // Transfers offered during reset complete at the first edge after it
      queue_vector(0);
      chan_drv.push(chan_beat(random_tone(random_nvar()), 0, 0, 1'b0));
      negedges(3);
      ctrl.rst_n = 1'b1;
      apb_finished = 1'b0;
      fork
        begin
          apb.access(1'b0, REG_K, '0, rdata, slverr, done);
          apb_finished = 1'b1;
        end
      join_none
      wait_out_of_reset();
      @(negedge ctrl.clk);
      sb.check(sb.vec_in == 1 && sb.chan_beats == 1 && sb.last_apb_cycle == sb.reset_exit_cycle + 1,
               $sformatf("first edge after reset: %0d vectors, %0d channel beats, APB done at %0d (exit %0d)",
                         sb.vec_in, sb.chan_beats, sb.last_apb_cycle, sb.reset_exit_cycle));
      while (!apb_finished) @(negedge ctrl.clk);
      sb.check(done && rdata == 32'(K_MAX), $sformatf("K reads 0x%h after reset", rdata));
      // Finish the tone begun at the first edge and its set
      for (int c = 1; c < N_ANT; c++) chan_drv.push(chan_beat(channel[0], 0, c, 1'b0));
      queue_set(1, 3);
      wait_commits(1);
      queue_vectors(6, 0, 4);
      drain();
      check_counters();

      // Reset in the middle of a tone; the upstream resumes mid-tone
      sink.ready_percent = 100;
      begin
        int unsigned base = chan_drv.accepted;
        queue_set(0, 12);
        while (chan_drv.accepted - base < 2 * N_ANT + 2 && chan_drv.backlog() > 0) @(negedge ctrl.clk);
      end
      reset_block(4);
      wait_out_of_reset();
      for (int c = 2; c < N_ANT; c++) chan_drv.push(chan_beat(channel[2], 2, c, 1'b0));
      queue_set(4, 4);
      wait_commits(1);
      queue_vectors(12, 0, 8);
      drain();
      check_counters();

      // Reset with the output stalled and the buffer full
      sink.hold_low = 1'b1;
      queue_vectors(50, 4, 4);
      cycles(800);
      sb.check(y_drv.backlog() > 0, "s_y kept accepting with the output stalled");
      @(negedge ctrl.clk);
      reset_block(3);
      sink.hold_low = 1'b0;
      sink.ready_percent = 70;
      wait_out_of_reset();
      cycles(300);
      check_counters();

      // A partial set, then vectors inside and outside it
      queue_set(0, 4);
      wait_commits(1);
      for (int t = 0; t < 8; t++) queue_vector(t);
      queue_vector(N_TONES + 1);
      drain();
      check_counters();
      sb.check(sb.err_seen[0] == 4 && sb.err_seen[3] == 4 && sb.err_seen[2] == 1,
               $sformatf("codes 0/2/3 seen %0d/%0d/%0d after the last reset, expected 4/1/4", sb.err_seen[0],
                         sb.err_seen[2], sb.err_seen[3]));
    endtask

    function dh_tb_tone_t saturated_tone(int nvar);
      dh_tb_tone_t tone;
      for (int c = 0; c < N_ANT; c++) begin
        for (int r = 0; r < N_ANT; r++) begin
          tone.re[c][r] = ($urandom_range(1) == 1) ? 32767 : -32768;
          tone.im[c][r] = ($urandom_range(1) == 1) ? 32767 : -32768;
        end
      end
      tone.nvar = nvar;
      return tone;
    endfunction

    function dh_tb_vec_t saturated_vec();
      dh_tb_vec_t y;
      for (int r = 0; r < N_ANT; r++) begin
        y.re[r] = ($urandom_range(1) == 1) ? 32767 : -32768;
        y.im[r] = ($urandom_range(1) == 1) ? 32767 : -32768;
      end
      return y;
    endfunction

    task corner_channels();
      dh_tb_tone_t tone;
      dh_tb_vec_t zero_y;
      int unsigned corner_tones = 10;
      for (int r = 0; r < N_ANT; r++) begin
        zero_y.re[r] = 0;
        zero_y.im[r] = 0;
      end
      power_on();
      configure(k_full(), mixed_modulation());
      y_drv.valid_percent = 80;
      sink.ready_percent = 80;

      // Zero column
      tone = random_tone(random_nvar());
      for (int r = 0; r < N_ANT; r++) begin
        tone.re[1][r] = 0;
        tone.im[1][r] = 0;
      end
      queue_tone(0, tone, 1'b0);
      // Two equal columns
      tone = random_tone(random_nvar());
      for (int r = 0; r < N_ANT; r++) begin
        tone.re[N_ANT-1][r] = tone.re[0][r];
        tone.im[N_ANT-1][r] = tone.im[0][r];
      end
      queue_tone(1, tone, 1'b0);
      // Zero noise variance
      queue_tone(2, random_tone(0), 1'b0);
      // Saturated H
      queue_tone(3, saturated_tone(random_nvar()), 1'b0);
      // All-zero H, with and without noise
      tone = random_tone(random_nvar());
      for (int c = 0; c < N_ANT; c++) begin
        for (int r = 0; r < N_ANT; r++) begin
          tone.re[c][r] = 0;
          tone.im[c][r] = 0;
        end
      end
      queue_tone(4, tone, 1'b0);
      tone.nvar = 0;
      queue_tone(5, tone, 1'b0);
      // Ordinary channel, used with far-out y
      queue_tone(6, random_tone(random_nvar()), 1'b0);
      // Saturated H with the largest and the smallest noise variance
      queue_tone(7, saturated_tone(65535), 1'b0);
      queue_tone(8, saturated_tone(1), 1'b0);
      // Zero column and zero noise together
      tone = random_tone(0);
      for (int r = 0; r < N_ANT; r++) begin
        tone.re[0][r] = 0;
        tone.im[0][r] = 0;
      end
      queue_tone(9, tone, 1'b1);
      wait_commits(1);

      for (int pass = 0; pass < 4; pass++) begin
        if (pass > 0) begin
          modulation = (pass == 1) ? uniform_modulation(3) : (pass == 2) ? uniform_modulation(1)
                                                                          : mixed_modulation();
          write(REG_MODULATION, modulation_word(modulation));
        end
        for (int t = 0; t < corner_tones; t++) begin
          queue_vector(t);
          queue_vector(t);
          queue_y(t, saturated_vec());
          queue_y(t, zero_y);
          queue_y(t, random_vec(32768));
        end
        wait_y_backlog(0);
      end
      drain();
      check_counters();
      sb.check(sb.err_seen[0] == 4 * 5 * corner_tones, $sformatf("%0d error-free beats, expected %0d",
                                                                 sb.err_seen[0], 4 * 5 * corner_tones));
    endtask

    // A saturated y over a diagonal channel of ordinary gain lies far outside the constellation, where
    // the nearest point on each axis is the corner of y's quadrant. The LLR signs must give that corner.
    // +far_strong runs the gain of 2.0 alone, where a QPSK path saturates its metric over four layers.
    task far_estimate();
      int gains[$];
      int unsigned vectors = 0;
      if ($test$plusargs("far_strong")) gains = '{8192};
      else gains = '{4096, 2048};
      power_on();
      configure(k_full(), uniform_modulation(0));
      y_drv.valid_percent = 80;
      sink.ready_percent = 80;
      foreach (gains[t]) begin
        dh_tb_tone_t tone;
        for (int c = 0; c < N_ANT; c++) begin
          for (int r = 0; r < N_ANT; r++) begin
            tone.re[c][r] = (c == r) ? gains[t] : 0;
            tone.im[c][r] = 0;
          end
        end
        tone.nvar = 16;
        queue_tone(t, tone, t == gains.size() - 1);
      end
      wait_commits(1);

      for (int m = 0; m < 4; m++) begin
        modulation = uniform_modulation(m);
        write(REG_MODULATION, modulation_word(modulation));
        foreach (gains[t]) begin
          int unsigned bits_before = sb.hard_bits;
          int unsigned errors_before = sb.hard_bit_errors;
          // quadrants 0 to 3 on every stream, then four vectors of random quadrants
          for (int v = 0; v < 8; v++) begin
            dh_tb_vec_t y;
            int level_i[N_ANT];
            int level_q[N_ANT];
            logic [LLR_KEEP_W-1:0] bits;
            logic [LLR_KEEP_W-1:0] mask;
            for (int s = 0; s < N_ANT; s++) begin
              int quadrant = (v < 4) ? v : $urandom_range(3);
              bit negative_i = quadrant[1];
              bit negative_q = quadrant[0];
              y.re[s] = negative_i ? -32768 : 32767;
              y.im[s] = negative_q ? -32768 : 32767;
              level_i[s] = negative_i ? 0 : (2 << m) - 1;
              level_q[s] = negative_q ? 0 : (2 << m) - 1;
            end
            symbol_bits(modulation, level_i, level_q, bits, mask);
            sb.sent_bits[tag] = bits;
            sb.sent_mask[tag] = mask;
            queue_y(t, y);
            vectors++;
          end
          wait_outputs();
          sb.check(sb.hard_bits - bits_before == 8 * N_ANT * 2 * (m + 1),
                   $sformatf("gain %0d modulation %0d: %0d hard decisions compared, expected %0d", gains[t],
                             m, sb.hard_bits - bits_before, 8 * N_ANT * 2 * (m + 1)));
          sb.check(sb.hard_bit_errors == errors_before,
                   $sformatf("gain %0d modulation %0d: %0d of %0d LLR signs differ from the ML decision",
                             gains[t], m, sb.hard_bit_errors - errors_before, sb.hard_bits - bits_before));
        end
      end
      drain();
      check_counters();
      sb.check(sb.err_seen[0] == vectors, $sformatf("%0d error-free beats, expected %0d", sb.err_seen[0],
                                                    vectors));
    endtask

    // Full-scale y over the strongest channels the formats carry: every diagonal element at (-32768,
    // -32768), and every element at its largest magnitude with Sylvester's Hadamard signs, each with zero
    // and the largest noise variance. Every layer then takes the largest weight and PED the formats allow.
    // Each beat is checked against the model, and every LLR sign whose ML decision wins by more than the
    // rounding can move against exact ML (the model's own worst_case test checks the children's order
    // and every list on the same channels and y). ML is left out past 4x4, where its search takes too
    // long for 256-QAM.
    task strongest_channel();
      int unsigned per_case = 32;
      int unsigned vectors = 0;
      int unsigned compared = 0;
      power_on();
      configure(k_full(), uniform_modulation(0));
      y_drv.valid_percent = 80;
      sink.ready_percent  = 80;
      for (int t = 0; t < 4; t++) begin
        queue_tone(t, strongest_tone(t % 2, (t < 2) ? 0 : 65535), t == 3);
      end
      wait_commits(1);

      for (int m = 0; m < 5; m++) begin
        if (m < 4) begin
          modulation = uniform_modulation(m);
        end else begin
          for (int s = 0; s < N_ANT; s++) modulation[s] = s % 4;
        end
        write(REG_MODULATION, modulation_word(modulation));
        for (int t = 0; t < 4; t++) begin
          int unsigned bits_before = sb.hard_bits;
          int unsigned errors_before = sb.hard_bit_errors;
          int unsigned expected = 0;
          for (int n = 0; n < per_case; n++) begin
            dh_tb_vec_t y = full_scale_y(n);
            if (N_ANT <= 4) begin
              logic [LLR_KEEP_W-1:0] bits;
              logic [LLR_KEEP_W-1:0] mask;
              ml_bits(channel[t], y, bits, mask);
              sb.sent_bits[tag] = bits;
              sb.sent_mask[tag] = mask;
              sb.sent_keep[tag] = used_lanes(modulation);
              expected += $countones(mask);
            end
            queue_y(t, y);
            vectors++;
          end
          wait_outputs();
          compared += sb.hard_bits - bits_before;
          sb.check(sb.hard_bits - bits_before == expected, $sformatf(
                   "tone %0d modulation %0d: %0d LLR signs compared with ML, expected %0d",
                   t,
                   m,
                   sb.hard_bits - bits_before,
                   expected
                   ));
          sb.check(sb.hard_bit_errors == errors_before, $sformatf(
                   "tone %0d modulation %0d: %0d of %0d LLR signs differ from the ML decision",
                   t,
                   m,
                   sb.hard_bit_errors - errors_before,
                   sb.hard_bits - bits_before
                   ));
        end
      end
      drain();
      check_counters();
      sb.check(sb.err_seen[0] == vectors, $sformatf(
               "%0d error-free beats, expected %0d", sb.err_seen[0], vectors));
      if (N_ANT <= 4) begin
        sb.check(compared >= vectors, $sformatf(
                 "only %0d LLR signs compared with ML over %0d vectors", compared, vectors));
      end
      $display("strongest_channel: %0d vectors, %0d LLR signs compared with ML", vectors, compared);
    endtask

    // Channel 0: (-32768, -32768) on the diagonal. Channel 1: every component at its largest magnitude,
    // negative where row and column share an odd number of bits.
    function dh_tb_tone_t strongest_tone(int kind, int nvar);
      dh_tb_tone_t tone;
      for (int c = 0; c < N_ANT; c++) begin
        for (int r = 0; r < N_ANT; r++) begin
          int value = ($countones(c & r) % 2 == 1) ? 32767 : -32768;
          if (kind == 0) value = (c == r) ? -32768 : 0;
          tone.re[c][r] = value;
          tone.im[c][r] = value;
        end
      end
      tone.nvar = nvar;
      return tone;
    endfunction

    // The sign pattern p = (n / 2) 40503 mod 2^(2 N_ANT) sets antenna s's I sign from bit 2s and Q sign
    // from bit 2s + 1. Every component is saturated for even n; for odd n Q takes a value spread over
    // the whole range instead.
    function dh_tb_vec_t full_scale_y(int n);
      dh_tb_vec_t y;
      longint unsigned pattern = ((longint'(n / 2) * 40503) % (longint'(1) << (2 * N_ANT)));
      for (int s = 0; s < N_ANT; s++) begin
        y.re[s] = pattern[2*s] ? -32768 : 32767;
        y.im[s] = pattern[2*s+1] ? -32768 : 32767;
        if (n % 2 == 1) y.im[s] = int'((longint'(7919) * n + longint'(104729) * s) % 65536) - 32768;
      end
      return y;
    endfunction

    function logic [LLR_KEEP_W-1:0] used_lanes(dh_tb_mod_t mods);
      logic [LLR_KEEP_W-1:0] used = '0;
      for (int s = 0; s < N_ANT; s++) begin
        for (int b = 0; b < 2 * (mods[s] + 1); b++) used[8*s+b] = 1'b1;
      end
      return used;
    endfunction

    function void ml_bits(dh_tb_tone_t tone, dh_tb_vec_t y, output logic [LLR_KEEP_W-1:0] bits,
                          output logic [LLR_KEEP_W-1:0] mask);
      int h_re[N_ANT*N_ANT];
      int h_im[N_ANT*N_ANT];
      int y_re[N_ANT];
      int y_im[N_ANT];
      int mods[N_ANT];
      bit [LLR_KEEP_W-1:0] ml_bits_out;
      bit [LLR_KEEP_W-1:0] ml_mask_out;
      for (int c = 0; c < N_ANT; c++) begin
        for (int r = 0; r < N_ANT; r++) begin
          h_re[c*N_ANT+r] = tone.re[c][r];
          h_im[c*N_ANT+r] = tone.im[c][r];
        end
        y_re[c] = y.re[c];
        y_im[c] = y.im[c];
        mods[c] = modulation[c];
      end
      dh_dpi_ml_bits(h_re, h_im, y_re, y_im, mods, ml_bits_out, ml_mask_out);
      bits = ml_bits_out;
      mask = ml_mask_out;
    endfunction

    // Cluster rule settings that force each sizing and removal case, over every modulation. Growth on
    // every layer (GAIN_LOW at its top), shrinking on every layer (both thresholds zero), no removal
    // (EDGE zero) and removal of all four clusters (EDGE at its top, which leaves the fallback). Half
    // of the vectors sit near constellation points, the rest anywhere in and around the constellation.
    // K = 1 leaves no counter-hypothesis, so every used lane takes the clip value.
    task cluster_sizing();
      int unsigned tones = 12;
      int unsigned vectors = 0;
      int magnitudes[3] = '{4000, 12000, 32767};
      logic [31:0] settings[5][3] = '{
        '{32'd3277, 32'd4915, 32'd1872},
        '{32'd65535, 32'd65535, 32'd1872},
        '{32'd0, 32'd0, 32'd1872},
        '{32'd3277, 32'd4915, 32'd0},
        '{32'd3277, 32'd4915, 32'd65535}
      };
      power_on();
      configure(k_full(), mixed_modulation());
      y_drv.valid_percent = 90;
      sink.ready_percent = 90;
      queue_set(0, tones, 1'b1);
      wait_commits(1);
      for (int setting = 0; setting < 5; setting++) begin
        write(REG_GAIN_LOW, settings[setting][0]);
        write(REG_GAIN_HIGH, settings[setting][1]);
        write(REG_EDGE, settings[setting][2]);
        for (int m = 0; m < 5; m++) begin
          modulation = (m < 4) ? uniform_modulation(m) : mixed_modulation();
          write(REG_MODULATION, modulation_word(modulation));
          write(REG_K, (m % 2 == 0) ? k_full() : k_small());
          for (int v = 0; v < 24; v++) begin
            if (v % 2 == 0) queue_vector($urandom_range(tones - 1));
            else queue_y($urandom_range(tones - 1), random_vec(magnitudes[$urandom_range(2)]));
            vectors++;
          end
          wait_outputs();
        end
      end
      write(REG_K, 32'd1);
      write(REG_CLIP, 32'd9);
      for (int v = 0; v < 8; v++) begin
        queue_vector($urandom_range(tones - 1));
        vectors++;
      end
      drain();
      check_counters();
      sb.check(sb.vec_out == vectors && sb.err_seen[0] == vectors,
               $sformatf("%0d beats, %0d without error, expected %0d", sb.vec_out, sb.err_seen[0], vectors));
    endtask

    // Outstanding vectors after every edge, never more than the output buffer holds
    int unsigned outstanding_max;
    bit credit_watch_on;

    task watch_credits();
      credit_watch_on = 1'b1;
      outstanding_max = 0;
      while (credit_watch_on) begin
        @(negedge ctrl.clk);
        if (sb.outstanding() > outstanding_max) outstanding_max = sb.outstanding();
        if (sb.outstanding() > OUT_DEPTH) begin
          sb.fail($sformatf("%0d vectors outstanding, the output buffer holds %0d", sb.outstanding(), OUT_DEPTH));
        end
      end
    endtask

    // One cycle of m_llr_tready_i high while the sink holds it low, once a beat is waiting. The
    // write lands after the sink's own at the falling edge, so it wins for that cycle.
    task pulse_ready();
      int unsigned waited = 0;
      @(negedge ctrl.clk);
      while (!llr_vif.tvalid && waited < 1000) begin
        @(negedge ctrl.clk);
        waited++;
      end
      #1;
      llr_vif.tready = 1'b1;
      @(posedge ctrl.clk);
    endtask

    // The output buffer at its credit limit. With m_llr_tready_i low the block takes exactly
    // OUT_DEPTH vectors, two sets load at full rate and commit behind them, and single beats taken
    // at intervals around VEC_II each let exactly one more vector in.
    task credit_limit();
      int unsigned tones = 8;
      int unsigned gaps[4] = '{0, VEC_II - 1, VEC_II, VEC_II + 1};
      int unsigned return_max = 0;
      int unsigned queued = 0;
      power_on();
      configure(k_full(), mixed_modulation());
      queue_set(0, tones, 1'b1);
      wait_commits(1);
      fork
        watch_credits();
      join_none

      // Output blocked
      y_drv.valid_percent = 100;
      sink.hold_low = 1'b1;
      queue_vectors(OUT_DEPTH + 24, 0, tones);
      queued += OUT_DEPTH + 24;
      cycles((OUT_DEPTH + 4) * VEC_II + 2 * LATENCY_TARGET);
      sb.check(sb.outstanding() == OUT_DEPTH && y_drv.backlog() == 24,
               $sformatf("output blocked: %0d vectors taken, the output buffer holds %0d", sb.outstanding(),
                         OUT_DEPTH));
      @(negedge ctrl.clk);
      sb.check(y_vif.tvalid && !y_vif.tready, "s_y_tready_o high with the output buffer full");

      // Two sets back to back at full rate, the output still blocked. The second overwrites the bank
      // that every buffered vector read.
      begin
        int unsigned commits_before = sb.commits;
        int unsigned beats_before = sb.chan_beats;
        int unsigned ended_before = sb.sets_ended;
        longint unsigned first_beat;
        longint unsigned second_tlast;
        int unsigned bound;
        chan_drv.valid_percent = 100;
        queue_set(0, tones);
        queue_set(0, tones);
        while (sb.chan_beats == beats_before) @(negedge ctrl.clk);
        first_beat = sb.cycle;
        while (sb.sets_ended < ended_before + 2 && sb.cycle < first_beat + 4000) @(negedge ctrl.clk);
        second_tlast = sb.tlast_cycle;
        wait_commits(commits_before + 2);
        // Each set takes its tones at CHAN_II, the first set's commit holds the second off, and the
        // bank it overwrites has no reader left
        bound = 2 * ((tones - 1) * CHAN_II + N_ANT - 1) + COMMIT_BOUND + 1 + 8;
        $display("MEASURE blocked_two_sets_first_beat_to_second_tlast=%0d bound=%0d", second_tlast - first_beat,
                 bound);
        sb.check(second_tlast - first_beat <= 64'(bound),
                 $sformatf("two sets with the output blocked took %0d cycles from the first beat to the second TLAST, bound %0d",
                           second_tlast - first_beat, bound));
        sb.check(sb.outstanding() == OUT_DEPTH, "the buffered vectors changed while the sets loaded");
      end

      // Single beats at each interval, the input always backlogged
      foreach (gaps[g]) begin
        queue_vectors(OUT_DEPTH, 0, tones);
        queued += OUT_DEPTH;
        for (int p = 0; p < 16; p++) begin
          bit was_full = sb.outstanding() == OUT_DEPTH;
          int unsigned vec_in_before = sb.vec_in;
          longint unsigned taken;
          pulse_ready();
          taken = sb.cycle;
          // Room for one more: the next acceptance, when pacing allows it at once
          if (was_full && sb.cycle - sb.last_accept_cycle >= 64'(VEC_II)) begin
            int unsigned waited = 0;
            while (sb.vec_in == vec_in_before && waited < 4 * VEC_II) begin
              @(negedge ctrl.clk);
              waited++;
            end
            if (sb.vec_in != vec_in_before && int'(sb.last_accept_cycle - taken) > int'(return_max)) begin
              return_max = int'(sb.last_accept_cycle - taken);
            end
            sb.check(sb.vec_in != vec_in_before,
                     $sformatf("no vector taken within %0d cycles of a beat leaving a full buffer", 4 * VEC_II));
          end
          repeat (gaps[g]) @(negedge ctrl.clk);
        end
        // Blocked again: the buffer refills to exactly its depth, so no credit was lost or made
        cycles((OUT_DEPTH + 2) * VEC_II + LATENCY_TARGET);
        sb.check(sb.outstanding() == OUT_DEPTH,
                 $sformatf("after single beats %0d cycles apart the buffer holds %0d vectors, expected %0d",
                           gaps[g], sb.outstanding(), OUT_DEPTH));
      end
      $display("MEASURE credit_return_cycles_max=%0d outstanding_max=%0d", return_max, outstanding_max);
      sb.check(outstanding_max == OUT_DEPTH, $sformatf("at most %0d vectors outstanding, the buffer holds %0d",
                                                       outstanding_max, OUT_DEPTH));
      drain();
      credit_watch_on = 1'b0;
      check_counters();
      sb.check(sb.vec_out == queued && sb.err_seen[0] == queued,
               $sformatf("%0d beats, %0d without error, expected %0d", sb.vec_out, sb.err_seen[0], queued));
    endtask

    // Sets whose last tone is dropped, and sets with no tone at all, while vectors stream. A set
    // commits only once its last written record is in the store, so a vector right after the commit
    // reads the new record of the tone written just before the drop.
    task commit_after_drop();
      int unsigned tones = 4;
      power_on();
      configure(k_full(), mixed_modulation());
      queue_set(0, tones, 1'b1);
      wait_commits(1);
      y_drv.valid_percent = 100;
      chan_drv.valid_percent = 100;
      sink.always_ready();
      for (int round = 0; round < 4; round++) begin
        for (int variant = 0; variant < 7; variant++) begin
          dh_tb_tone_t tone;
          int unsigned commits_before = sb.commits;
          int unsigned ended_before = sb.sets_ended;
          int unsigned waited = 0;
          int good = $urandom_range(tones - 1);
          cycles($urandom_range(VEC_II - 1));
          if (variant < 5) begin
            tone = channel[good];
            tone.nvar = random_nvar();
            queue_tone(good, tone, 1'b0);
          end
          tone = random_tone(random_nvar());
          case (variant)
            // a complete tone out of range, after a good tone and alone
            0, 5: for (int c = 0; c < N_ANT; c++) chan_drv.push(chan_beat(tone, N_TONES + 3, c, c == N_ANT - 1));
            // a column skipped
            1: begin
              chan_drv.push(chan_beat(tone, tones + 1, 0, 1'b0));
              for (int c = 2; c < N_ANT; c++) chan_drv.push(chan_beat(tone, tones + 1, c, c == N_ANT - 1));
              if (N_ANT == 2) chan_drv.push(chan_beat(tone, tones + 1, 1, 1'b1));
            end
            // the tone index changes after column 0
            2: begin
              chan_drv.push(chan_beat(tone, tones + 1, 0, 1'b0));
              for (int c = 1; c < N_ANT; c++) chan_drv.push(chan_beat(tone, tones + 2, c, c == N_ANT - 1));
            end
            // TLAST before the last column
            3: for (int c = 0; c < N_ANT - 1; c++) chan_drv.push(chan_beat(tone, tones + 1, c, c == N_ANT - 2));
            // TLAST on a beat discarded while waiting for column 0, after a good tone and alone
            default: chan_drv.push(chan_beat(tone, tones + 1, 1, 1'b1));
          endcase
          while (sb.commits == commits_before && waited < 4000) begin
            if (y_drv.backlog() < 2) begin
              // mostly the tone written last, also others and one never written
              int choice = $urandom_range(5);
              queue_vector((choice < 3) ? good : (choice < 5) ? $urandom_range(tones - 1) : tones + 1);
            end
            @(posedge ctrl.clk);
            waited++;
          end
          sb.check(sb.commits == commits_before + 1 && sb.sets_ended == ended_before + 1,
                   $sformatf("variant %0d: %0d commits and %0d set ends within %0d cycles", variant,
                             sb.commits - commits_before, sb.sets_ended - ended_before, waited));
          for (int v = 0; v < 3; v++) queue_vector(good);
          wait_y_backlog(0);
        end
      end
      drain();
      check_counters();
      $display("MEASURE sets=%0d vectors_in_commit_cycle=%0d vectors_within_vec_ii_after_commit=%0d", sb.commits,
               sb.accept_in_commit_cycle, sb.accept_near_commit);
      sb.check(sb.err_seen[1] == 0 && sb.err_seen[2] == 0, "a vector with code 1 or 2 where none was sent");
    endtask

    // STATUS writes of one that complete a few edges before, at and after the edge of an event. The
    // specification keeps a bit set when its event and the clear meet at one edge. The scoreboard
    // applies a clear after the events of the same edge, so this test judges STATUS on its own and
    // clears every bit, at a quiet time, before the scoreboard reads STATUS again.
    longint unsigned race_write_edge;

    task write_at_edge(logic [11:0] addr, logic [31:0] data, longint unsigned edge_cycle);
      // A write started at the falling edge after edge c completes at edge c + 3
      while (sb.cycle + 3 < edge_cycle) @(negedge ctrl.clk);
      write(addr, data);
      race_write_edge = sb.last_apb_cycle;
    endtask

    // irq_o after each edge, by edge number
    logic irq_after[longint unsigned];
    bit irq_watch_on;

    task watch_irq();
      irq_watch_on = 1'b1;
      while (irq_watch_on) begin
        @(negedge ctrl.clk);
        irq_after[sb.cycle] = apb_vif.irq;
      end
    endtask

    // Edges from a vector's acceptance, and from a channel beat, to the edge at which its STATUS bit is set
    localparam int VEC_STATUS_EDGES = 3;
    localparam int CHAN_STATUS_EDGES = 1;

    task status_races();
      logic [31:0] value;
      int commit_latency;
      int offsets_hit[int];
      power_on();
      configure(k_small(), uniform_modulation(0));
      sink.always_ready();
      y_drv.valid_percent = 100;
      chan_drv.valid_percent = 100;

      // VEC_NO_SET: one vector before any set, the clear completing d edges after its acceptance
      for (int d = -3; d <= 8; d++) begin
        longint unsigned base;
        longint unsigned accept_edge;
        int offset;
        cycles(2 * VEC_II);
        @(negedge ctrl.clk);
        base = sb.cycle;
        fork
          begin
            // pushed after the falling edge that follows edge c, taken at edge c + 2
            while (sb.cycle + 64'(d) < base + 13) @(negedge ctrl.clk);
            #1;
            queue_vector(0);
          end
          write_at_edge(REG_STATUS, 32'h0000_0001, base + 15);
        join
        wait_y_backlog(0);
        accept_edge = sb.last_accept_cycle;
        offset = int'(race_write_edge) - int'(accept_edge);
        drain();
        read(REG_STATUS, value);
        $display("MEASURE status_race event=vec_no_set write_minus_accept=%0d status=0x%02h", offset, value[7:0]);
        // The event sets the bit three edges after the acceptance, and a clear at that edge loses to it
        sb.check(value[0] == (offset <= VEC_STATUS_EDGES),
                 $sformatf("VEC_NO_SET clear %0d edges after the acceptance: STATUS 0x%02h, bit 0 should be %0d",
                           offset, value[7:0], offset <= VEC_STATUS_EDGES));
        write(REG_STATUS, 32'h0000_00FF);
      end

      // SET_COMMIT: the commit edge of a one-tone set, measured once, then the clear aimed around it
      queue_set(0, 1, 1'b1);
      wait_commits(1);
      commit_latency = int'(sb.last_commit_cycle - sb.tlast_cycle);
      cycles(2 * CHAN_II);
      write(REG_STATUS, 32'h0000_00FF);
      write(REG_IRQ_ENABLE, 32'h0000_0080);
      fork
        watch_irq();
      join_none
      for (int d = -3; d <= 3; d++) begin
        int unsigned commits_before = sb.commits;
        int unsigned ended_before = sb.sets_ended;
        int offset;
        queue_set(0, 1);
        while (sb.sets_ended == ended_before) @(negedge ctrl.clk);
        write_at_edge(REG_STATUS, 32'h0000_0080, sb.tlast_cycle + 64'(commit_latency + d));
        wait_commits(commits_before + 1);
        offset = int'(race_write_edge) - int'(sb.last_commit_cycle);
        offsets_hit[offset] = 1;
        cycles(4);
        read(REG_STATUS, value);
        $display("MEASURE status_race event=set_commit write_minus_commit=%0d status=0x%02h", offset, value[7:0]);
        sb.check(value[7] == (offset <= 0),
                 $sformatf("SET_COMMIT clear %0d edges after the commit edge: STATUS 0x%02h, bit 7 should be %0d",
                           offset, value[7:0], offset <= 0));
        // irq_o follows the bit one edge later
        for (int e = 0; e <= 4; e++) begin
          longint unsigned edge_cycle = sb.last_commit_cycle + 64'(e);
          bit expected = (e >= 1) && (offset <= 0 || e <= offset);
          sb.check(irq_after.exists(edge_cycle) && irq_after[edge_cycle] === expected,
                   $sformatf("irq_o after the commit edge + %0d with the clear at + %0d: %b, expected %0d", e, offset,
                             irq_after[edge_cycle], expected));
        end
        cycles(2 * CHAN_II);
        write(REG_STATUS, 32'h0000_00FF);
      end
      irq_watch_on = 1'b0;
      write(REG_IRQ_ENABLE, 32'h0000_0000);
      sb.check(offsets_hit.exists(0), "no clear of SET_COMMIT met its commit edge");

      // CHAN_ALIGN: a discarded beat, the clear completing d edges after its acceptance
      for (int d = -3; d <= 8; d++) begin
        longint unsigned base;
        longint unsigned accept_edge;
        int unsigned beats_before = sb.chan_beats;
        int offset;
        cycles(2 * CHAN_II);
        @(negedge ctrl.clk);
        base = sb.cycle;
        fork
          begin
            while (sb.cycle + 64'(d) < base + 13) @(negedge ctrl.clk);
            #1;
            chan_drv.push(chan_beat(random_tone(random_nvar()), 2, 1, 1'b0));
            while (sb.chan_beats == beats_before) @(negedge ctrl.clk);
            accept_edge = sb.cycle;
          end
          write_at_edge(REG_STATUS, 32'h0000_0008, base + 15);
        join
        offset = int'(race_write_edge) - int'(accept_edge);
        cycles(16);
        read(REG_STATUS, value);
        $display("MEASURE status_race event=chan_align write_minus_accept=%0d status=0x%02h", offset, value[7:0]);
        sb.check(value[3] == (offset <= CHAN_STATUS_EDGES),
                 $sformatf("CHAN_ALIGN clear %0d edges after the beat: STATUS 0x%02h, bit 3 should be %0d",
                           offset, value[7:0], offset <= CHAN_STATUS_EDGES));
        write(REG_STATUS, 32'h0000_00FF);
      end
      // End the set that the discarded beats began
      queue_tone(3, random_tone(random_nvar()), 1'b1);
      wait_commits(sb.commits + 1);
      cycles(2 * CHAN_II);
      write(REG_STATUS, 32'h0000_00FF);
      drain();
      check_counters();
    endtask

    // Register writes in the background of reset_random, abandoned by a reset
    bit background_stop;
    bit background_busy;

    task background_writes();
      logic [31:0] rdata;
      bit slverr;
      bit done;
      logic [11:0] addresses[7] = '{REG_MODULATION, REG_K, REG_GAIN_LOW, REG_GAIN_HIGH, REG_EDGE, REG_CLIP,
                                    REG_STATUS};
      background_busy = 1'b1;
      while (!background_stop) begin
        logic [11:0] addr = addresses[$urandom_range(6)];
        logic [31:0] data = $urandom;
        if (addr == REG_MODULATION) begin
          modulation = mixed_modulation();
          data = modulation_word(modulation);
        end
        if (addr == REG_K) data = $urandom_range(K_MAX, 1);
        if (addr == REG_CLIP) data = $urandom_range(31, 1);
        if (addr == REG_STATUS) data = 32'h0000_00FF;
        repeat ($urandom_range(30)) @(negedge ctrl.clk);
        if (!background_stop) apb.access(1'b1, addr, data, rdata, slverr, done);
      end
      background_busy = 1'b0;
    endtask

    // Resets at random points of random traffic: sets loading or waiting to commit, vectors in flight,
    // the output stalled or backpressured, register writes in their setup or access phase. A set and a
    // vector wait at the ports through each reset, so both are taken at the first edge after it.
    task reset_random();
      int unsigned iterations = 14;
      bit apb_busy;
      logic [31:0] rdata;
      bit slverr;
      bit done;
      power_on();
      for (int it = 0; it < iterations; it++) begin
        int unsigned tones = $urandom_range(8, 2);
        int first = $urandom_range(16);
        int unsigned hold = $urandom_range(9, 6);
        int unsigned delay = $urandom_range(400, 1);
        configure($urandom_range(K_MAX, 1), mixed_modulation());
        y_drv.valid_percent = $urandom_range(100, 40);
        y_drv.gap_max = $urandom_range(6, 1);
        chan_drv.valid_percent = $urandom_range(100, 40);
        chan_drv.gap_max = $urandom_range(4, 1);
        sink.ready_percent = $urandom_range(100, 20);
        sink.stall_permille = 5;
        sink.stall_max = 200;
        sink.hold_low = ($urandom_range(3) == 0);
        if (sb.commits == 0 || $urandom_range(1) == 1) begin
          queue_set(first, tones);
          wait_commits(sb.commits + 1);
        end
        queue_set(first, tones);
        if ($urandom_range(1) == 1) queue_set(first + 1, tones);
        queue_vectors($urandom_range(60, 5), first, tones + 1);
        background_stop = 1'b0;
        fork
          background_writes();
        join_none
        cycles(delay);
        if ($urandom_range(1) == 1) @(negedge ctrl.clk);
        $display("reset %0d after %0d cycles: %0d outstanding, set pending %0d, %0d commits, hold %0d", it, delay,
                 sb.outstanding(), sb.set_pending, sb.commits, hold);
        background_stop = 1'b1;
        #1;
        ctrl.rst_n = 1'b0;
        y_drv.flush();
        chan_drv.flush();
        while (background_busy) @(negedge ctrl.clk);
        sink.always_ready();
        y_drv.valid_percent = 100;
        y_drv.gap_max = 1;
        chan_drv.valid_percent = 100;
        chan_drv.gap_max = 1;
        // Traffic waiting at the ports through the reset
        queue_vector(first);
        queue_set(first, tones);
        repeat (hold) @(negedge ctrl.clk);
        ctrl.rst_n = 1'b1;
        apb_busy = 1'b1;
        fork
          begin
            apb.access(1'b0, REG_VEC_IN, '0, rdata, slverr, done);
            apb_busy = 1'b0;
          end
        join_none
        wait_out_of_reset();
        @(negedge ctrl.clk);
        sb.check(sb.vec_in == 1 && sb.chan_beats == 1,
                 $sformatf("first edge after reset %0d: %0d vectors and %0d channel beats taken, expected 1 and 1", it,
                           sb.vec_in, sb.chan_beats));
        while (apb_busy) @(negedge ctrl.clk);
        sb.check(done && sb.last_apb_cycle == sb.reset_exit_cycle + 1,
                 $sformatf("APB read in the first cycle after reset %0d: done %0d at edge %0d, exit %0d", it, done,
                           sb.last_apb_cycle, sb.reset_exit_cycle));
        if (it % 4 == 3) begin
          wait_commits(1);
          queue_vectors(8, first, tones);
          drain();
          check_counters();
        end
      end
      wait_commits(1);
      queue_vectors(20, 0, 24);
      drain();
      check_counters();
      sb.check(sb.resets == iterations + 1, $sformatf("%0d resets seen, expected %0d", sb.resets, iterations + 1));
    endtask

    // Each configuration register written at the edge of a vector acceptance, between values far
    // enough apart that the vectors on either side of the edge differ
    task config_at_acceptance();
      power_on();
      configure(k_full(), uniform_modulation(3));
      queue_set(0, 8, 1'b1);
      wait_commits(1);
      sink.always_ready();
      y_drv.valid_percent = 100;
      queue_vectors(900, 0, 8);
      cycles(20);
      for (int i = 0; i < 4; i++) begin
        write_at_acceptance(REG_GAIN_HIGH, (i % 2 == 0) ? 32'd0 : 32'd65535);
        write_at_acceptance(REG_GAIN_LOW, (i % 2 == 0) ? 32'd65535 : 32'd0);
        write_at_acceptance(REG_GAIN_HIGH, 32'd4915);
        write_at_acceptance(REG_GAIN_LOW, 32'd3277);
        write_at_acceptance(REG_EDGE, (i % 2 == 0) ? 32'd65535 : 32'd0);
        write_at_acceptance(REG_EDGE, 32'd1872);
        modulation = (i % 2 == 0) ? mixed_modulation() : uniform_modulation(3);
        write_at_acceptance(REG_MODULATION, modulation_word(modulation));
        write_at_acceptance(REG_K, (i % 2 == 0) ? 32'd1 : 32'(K_MAX));
      end
      write_at_acceptance(REG_K, 32'd1);
      for (int i = 0; i < 4; i++) write_at_acceptance(REG_CLIP, (i % 2 == 0) ? 32'd1 : 32'd31);
      write_at_acceptance(REG_K, 32'd2);
      for (int i = 0; i < 2; i++) write_at_acceptance(REG_CLIP, (i % 2 == 0) ? 32'd3 : 32'd30);
      drain();
      check_counters();
      $display("MEASURE writes_at_acceptance_edge=%0d", sb.write_accept_same_edge);
    endtask

    // A vector whose symbols sit on the outermost levels of each axis
    function dh_tb_vec_t edge_vector(dh_tb_tone_t tone, output int level_i[N_ANT], output int level_q[N_ANT]);
      for (int c = 0; c < N_ANT; c++) begin
        int levels = 2 << modulation[c];
        level_i[c] = ($urandom_range(1) == 1) ? levels - 1 : 0;
        level_q[c] = ($urandom_range(1) == 1) ? levels - 1 : 0;
      end
      return received_at(tone, modulation, level_i, level_q);
    endfunction

    // 256-QAM on every stream and mixed with 256-QAM, symbols on the outermost levels, over ordinary
    // channels at high SNR, channels scaled up until y saturates, and one strong diagonal channel
    task qam256_edges();
      int unsigned tones = 8;
      int unsigned vectors = 0;
      power_on();
      configure(k_full(), uniform_modulation(3));
      for (int t = 0; t < tones; t++) begin
        dh_tb_tone_t tone = random_tone(nvar_for_snr((t < 4) ? 3000 : 300));
        if (t >= 4 && t < 7) begin
          for (int c = 0; c < N_ANT; c++) begin
            for (int r = 0; r < N_ANT; r++) begin
              tone.re[c][r] = clamp16(longint'(tone.re[c][r]) * (t - 2));
              tone.im[c][r] = clamp16(longint'(tone.im[c][r]) * (t - 2));
            end
          end
        end
        if (t == 7) begin
          for (int c = 0; c < N_ANT; c++) begin
            for (int r = 0; r < N_ANT; r++) begin
              tone.re[c][r] = (c == r) ? 4096 + 1024 * c : 0;
              tone.im[c][r] = 0;
            end
          end
        end
        queue_tone(t, tone, t == tones - 1);
      end
      wait_commits(1);
      y_drv.valid_percent = 90;
      sink.ready_percent = 80;
      for (int pass = 0; pass < 4; pass++) begin
        if (pass > 0) begin
          modulation = mixed_modulation();
          // 256-QAM on at least two streams
          modulation[$urandom_range(N_ANT - 1)] = 3;
          modulation[$urandom_range(N_ANT - 1)] = 3;
          if (pass == 3) write(REG_K, k_small());
          write(REG_MODULATION, modulation_word(modulation));
        end
        for (int v = 0; v < 48; v++) begin
          int level_i[N_ANT];
          int level_q[N_ANT];
          logic [LLR_KEEP_W-1:0] bits;
          logic [LLR_KEEP_W-1:0] mask;
          int t = $urandom_range(tones - 1);
          dh_tb_vec_t y = edge_vector(channel[t], level_i, level_q);
          symbol_bits(modulation, level_i, level_q, bits, mask);
          sb.sent_bits[tag] = bits;
          sb.sent_mask[tag] = mask;
          queue_y(t, y);
          vectors++;
        end
        wait_y_backlog(0);
      end
      drain();
      check_counters();
      sb.check(sb.vec_out == vectors && sb.err_seen[0] == vectors,
               $sformatf("%0d beats, %0d without error, expected %0d", sb.vec_out, sb.err_seen[0], vectors));
    endtask

    // Full address decode and bits outside the fields. Every byte address inside a mapped word other
    // than its first is unmapped, and a write ignores the bits outside a register's fields (a field
    // value that is illegal still refuses the write). Vectors after the writes show the values in use.
    task register_decode();
      logic [31:0] value;
      logic [11:0] mapped[17] = '{REG_ID, REG_VERSION, REG_BUILD, REG_MODULATION, REG_K, REG_GAIN_LOW,
                                  REG_GAIN_HIGH, REG_EDGE, REG_CLIP, REG_STATUS, REG_IRQ_ENABLE,
                                  REG_BANK_STATE, REG_VEC_IN, REG_VEC_OUT, REG_VEC_ERR, REG_SETS,
                                  REG_TONES_DROPPED};
      power_on();
      configure(k_full(), mixed_modulation());
      queue_set(0, 4, 1'b1);
      wait_commits(1);

      // Unaligned addresses of mapped words: refused, read as zero, nothing changes
      foreach (mapped[i]) begin
        for (int offset = 1; offset < 4; offset++) begin
          write(mapped[i] + 12'(offset), 32'h0000_0001 << offset);
          read(mapped[i] + 12'(offset), value);
        end
      end
      foreach (mapped[i]) read(mapped[i], value);
      queue_vectors(8, 0, 4);
      drain();
      check_counters();

      // Bits above the fields
      write(REG_K, 32'hFFFF_FFE0 | 32'd3);
      write(REG_CLIP, 32'hFFFF_FFE0 | 32'd7);
      write(REG_GAIN_LOW, 32'hABCD_0000 | 32'd100);
      write(REG_GAIN_HIGH, 32'h5A5A_0000 | 32'd200);
      write(REG_EDGE, 32'hFFFF_0000 | 32'd900);
      write(REG_IRQ_ENABLE, 32'hFFFF_FF00 | 32'h80);
      write(REG_STATUS, 32'hFFFF_FF00);
      foreach (mapped[i]) read(mapped[i], value);
      queue_vectors(16, 0, 4);
      drain();
      check_counters();
      // The field decides legality, whatever lies above it
      write(REG_K, 32'hFFFF_FFE0);
      write(REG_K, 32'h0000_0020);
      write(REG_CLIP, 32'h0000_0020);
      write(REG_K, 32'h0000_0040 | 32'(K_MAX));
      write(REG_CLIP, 32'h8000_0000 | 32'd31);
      foreach (mapped[i]) read(mapped[i], value);
      queue_vectors(16, 0, 4);
      drain();
      check_counters();
    endtask

    // Tones over the whole bank: both ends, every power-of-two boundary and random ones, so every row
    // of the store is addressed. Tones t and t + 256 carry different channels, so an address that
    // aliases shows as a record mismatch. A third set reuses the first bank with other tones, whose
    // written bits it must have cleared.
    task tone_range();
      int first_tones[$];
      int second_tones[$];
      int third_tones[$];
      power_on();
      configure(k_full(), mixed_modulation());
      chan_drv.valid_percent = 100;
      y_drv.valid_percent = 90;
      sink.ready_percent = 90;
      for (int b = 1; b <= $clog2(N_TONES); b++) begin
        first_tones.push_back((1 << b) - 1);
        if ((1 << b) < N_TONES) first_tones.push_back(1 << b);
      end
      first_tones.push_back(0);
      for (int k = 0; k < 8; k++) begin
        int t = $urandom_range(N_TONES / 4 - 1);
        for (int q = 0; q < 4; q++) first_tones.push_back(t + q * N_TONES / 4);
      end
      for (int k = 0; k < 12; k++) second_tones.push_back($urandom_range(N_TONES - 1));
      for (int k = 0; k < 12; k++) third_tones.push_back($urandom_range(N_TONES - 1));
      first_tones = first_tones.unique();
      second_tones = second_tones.unique();
      third_tones = third_tones.unique();

      foreach (first_tones[i]) begin
        queue_tone(first_tones[i], random_tone(random_nvar()), i == first_tones.size() - 1);
      end
      while (sb.chan_beats < 8 * N_ANT) @(negedge ctrl.clk);
      check_bank_state("while the first set loads");
      wait_commits(1);
      for (int v = 0; v < 2 * first_tones.size(); v++) queue_vector(first_tones[v % first_tones.size()]);
      for (int v = 0; v < 16; v++) queue_vector($urandom_range(N_TONES - 1));
      wait_y_backlog(0);

      // Second bank
      foreach (second_tones[i]) begin
        queue_tone(second_tones[i], random_tone(random_nvar()), i == second_tones.size() - 1);
      end
      wait_commits(2);
      foreach (first_tones[i]) queue_vector(first_tones[i]);
      foreach (second_tones[i]) queue_vector(second_tones[i]);
      wait_y_backlog(0);

      // First bank again: only the third set's tones are written there now
      foreach (third_tones[i]) begin
        queue_tone(third_tones[i], random_tone(random_nvar()), i == third_tones.size() - 1);
      end
      wait_commits(3);
      foreach (first_tones[i]) queue_vector(first_tones[i]);
      foreach (third_tones[i]) queue_vector(third_tones[i]);
      drain();
      check_counters();
      $display("MEASURE tone_range first=%0d second=%0d third=%0d codes 0/3 %0d/%0d", first_tones.size(),
               second_tones.size(), third_tones.size(), sb.err_seen[0], sb.err_seen[3]);
      sb.check(sb.err_seen[1] == 0 && sb.err_seen[2] == 0, "a vector with code 1 or 2 where none was sent");
    endtask

    // Vectors accepted on each edge around a commit while the next set waits at s_chan. A vector
    // taken before the commit reads the bank that the next set overwrites, so that set is held off
    // until the vector has read the store, at most 8 cycles after the commit cycle.
    // BANK_STATE against the model, read where no set event is near
    task check_bank_state(string where);
      logic [31:0] value;
      read(REG_BANK_STATE, value);
      sb.check(value == 32'(dh_dpi_bank_state()), $sformatf("BANK_STATE 0x%h %s, the model gives 0x%h", value,
                                                            where, dh_dpi_bank_state()));
    endtask

    task commit_readers();
      int commit_latency;
      int hold_max = 0;
      int hits[int];
      power_on();
      configure(k_small(), mixed_modulation());
      sink.always_ready();
      y_drv.valid_percent = 100;
      chan_drv.valid_percent = 100;
      queue_set(0, 2, 1'b1);
      wait_commits(1);
      queue_set(0, 2);
      wait_commits(2);
      commit_latency = int'(sb.last_commit_cycle - sb.tlast_cycle);
      for (int round = 0; round < 3; round++) begin
        for (int d = -10; d <= 1; d++) begin
          int unsigned commits_before = sb.commits;
          int unsigned ended_before = sb.sets_ended;
          int unsigned beats_before;
          longint unsigned commit_edge;
          longint unsigned next_beat;
          int offset;
          cycles(2 * CHAN_II);
          queue_set(0, 2);
          while (sb.sets_ended == ended_before) @(negedge ctrl.clk);
          // The next set waits at the port from the TLAST on
          queue_set(0, 1);
          if (d == -10) check_bank_state("while a commit is pending");
          // A vector pushed after the falling edge that follows edge c is taken at edge c + 2
          while (sb.cycle + 2 < sb.tlast_cycle + 64'(commit_latency + d)) @(negedge ctrl.clk);
          #1;
          queue_vector($urandom_range(1));
          wait_commits(commits_before + 1);
          commit_edge = sb.last_commit_cycle;
          beats_before = sb.chan_beats;
          while (sb.chan_beats == beats_before && sb.cycle < commit_edge + 200) @(negedge ctrl.clk);
          next_beat = sb.cycle;
          offset = int'(sb.last_accept_cycle) - int'(commit_edge);
          hits[offset] = 1;
          if (int'(next_beat - commit_edge) > hold_max) hold_max = int'(next_beat - commit_edge);
          $display("MEASURE commit_readers vector_minus_commit=%0d next_set_first_beat_minus_commit=%0d", offset,
                   next_beat - commit_edge);
          sb.check(next_beat <= commit_edge + 9,
                   $sformatf("the next set's first beat taken %0d edges after the commit edge, at most 9 allowed",
                             next_beat - commit_edge));
          wait_commits(commits_before + 2);
          wait_y_backlog(0);
        end
      end
      sb.check(hits.exists(0) && hits.exists(-1) && hits.exists(-8),
               "vectors did not meet the commit edge and the edges just before it");
      drain();
      check_counters();
      $display("MEASURE commit_readers hold_max=%0d", hold_max);
    endtask

    // Sets whose last written tone gets a channel that neither bank held for it, each with one vector on
    // that tone aimed at an edge from one before the commit to three after it. A set ends on that tone,
    // on the same tone written twice (the second one wins), or on a dropped tone behind it, in which case
    // the commit waits for the preprocessor to empty. A set whose vector misses its edge is sent again,
    // aimed with the latency it measured.
    dh_tb_tone_t bank_channel[int];

    function bit same_channel(dh_tb_tone_t a, dh_tb_tone_t b);
      for (int c = 0; c < N_ANT; c++) begin
        for (int r = 0; r < N_ANT; r++) begin
          if (a.re[c][r] != b.re[c][r] || a.im[c][r] != b.im[c][r]) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // A channel for the tone that differs from avoid and from the tone's channel in either bank
    function dh_tb_tone_t unlike_banks(int tone_index, dh_tb_tone_t avoid);
      dh_tb_tone_t tone;
      bit clash;
      do begin
        tone = random_tone(random_nvar());
        clash = same_channel(tone, avoid);
        for (int b = 0; b < 2; b++) begin
          if (bank_channel.exists(b * N_TONES + tone_index)) begin
            clash |= same_channel(tone, bank_channel[b*N_TONES+tone_index]);
          end
        end
      end while (clash);
      return tone;
    endfunction

    // Shapes: 0 ends on the tone, 1 on the tone written twice, 2 on a tone out of range after it,
    // 3 on another copy of the tone cut short by TLAST, which must leave the written one in place
    task last_record_set(int shape, int offset, int tones[$], int last, int latency, output int met,
                         output int tlast_latency, output int written_latency);
      int loading = sb.active_bank ? 0 : 1;
      int unsigned commits_before = sb.commits;
      int unsigned ended_before = sb.sets_ended;
      int unsigned written_beats = sb.chan_beats;
      int unsigned accepted_before;
      int unsigned waited = 0;
      longint unsigned written_edge = 0;
      longint unsigned aimed_edge = 0;
      longint unsigned target;
      int others[$];
      dh_tb_tone_t first;
      dh_tb_tone_t final_tone;
      dh_tb_tone_t dropped = random_tone(random_nvar());

      foreach (tones[i]) if (tones[i] != last) others.push_back(tones[i]);
      others.shuffle();
      first = unlike_banks(last, channel[last]);
      final_tone = (shape == 1) ? unlike_banks(last, first) : first;
      foreach (others[i]) begin
        dh_tb_tone_t kept = channel[others[i]];
        kept.nvar = random_nvar();
        queue_tone(others[i], kept, 1'b0);
        bank_channel[loading*N_TONES+others[i]] = kept;
      end
      if (shape == 1) queue_tone(last, first, 1'b0);
      queue_tone(last, final_tone, shape < 2);
      bank_channel[loading*N_TONES+last] = final_tone;
      written_beats += N_ANT * (others.size() + ((shape == 1) ? 2 : 1));
      if (shape == 2) begin
        for (int c = 0; c < N_ANT; c++) chan_drv.push(chan_beat(dropped, N_TONES + last, c, c == N_ANT - 1));
      end else if (shape == 3) begin
        for (int c = 0; c < N_ANT - 1; c++) chan_drv.push(chan_beat(dropped, last, c, c == N_ANT - 2));
      end

      while (sb.sets_ended == ended_before) begin
        @(negedge ctrl.clk);
        if (written_edge == 0 && sb.chan_beats >= written_beats) written_edge = sb.cycle;
      end

      // Another tone while the commit is pending, so the look-up address is not the last tone's
      queue_vector(others[$urandom_range(others.size() - 1)]);
      wait_y_backlog(0);

      // A vector pushed after the falling edge that follows edge c is taken at edge c + 2
      target = sb.tlast_cycle + 64'(latency + offset);
      while (sb.cycle + 2 < target) @(negedge ctrl.clk);
      #1;
      accepted_before = sb.vec_in;
      queue_vector(last);
      queue_vector(others[$urandom_range(others.size() - 1)]);
      while ((aimed_edge == 0 || sb.commits == commits_before) && waited < WAIT_BOUND) begin
        @(negedge ctrl.clk);
        waited++;
        if (aimed_edge == 0 && sb.vec_in != accepted_before) aimed_edge = sb.last_accept_cycle;
      end
      sb.check(aimed_edge != 0 && sb.commits == commits_before + 1,
               $sformatf("shape %0d: aimed vector taken at edge %0d, %0d commits", shape, aimed_edge,
                         sb.commits - commits_before));
      met = int'(aimed_edge) - int'(sb.last_commit_cycle);
      tlast_latency = int'(sb.last_commit_cycle - sb.tlast_cycle);
      written_latency = int'(sb.last_commit_cycle - written_edge);
      wait_y_backlog(0);
    endtask

    task commit_last_record();
      string shape_name[4] = '{"new_tone", "repeated_tone", "dropped_range", "dropped_tlast"};
      int tones[$];
      int spacing = N_TONES / 4;
      int base = $urandom_range(spacing - 1);
      int latency[4];
      int tlast_min[4];
      int tlast_max[4];
      int written_min[4];
      int written_max[4];
      int previous = -1;
      string missed = "";
      string line;
      power_on();
      configure(k_small(), mixed_modulation());
      sink.always_ready();
      y_drv.valid_percent = 100;
      chan_drv.valid_percent = 100;
      for (int q = 0; q < 4; q++) tones.push_back(base + q * spacing);

      // Both banks hold every tone
      for (int set = 0; set < 2; set++) begin
        int loading = sb.active_bank ? 0 : 1;
        foreach (tones[i]) begin
          dh_tb_tone_t tone = random_tone(random_nvar());
          queue_tone(tones[i], tone, i == tones.size() - 1);
          bank_channel[loading*N_TONES+tones[i]] = tone;
        end
        wait_commits(set + 1);
      end
      for (int s = 0; s < 4; s++) begin
        latency[s] = int'(sb.last_commit_cycle - sb.tlast_cycle);
        tlast_min[s] = COMMIT_BOUND * 4;
        tlast_max[s] = 0;
        written_min[s] = COMMIT_BOUND * 4;
        written_max[s] = 0;
      end

      for (int round = 0; round < 2; round++) begin
        for (int shape = 0; shape < 4; shape++) begin
          for (int offset = -1; offset <= 3; offset++) begin
            int met = offset - 100;
            for (int attempt = 0; attempt < 4 && met != offset; attempt++) begin
              int last;
              int tlast_latency;
              int written_latency;
              do last = tones[$urandom_range(tones.size() - 1)]; while (last == previous);
              previous = last;
              last_record_set(shape, offset, tones, last, latency[shape], met, tlast_latency, written_latency);
              latency[shape] = tlast_latency;
              if (tlast_latency < tlast_min[shape]) tlast_min[shape] = tlast_latency;
              if (tlast_latency > tlast_max[shape]) tlast_max[shape] = tlast_latency;
              if (written_latency < written_min[shape]) written_min[shape] = written_latency;
              if (written_latency > written_max[shape]) written_max[shape] = written_latency;
              line = $sformatf("MEASURE commit_last_record shape=%s tone=%0d aimed=%0d vector_minus_commit=%0d",
                               shape_name[shape], last, offset, met);
              $display("%s commit_minus_tlast=%0d commit_minus_last_written_beat=%0d", line, tlast_latency,
                       written_latency);
            end
            if (met != offset) missed = {missed, $sformatf(" %s/%0d", shape_name[shape], offset)};
          end
        end
      end
      sb.check(missed == "", $sformatf("no vector met these edges around the commit:%s", missed));
      drain();
      check_counters();
      sb.check(sb.err_seen[1] == 0 && sb.err_seen[2] == 0 && sb.err_seen[3] == 0,
               $sformatf("error codes 1/2/3 seen %0d/%0d/%0d, every vector is on a written tone", sb.err_seen[1],
                         sb.err_seen[2], sb.err_seen[3]));
      for (int s = 0; s < 4; s++) begin
        line = $sformatf("MEASURE commit_last_record shape=%s commit_minus_tlast=%0d..%0d", shape_name[s],
                         tlast_min[s], tlast_max[s]);
        $display("%s commit_minus_last_written_beat=%0d..%0d", line, written_min[s], written_max[s]);
      end
    endtask

    // Channel beat fields the other tests keep consistent: a noise variance that differs on the
    // columns after column 0 (only column 0's counts), column indices at or above N_ANT, TLAST on a
    // column-0 beat, and a tone written well and then dropped in the same set (the good one stays).
    task chan_fields();
      dh_tb_tone_t tone;
      dh_tb_beat_t beat;
      int unsigned dropped = 0;
      power_on();
      configure(k_full(), mixed_modulation());
      chan_drv.valid_percent = 100;

      // Noise variance on the later columns differs from column 0's
      for (int t = 0; t < 6; t++) begin
        tone = random_tone(random_nvar());
        channel[t] = tone;
        for (int c = 0; c < N_ANT; c++) begin
          beat = chan_beat(tone, t, c, 1'b0);
          if (c > 0) beat.user[30:15] = 16'($urandom);
          chan_drv.push(beat);
        end
      end
      // Tone 2 again, dropped at its third column: the first tone 2 stays
      tone = random_tone(random_nvar());
      chan_drv.push(chan_beat(tone, 2, 0, 1'b0));
      chan_drv.push(chan_beat(tone, 2, 1, 1'b0));
      chan_drv.push(chan_beat(tone, 2, (N_ANT > 2) ? 3 : 0, 1'b0));
      dropped++;
      // A column index at or above N_ANT in the middle of a tone, then alone
      if (N_ANT < 8) begin
        tone = random_tone(random_nvar());
        chan_drv.push(chan_beat(tone, 6, 0, 1'b0));
        chan_drv.push(chan_beat(tone, 6, N_ANT, 1'b0));
        dropped++;
        chan_drv.push(chan_beat(tone, 7, 7, 1'b0));
      end
      // Column 0 of tone 10 straight after column 0 of tone 11: tone 11 is dropped and tone 10 starts,
      // its column 0 no sooner than CHAN_II cycles after the one before
      tone = random_tone(random_nvar());
      chan_drv.push(chan_beat(tone, 11, 0, 1'b0));
      dropped++;
      queue_tone(10, random_tone(random_nvar()), 1'b0);
      // Tone 8 good, then TLAST on a column-0 beat of tone 9
      queue_tone(8, random_tone(random_nvar()), 1'b0);
      chan_drv.push(chan_beat(random_tone(random_nvar()), 9, 0, 1'b1));
      dropped++;
      wait_commits(1);
      for (int t = 0; t < 12; t++) begin
        queue_vector(t);
        queue_vector(t);
      end
      drain();
      check_counters();
      sb.check(dh_dpi_tones_dropped() == dropped, $sformatf("model dropped %0d tones, the test counts %0d",
                                                            dh_dpi_tones_dropped(), dropped));
      sb.check(sb.err_seen[0] == 16 && sb.err_seen[3] == 8,
               $sformatf("codes 0/3 seen %0d/%0d, expected 16/8", sb.err_seen[0], sb.err_seen[3]));
    endtask

    // One vector every VEC_II cycles whatever happens on s_chan: sets of one to four tones back to
    // back, beats before column 0, dropped tones, sets that end on a dropped tone and sets with no tone
    // at all, with the output always ready and latency within its target
    task throughput_chan_storm();
      int unsigned tones = 8;
      int unsigned vectors = (N_ANT > 4) ? 240 : 600;
      int unsigned sets_queued = 0;
      int unsigned commits_before;
      longint unsigned first;
      longint unsigned last;
      real per_vector;
      power_on();
      configure(k_full(), mixed_modulation());
      sink.always_ready();
      chan_drv.valid_percent = 100;
      queue_set(0, tones);
      wait_commits(1);
      commits_before = sb.commits;
      sb.measure_on = 1'b1;
      sb.y_ready_strict = 1'b1;
      y_drv.valid_percent = 100;
      queue_vectors(vectors, 0, tones + 2);
      while (y_drv.backlog() > 0 && sb.errors < 20) begin
        if (chan_drv.backlog() == 0) begin
          dh_tb_tone_t tone = random_tone(random_nvar());
          int count = $urandom_range(4, 1);
          int first_tone = $urandom_range(tones - 1);
          for (int t = 0; t < count; t++) begin
            int kind = $urandom_range(9);
            bit last = t == count - 1;
            int index = (first_tone + t) % tones;
            case (kind)
              0: chan_drv.push(chan_beat(tone, index, 1 + $urandom_range(N_ANT - 2), last));
              1: begin
                chan_drv.push(chan_beat(tone, index, 0, 1'b0));
                chan_drv.push(chan_beat(tone, index, N_ANT - 1, last));
              end
              2: for (int c = 0; c < N_ANT; c++) chan_drv.push(chan_beat(tone, N_TONES + index, c, last && c == N_ANT - 1));
              3: for (int c = 0; c < N_ANT - 1; c++) chan_drv.push(chan_beat(tone, index, c, last && c == N_ANT - 2));
              default: begin
                dh_tb_tone_t kept = channel[index];
                kept.nvar = random_nvar();
                queue_tone(index, kept, last);
              end
            endcase
          end
          sets_queued++;
        end
        @(posedge ctrl.clk);
      end
      drain();
      sb.measure_on = 1'b0;
      sb.y_ready_strict = 1'b0;
      check_counters();
      first = sb.measure_accepts[0];
      last = sb.measure_accepts[sb.measure_accepts.size()-1];
      per_vector = real'(last - first) / real'(sb.measure_accepts.size() - 1);
      $display("MEASURE chan_storm sets=%0d commits=%0d cycles_per_vector=%0.3f interval_max=%0d latency_max=%0d",
               sets_queued, sb.commits - commits_before, per_vector, sb.interval_max, sb.latency_max);
      sb.check(sb.measure_accepts.size() == vectors, $sformatf("%0d acceptances measured, expected %0d",
                                                               sb.measure_accepts.size(), vectors));
      sb.check(sb.commits - commits_before >= 4, "fewer than four sets committed during the vectors");
      sb.check(sb.interval_max <= VEC_II, $sformatf("an acceptance gap of %0d cycles, VEC_II is %0d",
                                                     sb.interval_max, VEC_II));
      sb.check(sb.latency_max <= LATENCY_TARGET, $sformatf("latency %0d cycles, target %0d", sb.latency_max,
                                                            LATENCY_TARGET));
    endtask

    // Channels over the whole input range against the model: tones scaled down by up to 2^-12, single
    // columns far weaker or stronger than the rest, noise variance from zero to full scale, and y from
    // the channel, from noise alone and saturated, over every modulation mix and K
    function dh_tb_tone_t extreme_tone();
      dh_tb_tone_t tone = random_tone(0);
      int shift = $urandom_range(12);
      int column = $urandom_range(N_ANT - 1);
      int column_shift = $urandom_range(8);
      bit column_up = $urandom_range(1);
      int nvar_kind = $urandom_range(5);
      for (int c = 0; c < N_ANT; c++) begin
        for (int r = 0; r < N_ANT; r++) begin
          longint re = longint'(tone.re[c][r]) >>> shift;
          longint im = longint'(tone.im[c][r]) >>> shift;
          if (c == column && column_up) begin
            re = re <<< column_shift;
            im = im <<< column_shift;
          end else if (c == column) begin
            re = re >>> column_shift;
            im = im >>> column_shift;
          end
          tone.re[c][r] = clamp16(re);
          tone.im[c][r] = clamp16(im);
        end
      end
      case (nvar_kind)
        0: tone.nvar = 0;
        1: tone.nvar = $urandom_range(3, 1);
        2: tone.nvar = 65535;
        3: tone.nvar = $urandom_range(65535);
        default: tone.nvar = random_nvar() >> $urandom_range(2 * shift);
      endcase
      return tone;
    endfunction

    task datapath_extremes();
      int unsigned tones = 32;
      int unsigned vectors = 0;
      power_on();
      configure(k_full(), mixed_modulation());
      y_drv.valid_percent = 90;
      sink.ready_percent = 85;
      for (int t = 0; t < tones; t++) queue_tone(t, extreme_tone(), t == tones - 1);
      wait_commits(1);
      for (int round = 0; round < 8; round++) begin
        modulation = (round % 4 == 0) ? uniform_modulation(round / 4 * 3) : mixed_modulation();
        write(REG_MODULATION, modulation_word(modulation));
        write(REG_K, (round % 3 == 0) ? k_full() : $urandom_range(K_MAX, 1));
        for (int v = 0; v < 40; v++) begin
          int t = $urandom_range(tones - 1);
          int kind = $urandom_range(7);
          if (kind < 5) queue_vector(t);
          else if (kind == 5) queue_y(t, random_vec(1 << $urandom_range(15)));
          else queue_y(t, random_vec(32767));
          vectors++;
        end
        wait_y_backlog(0);
      end
      drain();
      check_counters();
      sb.check(sb.vec_out == vectors && sb.err_seen[0] == vectors,
               $sformatf("%0d beats, %0d without error, expected %0d", sb.vec_out, sb.err_seen[0], vectors));
    endtask

    // APB transfers back to back, each setup phase straight after the previous access phase as APB4
    // allows: writes (legal, illegal, unmapped, read-only), reads and STATUS clears in random order.
    // The scoreboard checks every response and applies every write to its own copy.
    task apb_burst(int unsigned count);
      logic [11:0] addresses[20] = '{REG_ID, REG_VERSION, REG_BUILD, REG_MODULATION, REG_K, REG_GAIN_LOW,
                                     REG_GAIN_HIGH, REG_EDGE, REG_CLIP, REG_STATUS, REG_IRQ_ENABLE,
                                     REG_BANK_STATE, REG_VEC_IN, REG_VEC_OUT, REG_VEC_ERR, REG_SETS,
                                     REG_TONES_DROPPED, 12'h028, 12'h016, 12'hFFC};
      @(negedge ctrl.clk);
      for (int i = 0; i < count; i++) begin
        logic [11:0] addr = addresses[$urandom_range(19)];
        logic [31:0] data = $urandom;
        if (addr == REG_MODULATION && $urandom_range(3) > 0) data = modulation_word(mixed_modulation());
        if (addr == REG_K && $urandom_range(3) > 0) data = $urandom_range(K_MAX, 1);
        if (addr == REG_CLIP && $urandom_range(3) > 0) data = $urandom_range(31, 1);
        apb_vif.psel = 1'b1;
        apb_vif.penable = 1'b0;
        apb_vif.pwrite = 1'($urandom);
        apb_vif.paddr = addr;
        apb_vif.pwdata = data;
        apb_vif.pstrb = 4'($urandom);
        apb_vif.pprot = 3'($urandom);
        @(negedge ctrl.clk);
        apb_vif.penable = 1'b1;
        @(negedge ctrl.clk);
      end
      apb.drive_idle();
    endtask

    task apb_back_to_back();
      power_on();
      configure(k_full(), mixed_modulation());
      queue_set(0, 8, 1'b1);
      wait_commits(1);
      y_drv.valid_percent = 100;
      sink.ready_percent = 70;
      for (int round = 0; round < 6; round++) begin
        queue_vectors(40, 0, 8);
        apb_burst(60);
        wait_y_backlog(0);
      end
      drain();
      check_counters();
      sb.check(sb.err_seen[0] == 240, $sformatf("%0d error-free beats, expected 240", sb.err_seen[0]));
    endtask

    // Every queued vector in and out
    task wait_outputs();
      int unsigned waited = 0;
      wait_y_backlog(0);
      while (sb.outstanding() > 0 && waited < WAIT_BOUND) begin
        @(posedge ctrl.clk);
        waited++;
      end
      sb.check(sb.outstanding() == 0, $sformatf("%0d vectors still outstanding", sb.outstanding()));
    endtask

  endclass

endpackage
