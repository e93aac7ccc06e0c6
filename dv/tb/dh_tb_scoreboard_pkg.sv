// Port monitor, register model and scoreboard against the C reference model
package dh_tb_scoreboard_pkg;

  import dh_pkg::*;
  import dh_reg_pkg::*;
  import dh_dpi_pkg::*;

  typedef struct {
    longint unsigned       accept_cycle;
    logic [11:0]           tone;
    logic [15:0]           tag;
    logic                  last;
    logic [LLR_KEEP_W-1:0] keep;
    logic                  bank;
    logic                  set_valid;
  } dh_tb_inflight_t;

  // Cycles from a TLAST beat to its commit: 160 (320 for 8x8) to the last write plus the commit cycle
  parameter int unsigned COMMIT_BOUND = ((dh_pkg::N_ANT > 4) ? 320 : 160) + 1;
  // Consecutive cycles with TREADY high and nothing delivered before the watchdog fires
  parameter int unsigned PROGRESS_BOUND = 2000;
  parameter int unsigned ERROR_PRINT_LIMIT = 30;

  class dh_tb_scoreboard;
    virtual dh_tb_ctrl_if ctrl;
    virtual dh_tb_stream_if y_vif;
    virtual dh_tb_stream_if chan_vif;
    virtual dh_tb_llr_if llr_vif;
    virtual dh_tb_apb_if apb_vif;

    int unsigned checks;
    int unsigned errors;
    longint unsigned cycle;

    // Reset synchronizer as the specification describes it
    bit sync_q1;
    bit sync_q2;
    longint unsigned reset_exit_cycle;
    int unsigned resets;

    // Register model
    logic [31:0] reg_modulation;
    logic [31:0] reg_k;
    logic [31:0] reg_gain_low;
    logic [31:0] reg_gain_high;
    logic [31:0] reg_edge;
    logic [31:0] reg_clip;
    logic [31:0] reg_irq_enable;
    logic [7:0] status_expected;
    logic [31:0] last_rdata;
    bit last_slverr;
    longint unsigned last_apb_cycle;

    // Traffic since reset
    int unsigned vec_in;
    int unsigned vec_out;
    int unsigned vec_err;
    int unsigned sets_ended;
    int unsigned commits;
    int unsigned chan_beats;
    int unsigned err_seen[4];
    bit set_pending;
    longint unsigned tlast_cycle;
    bit active_bank;
    bit set_valid;
    longint unsigned last_accept_cycle;
    bit accepted_once;
    longint unsigned last_chan0_cycle;
    bit chan0_once;
    dh_tb_inflight_t inflight[$];
    bit head_seen;
    longint unsigned last_commit_cycle;

    // Coincidences that tests must reach
    int unsigned write_accept_same_edge;
    int unsigned accept_in_commit_cycle;
    int unsigned accept_near_commit;
    int unsigned chan_in_commit_cycle;

    // With the output never stalled, s_y_tready_o is high whenever TVALID has been held since the
    // last acceptance and VEC_II cycles have passed (only pacing and a full buffer may lower it)
    bit y_ready_strict;
    bit y_valid_held;
    int unsigned y_ready_misses;

    // Measurement
    bit measure_on;
    longint unsigned measure_accepts[$];
    int unsigned latency_max;
    longint unsigned latency_sum;
    int unsigned latency_count;
    int unsigned commit_latency_max;
    int unsigned interval_max;

    // Watchdog
    int unsigned idle_ready_cycles;

    // Hard decisions against the sent symbols, for information
    logic [LLR_KEEP_W-1:0] sent_bits[int];
    logic [LLR_KEEP_W-1:0] sent_mask[int];
    // Used lanes of a vector whose mask leaves some of them out, to confirm the modulation in force
    logic [LLR_KEEP_W-1:0] sent_keep[int];
    int unsigned hard_bits;
    int unsigned hard_bit_errors;
    bit show_beats;

    function new(virtual dh_tb_ctrl_if ctrl, virtual dh_tb_stream_if y_vif,
                 virtual dh_tb_stream_if chan_vif, virtual dh_tb_llr_if llr_vif,
                 virtual dh_tb_apb_if apb_vif);
      this.ctrl = ctrl;
      this.y_vif = y_vif;
      this.chan_vif = chan_vif;
      this.llr_vif = llr_vif;
      this.apb_vif = apb_vif;
      checks = 0;
      errors = 0;
      cycle = 0;
      resets = 0;
      measure_on = 1'b0;
      y_ready_strict = 1'b0;
      y_ready_misses = 0;
      latency_max = 0;
      latency_sum = 0;
      latency_count = 0;
      commit_latency_max = 0;
      interval_max = 0;
      hard_bits = 0;
      hard_bit_errors = 0;
      show_beats = $test$plusargs("show_beats");
      write_accept_same_edge = 0;
      accept_in_commit_cycle = 0;
      accept_near_commit = 0;
      chan_in_commit_cycle = 0;
      reset_state();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= ERROR_PRINT_LIMIT) $error("cycle %0d: %s", cycle, message);
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    // Everything the block clears on reset
    function void reset_state();
      sync_q1 = 1'b0;
      sync_q2 = 1'b0;
      reg_modulation = '0;
      reg_k = 32'(K_RESET);
      reg_gain_low = 32'(GAIN_LOW_RESET);
      reg_gain_high = 32'(GAIN_HIGH_RESET);
      reg_edge = 32'(EDGE_RESET);
      reg_clip = 32'(CLIP_RESET);
      reg_irq_enable = '0;
      status_expected = '0;
      vec_in = 0;
      vec_out = 0;
      vec_err = 0;
      sets_ended = 0;
      commits = 0;
      chan_beats = 0;
      for (int e = 0; e < 4; e++) err_seen[e] = 0;
      set_pending = 1'b0;
      active_bank = 1'b1;
      set_valid = 1'b0;
      accepted_once = 1'b0;
      y_valid_held = 1'b0;
      chan0_once = 1'b0;
      inflight.delete();
      head_seen = 1'b0;
      idle_ready_cycles = 0;
      dh_dpi_reset();
    endfunction

    function bit in_reset();
      return !sync_q2;
    endfunction

    function int unsigned outstanding();
      return inflight.size();
    endfunction

    // Configuration in force, as the model takes it
    function bit [$bits(dh_cfg_t)-1:0] cfg_bits();
      dh_cfg_t cfg;
      for (int s = 0; s < N_ANT; s++) cfg.modulation[s] = reg_modulation[4*s+:2];
      cfg.k = reg_k[KREG_W-1:0];
      cfg.t1 = reg_gain_low[THR_W-1:0];
      cfg.t2 = reg_gain_high[THR_W-1:0];
      cfg.tb = reg_edge[THR_W-1:0];
      cfg.clip = reg_clip[LLR_W-2:0];
      return cfg;
    endfunction

    function logic [LLR_KEEP_W-1:0] keep_for_modulation();
      logic [LLR_KEEP_W-1:0] keep = '0;
      for (int s = 0; s < N_ANT; s++) begin
        int lanes = 2 * (int'(reg_modulation[4*s+:2]) + 1);
        for (int l = 0; l < lanes; l++) keep[8*s+l] = 1'b1;
      end
      return keep;
    endfunction

    function logic [31:0] build_value();
      return {8'($clog2(N_TONES)), 8'(N_CAND), 8'(K_MAX), 8'(N_ANT)};
    endfunction

    function bit modulation_legal(logic [31:0] value);
      for (int f = 0; f < 8; f++) begin
        if (f < N_ANT && value[4*f+:4] > 4'd3) return 1'b0;
        if (f >= N_ANT && value[4*f+:4] != 4'd0) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Status events the model has produced so far
    function void collect_status();
      status_expected |= 8'(dh_dpi_status_events());
    endfunction

    function logic [31:0] bank_state_expected();
      return {28'd0, 1'b0, 1'b0, set_valid, active_bank};
    endfunction

    // Register access completing at this edge: check the response, then apply a write
    function void apb_complete(bit write, logic [11:0] addr, logic [31:0] wdata,
                               logic [31:0] rdata, bit slverr);
      bit known = 1'b1;
      bit volatile_reg = 1'b0;
      bit writable = 1'b0;
      bit legal = 1'b1;
      logic [31:0] value = '0;
      case (addr)
        REG_ID: value = ID_VALUE;
        REG_VERSION: value = VERSION_VALUE;
        REG_BUILD: value = build_value();
        REG_MODULATION: begin
          value = reg_modulation;
          writable = 1'b1;
          legal = modulation_legal(wdata);
        end
        REG_K: begin
          value = reg_k;
          writable = 1'b1;
          legal = (wdata[KREG_W-1:0] >= 1) && (32'(wdata[KREG_W-1:0]) <= K_MAX);
        end
        REG_GAIN_LOW: begin
          value = reg_gain_low;
          writable = 1'b1;
        end
        REG_GAIN_HIGH: begin
          value = reg_gain_high;
          writable = 1'b1;
        end
        REG_EDGE: begin
          value = reg_edge;
          writable = 1'b1;
        end
        REG_CLIP: begin
          value = reg_clip;
          writable = 1'b1;
          legal = (wdata[LLR_W-2:0] >= 1);
        end
        REG_IRQ_ENABLE: begin
          value = reg_irq_enable;
          writable = 1'b1;
        end
        REG_STATUS: begin
          volatile_reg = 1'b1;
          writable = 1'b1;
        end
        REG_BANK_STATE, REG_VEC_IN, REG_VEC_OUT, REG_VEC_ERR, REG_SETS, REG_TONES_DROPPED: begin
          volatile_reg = 1'b1;
        end
        default: known = 1'b0;
      endcase
      last_rdata = rdata;
      last_slverr = slverr;
      last_apb_cycle = cycle;
      if (!write) begin
        check(slverr == !known, $sformatf("read of 0x%03h: PSLVERR %0d, expected %0d", addr, slverr, !known));
        if (!volatile_reg) begin
          check(rdata === value, $sformatf("read of 0x%03h: PRDATA 0x%08h, expected 0x%08h", addr, rdata,
                                           value));
        end
        return;
      end
      check(slverr == !(known && writable && legal),
            $sformatf("write of 0x%08h to 0x%03h: PSLVERR %0d, expected %0d", wdata, addr, slverr,
                      !(known && writable && legal)));
      if (!(known && writable && legal)) return;
      case (addr)
        REG_MODULATION: reg_modulation = wdata;
        REG_K: reg_k = {27'd0, wdata[KREG_W-1:0]};
        REG_GAIN_LOW: reg_gain_low = {16'd0, wdata[15:0]};
        REG_GAIN_HIGH: reg_gain_high = {16'd0, wdata[15:0]};
        REG_EDGE: reg_edge = {16'd0, wdata[15:0]};
        REG_CLIP: reg_clip = {27'd0, wdata[LLR_W-2:0]};
        REG_IRQ_ENABLE: reg_irq_enable = {24'd0, wdata[7:0]};
        REG_STATUS: begin
          collect_status();
          status_expected &= ~wdata[7:0];
        end
        default: ;
      endcase
    endfunction

    // One output beat against the model and the vector it belongs to
    function void check_beat();
      bit [LLR_DATA_W-1:0] data;
      bit [LLR_KEEP_W-1:0] keep;
      int user;
      int last;
      dh_tb_inflight_t vector;
      logic [LLR_DATA_W-1:0] seen_data = llr_vif.tdata;
      logic [LLR_KEEP_W-1:0] seen_keep = llr_vif.tkeep;
      logic [30:0] seen_user = llr_vif.tuser;
      logic seen_last = llr_vif.tlast;
      logic [1:0] err = seen_user[30:29];

      vec_out++;
      if (inflight.size() == 0) begin
        fail("output beat with no accepted vector outstanding");
        return;
      end
      vector = inflight.pop_front();
      head_seen = 1'b0;
      if (err != 2'd0) vec_err++;
      err_seen[err]++;

      // Against the C model
      if (dh_dpi_expect(data, keep, user, last) == 0) begin
        fail("output beat but the model expects none");
      end else begin
        check(seen_data === data && seen_keep === keep && seen_user === 31'(user) && seen_last === 1'(last),
              $sformatf({"beat mismatch tone %0d tag 0x%04h\n  seen     tuser 0x%08h tlast %0d keep 0x%h",
                         " data 0x%h\n  expected tuser 0x%08h tlast %0d keep 0x%h data 0x%h"},
                        vector.tone, vector.tag, seen_user, seen_last, seen_keep, seen_data, user, last,
                        keep, data));
      end

      if (show_beats) begin
        $display("beat tone %0d tag 0x%04h err %0d bank %0d keep 0x%h data 0x%h", seen_user[11:0], seen_user[27:12],
                 err, seen_user[28], seen_keep, seen_data);
      end

      // Sent bits against the LLR signs, where the vector was built with the modulation in force
      if (sent_mask.exists(int'(vector.tag))) begin
        logic [LLR_KEEP_W-1:0] mask = sent_mask[int'(vector.tag)];
        logic [LLR_KEEP_W-1:0] bits = sent_bits[int'(vector.tag)];
        logic [LLR_KEEP_W-1:0] used = mask;
        if (sent_keep.exists(int'(vector.tag))) begin
          used = sent_keep[int'(vector.tag)];
          sent_keep.delete(int'(vector.tag));
        end
        if (err == 2'd0 && used == vector.keep) begin
          for (int lane = 0; lane < LLR_KEEP_W; lane++) begin
            if (mask[lane]) begin
              hard_bits++;
              if (seen_data[8*lane+7] != bits[lane]) hard_bit_errors++;
            end
          end
        end
        sent_mask.delete(int'(vector.tag));
        sent_bits.delete(int'(vector.tag));
      end

      // Against the testbench's own record of the vector
      check(seen_user[11:0] === vector.tone && seen_user[27:12] === vector.tag && seen_last === vector.last,
            $sformatf("order: beat tone %0d tag 0x%04h last %0d, next accepted was tone %0d tag 0x%04h last %0d",
                      seen_user[11:0], seen_user[27:12], seen_last, vector.tone, vector.tag, vector.last));
      check(seen_keep === vector.keep,
            $sformatf("tag 0x%04h: TKEEP 0x%h, modulation gives 0x%h", vector.tag, seen_keep, vector.keep));
      check(seen_user[28] === vector.bank,
            $sformatf("tag 0x%04h: bank %0d, active bank at acceptance %0d", vector.tag, seen_user[28],
                      vector.bank));
      if (!vector.set_valid) begin
        check(err === 2'd1, $sformatf("tag 0x%04h accepted before any commit: error code %0d, expected 1",
                                      vector.tag, err));
      end

      // Lanes: unused lanes zero, error beats all zero, otherwise a nonzero 6-bit LLR
      for (int lane = 0; lane < LLR_KEEP_W; lane++) begin
        logic signed [7:0] value = seen_data[8*lane+:8];
        if (!seen_keep[lane] || err != 2'd0) begin
          check(value == 8'sd0, $sformatf("tag 0x%04h lane %0d: 0x%02h where zero is required", vector.tag,
                                          lane, value));
        end else begin
          check(value != 8'sd0 && value >= -8'sd31 && value <= 8'sd31,
                $sformatf("tag 0x%04h lane %0d: LLR 0x%02h breaks the sign invariant or the 6-bit range",
                          vector.tag, lane, value));
        end
      end
    endfunction

    // Port events of one rising edge, in the order the model needs them
    function void sample();
      bit was_out = sync_q2 && ctrl.rst_n;
      bit commit = apb_vif.chan_commit;
      bit chan_accept = chan_vif.tvalid && chan_vif.tready;
      bit y_accept = y_vif.tvalid && y_vif.tready;
      bit apb_done = apb_vif.psel && apb_vif.penable && apb_vif.pready;
      bit llr_valid = llr_vif.tvalid;
      bit llr_accept = llr_vif.tvalid && llr_vif.tready;

      cycle++;
      if (!ctrl.rst_n) begin
        sync_q1 = 1'b0;
        sync_q2 = 1'b0;
      end else begin
        if (!sync_q2 && sync_q1) reset_exit_cycle = cycle;
        sync_q2 = sync_q1;
        sync_q1 = 1'b1;
      end
      if (!was_out) begin
        // A two-state random start state is cleared only by the first edge, which is left unchecked
        if (cycle > 1 && (commit || chan_accept || y_accept || apb_done || llr_valid)) begin
          fail("port activity while the block is in reset");
        end
        return;
      end

      // Commit first: a vector in the commit cycle uses the new set
      if (commit) begin
        if (!set_pending) begin
          fail("chan_commit_o without a channel set ended by TLAST");
        end else begin
          int unsigned latency = int'(cycle - tlast_cycle);
          if (latency > commit_latency_max) commit_latency_max = latency;
          check(latency <= COMMIT_BOUND,
                $sformatf("commit %0d cycles after TLAST, bound %0d", latency, COMMIT_BOUND));
        end
        dh_dpi_commit();
        commits++;
        active_bank = !active_bank;
        set_valid = 1'b1;
        set_pending = 1'b0;
        last_commit_cycle = cycle;
      end

      if (chan_accept) begin
        logic [2:0] column = chan_vif.tuser[14:12];
        check(!set_pending, "channel beat accepted between a TLAST beat and its commit");
        if (commit) chan_in_commit_cycle++;
        if (column == 3'd0) begin
          if (chan0_once) begin
            check(cycle - last_chan0_cycle >= 64'(CHAN_II),
                  $sformatf("column-0 beats %0d cycles apart, CHAN_II is %0d", cycle - last_chan0_cycle,
                            CHAN_II));
          end
          chan0_once = 1'b1;
          last_chan0_cycle = cycle;
        end
        dh_dpi_chan_beat(chan_vif.tdata, int'(chan_vif.tuser), int'(chan_vif.tlast));
        chan_beats++;
        if (chan_vif.tlast) begin
          set_pending = 1'b1;
          tlast_cycle = cycle;
          sets_ended++;
        end
      end

      if (y_ready_strict && y_valid_held && y_vif.tvalid && !y_vif.tready && accepted_once &&
          cycle - last_accept_cycle >= 64'(VEC_II) && inflight.size() < OUT_DEPTH) begin
        y_ready_misses++;
        fail($sformatf("s_y_tready_o low %0d cycles after the last acceptance with TVALID held and %0d vectors outstanding",
                       cycle - last_accept_cycle, inflight.size()));
      end
      y_valid_held = y_accept || (y_valid_held && y_vif.tvalid);

      if (y_accept) begin
        dh_tb_inflight_t vector;
        if (accepted_once) begin
          int unsigned interval = int'(cycle - last_accept_cycle);
          check(interval >= VEC_II, $sformatf("vectors accepted %0d cycles apart, VEC_II is %0d", interval,
                                              VEC_II));
          if (measure_on && measure_accepts.size() > 0 && interval > interval_max) interval_max = interval;
        end
        accepted_once = 1'b1;
        last_accept_cycle = cycle;
        if (commit) accept_in_commit_cycle++;
        if (set_valid && cycle - last_commit_cycle < 64'(VEC_II)) accept_near_commit++;
        if (apb_done && apb_vif.pwrite) write_accept_same_edge++;
        dh_dpi_vector(y_vif.tdata, int'(y_vif.tuser[27:0]), int'(y_vif.tlast), cfg_bits());
        vector.accept_cycle = cycle;
        vector.tone = y_vif.tuser[11:0];
        vector.tag = y_vif.tuser[27:12];
        vector.last = y_vif.tlast;
        vector.keep = keep_for_modulation();
        vector.bank = active_bank;
        vector.set_valid = set_valid;
        inflight.push_back(vector);
        vec_in++;
        if (measure_on) measure_accepts.push_back(cycle);
      end

      // Register write after the vector: a vector at the same edge keeps the old value
      if (apb_vif.psel && apb_vif.penable) begin
        check(apb_vif.pready === 1'b1, "PREADY low in an access phase outside reset");
        if (apb_done) begin
          apb_complete(apb_vif.pwrite, apb_vif.paddr, apb_vif.pwdata, apb_vif.prdata, apb_vif.pslverr);
        end
      end

      // Output
      if (llr_valid && !head_seen && inflight.size() > 0) begin
        int unsigned latency = int'(cycle - inflight[0].accept_cycle);
        head_seen = 1'b1;
        if (measure_on) begin
          latency_sum += 64'(latency);
          latency_count++;
          if (latency > latency_max) latency_max = latency;
        end
      end
      if (llr_accept) check_beat();

      // Watchdog on output progress
      if (inflight.size() > 0 && llr_vif.tready && !llr_accept) begin
        idle_ready_cycles++;
        if (idle_ready_cycles == PROGRESS_BOUND) begin
          fail($sformatf("no output beat for %0d ready cycles with %0d vectors outstanding", PROGRESS_BOUND,
                         inflight.size()));
        end
      end else if (llr_accept || inflight.size() == 0) begin
        idle_ready_cycles = 0;
      end
    endfunction

    task run();
      fork
        forever begin
          @(posedge ctrl.clk);
          sample();
        end
        forever begin
          @(negedge ctrl.rst_n);
          resets++;
          reset_state();
        end
      join
    endtask

    // Left-over expectations once the traffic has drained
    function void check_drained();
      bit [LLR_DATA_W-1:0] data;
      bit [LLR_KEEP_W-1:0] keep;
      int user;
      int last;
      check(inflight.size() == 0, $sformatf("%0d vectors never came out", inflight.size()));
      check(dh_dpi_expect(data, keep, user, last) == 0, "the model holds an expected beat the block never sent");
    endfunction
  endclass

endpackage
