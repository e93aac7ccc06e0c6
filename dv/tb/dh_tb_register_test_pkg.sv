// Register tests of the top level: map, illegal writes, STATUS and irq_o, and the snapshot rule
package dh_tb_register_test_pkg;

  import dh_pkg::*;
  import dh_reg_pkg::*;
  import dh_tb_pkg::*;
  import dh_tb_scoreboard_pkg::*;
  import dh_tb_env_pkg::*;

  class dh_tb_register_tests extends dh_tb_env;

    function new(virtual dh_tb_ctrl_if ctrl, virtual dh_tb_stream_if y_vif,
                 virtual dh_tb_stream_if chan_vif, virtual dh_tb_llr_if llr_vif,
                 virtual dh_tb_apb_if apb_vif);
      super.new(ctrl, y_vif, chan_vif, llr_vif, apb_vif);
    endfunction

    // Write at the edge of a vector acceptance (found by the VEC_II rhythm)
    task write_at_acceptance(logic [11:0] addr, logic [31:0] data);
      int unsigned baseline = sb.write_accept_same_edge;
      int unsigned tries = 0;
      int offsets[3] = '{0, -1, 1};
      while (sb.write_accept_same_edge == baseline && tries < 9) begin
        // From the falling edge after acceptance edge t: setup sampled at t+VEC_II-1, done at t+VEC_II
        wait_acceptance();
        negedges(VEC_II - 3 + offsets[tries % 3]);
        write(addr, data);
        tries++;
      end
      sb.check(sb.write_accept_same_edge > baseline, $sformatf("no write to 0x%03h met an acceptance", addr));
    endtask

    task wait_acceptance();
      int unsigned baseline = sb.vec_in;
      int unsigned waited = 0;
      while (sb.vec_in == baseline && waited < 1000) begin
        @(negedge ctrl.clk);
        waited++;
      end
    endtask

    task registers();
      logic [31:0] value;
      logic [11:0] unmapped[10] = '{12'h00C, 12'h028, 12'h02C, 12'h03C, 12'h054, 12'h058, 12'h100, 12'h7FC,
                                     12'h800, 12'hFFC};
      logic [11:0] read_only[9] = '{REG_ID, REG_VERSION, REG_BUILD, REG_BANK_STATE, REG_VEC_IN, REG_VEC_OUT,
                                    REG_VEC_ERR, REG_SETS, REG_TONES_DROPPED};
      logic [11:0] all_regs[17] = '{REG_ID, REG_VERSION, REG_BUILD, REG_MODULATION, REG_K, REG_GAIN_LOW,
                                    REG_GAIN_HIGH, REG_EDGE, REG_CLIP, REG_STATUS, REG_IRQ_ENABLE,
                                    REG_BANK_STATE, REG_VEC_IN, REG_VEC_OUT, REG_VEC_ERR, REG_SETS,
                                    REG_TONES_DROPPED};
      power_on();

      // Reset values (the scoreboard compares every read of a stored register)
      foreach (all_regs[i]) read(all_regs[i], value);
      check_counters();
      foreach (unmapped[i]) read(unmapped[i], value);

      // Writes that must fail and change nothing
      foreach (read_only[i]) write(read_only[i], 32'hFFFF_FFFF);
      foreach (unmapped[i]) write(unmapped[i], $urandom);
      write(REG_K, 32'd0);
      if (K_MAX < 31) write(REG_K, K_MAX + 1);
      write(REG_K, 32'd31);
      write(REG_CLIP, 32'd0);
      for (int s = 0; s < N_ANT; s++) write(REG_MODULATION, 32'($urandom_range(15, 4)) << (4 * s));
      if (N_ANT < 8) write(REG_MODULATION, 32'h1 << (4 * N_ANT));
      foreach (all_regs[i]) read(all_regs[i], value);
      foreach (read_only[i]) read(read_only[i], value);
      check_counters();

      // Legal values read back, whatever PSTRB says
      write(REG_K, 32'd1);
      write(REG_K, K_MAX);
      write(REG_K, $urandom_range(K_MAX, 1));
      write(REG_MODULATION, modulation_word(mixed_modulation()));
      write(REG_GAIN_LOW, $urandom_range(65535));
      write(REG_GAIN_HIGH, $urandom_range(65535));
      write(REG_EDGE, $urandom_range(65535));
      write(REG_CLIP, 32'd1);
      write(REG_CLIP, 32'd31);
      write(REG_CLIP, $urandom_range(31, 1));
      write(REG_IRQ_ENABLE, 32'hFF);
      write(REG_IRQ_ENABLE, 32'h00);
      foreach (all_regs[i]) read(all_regs[i], value);

      // STATUS by writing one, and irq_o one cycle after its bit and enable meet
      modulation = mixed_modulation();
      write(REG_MODULATION, modulation_word(modulation));
      queue_vectors(2, 0, 4);
      drain();
      check_status(8'h01);
      sb.check(apb_vif.irq === 1'b0, "irq_o high with every enable off");
      // write() returns at the falling edge after the completing edge
      write(REG_IRQ_ENABLE, 32'h01);
      sb.check(apb_vif.irq === 1'b0, "irq_o rose in the same cycle as its enable");
      @(negedge ctrl.clk);
      sb.check(apb_vif.irq === 1'b1, "irq_o not high in the cycle after its enable was written");
      write(REG_STATUS, 32'h0000_0000);
      write(REG_STATUS, 32'h0000_00FE);
      check_status(8'h01);
      sb.check(apb_vif.irq === 1'b1, "irq_o fell after writes that clear nothing");
      write(REG_STATUS, 32'h0000_0001);
      sb.check(apb_vif.irq === 1'b1, "irq_o fell in the same cycle as its STATUS bit");
      @(negedge ctrl.clk);
      sb.check(apb_vif.irq === 1'b0, "irq_o still high in the cycle after its STATUS bit was cleared");
      check_status(8'h00);
      write(REG_IRQ_ENABLE, 32'h80);
      queue_set(0, 4);
      wait_commits(1);
      cycles(3);
      sb.check(apb_vif.irq === 1'b1, "irq_o low after SET_COMMIT with its enable set");
      check_counters();

      // Configuration writes at the edge of a vector acceptance take effect for the next vector
      sink.always_ready();
      y_drv.valid_percent = 100;
      queue_vectors(400, 0, 4);
      cycles(20);
      for (int i = 0; i < 3; i++) begin
        modulation = mixed_modulation();
        write_at_acceptance(REG_MODULATION, modulation_word(modulation));
        write_at_acceptance(REG_K, $urandom_range(K_MAX, 1));
        write_at_acceptance(REG_CLIP, $urandom_range(31, 1));
        write_at_acceptance(REG_GAIN_LOW, $urandom_range(8000));
        write_at_acceptance(REG_EDGE, $urandom_range(8000));
      end
      // And at random points with backpressure
      sink.ready_percent = 50;
      y_drv.valid_percent = 70;
      queue_vectors(150, 0, 4);
      for (int i = 0; i < 20; i++) begin
        cycles($urandom_range(40));
        modulation = mixed_modulation();
        write(REG_MODULATION, modulation_word(modulation));
        write(REG_K, $urandom_range(K_MAX, 1));
      end
      drain();
      check_counters();
      $display("MEASURE writes_at_acceptance_edge=%0d", sb.write_accept_same_edge);
    endtask

  endclass

endpackage
