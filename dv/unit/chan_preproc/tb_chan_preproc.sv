// Unit testbench of the channel preprocessor against the C reference model
`timescale 1ns / 1ps

module tb_chan_preproc;
  import dh_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned LATENCY_LIMIT = (N_ANT > 4) ? 1024 : 128;
  localparam real ACCURACY_LIMIT = 1.0 / 1024.0;
  localparam int unsigned SCALE_STEPS = 40;
  localparam int unsigned SCALE_TONES = 12;
  // Root of the diagonal load, the diagonal of a pivot that rests on the load alone
  localparam int unsigned LOAD_ROOT = 256;

  typedef dh_iq_t [N_ANT-1:0][N_ANT-1:0] matrix_t;

  // Loops over the antennas run to this variable bound, so that Verilator keeps them as loops;
  // unrolled at 8x8 they add megabytes of C++
  int dimension;

  typedef struct {
    logic [TONE_AW-1:0] tone;
    dh_chan_rec_t       rec;
    matrix_t            h;
    logic [NVAR_W-1:0]  nvar;
  } expect_t;

  logic clk;
  logic rst_n;
  logic tone_valid;
  logic [TONE_AW-1:0] tone_index;
  matrix_t tone_h;
  logic [NVAR_W-1:0] tone_nvar;
  logic rec_valid;
  logic [TONE_AW-1:0] rec_tone;
  dh_chan_rec_t rec;
  logic busy;

  dh_chan_preproc dut (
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  expect_t pending[$];
  longint sent_cycles[$];
  longint cycle;
  int checks;
  int errors;
  int records;
  int latency_seen;
  real worst_ratio;
  real worst_log2;
  int ratio_tones;
  int floored_tones;
  int empty_tones;
  string test_name;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tone_valid) begin
      sent_cycles.push_back(cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR: %s", message);
  endtask

  task automatic check(input logic ok, input string message);
    checks++;
    if (!ok) begin
      fail(message);
    end
  endtask

  // R^H R against (H P)^H (H P) + sigma^2 I, in real arithmetic, with R = 2^-bexp times the
  // stored R
  function automatic real rhr_ratio(input dh_chan_rec_t r, input matrix_t h,
                                    input logic [NVAR_W-1:0] nvar, output logic floored,
                                    output real largest);
    real r_re  [N_ANT][N_ANT];
    real r_im  [N_ANT][N_ANT];
    real worst;
    real lsb;
    lsb = 1.0 / (4096.0 * real'(longint'(1) << r.bexp));
    floored = 1'b0;
    for (int i = 0; i < dimension; i++) begin
      for (int j = 0; j < dimension; j++) begin
        r_re[i][j] = 0.0;
        r_im[i][j] = 0.0;
        if (i == j) begin
          r_re[i][j] = real'(r.r_diag[i]) * lsb;
        end else if (i < j) begin
          r_re[i][j] = real'(r.r_off[tri_index(i, j)].re) * lsb;
          r_im[i][j] = real'(r.r_off[tri_index(i, j)].im) * lsb;
        end
      end
      if (r.qh[i] == '0) begin
        floored = 1'b1;
      end
    end
    largest = 0.0;
    worst   = 0.0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < dimension; i++) begin
        for (int j = 0; j < dimension; j++) begin
          real g_re;
          real g_im;
          real p_re;
          real p_im;
          real diff;
          g_re = 0.0;
          g_im = 0.0;
          for (int k = 0; k < dimension; k++) begin
            real a_re;
            real a_im;
            real b_re;
            real b_im;
            a_re = real'(h[r.perm[i]][k].re) / 4096.0;
            a_im = real'(h[r.perm[i]][k].im) / 4096.0;
            b_re = real'(h[r.perm[j]][k].re) / 4096.0;
            b_im = real'(h[r.perm[j]][k].im) / 4096.0;
            g_re += a_re * b_re + a_im * b_im;
            g_im += a_re * b_im - a_im * b_re;
          end
          if (i == j) begin
            g_re += real'(nvar) / 16384.0;
          end
          p_re = 0.0;
          p_im = 0.0;
          for (int k = 0; k < dimension; k++) begin
            p_re += r_re[k][i] * r_re[k][j] + r_im[k][i] * r_im[k][j];
            p_im += r_re[k][i] * r_im[k][j] - r_im[k][i] * r_re[k][j];
          end
          if (pass == 0) begin
            largest = (g_re * g_re + g_im * g_im > largest * largest) ?
                $sqrt(g_re * g_re + g_im * g_im) : largest;
          end else begin
            diff  = $sqrt((p_re - g_re) * (p_re - g_re) + (p_im - g_im) * (p_im - g_im));
            worst = (diff > worst) ? diff : worst;
          end
        end
      end
    end
    if (largest == 0.0) begin
      return (worst == 0.0) ? 0.0 : 1.0e9;
    end
    return worst / largest;
  endfunction

  // Output monitor
  always @(posedge clk) begin
    if (rst_n && rec_valid) begin
      expect_t e;
      logic floored;
      real ratio;
      real largest;
      longint sent;
      records++;
      if (pending.size() == 0) begin
        fail("record without a tone");
      end else begin
        e    = pending.pop_front();
        sent = sent_cycles.pop_front();
        check(!$isunknown(rec) && !$isunknown(rec_tone), "record has unknown bits");
        check(rec_tone == e.tone, $sformatf("tone %0d, expected %0d", rec_tone, e.tone));
        check(rec.perm == e.rec.perm, $sformatf("tone %0d perm", e.tone));
        check(rec.gain == e.rec.gain, $sformatf(
              "tone %0d gain %h, expected %h", e.tone, rec.gain, e.rec.gain));
        check(rec.r_diag == e.rec.r_diag, $sformatf(
              "tone %0d r_diag %h, expected %h", e.tone, rec.r_diag, e.rec.r_diag));
        check(rec.inv_r == e.rec.inv_r, $sformatf(
              "tone %0d inv_r %h, expected %h", e.tone, rec.inv_r, e.rec.inv_r));
        check(rec.r_off == e.rec.r_off, $sformatf(
              "tone %0d r_off %h, expected %h", e.tone, rec.r_off, e.rec.r_off));
        check(rec.qh == e.rec.qh, $sformatf("tone %0d qh %h, expected %h", e.tone, rec.qh, e.rec.qh
              ));
        check(rec.nvar == e.rec.nvar && rec.inv_nvar == e.rec.inv_nvar, $sformatf(
              "tone %0d nvar %h inv_nvar %h, expected %h %h",
              e.tone,
              rec.nvar,
              rec.inv_nvar,
              e.rec.nvar,
              e.rec.inv_nvar
              ));
        check(rec == e.rec, $sformatf("tone %0d record differs", e.tone));
        if ((rec != e.rec) && $test$plusargs("dump")) begin
          $display("DUMP h=%h nvar=%h", e.h, e.nvar);
        end
        for (int i = 0; i < dimension; i++) begin
          check(rec.r_diag[i] >= RD_W'(128), $sformatf("tone %0d: r_diag below the floor", e.tone));
          check(rec.inv_r[i] != '0, $sformatf("tone %0d: inv_r zero", e.tone));
        end
        if (latency_seen < 0) begin
          latency_seen = int'(cycle - sent);
        end
        check(int'(cycle - sent) == latency_seen, $sformatf(
              "latency %0d, earlier %0d", cycle - sent, latency_seen));
        check(latency_seen <= LATENCY_LIMIT, "latency above the limit");
        // Every tone counts, floored or weak. A zero channel without noise has no largest element,
        // so it only has to give R on the load alone.
        ratio = rhr_ratio(rec, e.h, e.nvar, floored, largest);
        floored_tones += int'(floored);
        if (largest > 0.0) begin
          ratio_tones++;
          worst_ratio = (ratio > worst_ratio) ? ratio : worst_ratio;
          check(ratio <= ACCURACY_LIMIT, $sformatf(
                "tone %0d: R^H R deviation %e of the largest element (bexp %0d)",
                e.tone,
                ratio,
                rec.bexp
                ));
          if ((ratio > ACCURACY_LIMIT) && $test$plusargs("dump")) begin
            $display("DUMP h=%h nvar=%h", e.h, e.nvar);
          end
        end else begin
          empty_tones++;
          for (int i = 0; i < dimension; i++) begin
            check(rec.r_diag[i] == RD_W'(LOAD_ROOT), $sformatf(
                  "tone %0d: zero channel without noise, r_diag %0d", e.tone, rec.r_diag[i]));
          end
        end
      end
    end
  end

  // Busy covers every tone inside
  always @(posedge clk) begin
    if (rst_n && (pending.size() > 1)) begin
      check(busy, "busy low with tones inside");
    end
  end

  function automatic logic signed [IQ_W-1:0] random_sample(input int bits);
    int value;
    value = $signed($urandom) >>> (32 - bits);
    return IQ_W'(value);
  endfunction

  function automatic matrix_t random_matrix(input int bits);
    matrix_t m;
    for (int c = 0; c < dimension; c++) begin
      for (int r = 0; r < dimension; r++) begin
        m[c][r].re = random_sample(bits);
        m[c][r].im = random_sample(bits);
      end
    end
    return m;
  endfunction

  task automatic send(input matrix_t h, input logic [NVAR_W-1:0] nvar, input int gap);
    expect_t e;
    logic [REC_W-1:0] model;
    e.tone = TONE_AW'($urandom);
    e.h    = h;
    e.nvar = nvar;
    dh_dpi_preproc(h, int'(nvar), model);
    e.rec = model;
    @(negedge clk);
    tone_valid = 1'b1;
    tone_index = e.tone;
    tone_h     = h;
    tone_nvar  = nvar;
    pending.push_back(e);
    @(negedge clk);
    tone_valid = 1'b0;
    tone_h     = random_matrix(16);
    tone_nvar  = NVAR_W'($urandom);
    repeat (gap - 1) @(negedge clk);
  endtask

  function automatic logic [NVAR_W-1:0] random_nvar();
    case ($urandom_range(
        0, 3
    ))
      0: return '0;
      1: return NVAR_W'($urandom_range(1, 64));
      2: return NVAR_W'($urandom);
      default: return NVAR_W'($urandom_range(1, 4096));
    endcase
  endfunction

  task automatic run_random(input int tones, input logic tight);
    for (int n = 0; n < tones; n++) begin
      send(random_matrix($urandom_range(8, 16)), random_nvar(),
           tight ? CHAN_II : CHAN_II + $urandom_range(0, 7));
    end
  endtask

  // Two columns equal but for a few LSBs in one row leave the third pivot close to the load, where
  // the rounding of the rows above it matters most
  task automatic send_near_singular();
    int values[4][8] = '{
        '{-4411, 11981, -15223, -5801, -9442, -11215, 12634, -5375},
        '{-10539, 18035, 1986, -17613, -844, -3952, 9389, -6797},
        '{-10272, 17904, 1986, -17613, -844, -3952, 9389, -6797},
        '{19414, 9291, 8393, 15855, 9651, 6049, -8445, 13586}
    };
    matrix_t h;
    logic [REC_W-1:0] model;
    dh_chan_rec_t expected;
    h = '0;
    for (int c = 0; c < N_ANT && c < 4; c++) begin
      for (int r = 0; r < N_ANT && r < 4; r++) begin
        h[c][r].re = IQ_W'(values[c][2*r]);
        h[c][r].im = IQ_W'(values[c][2*r+1]);
      end
    end
    dh_dpi_preproc(h, 0, model);
    expected = model;
    check(expected.r_diag[2] < RD_W'(4 * LOAD_ROOT), "the near-singular case has no small pivot");
    send(h, '0, CHAN_II);
  endtask

  task automatic run_corner();
    matrix_t h;
    if (N_ANT == 4) begin
      send_near_singular();
    end
    for (int n = 0; n < 40; n++) begin
      for (int kind = 0; kind < 9; kind++) begin
        h = random_matrix($urandom_range(6, 16));
        case (kind)
          0: h = '0;
          1: h[$urandom_range(0, N_ANT-1)] = '0;
          2: h[N_ANT-1] = h[0];
          3: begin
            // near-singular: a column equal to another plus a tiny offset
            h[1] = h[0];
            h[1][0].re = h[1][0].re + IQ_W'($urandom_range(0, 3));
          end
          4: begin
            for (int c = 0; c < dimension; c++) begin
              for (int r = 0; r < dimension; r++) begin
                h[c][r].re = ($urandom_range(0, 1) != 0) ? 16'sh8000 : 16'sh7FFF;
                h[c][r].im = ($urandom_range(0, 1) != 0) ? 16'sh8000 : 16'sh7FFF;
              end
            end
          end
          5: begin
            for (int c = 0; c < dimension; c++) begin
              for (int r = 0; r < dimension; r++) begin
                h[c][r].re = 16'sh8000;
                h[c][r].im = 16'sh8000;
              end
            end
          end
          6: h = random_matrix(3);
          7: begin
            // rank one: every column a multiple of the first
            for (int c = 1; c < dimension; c++) begin
              h[c] = h[0];
            end
            h[0] = '0;
          end
          default: ;
        endcase
        send(h, (kind % 2 == 0) ? '0 : random_nvar(), CHAN_II);
      end
      send(random_matrix(16), 16'hFFFF, CHAN_II);
    end
  endtask

  // Tones whose pivots rest on the load alone, back to back: a zero column, all-zero H, each with
  // and without noise. The four-state simulator runs this case as well as Verilator.
  task automatic run_floor();
    matrix_t h;
    logic [NVAR_W-1:0] nvar;
    logic [REC_W-1:0] model;
    dh_chan_rec_t expected;
    int loaded_layers;
    loaded_layers = 0;
    for (int n = 0; n < 8; n++) begin
      for (int c = 0; c < dimension; c++) begin
        for (int kind = 0; kind < 4; kind++) begin
          h = random_matrix(16);
          if (kind < 2) begin
            h[c] = '0;
          end else begin
            h = '0;
          end
          nvar = (kind % 2 == 0) ? '0 : NVAR_W'($urandom_range(1, 16));
          dh_dpi_preproc(h, int'(nvar), model);
          expected = model;
          for (int i = 0; i < dimension; i++) begin
            loaded_layers += int'(expected.r_diag[i] == RD_W'(LOAD_ROOT));
          end
          send(h, nvar, CHAN_II);
        end
      end
    end
    check(loaded_layers > 0, "no pivot on the load alone in the floor case");
  endtask

  // Pairs of columns equal but for 0 to 3 LSBs in every component, without noise, with the
  // largest component log-spaced from 3 LSBs to full scale
  task automatic run_pairs(input int tones);
    matrix_t h;
    int amplitude;
    int first;
    int second;
    int distance;
    for (int n = 0; n < tones; n++) begin
      amplitude = int'(3.0 * $pow(32768.0 / 3.0, real'($urandom_range(0, 1000)) / 1000.0) + 0.5);
      h = scaled_matrix(amplitude);
      first = $urandom_range(0, dimension - 1);
      second = (first + $urandom_range(1, dimension - 1)) % dimension;
      distance = $urandom_range(0, 3);
      for (int r = 0; r < dimension; r++) begin
        h[second][r].re =
            IQ_W'(clip_pair(int'(h[first][r].re) + $urandom_range(0, 2 * distance) - distance));
        h[second][r].im =
            IQ_W'(clip_pair(int'(h[first][r].im) + $urandom_range(0, 2 * distance) - distance));
      end
      send(h, '0, CHAN_II);
    end
  endtask

  function automatic int clip_sample(input int value);
    return (value > 32767) ? 32767 : value;
  endfunction

  function automatic int clip_pair(input int value);
    return (value > 32767) ? 32767 : ((value < -32768) ? -32768 : value);
  endfunction

  // Largest component exactly at the amplitude, the rest uniform below it
  function automatic matrix_t scaled_matrix(input int amplitude);
    matrix_t m;
    int c;
    int r;
    for (int col = 0; col < dimension; col++) begin
      for (int row = 0; row < dimension; row++) begin
        m[col][row].re = IQ_W'(clip_sample(int'($urandom_range(0, 2 * amplitude)) - amplitude));
        m[col][row].im = IQ_W'(clip_sample(int'($urandom_range(0, 2 * amplitude)) - amplitude));
      end
    end
    c = $urandom_range(0, dimension - 1);
    r = $urandom_range(0, dimension - 1);
    if ((amplitude > 32767) || ($urandom_range(0, 1) != 0)) begin
      m[c][r].re = IQ_W'(-amplitude);
    end else begin
      m[c][r].re = IQ_W'(amplitude);
    end
    return m;
  endfunction

  // Noise from 40 dB below the channel's element energy to 10 dB above it, in nvar LSBs
  function automatic logic [NVAR_W-1:0] relative_nvar(input int amplitude);
    real energy;
    real value;
    energy = real'(amplitude) * real'(amplitude) / 1024.0;
    value  = energy * $pow(10.0, real'($urandom_range(0, 50)) / 10.0 - 4.0);
    return (value >= 65535.0) ? NVAR_W'(65535) : NVAR_W'(longint'(value + 0.5));
  endfunction

  // Channels whose largest component runs log-spaced from 3 LSBs to full scale, each as a random
  // matrix, with a zero column, with two equal columns, of rank one and nearly singular, with zero,
  // relative and random noise; then the zero channel
  task automatic run_scale();
    matrix_t h;
    logic [NVAR_W-1:0] nvar;
    int amplitude;
    for (int step = 0; step <= SCALE_STEPS; step++) begin
      amplitude = int'(3.0 * $pow(32768.0 / 3.0, real'(step) / real'(SCALE_STEPS)) + 0.5);
      for (int n = 0; n < SCALE_TONES; n++) begin
        h = scaled_matrix(amplitude);
        case (n % 6)
          1: h[$urandom_range(0, dimension-1)] = '0;
          2: h[dimension-1] = h[0];
          3: begin
            for (int c = 1; c < dimension; c++) begin
              h[c] = h[0];
            end
          end
          4: begin
            h[1] = h[0];
            h[1][0].re = h[1][0].re + IQ_W'((h[1][0].re > 0) ? -1 : 1);
          end
          default: ;
        endcase
        case (n % 3)
          0: nvar = '0;
          1: nvar = relative_nvar(amplitude);
          default: nvar = random_nvar();
        endcase
        send(h, nvar, CHAN_II);
      end
    end
    send('0, '0, CHAN_II);
    send('0, 16'd1, CHAN_II);
    send('0, 16'hFFFF, CHAN_II);
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((pending.size() > 0) && (wait_cycles < 4 * LATENCY_LIMIT + 100)) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(pending.size() == 0, $sformatf("%0d records missing", pending.size()));
    repeat (4) @(negedge clk);
    check(!busy, "busy after the last record");
  endtask

  task automatic run_reset();
    run_random(20, 1'b1);
    repeat ($urandom_range(20, 60)) @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    sent_cycles.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // A tone in the first cycle after reset
    send(random_matrix(16), random_nvar(), CHAN_II);
    run_random(30, 1'b1);
  endtask

  initial begin
    cycle         = 0;
    dimension     = N_ANT;
    checks        = 0;
    errors        = 0;
    records       = 0;
    latency_seen  = -1;
    worst_ratio   = 0.0;
    ratio_tones   = 0;
    floored_tones = 0;
    empty_tones   = 0;
    tone_valid    = 1'b0;
    tone_index    = '0;
    tone_h        = '0;
    tone_nvar     = '0;
    rst_n         = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "random": run_random(400, 1'b0);
      "backtoback": run_random(400, 1'b1);
      "corner": run_corner();
      "floor": run_floor();
      "reset": run_reset();
      "scale": run_scale();
      "pairs": run_pairs(400);
      default: fail({"unknown test ", test_name});
    endcase
    drain();
    $display("preproc: latency %0d cycles, one tone every %0d cycles, %0d records", latency_seen,
             CHAN_II, records);
    if (ratio_tones > 0) begin
      worst_log2 = (worst_ratio > 0.0) ? $ln(worst_ratio) / $ln(2.0) : -1000.0;
      $write("preproc: R^H R largest deviation %e (2^%0.2f) of the largest element", worst_ratio,
             worst_log2);
      $display(" over %0d tones, %0d with a zero row of Q^H, limit %e", ratio_tones, floored_tones,
               ACCURACY_LIMIT);
    end
    if (empty_tones > 0) begin
      $display("preproc: %0d zero channels without noise gave R on the load alone", empty_tones);
    end
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
