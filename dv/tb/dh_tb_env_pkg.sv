// Testbench environment: components, stimulus queues and the common steps of every test
package dh_tb_env_pkg;

  import dh_pkg::*;
  import dh_reg_pkg::*;
  import dh_dpi_pkg::*;
  import dh_tb_pkg::*;
  import dh_tb_scoreboard_pkg::*;

  // Cycles any single wait may take before the test gives up
  parameter int unsigned WAIT_BOUND = 200000;

  class dh_tb_env;
    virtual dh_tb_ctrl_if ctrl;
    virtual dh_tb_apb_if apb_vif;
    virtual dh_tb_stream_if y_vif;
    virtual dh_tb_stream_if chan_vif;
    virtual dh_tb_llr_if llr_vif;
    dh_tb_stream_driver y_drv;
    dh_tb_stream_driver chan_drv;
    dh_tb_llr_sink sink;
    dh_tb_apb_driver apb;
    dh_tb_scoreboard sb;

    // Latest channel queued for each tone, used to build y
    dh_tb_tone_t channel[int];
    dh_tb_mod_t modulation;
    int unsigned tag;

    function new(virtual dh_tb_ctrl_if ctrl, virtual dh_tb_stream_if y_vif,
                 virtual dh_tb_stream_if chan_vif, virtual dh_tb_llr_if llr_vif,
                 virtual dh_tb_apb_if apb_vif);
      this.ctrl = ctrl;
      this.apb_vif = apb_vif;
      this.y_vif = y_vif;
      this.chan_vif = chan_vif;
      this.llr_vif = llr_vif;
      y_drv = new("s_y", y_vif);
      chan_drv = new("s_chan", chan_vif);
      sink = new(llr_vif);
      apb = new(apb_vif);
      sb = new(ctrl, y_vif, chan_vif, llr_vif, apb_vif);
      for (int s = 0; s < N_ANT; s++) modulation[s] = 0;
      tag = 0;
    endfunction

    task start();
      ctrl.rst_n = 1'b1;
      apb.drive_idle();
      fork
        y_drv.run();
        chan_drv.run();
        sink.run();
        sb.run();
      join_none
    endtask

    task cycles(int unsigned count);
      repeat (count) @(posedge ctrl.clk);
    endtask

    task negedges(int unsigned count);
      repeat (count) @(negedge ctrl.clk);
    endtask

    // Reset asserted between edges, held for hold cycles, released at a falling edge
    task reset_block(int unsigned hold);
      #1;
      ctrl.rst_n = 1'b0;
      y_drv.flush();
      chan_drv.flush();
      repeat (hold) @(negedge ctrl.clk);
      ctrl.rst_n = 1'b1;
    endtask

    task wait_out_of_reset();
      int unsigned waited = 0;
      while (sb.in_reset() && waited < 16) begin
        @(negedge ctrl.clk);
        waited++;
      end
      sb.check(!sb.in_reset(), "model of the reset synchronizer never released");
    endtask

    task power_on();
      start();
      #1;
      ctrl.rst_n = 1'b0;
      negedges(4);
      ctrl.rst_n = 1'b1;
      wait_out_of_reset();
    endtask

    // Register access; the scoreboard checks the response
    task write(logic [11:0] addr, logic [31:0] data);
      logic [31:0] rdata;
      bit slverr;
      bit done;
      apb.access(1'b1, addr, data, rdata, slverr, done);
      sb.check(done, $sformatf("write to 0x%03h never completed", addr));
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      bit slverr;
      bit done;
      apb.access(1'b0, addr, '0, data, slverr, done);
      sb.check(done, $sformatf("read of 0x%03h never completed", addr));
    endtask

    task configure(int unsigned k, dh_tb_mod_t mods);
      modulation = mods;
      write(REG_K, k);
      write(REG_MODULATION, modulation_word(mods));
    endtask

    function dh_tb_mod_t uniform_modulation(int m);
      dh_tb_mod_t mods;
      for (int s = 0; s < N_ANT; s++) mods[s] = m;
      return mods;
    endfunction

    function dh_tb_mod_t mixed_modulation();
      dh_tb_mod_t mods;
      for (int s = 0; s < N_ANT; s++) mods[s] = $urandom_range(3);
      // Every code present where the streams allow it
      if (N_ANT >= 4) begin
        int first = $urandom_range(N_ANT - 1);
        for (int m = 0; m < 4; m++) mods[(first + m) % N_ANT] = m;
      end
      return mods;
    endfunction

    // Channel input
    function void queue_tone(int tone_index, dh_tb_tone_t tone, bit last);
      for (int c = 0; c < N_ANT; c++) chan_drv.push(chan_beat(tone, tone_index, c, last && c == N_ANT - 1));
      channel[tone_index] = tone;
    endfunction

    // A set over tones first to first+count-1. A tone keeps the channel it had (so vectors built
    // before the commit still match) and gets a new noise variance, which changes its record.
    function void queue_set(int first, int count, bit fresh = 1'b0);
      int nvar = random_nvar();
      for (int t = 0; t < count; t++) begin
        dh_tb_tone_t tone = random_tone(nvar);
        if (!fresh && channel.exists(first + t)) begin
          tone = channel[first + t];
          tone.nvar = nvar;
        end
        queue_tone(first + t, tone, t == count - 1);
      end
    endfunction

    // Vector input
    function void queue_y(int tone_index, dh_tb_vec_t y);
      y_drv.push(y_beat(y, tone_index, tag, $urandom_range(7) == 0));
      tag = (tag + 1) & 32'hFFFF;
    endfunction

    // A vector from the channel of its tone when there is one; its sent bits go to the scoreboard
    function void queue_vector(int tone_index);
      if (channel.exists(tone_index)) begin
        int level_i[N_ANT];
        int level_q[N_ANT];
        logic [LLR_KEEP_W-1:0] bits;
        logic [LLR_KEEP_W-1:0] mask;
        dh_tb_vec_t y = received(channel[tone_index], modulation, level_i, level_q);
        symbol_bits(modulation, level_i, level_q, bits, mask);
        sb.sent_bits[tag] = bits;
        sb.sent_mask[tag] = mask;
        queue_y(tone_index, y);
      end else begin
        queue_y(tone_index, random_vec(12000));
      end
    endfunction

    function void queue_vectors(int count, int first_tone, int tones);
      for (int v = 0; v < count; v++) queue_vector(first_tone + $urandom_range(tones - 1));
    endfunction

    // Waits
    task wait_commits(int unsigned count);
      int unsigned waited = 0;
      while (sb.commits < count && waited < WAIT_BOUND) begin
        @(posedge ctrl.clk);
        waited++;
      end
      sb.check(sb.commits >= count, $sformatf("%0d commits after %0d cycles, waited for %0d", sb.commits,
                                              waited, count));
    endtask

    task wait_y_backlog(int unsigned level);
      int unsigned waited = 0;
      while (y_drv.backlog() > level && waited < WAIT_BOUND) begin
        @(posedge ctrl.clk);
        waited++;
      end
      sb.check(y_drv.backlog() <= level, "s_y input never drained");
    endtask

    task wait_chan_backlog(int unsigned level);
      int unsigned waited = 0;
      while (chan_drv.backlog() > level && waited < WAIT_BOUND) begin
        @(posedge ctrl.clk);
        waited++;
      end
      sb.check(chan_drv.backlog() <= level, "s_chan input never drained");
    endtask

    // All input taken, every set committed and every vector out
    task drain();
      int unsigned waited = 0;
      sink.always_ready();
      while ((y_drv.backlog() > 0 || chan_drv.backlog() > 0 || sb.outstanding() > 0 || sb.set_pending) &&
             waited < WAIT_BOUND) begin
        @(posedge ctrl.clk);
        waited++;
      end
      sb.check(waited < WAIT_BOUND,
               $sformatf("traffic did not drain: %0d y, %0d channel beats queued, %0d outstanding, set pending %0d",
                         y_drv.backlog(), chan_drv.backlog(), sb.outstanding(), sb.set_pending));
      cycles(16);
    endtask

    // STATUS, counters, bank state and irq_o against the model once traffic has drained
    task check_counters();
      logic [31:0] value;
      sb.collect_status();
      read(REG_VEC_IN, value);
      sb.check(value == sb.vec_in, $sformatf("VEC_IN %0d, expected %0d", value, sb.vec_in));
      read(REG_VEC_OUT, value);
      sb.check(value == sb.vec_out, $sformatf("VEC_OUT %0d, expected %0d", value, sb.vec_out));
      read(REG_VEC_ERR, value);
      sb.check(value == sb.vec_err, $sformatf("VEC_ERR %0d, expected %0d", value, sb.vec_err));
      read(REG_SETS, value);
      sb.check(value == sb.commits && sb.commits == sb.sets_ended,
               $sformatf("SETS %0d, commits seen %0d, sets ended %0d", value, sb.commits, sb.sets_ended));
      read(REG_TONES_DROPPED, value);
      sb.check(value == dh_dpi_tones_dropped(), $sformatf("TONES_DROPPED %0d, model %0d", value,
                                                           dh_dpi_tones_dropped()));
      read(REG_STATUS, value);
      sb.collect_status();
      sb.check(value == 32'(sb.status_expected), $sformatf("STATUS 0x%02h, expected 0x%02h", value,
                                                            sb.status_expected));
      read(REG_BANK_STATE, value);
      sb.check(value == sb.bank_state_expected(), $sformatf("BANK_STATE 0x%h, expected 0x%h", value,
                                                             sb.bank_state_expected()));
      sb.check(apb_vif.irq === |(sb.status_expected & sb.reg_irq_enable[7:0]),
               $sformatf("irq_o %0d with STATUS 0x%02h and IRQ_ENABLE 0x%02h", apb_vif.irq, sb.status_expected,
                         sb.reg_irq_enable[7:0]));
    endtask

    task check_status(logic [7:0] expected);
      logic [31:0] value;
      read(REG_STATUS, value);
      sb.check(value == 32'(expected), $sformatf("STATUS 0x%02h, the test expects 0x%02h", value, expected));
    endtask

    // End of test: a pass needs checks and no failure anywhere
    task finish();
      drain();
      sb.check_drained();
      $display("MEASURE hard_bit_errors=%0d of %0d", sb.hard_bit_errors, sb.hard_bits);
      if (sb.errors == 0 && ctrl.assert_failures == 0 && sb.checks > 0) begin
        $display("TEST PASSED (%0d checks)", sb.checks);
        $finish;
      end else begin
        $error("TEST FAILED: %0d of %0d checks failed, %0d assertion failures", sb.errors, sb.checks,
               ctrl.assert_failures);
        $fatal(1, "TEST FAILED");
      end
    endtask
  endclass

endpackage
