// Stream drivers, LLR sink, APB driver and stimulus helpers of the top-level testbench
package dh_tb_pkg;

  import dh_pkg::*;
  import dh_reg_pkg::*;

  typedef struct {
    logic [N_ANT*32-1:0] data;
    logic [30:0]         user;
    logic                last;
  } dh_tb_beat_t;

  // One tone of a channel set, h[column][row]
  typedef struct {
    int re[N_ANT][N_ANT];
    int im[N_ANT][N_ANT];
    int nvar;
  } dh_tb_tone_t;

  typedef struct {
    int re[N_ANT];
    int im[N_ANT];
  } dh_tb_vec_t;

  typedef int dh_tb_mod_t[N_ANT];

  // AXI4-Stream source with random valid gaps
  class dh_tb_stream_driver;
    virtual dh_tb_stream_if vif;
    string name;
    int unsigned valid_percent;
    // A gap, once drawn, lasts up to this many cycles
    int unsigned gap_max;
    int unsigned accepted;
    local dh_tb_beat_t pending[$];
    local bit presenting;
    local int unsigned gap_left;

    function new(string name, virtual dh_tb_stream_if vif);
      this.name = name;
      this.vif = vif;
      valid_percent = 100;
      gap_max = 1;
      accepted = 0;
      presenting = 1'b0;
      gap_left = 0;
    endfunction

    function void push(dh_tb_beat_t beat);
      pending.push_back(beat);
    endfunction

    function int unsigned backlog();
      return pending.size();
    endfunction

    // Drop everything, including a beat on the port (used when the block is reset)
    function void flush();
      pending.delete();
      presenting = 1'b0;
      vif.tvalid = 1'b0;
    endfunction

    local function void drive_idle();
      vif.tvalid = 1'b0;
      for (int w = 0; w < N_ANT; w++) vif.tdata[32*w+:32] = $urandom;
      vif.tuser = 31'($urandom);
      vif.tlast = 1'($urandom);
    endfunction

    task run();
      drive_idle();
      forever begin
        @(posedge vif.clk);
        if (presenting && vif.tvalid && vif.tready && pending.size() > 0) begin
          void'(pending.pop_front());
          presenting = 1'b0;
          accepted++;
        end
        @(negedge vif.clk);
        if (!presenting && gap_left > 0) begin
          gap_left--;
          drive_idle();
        end else if (!presenting) begin
          if (pending.size() > 0 && $urandom_range(99) < valid_percent) begin
            vif.tvalid = 1'b1;
            vif.tdata  = pending[0].data;
            vif.tuser  = pending[0].user;
            vif.tlast  = pending[0].last;
            presenting = 1'b1;
          end else begin
            if (pending.size() > 0 && gap_max > 1) gap_left = $urandom_range(gap_max - 1);
            drive_idle();
          end
        end
      end
    endtask
  endclass

  // LLR sink with random backpressure and occasional long stalls
  class dh_tb_llr_sink;
    virtual dh_tb_llr_if vif;
    int unsigned ready_percent;
    int unsigned stall_permille;
    int unsigned stall_max;
    bit hold_low;
    local int unsigned stall_left;

    function new(virtual dh_tb_llr_if vif);
      this.vif = vif;
      ready_percent = 100;
      stall_permille = 0;
      stall_max = 0;
      hold_low = 1'b0;
      stall_left = 0;
    endfunction

    function void always_ready();
      ready_percent = 100;
      stall_permille = 0;
      hold_low = 1'b0;
      stall_left = 0;
    endfunction

    task run();
      vif.tready = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (hold_low) begin
          vif.tready = 1'b0;
        end else if (stall_left > 0) begin
          vif.tready = 1'b0;
          stall_left--;
        end else begin
          if (stall_permille > 0 && $urandom_range(999) < stall_permille) begin
            stall_left = $urandom_range(stall_max);
          end
          vif.tready = ($urandom_range(99) < ready_percent);
        end
      end
    endtask
  endclass

  // APB4 requester with no wait for anything but PREADY
  class dh_tb_apb_driver;
    virtual dh_tb_apb_if vif;
    int unsigned abandoned;

    function new(virtual dh_tb_apb_if vif);
      this.vif = vif;
      abandoned = 0;
    endfunction

    function void drive_idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'($urandom);
      vif.paddr = 12'($urandom);
      vif.pwdata = $urandom;
      vif.pstrb = 4'($urandom);
      vif.pprot = 3'($urandom);
    endfunction

    // Setup phase at the next falling edge, access phase at the one after
    task access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                output logic [31:0] rdata, output bit slverr, output bit done);
      int unsigned waited;
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : $urandom;
      vif.pstrb = write ? 4'($urandom) : 4'b0000;
      vif.pprot = 3'($urandom);
      @(negedge vif.clk);
      vif.penable = 1'b1;
      done = 1'b0;
      slverr = 1'b0;
      rdata = '0;
      waited = 0;
      while (!done && waited < 16) begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.pready) begin
          done = 1'b1;
          rdata = vif.prdata;
          slverr = vif.pslverr;
        end
        waited++;
      end
      if (!done) abandoned++;
      @(negedge vif.clk);
      drive_idle();
    endtask

    task run();
      drive_idle();
    endtask
  endclass

  // Stimulus arithmetic

  function automatic int clamp16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic longint isqrt(longint value);
    longint root = 0;
    longint bit_value = 64'sd1 <<< 62;
    if (value <= 0) return 0;
    while (bit_value > value) bit_value = bit_value >>> 2;
    while (bit_value != 0) begin
      if (value >= root + bit_value) begin
        value = value - (root + bit_value);
        root = (root >>> 1) + bit_value;
      end else begin
        root = root >>> 1;
      end
      bit_value = bit_value >>> 2;
    end
    return root;
  endfunction

  // Near-normal integer with the given standard deviation (sum of twelve uniforms)
  function automatic int gauss(int unsigned deviation);
    longint sum = 0;
    for (int i = 0; i < 12; i++) sum += longint'($urandom_range(65535)) - 32768;
    return int'((sum * longint'(deviation)) >>> 16);
  endfunction

  // Noise variance at a signal-to-noise ratio of ratio per receive antenna
  function automatic int nvar_for_snr(int unsigned ratio);
    return int'((N_ANT * 16384) / ratio);
  endfunction

  function automatic int random_nvar();
    int unsigned ratios[6] = '{10, 30, 100, 300, 1000, 3000};
    return nvar_for_snr(ratios[$urandom_range(5)]);
  endfunction

  // Rayleigh-like entries with unit complex variance (2896 per component)
  function automatic dh_tb_tone_t random_tone(int nvar);
    dh_tb_tone_t tone;
    for (int c = 0; c < N_ANT; c++) begin
      for (int r = 0; r < N_ANT; r++) begin
        tone.re[c][r] = clamp16(64'(gauss(2896)));
        tone.im[c][r] = clamp16(64'(gauss(2896)));
      end
    end
    tone.nvar = nvar;
    return tone;
  endfunction

  function automatic dh_tb_beat_t chan_beat(dh_tb_tone_t tone, int tone_index, int column, bit last);
    dh_tb_beat_t beat;
    for (int r = 0; r < N_ANT; r++) begin
      beat.data[32*r+:16] = 16'(tone.re[column][r]);
      beat.data[32*r+16+:16] = 16'(tone.im[column][r]);
    end
    beat.user = {16'(tone.nvar), 3'(column), 12'(tone_index)};
    beat.last = last;
    return beat;
  endfunction

  function automatic dh_tb_beat_t y_beat(dh_tb_vec_t y, int tone_index, int tag, bit last);
    dh_tb_beat_t beat;
    for (int r = 0; r < N_ANT; r++) begin
      beat.data[32*r+:16] = 16'(y.re[r]);
      beat.data[32*r+16+:16] = 16'(y.im[r]);
    end
    beat.user = {3'b000, 16'(tag), 12'(tone_index)};
    beat.last = last;
    return beat;
  endfunction

  // Symbol of modulation code m at level indices (ki, kq), natural units with LSB 2^-12
  function automatic void symbol(int m, int ki, int kq, output int re, output int im);
    int levels = 2 << m;
    longint ka = longint'(grid_scale(dh_mod_e'(m)));
    int level_i = 2 * ki - (levels - 1);
    int level_q = 2 * kq - (levels - 1);
    longint vi = longint'(level_i);
    longint vq = longint'(level_q);
    re = int'((vi * (64'sd1 <<< 24) + (vi < 0 ? -ka / 2 : ka / 2)) / ka);
    im = int'((vq * (64'sd1 <<< 24) + (vq < 0 ? -ka / 2 : ka / 2)) / ka);
  endfunction

  // Gray-labelled bits of a symbol in LLR lane order, and the lanes they use
  function automatic void symbol_bits(dh_tb_mod_t modulation, int level_i[N_ANT], int level_q[N_ANT],
                                      output logic [LLR_KEEP_W-1:0] bits, output logic [LLR_KEEP_W-1:0] mask);
    bits = '0;
    mask = '0;
    for (int s = 0; s < N_ANT; s++) begin
      int m = modulation[s] + 1;
      int gray_i = level_i[s] ^ (level_i[s] >> 1);
      int gray_q = level_q[s] ^ (level_q[s] >> 1);
      for (int b = 0; b < m; b++) begin
        bits[8*s+b] = 1'(gray_i >> (m - 1 - b));
        bits[8*s+m+b] = 1'(gray_q >> (m - 1 - b));
        mask[8*s+b] = 1'b1;
        mask[8*s+m+b] = 1'b1;
      end
    end
  endfunction

  // y = H s + n for the symbols at the given level indices
  function automatic dh_tb_vec_t received_at(dh_tb_tone_t tone, dh_tb_mod_t modulation, input int level_i[N_ANT],
                                             input int level_q[N_ANT]);
    dh_tb_vec_t y;
    int s_re[N_ANT];
    int s_im[N_ANT];
    int unsigned deviation = int'(isqrt(longint'(tone.nvar) * 512));
    for (int c = 0; c < N_ANT; c++) begin
      symbol(modulation[c], level_i[c], level_q[c], s_re[c], s_im[c]);
    end
    for (int r = 0; r < N_ANT; r++) begin
      longint acc_re = 0;
      longint acc_im = 0;
      for (int c = 0; c < N_ANT; c++) begin
        acc_re += longint'(tone.re[c][r]) * s_re[c] - longint'(tone.im[c][r]) * s_im[c];
        acc_im += longint'(tone.re[c][r]) * s_im[c] + longint'(tone.im[c][r]) * s_re[c];
      end
      y.re[r] = clamp16(((acc_re + 2048) >>> 12) + 64'(gauss(deviation)));
      y.im[r] = clamp16(((acc_im + 2048) >>> 12) + 64'(gauss(deviation)));
    end
    return y;
  endfunction

  // y = H s + n with random symbols of the given modulations; the level indices are returned
  function automatic dh_tb_vec_t received(dh_tb_tone_t tone, dh_tb_mod_t modulation, output int level_i[N_ANT],
                                          output int level_q[N_ANT]);
    for (int c = 0; c < N_ANT; c++) begin
      int levels = 2 << modulation[c];
      level_i[c] = $urandom_range(levels - 1);
      level_q[c] = $urandom_range(levels - 1);
    end
    return received_at(tone, modulation, level_i, level_q);
  endfunction

  function automatic dh_tb_vec_t random_vec(int magnitude);
    dh_tb_vec_t y;
    for (int r = 0; r < N_ANT; r++) begin
      y.re[r] = clamp16(longint'($urandom_range(2 * magnitude)) - 64'(magnitude));
      y.im[r] = clamp16(longint'($urandom_range(2 * magnitude)) - 64'(magnitude));
    end
    return y;
  endfunction

  function automatic logic [31:0] modulation_word(dh_tb_mod_t modulation);
    logic [31:0] word = '0;
    for (int s = 0; s < N_ANT; s++) word[4*s+:4] = 4'(modulation[s]);
    return word;
  endfunction

endpackage
