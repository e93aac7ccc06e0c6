// Floating-point model against the bit-exact model's hard decisions on a small generated stimulus

module tb_accuracy_smoke;
  import dh_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned BeatW = N_ANT * 2 * IQ_W;
  localparam string Folder = "build/accuracy/smoke";
  localparam string Python = "python3";

  // The Python side writes the stimulus and its floating-point decisions, and later compares ours.
  initial begin
    int status;
    int file;
    int out_file;
    int unsigned modulation_reg;
    int unsigned k;
    int unsigned t1;
    int unsigned t2;
    int unsigned tb;
    int unsigned clip;
    int unsigned sets;
    int unsigned beats;
    int unsigned vectors;
    int unsigned last;
    int unsigned checks;
    int unsigned errors;
    logic [BeatW-1:0] data;
    logic [31:0] user;
    bit [N_ANT*N_ANT*32-1:0] h[N_TONES];
    int nvar[N_TONES];
    bit written[N_TONES];
    dh_cfg_t cfg;
    bit [REC_W-1:0] rec;
    bit [LLR_DATA_W-1:0] llr_data;
    bit [LLR_KEEP_W-1:0] llr_keep;

    checks = 0;
    errors = 0;
    status = $system({Python, " dv/py/accuracy.py smoke-gen --dir ", Folder});
    if (status != 0) $fatal(1, "stimulus generation failed with status %0d", status);

    file = $fopen({Folder, "/smoke.stim"}, "r");
    if (file == 0) $fatal(1, "cannot open the smoke stimulus");
    out_file = $fopen({Folder, "/smoke.out"}, "w");
    if (out_file == 0) $fatal(1, "cannot open the smoke output");
    if ($fscanf(file, "%h %d %d %d %d %d %d", modulation_reg, k, t1, t2, tb, clip, sets) != 7) begin
      $fatal(1, "bad stimulus header");
    end
    for (int s = 0; s < N_ANT; s++) cfg.modulation[s] = modulation_reg[4*s+:2];
    cfg.k    = KREG_W'(k);
    cfg.t1   = THR_W'(t1);
    cfg.t2   = THR_W'(t2);
    cfg.tb   = THR_W'(tb);
    cfg.clip = (LLR_W - 1)'(clip);

    for (int unsigned s = 0; s < sets; s++) begin
      if ($fscanf(file, "%d %d", beats, vectors) != 2) $fatal(1, "bad set header");
      for (int t = 0; t < N_TONES; t++) written[t] = 1'b0;

      // Columns of H per tone, [column][row] as the model takes them
      for (int unsigned b = 0; b < beats; b++) begin
        int unsigned tone;
        int unsigned column;
        if ($fscanf(file, "%h %h %d", data, user, last) != 3) $fatal(1, "bad channel beat");
        tone   = user[TONE_W-1:0];
        column = user[TONE_W+:COL_W];
        if (tone >= N_TONES || column >= N_ANT) $fatal(1, "channel beat outside the build");
        h[tone][column*BeatW+:BeatW] = data;
        if (column == 0) nvar[tone] = int'(user[TONE_W+COL_W+:NVAR_W]);
        if (column == N_ANT - 1) written[tone] = 1'b1;
      end

      // Detection, one output line per vector in the harness's format
      for (int unsigned v = 0; v < vectors; v++) begin
        dh_llr_user_t llr_user;
        if ($fscanf(file, "%h %h %d", data, user, last) != 3) $fatal(1, "bad vector");
        if (!written[user[TONE_W-1:0]]) $fatal(1, "vector on a tone without a channel");
        dh_dpi_preproc(h[user[TONE_W-1:0]], nvar[user[TONE_W-1:0]], rec);
        dh_dpi_detect(rec, data, cfg, 0, llr_data, llr_keep);
        llr_user.err  = '0;
        llr_user.bank = s[0];
        llr_user.tag  = user[TONE_W+:TAG_W];
        llr_user.tone = user[TONE_W-1:0];
        $fwrite(out_file, "%h %h %h %0d\n", llr_data, llr_keep, llr_user, last);
        checks++;
      end
    end
    $fclose(file);
    $fclose(out_file);

    status = $system({Python, " dv/py/accuracy.py smoke-check --dir ", Folder});
    if (status != 0) begin
      errors++;
      $display("ERROR: the smoke check failed with status %0d", status);
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
