// Channel assembly, preprocessor and store together, against the reference model
`timescale 1ns / 1ps

module tb_chan_store;
  import dh_pkg::*;
  import dh_reg_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned COMMIT_LIMIT = LATENCY_TARGET;
  localparam int unsigned RESPONSE_DELAY = 3;
  // The store registers a record before its RAM write, one cycle after the preprocessor gives it
  localparam int unsigned WRITE_DELAY = 1;
  localparam int CHAN_EVENTS = 32'h78;
  localparam int VEC_EVENTS = 32'h07;
  localparam int COMMIT_EVENT = 32'h80;

  typedef dh_iq_t [N_ANT-1:0] column_t;
  typedef dh_iq_t [N_ANT-1:0][N_ANT-1:0] matrix_t;

  typedef struct {
    longint            due;
    logic [SLOT_W-1:0] slot;
    dh_err_e           err;
    dh_chan_rec_t      rec;
  } response_t;

  typedef struct {
    logic [TONE_AW-1:0] tone;
    matrix_t            h;
    logic [NVAR_W-1:0]  nvar;
    dh_chan_rec_t       rec;
  } tone_t;

  logic clk;
  logic rst_n;

  // Channel port
  logic s_chan_tvalid;
  logic s_chan_tready;
  column_t s_chan_tdata;
  dh_chan_user_t s_chan_tuser;
  logic s_chan_tlast;

  // Between the units
  logic start_allowed;
  logic set_start;
  logic set_end;
  logic tone_valid;
  logic [TONE_AW-1:0] tone_index;
  matrix_t tone_h;
  logic [NVAR_W-1:0] tone_nvar;
  logic ev_align;
  logic ev_order;
  logic ev_tone;
  logic ev_tlast;
  logic tone_drop;
  logic rec_valid;
  logic [TONE_AW-1:0] rec_tone;
  dh_chan_rec_t rec;
  logic busy;

  // Lookups
  logic req_valid;
  logic [SLOT_W-1:0] req_slot;
  logic [TONE_AW-1:0] req_tone;
  logic req_bank;
  dh_err_e req_err;
  logic rsp_valid;
  logic [SLOT_W-1:0] rsp_slot;
  dh_chan_rec_t rsp_rec;
  dh_err_e rsp_err;
  logic active_bank;
  logic active_valid;
  logic commit;
  dh_bank_state_t bank_state;
  logic ev_no_set;
  logic ev_vec_tone;
  logic ev_unwritten;
  logic vec_err;

  dh_chan_ingress u_ingress (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_chan_tvalid_i(s_chan_tvalid),
      .s_chan_tready_o(s_chan_tready),
      .s_chan_tdata_i (s_chan_tdata),
      .s_chan_tuser_i (s_chan_tuser),
      .s_chan_tlast_i (s_chan_tlast),
      .start_allowed_i(start_allowed),
      .set_start_o    (set_start),
      .set_end_o      (set_end),
      .tone_valid_o   (tone_valid),
      .tone_index_o   (tone_index),
      .tone_h_o       (tone_h),
      .tone_nvar_o    (tone_nvar),
      .ev_align_o     (ev_align),
      .ev_order_o     (ev_order),
      .ev_tone_o      (ev_tone),
      .ev_tlast_o     (ev_tlast),
      .tone_drop_o    (tone_drop)
  );

  dh_chan_preproc u_preproc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tone_valid_i(tone_valid),
      .tone_index_i(tone_index),
      .tone_h_i    (tone_h),
      .tone_nvar_i (tone_nvar),
      .rec_valid_o (rec_valid),
      .rec_tone_o  (rec_tone),
      .rec_o       (rec),
      .busy_o      (busy)
  );

  dh_chan_store u_store (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .set_start_i    (set_start),
      .set_end_i      (set_end),
      .start_allowed_o(start_allowed),
      .rec_valid_i    (rec_valid),
      .rec_tone_i     (rec_tone),
      .rec_i          (rec),
      .busy_i         (busy),
      .req_valid_i    (req_valid),
      .req_slot_i     (req_slot),
      .req_tone_i     (req_tone),
      .req_bank_i     (req_bank),
      .req_err_i      (req_err),
      .rsp_valid_o    (rsp_valid),
      .rsp_slot_o     (rsp_slot),
      .rsp_rec_o      (rsp_rec),
      .rsp_err_o      (rsp_err),
      .active_bank_o  (active_bank),
      .active_valid_o (active_valid),
      .commit_o       (commit),
      .bank_state_o   (bank_state),
      .ev_no_set_o    (ev_no_set),
      .ev_tone_o      (ev_vec_tone),
      .ev_unwritten_o (ev_unwritten),
      .vec_err_o      (vec_err)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int checks;
  int errors;
  longint cycle;
  string test_name;

  task automatic check(input logic ok, input string message);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: cycle %0d: %s", cycle, message);
    end
  endtask

  // Expected state, from the interface specification
  dh_chan_rec_t bank_rec[2][N_TONES];
  logic [N_TONES-1:0] bank_written[2];
  logic model_active_bank;
  logic model_active_valid;
  logic in_set;
  logic assembling;
  int next_column;
  int tone_now;
  logic [NVAR_W-1:0] nvar_now;
  matrix_t h_now;
  int dropped;
  logic commit_pending;
  longint tlast_cycle;
  longint last_write;
  tone_t tones_expected[$];
  tone_t records_expected[$];
  response_t responses[$];
  int expected_chan_events[longint];
  logic expected_set_start[longint];
  logic expected_set_end[longint];
  int drop_pulses;
  int commits;
  int lookups;
  int seen_events;
  logic beat_taken;
  logic reset_held;

  // Vector acceptances driven by the stimulus
  logic accept;
  logic [TONE_W-1:0] accept_tone;
  logic [SLOT_W-1:0] slot_next;
  logic [dh_dpi_pkg::CFG_W-1:0] cfg;

  task automatic reset_expected();
    bank_written[0]    = '0;
    bank_written[1]    = '0;
    model_active_bank  = 1'b1;
    model_active_valid = 1'b0;
    in_set             = 1'b0;
    assembling         = 1'b0;
    next_column        = 0;
    commit_pending     = 1'b0;
    last_write         = -1;
    tones_expected.delete();
    records_expected.delete();
    responses.delete();
    expected_chan_events.delete();
    expected_set_start.delete();
    expected_set_end.delete();
    dh_dpi_reset();
  endtask

  // One beat as the specification assembles it; returns the status events it raises
  function automatic int reference_beat(input column_t data, input dh_chan_user_t user,
                                        input logic last);
    int   events;
    logic completed;
    events    = 0;
    completed = 1'b0;
    if (!in_set) begin
      in_set = 1'b1;
      bank_written[!model_active_bank] = '0;
    end
    if (assembling && ((int'(user.column) != next_column) || (int'(user.tone) != tone_now))) begin
      assembling = 1'b0;
      dropped++;
      events |= 32'h10;
    end
    if (!assembling && (user.column != '0)) begin
      events |= 32'h08;
    end else begin
      if (!assembling) begin
        assembling  = 1'b1;
        tone_now    = int'(user.tone);
        nvar_now    = user.nvar;
        next_column = 0;
      end
      h_now[next_column] = data;
      next_column++;
      if (next_column == N_ANT) begin
        completed  = 1'b1;
        assembling = 1'b0;
        if (tone_now >= N_TONES) begin
          dropped++;
          events |= 32'h20;
        end else begin
          tone_t t;
          logic [REC_W-1:0] model_rec;
          t.tone = TONE_AW'(tone_now);
          t.h    = h_now;
          t.nvar = nvar_now;
          dh_dpi_preproc(h_now, int'(nvar_now), model_rec);
          t.rec = model_rec;
          tones_expected.push_back(t);
          records_expected.push_back(t);
          bank_rec[!model_active_bank][tone_now]     = t.rec;
          bank_written[!model_active_bank][tone_now] = 1'b1;
        end
      end
    end
    if (last) begin
      if (!completed) begin
        if (assembling) begin
          dropped++;
          assembling = 1'b0;
        end
        events |= 32'h40;
      end
      in_set = 1'b0;
      commit_pending = 1'b1;
    end
    return events;
  endfunction

  // Cycle monitor: every port compared with the expected state
  always @(posedge clk) begin
    cycle <= cycle + 1;
    beat_taken <= 1'b0;
    reset_held <= !rst_n;
    if (!rst_n) begin
      // The requester is in reset as well, so no lookup is held into the first cycle after it
      req_valid <= 1'b0;
      if (reset_held) begin
        check(!s_chan_tready && !commit && !rsp_valid && !tone_valid,
              "outputs active during reset");
      end
    end else begin
      int model_events;
      logic [3:0] ingress_events;

      // Set boundaries and beat events of the previous beat
      check(set_start == expected_set_start.exists(cycle), "set_start_o");
      check(set_end == expected_set_end.exists(cycle), "set_end_o");
      ingress_events = {ev_tlast, ev_tone, ev_order, ev_align};
      check(ingress_events == (expected_chan_events.exists(cycle
            ) ? 4'(expected_chan_events[cycle] >> 3) : 4'b0), $sformatf(
            "channel events %b", ingress_events));
      drop_pulses += int'(tone_drop);
      if (ingress_events != '0) begin
        seen_events |= int'(ingress_events) << 3;
      end

      // Held low from the TLAST beat until the commit
      if (commit_pending && (cycle > tlast_cycle)) begin
        check(!s_chan_tready, "s_chan_tready_o high between TLAST and the commit");
        check(cycle - tlast_cycle <= COMMIT_LIMIT, "no commit within the limit after TLAST");
      end

      // Tones into the preprocessor and records out of it
      if (tone_valid) begin
        if (tones_expected.size() == 0) begin
          check(1'b0, "tone without an expected tone");
        end else begin
          tone_t t;
          t = tones_expected.pop_front();
          check((tone_index == t.tone) && (tone_h == t.h) && (tone_nvar == t.nvar), $sformatf(
                "tone %0d, expected %0d", tone_index, t.tone));
        end
      end
      if (rec_valid) begin
        if (records_expected.size() == 0) begin
          check(1'b0, "record without a tone");
        end else begin
          tone_t t;
          t = records_expected.pop_front();
          check((rec_tone == t.tone) && (rec == t.rec), $sformatf("record of tone %0d", rec_tone));
        end
        last_write = cycle + WRITE_DELAY;
      end

      // Commit
      if (commit) begin
        check(commit_pending, "commit without a set");
        if (commit_pending) begin
          if (last_write > tlast_cycle) begin
            check(cycle == last_write + 1, $sformatf(
                  "commit %0d cycles after the last write", cycle - last_write));
          end
          check(records_expected.size() == 0, "commit before every record of the set");
          check(!busy, "commit with a tone in the preprocessor");
          $display("commit %0d cycles after TLAST", cycle - tlast_cycle);
        end
        commit_pending = 1'b0;
        model_active_bank = !model_active_bank;
        model_active_valid = 1'b1;
        commits++;
        dh_dpi_commit();
        check(dropped == dh_dpi_tones_dropped(), "dropped tones differ from the model");
        check(drop_pulses == dropped, $sformatf(
              "%0d tone_drop_o pulses, expected %0d", drop_pulses, dropped));
      end

      // Bank state
      check({active_valid, active_bank} == {model_active_valid, model_active_bank}, "active bank");
      model_events = dh_dpi_bank_state();
      if (!beat_taken && (expected_set_start.size() == 0) && (expected_set_end.size() == 0)) begin
        check(4'(model_events) == bank_state, $sformatf(
              "bank state %b, model %b", bank_state, 4'(model_events)));
      end

      // Accepted beat
      if (s_chan_tvalid && s_chan_tready) begin
        int events;
        beat_taken <= 1'b1;
        if (!in_set) begin
          expected_set_start[cycle+1] = 1'b1;
        end
        if (s_chan_tlast) begin
          expected_set_end[cycle+1] = 1'b1;
          tlast_cycle = cycle;
        end
        events = reference_beat(s_chan_tdata, s_chan_tuser, s_chan_tlast);
        dh_dpi_chan_beat(s_chan_tdata, int'(s_chan_tuser), int'(s_chan_tlast));
        model_events = dh_dpi_status_events();
        check((model_events & CHAN_EVENTS) == events, $sformatf(
              "beat events %h, model %h", events, model_events));
        if (events != 0) begin
          expected_chan_events[cycle+1] = events;
        end
      end
      expected_set_start.delete(cycle);
      expected_set_end.delete(cycle);
      expected_chan_events.delete(cycle);

      // Vector acceptance: bank and error code from the model, lookup in the next cycle
      req_valid <= 1'b0;
      if (accept) begin
        response_t r;
        logic [LLR_DATA_W-1:0] data;
        logic [LLR_KEEP_W-1:0] keep;
        int tuser;
        int tlast;
        int seen;
        column_t y;
        y = '0;
        dh_dpi_vector(y, int'(accept_tone), 0, cfg);
        seen = dh_dpi_expect(data, keep, tuser, tlast);
        check(seen == 1, "the model gave no beat");
        check(tuser[28] == active_bank, "bank at acceptance differs from the model");
        r.due  = cycle + RESPONSE_DELAY;
        r.slot = slot_next;
        r.err  = dh_err_e'(tuser[30:29]);
        r.rec  = '0;
        if (r.err == DH_ERR_NONE) begin
          r.rec = bank_rec[active_bank][accept_tone[TONE_AW-1:0]];
          check(bank_written[active_bank][accept_tone[TONE_AW-1:0]],
                "model reads an unwritten tone");
        end
        responses.push_back(r);
        req_valid <= 1'b1;
        req_slot <= slot_next;
        req_tone <= accept_tone[TONE_AW-1:0];
        req_bank <= active_bank;
        req_err   <= !active_valid ? DH_ERR_NO_SET :
            ((int'(accept_tone) >= N_TONES) ? DH_ERR_TONE : DH_ERR_NONE);
        slot_next <= slot_next + 1'b1;
        seen_events |= dh_dpi_status_events() & VEC_EVENTS;
        lookups++;
      end

      // Lookup responses
      if (rsp_valid) begin
        if (responses.size() == 0) begin
          check(1'b0, "response without a lookup");
        end else begin
          response_t r;
          r = responses.pop_front();
          check(cycle == r.due, "response latency");
          check(rsp_slot == r.slot, "response slot");
          check(rsp_err == r.err, $sformatf("error code %0d, expected %0d", rsp_err, r.err));
          check(rsp_rec == r.rec, $sformatf("record of slot %0d", r.slot));
          check(
              {vec_err, ev_unwritten, ev_vec_tone, ev_no_set} ==
                {r.err != DH_ERR_NONE, r.err == DH_ERR_UNWRITTEN, r.err == DH_ERR_TONE,
                 r.err == DH_ERR_NO_SET},
              "vector error events");
        end
      end else begin
        check({vec_err, ev_unwritten, ev_vec_tone, ev_no_set} == '0,
              "error event without a response");
        if (responses.size() > 0) begin
          check(responses[0].due > cycle, "response missing");
        end
      end
    end
  end

  // Stimulus
  function automatic column_t random_column();
    column_t c;
    for (int r = 0; r < N_ANT; r++) begin
      c[r].re = IQ_W'($urandom);
      c[r].im = IQ_W'($urandom);
      if ($urandom_range(0, 3) != 0) begin
        c[r].re = c[r].re >>> $urandom_range(1, 6);
        c[r].im = c[r].im >>> $urandom_range(1, 6);
      end
    end
    return c;
  endfunction

  int gap_max;

  task automatic beat(input int tone, input int column, input int nvar, input logic last);
    s_chan_tvalid       = 1'b1;
    s_chan_tdata        = random_column();
    s_chan_tuser.tone   = TONE_W'(tone);
    s_chan_tuser.column = COL_W'(column);
    s_chan_tuser.nvar   = NVAR_W'(nvar);
    s_chan_tlast        = last;
    do begin
      @(negedge clk);
    end while (!beat_taken);
    s_chan_tvalid = 1'b0;
    s_chan_tdata  = random_column();
    s_chan_tlast  = 1'b0;
    repeat ($urandom_range(0, gap_max)) @(negedge clk);
  endtask

  task automatic send_tone(input int tone, input logic last);
    int nvar;
    nvar = int'($urandom_range(0, 4096));
    for (int c = 0; c < N_ANT; c++) begin
      beat(tone, c, (c == 0) ? nvar : int'($urandom_range(0, 65535)), last && (c == N_ANT - 1));
    end
  endtask

  task automatic wait_commit();
    int waited;
    waited = 0;
    while (commit_pending && (waited < 4 * COMMIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    check(!commit_pending, "set never committed");
  endtask

  // A set of distinct and repeated tones in random order
  task automatic send_set(input int count);
    for (int n = 0; n < count; n++) begin
      send_tone(int'($urandom_range(0, N_TONES - 1)), n == count - 1);
    end
    wait_commit();
  endtask

  // Lookups at random cycles, a few of them out of range
  logic lookups_on;

  always @(negedge clk) begin
    accept      <= 1'b0;
    accept_tone <= '0;
    if (lookups_on && rst_n && ($urandom_range(0, 2) == 0)) begin
      accept <= 1'b1;
      accept_tone <= ($urandom_range(
          0, 15
      ) == 0) ? TONE_W'($urandom_range(
          N_TONES, 4095
      )) : TONE_W'($urandom_range(
          0, N_TONES - 1
      ));
    end
  end

  task automatic run_sets();
    for (int n = 0; n < 6; n++) begin
      send_set(int'($urandom_range(1, 24)));
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
  endtask

  // Every beat error of the interface specification
  task automatic run_errors();
    int tone;
    // column 1 while no tone is assembled, then a good tone
    beat(5, 1, 0, 1'b0);
    send_tone(5, 1'b0);
    // a column skipped, then a column 0 after an order break starts a tone
    tone = int'($urandom_range(0, N_TONES - 1));
    beat(tone, 0, 7, 1'b0);
    beat(tone, 2, 7, 1'b0);
    send_tone(tone + 1 < N_TONES ? tone + 1 : 0, 1'b0);
    // the tone index changes within a tone
    beat(3, 0, 9, 1'b0);
    beat(4, 1, 9, 1'b0);
    send_tone(6, 1'b0);
    // an order break on a column 0 beat starts the next tone at once
    beat(8, 0, 9, 1'b0);
    beat(9, 0, 9, 1'b0);
    for (int c = 1; c < N_ANT; c++) begin
      beat(9, c, 0, 1'b0);
    end
    // tone index out of range
    send_tone(int'($urandom_range(N_TONES, 4095)), 1'b0);
    send_tone(10, 1'b0);
    // TLAST cuts a tone, its last tone is dropped
    beat(11, 0, 1, 1'b0);
    beat(11, 1, 1, 1'b1);
    wait_commit();
    // TLAST on a discarded beat
    send_tone(12, 1'b0);
    beat(12, 1, 0, 1'b1);
    wait_commit();
    // TLAST on an order break that is a new column 0: two tones dropped in one beat
    beat(13, 0, 1, 1'b0);
    beat(14, 0, 1, 1'b1);
    wait_commit();
    // TLAST on the first beat of a set
    beat(15, 0, 1, 1'b1);
    wait_commit();
    // a set of one tone
    send_tone(16, 1'b1);
    wait_commit();
  endtask

  // Reset while a set loads, then a beat in the first cycle after reset
  task automatic run_reset();
    send_set(8);
    for (int n = 0; n < 5; n++) begin
      send_tone(int'($urandom_range(0, N_TONES - 1)), 1'b0);
    end
    beat(1, 0, 1, 1'b0);
    repeat ($urandom_range(0, 40)) @(negedge clk);
    rst_n = 1'b0;
    reset_expected();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    beat(2, 1, 1, 1'b0);
    send_set(4);
    // Reset between TLAST and the commit
    for (int n = 0; n < 3; n++) begin
      send_tone(int'($urandom_range(0, N_TONES - 1)), n == 2);
    end
    repeat ($urandom_range(1, 60)) @(negedge clk);
    rst_n = 1'b0;
    reset_expected();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    send_set(6);
    send_set(3);
  endtask

  initial begin
    dh_cfg_t config_value;
    cycle             = 0;
    checks            = 0;
    errors            = 0;
    dropped           = 0;
    drop_pulses       = 0;
    commits           = 0;
    lookups           = 0;
    seen_events       = 0;
    tlast_cycle       = 0;
    beat_taken        = 1'b0;
    reset_held        = 1'b0;
    gap_max           = 3;
    lookups_on        = 1'b1;
    s_chan_tvalid     = 1'b0;
    s_chan_tdata      = '0;
    s_chan_tuser      = '0;
    s_chan_tlast      = 1'b0;
    req_valid         = 1'b0;
    req_slot          = '0;
    req_tone          = '0;
    req_bank          = 1'b0;
    req_err           = DH_ERR_NONE;
    slot_next         = '0;
    config_value      = '0;
    config_value.k    = KREG_W'(K_MAX);
    config_value.t1   = GAIN_LOW_RESET;
    config_value.t2   = GAIN_HIGH_RESET;
    config_value.tb   = EDGE_RESET;
    config_value.clip = CLIP_RESET;
    cfg               = config_value;
    rst_n             = 1'b0;
    reset_expected();
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "sets";
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "sets":   run_sets();
      "back_to_back": begin
        gap_max = 0;
        run_sets();
      end
      "errors": run_errors();
      "reset":  run_reset();
      default:  check(1'b0, {"unknown test ", test_name});
    endcase
    repeat (20) @(negedge clk);
    lookups_on = 1'b0;
    repeat (10) @(negedge clk);
    check(responses.size() == 0, "lookups without a response");
    check(dh_dpi_counter(5) == 0, "the model saw calls out of protocol order");
    check((commits > 0) && (lookups > 0), "no commit or no lookup");
    if (test_name == "errors") begin
      check((seen_events & 32'h7F) == 32'h7F, $sformatf("events seen %h", seen_events));
    end
    $display("chan_store: %0d commits, %0d lookups, %0d tones dropped, events %h", commits,
             lookups, dropped, seen_events);
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
