// Accuracy harness: channel sets and vectors from a file, every output beat checked against the C model
`include "dh_assert.svh"

module tb_accuracy;
  import dh_pkg::*;
  import dh_reg_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned ClkHalf = 5;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned BeatW = N_ANT * 2 * IQ_W;
  localparam int unsigned YUserW = TAG_W + TONE_W;
  localparam int unsigned ChanUserW = NVAR_W + COL_W + TONE_W;
  localparam int unsigned LlrUserW = $bits(dh_llr_user_t);

  logic                  clk;
  logic                  rst_n;

  logic                  y_valid;
  logic                  y_ready;
  logic [     BeatW-1:0] y_data;
  logic [    YUserW-1:0] y_user;
  logic                  y_last;

  logic                  chan_valid;
  logic                  chan_ready;
  logic [     BeatW-1:0] chan_data;
  logic [ ChanUserW-1:0] chan_user;
  logic                  chan_last;

  logic                  llr_valid;
  logic                  llr_ready;
  logic [LLR_DATA_W-1:0] llr_data;
  logic [LLR_KEEP_W-1:0] llr_keep;
  logic [  LlrUserW-1:0] llr_user;
  logic                  llr_last;

  logic [    ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [    DATA_W-1:0] pwdata;
  logic [    DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  chan_commit;

  dh_mimo_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_y_tvalid_i   (y_valid),
      .s_y_tready_o   (y_ready),
      .s_y_tdata_i    (y_data),
      .s_y_tuser_i    (y_user),
      .s_y_tlast_i    (y_last),
      .s_chan_tvalid_i(chan_valid),
      .s_chan_tready_o(chan_ready),
      .s_chan_tdata_i (chan_data),
      .s_chan_tuser_i (chan_user),
      .s_chan_tlast_i (chan_last),
      .m_llr_tvalid_o (llr_valid),
      .m_llr_tready_i (llr_ready),
      .m_llr_tdata_o  (llr_data),
      .m_llr_tkeep_o  (llr_keep),
      .m_llr_tuser_o  (llr_user),
      .m_llr_tlast_o  (llr_last),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        ('1),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .chan_commit_o  (chan_commit)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = !clk;
  end

  // Stimulus, one set after another
  logic        [    BeatW-1:0] beat_data          [$];
  logic        [ChanUserW-1:0] beat_user          [$];
  logic                        beat_last          [$];
  logic        [    BeatW-1:0] vector_data        [$];
  logic        [   YUserW-1:0] vector_user        [$];
  logic                        vector_last        [$];
  int unsigned                 beat_end           [$];
  int unsigned                 vector_end         [$];
  int unsigned                 sets;
  dh_cfg_t                     cfg;
  logic        [   DATA_W-1:0] modulation_setting;
  logic                        streaming;

  // Drivers and their progress
  int unsigned                 chan_index;
  int unsigned                 chan_set;
  int unsigned                 vector_index;
  int unsigned                 vector_set;
  int unsigned                 commits;
  logic                        chan_hold;

  // The last tone of a set waits until every vector of the previous set is accepted, so that no
  // vector meant for the old set can meet the commit.
  always_comb begin
    chan_hold = 1'b0;
    if (chan_set > 0 && chan_set < sets) begin
      chan_hold = chan_index + N_ANT >= beat_end[chan_set] && vector_index < vector_end[chan_set-1];
    end
  end

  assign chan_valid = streaming && chan_index < beat_data.size() && !chan_hold;
  assign chan_data = chan_valid ? beat_data[chan_index] : '0;
  assign chan_user = chan_valid ? beat_user[chan_index] : '0;
  assign chan_last = chan_valid ? beat_last[chan_index] : 1'b0;

  assign y_valid = streaming && vector_index < vector_data.size() && commits > vector_set;
  assign y_data = y_valid ? vector_data[vector_index] : '0;
  assign y_user = y_valid ? vector_user[vector_index] : '0;
  assign y_last = y_valid ? vector_last[vector_index] : 1'b0;

  assign llr_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_index   <= 0;
      chan_set     <= 0;
      vector_index <= 0;
      vector_set   <= 0;
      commits      <= 0;
    end else begin
      if (chan_valid && chan_ready) begin
        chan_index <= chan_index + 1;
        if (chan_index + 1 == beat_end[chan_set]) chan_set <= chan_set + 1;
      end
      if (y_valid && y_ready) begin
        vector_index <= vector_index + 1;
        if (vector_index + 1 == vector_end[vector_set]) vector_set <= vector_set + 1;
      end
      if (chan_commit) commits <= commits + 1;
    end
  end

  // Scoreboard: the C model sees the port events in cycle order
  int unsigned                  checks;
  int unsigned                  errors;
  int unsigned                  beats_out;
  int                           out_file;
  int                           vectors_total;

  bit          [LLR_DATA_W-1:0] expect_data;
  bit          [LLR_KEEP_W-1:0] expect_keep;
  int                           expect_user;
  int                           expect_last;

  always @(posedge clk) begin
    if (chan_commit) dh_dpi_commit();
    if (chan_valid && chan_ready) begin
      dh_dpi_chan_beat(chan_data, int'(chan_user), int'(chan_last));
    end
    if (y_valid && y_ready) begin
      dh_dpi_vector(y_data, int'(y_user), int'(y_last), cfg);
    end
    if (llr_valid && llr_ready) begin
      if (dh_dpi_expect(expect_data, expect_keep, expect_user, expect_last) == 0) begin
        errors++;
        $display("ERROR: output beat %0d with no vector pending in the model", beats_out);
      end else begin
        checks++;
        if (llr_data !== expect_data || llr_keep !== expect_keep || llr_user !== LlrUserW'(expect_user) ||
            llr_last !== expect_last[0]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR: beat %0d differs from the model", beats_out);
            $display("  data %h keep %h user %h last %0d", llr_data, llr_keep, llr_user, llr_last);
            $display("  want %h keep %h user %h last %0d", expect_data, expect_keep,
                     expect_user[LlrUserW-1:0], expect_last);
          end
        end
      end
      $fwrite(out_file, "%h %h %h %0d\n", llr_data, llr_keep, llr_user, llr_last);
      beats_out++;
    end
  end

  // Register setup over APB
  task automatic apb_write(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] value);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= address;
    pwdata  <= value;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    if (pslverr) begin
      errors++;
      $display("ERROR: register write to %h refused", address);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic read_stimulus(input string path);
    int file;
    int count;
    int unsigned modulation_reg;
    int unsigned k;
    int unsigned t1;
    int unsigned t2;
    int unsigned tb;
    int unsigned clip;
    int unsigned set_beats;
    int unsigned set_vectors;
    logic [BeatW-1:0] data;
    logic [31:0] user;
    int unsigned last;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open stimulus %s", path);
    count = $fscanf(file, "%h %d %d %d %d %d %d", modulation_reg, k, t1, t2, tb, clip, sets);
    if (count != 7) $fatal(1, "stimulus %s: bad header", path);
    for (int s = 0; s < N_ANT; s++) cfg.modulation[s] = modulation_reg[4*s+:2];
    cfg.k    = KREG_W'(k);
    cfg.t1   = THR_W'(t1);
    cfg.t2   = THR_W'(t2);
    cfg.tb   = THR_W'(tb);
    cfg.clip = (LLR_W - 1)'(clip);
    for (int unsigned s = 0; s < sets; s++) begin
      if ($fscanf(file, "%d %d", set_beats, set_vectors) != 2)
        $fatal(1, "stimulus %s: bad set header", path);
      for (int unsigned b = 0; b < set_beats; b++) begin
        if ($fscanf(file, "%h %h %d", data, user, last) != 3)
          $fatal(1, "stimulus %s: bad beat", path);
        beat_data.push_back(data);
        beat_user.push_back(ChanUserW'(user));
        beat_last.push_back(last[0]);
      end
      for (int unsigned v = 0; v < set_vectors; v++) begin
        if ($fscanf(file, "%h %h %d", data, user, last) != 3)
          $fatal(1, "stimulus %s: bad vector", path);
        vector_data.push_back(data);
        vector_user.push_back(YUserW'(user));
        vector_last.push_back(last[0]);
      end
      beat_end.push_back(beat_data.size());
      vector_end.push_back(vector_data.size());
    end
    $fclose(file);
    $display("stimulus %s: %0d sets, %0d channel beats, %0d vectors, modulation %h K %0d", path,
             sets, beat_data.size(), vector_data.size(), modulation_reg, k);

    modulation_setting = modulation_reg;
  endtask

  initial begin
    string  stimulus_path;
    string  output_path;
    longint cycle_limit;
    longint cycles;

    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    streaming = 1'b0;
    checks    = 0;
    errors    = 0;
    beats_out = 0;
    if (!$value$plusargs("stim=%s", stimulus_path)) $fatal(1, "no +stim=FILE given");
    if (!$value$plusargs("out=%s", output_path)) $fatal(1, "no +out=FILE given");
    read_stimulus(stimulus_path);
    vectors_total = vector_data.size();
    out_file = $fopen(output_path, "w");
    if (out_file == 0) $fatal(1, "cannot open output %s", output_path);

    dh_dpi_reset();
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    apb_write(REG_MODULATION, modulation_setting);
    apb_write(REG_K, DATA_W'(cfg.k));
    apb_write(REG_GAIN_LOW, DATA_W'(cfg.t1));
    apb_write(REG_GAIN_HIGH, DATA_W'(cfg.t2));
    apb_write(REG_EDGE, DATA_W'(cfg.tb));
    apb_write(REG_CLIP, DATA_W'(cfg.clip));
    @(posedge clk);
    streaming <= 1'b1;

    // Generous bound: every set loaded and every vector sent one after the other, twice over
    cycle_limit = longint'(beat_data.size()) * CHAN_II / longint'(N_ANT);
    cycle_limit = 2 * (cycle_limit + longint'(vectors_total) * VEC_II) + 20000;
    cycles = 0;
    while (beats_out < vectors_total && cycles < cycle_limit) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);
    $fclose(out_file);

    if (beats_out != vectors_total) begin
      errors++;
      $display("ERROR: %0d of %0d output beats after %0d cycles", beats_out, vectors_total, cycles);
    end
    if (dh_dpi_counter(4) != 0) begin
      errors++;
      $display("ERROR: the model still expects %0d beats", dh_dpi_counter(4));
    end
    if (dh_dpi_counter(5) != 0) begin
      errors++;
      $display("ERROR: %0d port events out of protocol order", dh_dpi_counter(5));
    end
    if (dh_dpi_counter(1) != 0) begin
      errors++;
      $display("ERROR: %0d vectors carried an error code", dh_dpi_counter(1));
    end
    if (dh_dpi_counter(2) != sets) begin
      errors++;
      $display("ERROR: %0d sets committed in the model, %0d sent", dh_dpi_counter(2), sets);
    end
    $display("MEASURE accuracy_harness cycles=%0d vectors=%0d beats_checked=%0d mismatches=%0d",
             cycles, vectors_total, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  `DH_ASSERT_STABLE(y_hold, y_valid, y_ready, {y_data, y_user, y_last}, clk, rst_n)
  `DH_ASSERT_STABLE(chan_hold_stable, chan_valid, chan_ready, {chan_data, chan_user, chan_last},
                    clk, rst_n)

endmodule
