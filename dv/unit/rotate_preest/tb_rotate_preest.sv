// Rotation unit testbench, every parameter set compared with the C model
`timescale 1ns / 1ps

module tb_rotate_preest;
  import dh_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned ClkHalf = 5;
  localparam int unsigned MaxVectors = 4000;
  localparam int unsigned DrainCycles = 200;

  typedef dh_layer_param_t [N_ANT-1:0] layer_params_t;

  // Record and vector kinds
  typedef enum int {
    RecRandom,
    RecExtreme,
    RecPreproc,
    RecError
  } rec_kind_e;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    layer_params_t     layer_param;
    dh_so_param_t      so_param;
    longint            rec_cycle;
  } expect_t;

  logic                       clk;
  logic                       rst_n;
  logic                       vec_valid;
  logic          [SLOT_W-1:0] vec_slot;
  dh_iq_t        [ N_ANT-1:0] vec_y;
  dh_cfg_t                    vec_cfg;
  logic                       rec_valid;
  logic          [SLOT_W-1:0] rec_slot;
  dh_chan_rec_t               rec;
  dh_err_e                    rec_err;
  logic                       param_valid;
  logic          [SLOT_W-1:0] param_slot;
  layer_params_t              layer_param;
  dh_so_param_t               so_param;

  dh_rotate_preest u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .vec_valid_i  (vec_valid),
      .vec_slot_i   (vec_slot),
      .vec_y_i      (vec_y),
      .vec_cfg_i    (vec_cfg),
      .rec_valid_i  (rec_valid),
      .rec_slot_i   (rec_slot),
      .rec_i        (rec),
      .rec_err_i    (rec_err),
      .param_valid_o(param_valid),
      .param_slot_o (param_slot),
      .layer_param_o(layer_param),
      .so_param_o   (so_param)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  // Test settings
  string       test_name;
  int unsigned num_vectors;
  bit          tight;
  int unsigned seed;

  // Bookkeeping
  longint      cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned emitted;
  int          latency_seen;
  expect_t     expected     [$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input string what, input bit ok, input string detail);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s: %s", what, detail);
    end
  endtask

  // Stimulus helpers
  function automatic logic [31:0] rand_bits();
    return $urandom();
  endfunction

  function automatic logic [N_ANT-1:0][ANT_W-1:0] rand_perm();
    int order[N_ANT];
    logic [N_ANT-1:0][ANT_W-1:0] perm;
    for (int i = 0; i < N_ANT; i++) order[i] = i;
    for (int i = N_ANT - 1; i > 0; i--) begin
      int j = $urandom_range(i, 0);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 0; i < N_ANT; i++) perm[i] = ANT_W'(order[i]);
    return perm;
  endfunction

  // An extreme value of a signed field: min, max, 0, -1, 1 or random
  function automatic logic [63:0] extreme_signed(input int width);
    logic [63:0] value;
    case ($urandom_range(
        5, 0
    ))
      0: value = 64'(1) << (width - 1);
      1: value = (64'(1) << (width - 1)) - 1;
      2: value = '0;
      3: value = '1;
      4: value = 64'(1);
      default: value = {rand_bits(), rand_bits()};
    endcase
    return value & ((64'(1) << width) - 1);
  endfunction

  function automatic logic [63:0] extreme_unsigned(input int width);
    logic [63:0] value;
    case ($urandom_range(
        4, 0
    ))
      0: value = '1;
      1: value = '0;
      2: value = 64'(1);
      3: value = 64'(1) << (width - 1);
      default: value = {rand_bits(), rand_bits()};
    endcase
    return value & ((64'(1) << width) - 1);
  endfunction

  function automatic dh_chan_rec_t random_rec();
    logic         [REC_W-1:0] bits;
    dh_chan_rec_t             r;
    for (int i = 0; i < REC_W; i += 32) begin
      bits[i+:32] = rand_bits();
    end
    r = dh_chan_rec_t'(bits);
    r.perm = rand_perm();
    return r;
  endfunction

  function automatic dh_chan_rec_t extreme_rec();
    dh_chan_rec_t r;
    r = random_rec();
    for (int i = 0; i < N_ANT; i++) begin
      for (int c = 0; c < N_ANT; c++) begin
        r.qh[i][c].re = Q_W'(extreme_signed(Q_W));
        r.qh[i][c].im = Q_W'(extreme_signed(Q_W));
      end
      r.r_diag[i] = RD_W'(extreme_unsigned(RD_W));
      r.inv_r[i]  = INVR_W'(extreme_unsigned(INVR_W));
      r.gain[i]   = GAIN_W'(extreme_unsigned(GAIN_W));
    end
    for (int k = 0; k < N_OFF; k++) begin
      r.r_off[k].re = RO_W'(extreme_signed(RO_W));
      r.r_off[k].im = RO_W'(extreme_signed(RO_W));
    end
    r.nvar     = NVAR_W'(extreme_unsigned(NVAR_W));
    r.inv_nvar = INVN_W'(extreme_unsigned(INVN_W));
    return r;
  endfunction

  // A record from the model's own preprocessing of a random channel
  function automatic dh_chan_rec_t preproc_rec();
    dh_iq_t [N_ANT-1:0][N_ANT-1:0] h;
    bit [REC_W-1:0] bits;
    int nvar;
    int scale;
    scale = $urandom_range(15, 9);
    for (int c = 0; c < N_ANT; c++) begin
      for (int r = 0; r < N_ANT; r++) begin
        h[c][r].re = IQ_W'($signed(rand_bits()) >>> (32 - scale));
        h[c][r].im = IQ_W'($signed(rand_bits()) >>> (32 - scale));
      end
    end
    // Occasionally a zero or repeated column
    if ($urandom_range(7, 0) == 0) h[$urandom_range(N_ANT-1, 0)] = '0;
    if ($urandom_range(7, 0) == 0) h[0] = h[N_ANT-1];
    nvar = ($urandom_range(7, 0) == 0) ? 0 : int'($urandom_range(4000, 1));
    dh_dpi_preproc(h, nvar, bits);
    return dh_chan_rec_t'(bits);
  endfunction

  function automatic dh_iq_t [N_ANT-1:0] random_y(input bit extreme);
    dh_iq_t [N_ANT-1:0] y;
    for (int r = 0; r < N_ANT; r++) begin
      if (extreme) begin
        y[r].re = IQ_W'(extreme_signed(IQ_W));
        y[r].im = IQ_W'(extreme_signed(IQ_W));
      end else begin
        y[r].re = IQ_W'($signed(rand_bits()) >>> $urandom_range(28, 16));
        y[r].im = IQ_W'($signed(rand_bits()) >>> $urandom_range(28, 16));
      end
    end
    return y;
  endfunction

  // Modulation mode: -1 mixes per stream, otherwise every stream takes that code
  function automatic dh_cfg_t random_cfg(input int mod_mode);
    dh_cfg_t c;
    for (int s = 0; s < N_ANT; s++) begin
      c.modulation[s] = (mod_mode < 0) ? 2'($urandom_range(3, 0)) : 2'(mod_mode);
    end
    c.k    = KREG_W'($urandom_range(K_MAX, 1));
    c.t1   = THR_W'(rand_bits());
    c.t2   = THR_W'(rand_bits());
    c.tb   = THR_W'(rand_bits());
    c.clip = (LLR_W - 1)'($urandom_range(31, 1));
    return c;
  endfunction

  function automatic rec_kind_e pick_kind();
    int roll;
    roll = $urandom_range(99, 0);
    if (test_name == "random") return RecRandom;
    if (test_name == "extreme") return (roll < 80) ? RecExtreme : RecRandom;
    if (test_name == "preproc") return RecPreproc;
    if (test_name == "errors") begin
      if (roll < 40) return RecError;
      return (roll < 70) ? RecPreproc : RecRandom;
    end
    // modulation and mixed tests
    return (roll < 50) ? RecPreproc : RecRandom;
  endfunction

  function automatic int pick_mod_mode(input int n);
    if (test_name == "modulation") return (n / 8) % 4;
    return -1;
  endfunction

  // One batch of vectors: every vector's record follows it after a short delay, records stay
  // VEC_II cycles apart, and vectors are VEC_II cycles apart or more
  task automatic run_batch(input int unsigned count, input int unsigned reset_after);
    longint vec_at[$];
    longint rec_at[$];
    dh_iq_t [N_ANT-1:0] ys[$];
    dh_cfg_t cfgs[$];
    dh_chan_rec_t recs[$];
    dh_err_e errs[$];
    logic [SLOT_W-1:0] slots[$];
    longint start;
    longint t_vec;
    longint t_rec;
    int vi;
    int ri;
    static logic [SLOT_W-1:0] next_slot = '0;

    @(negedge clk);
    start = cycle + 2;
    t_vec = start - VEC_II;
    t_rec = start - VEC_II;
    for (int n = 0; n < count; n++) begin
      rec_kind_e kind;
      int delay;
      kind = pick_kind();
      t_vec = t_vec + VEC_II +
          (tight ? 0 : (($urandom_range(3, 0) == 0) ? $urandom_range(5, 1) : 0));
      delay = tight ? 3 : int'($urandom_range(6, 1));
      t_rec = (t_vec + delay > t_rec + VEC_II) ? t_vec + delay : t_rec + VEC_II;
      vec_at.push_back(t_vec);
      rec_at.push_back(t_rec);
      ys.push_back(random_y(kind == RecExtreme));
      cfgs.push_back(random_cfg(pick_mod_mode(n)));
      slots.push_back(next_slot);
      next_slot = next_slot + 1'b1;
      case (kind)
        RecExtreme: begin
          recs.push_back(extreme_rec());
          errs.push_back(DH_ERR_NONE);
        end
        RecPreproc: begin
          recs.push_back(preproc_rec());
          errs.push_back(DH_ERR_NONE);
        end
        RecError: begin
          recs.push_back('0);
          errs.push_back(dh_err_e'($urandom_range(3, 1)));
        end
        default: begin
          recs.push_back(random_rec());
          errs.push_back(DH_ERR_NONE);
        end
      endcase
    end

    vi = 0;
    ri = 0;
    while (ri < count) begin
      vec_valid = 1'b0;
      rec_valid = 1'b0;
      vec_slot  = 'x;
      vec_y     = 'x;
      vec_cfg   = 'x;
      rec_slot  = 'x;
      rec       = 'x;
      rec_err   = dh_err_e'('x);
      if (reset_after != 0 && ri == int'(reset_after)) break;
      if (vi < count && vec_at[vi] == cycle) begin
        vec_valid = 1'b1;
        vec_slot  = slots[vi];
        vec_y     = ys[vi];
        vec_cfg   = cfgs[vi];
        vi++;
      end
      if (rec_at[ri] == cycle) begin
        expect_t e;
        bit [N_ANT*$bits(dh_layer_param_t)-1:0] lp_bits;
        bit [$bits(dh_so_param_t)-1:0] sp_bits;
        rec_valid = 1'b1;
        rec_slot  = slots[ri];
        rec       = recs[ri];
        rec_err   = errs[ri];
        dh_dpi_rotate(recs[ri], ys[ri], cfgs[ri], int'(errs[ri]), lp_bits, sp_bits);
        e.slot        = slots[ri];
        e.layer_param = layer_params_t'(lp_bits);
        e.so_param    = dh_so_param_t'(sp_bits);
        e.rec_cycle   = cycle;
        expected.push_back(e);
        ri++;
      end
      @(negedge clk);
    end
    vec_valid = 1'b0;
    rec_valid = 1'b0;
  endtask

  // Compare every parameter set with the oldest expected one
  always @(posedge clk) begin
    if (rst_n && param_valid) begin
      emitted++;
      if (expected.size() == 0) begin
        check("unexpected output", 1'b0, $sformatf("slot %0d with nothing pending", param_slot));
      end else begin
        expect_t e;
        int latency;
        e = expected.pop_front();
        latency = int'(cycle - e.rec_cycle);
        check("slot", param_slot == e.slot, $sformatf("got %0d, expected %0d", param_slot, e.slot));
        for (int i = 0; i < N_ANT; i++) begin
          check($sformatf("layer %0d parameters of slot %0d", i, e.slot),
                layer_param[i] === e.layer_param[i], $sformatf(
                "got %h, expected %h", layer_param[i], e.layer_param[i]));
        end
        check($sformatf("soft-output parameters of slot %0d", e.slot), so_param === e.so_param,
              $sformatf("got %h, expected %h", so_param, e.so_param));
        if (latency_seen < 0) latency_seen = latency;
        check("latency", latency == latency_seen && latency <= int'(VEC_II + N_ANT), $sformatf(
              "%0d cycles, first %0d", latency, latency_seen));
      end
    end
  end

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (expected.size() != 0 && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    check("drain", expected.size() == 0, $sformatf("%0d parameter sets never came", expected.size()
          ));
    repeat (20) @(negedge clk);
  endtask

  initial begin
    int unsigned total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("vectors=%d", num_vectors)) num_vectors = 2000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    tight = $test$plusargs("tight");
    if (num_vectors > MaxVectors) num_vectors = MaxVectors;

    checks       = 0;
    errors       = 0;
    emitted      = 0;
    latency_seen = -1;
    cycle        = 0;
    vec_valid    = 1'b0;
    rec_valid    = 1'b0;
    rst_n        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "reset") begin
      // Reset with vectors in flight: they are lost, the next batch comes out whole
      run_batch(40, 25);
      repeat (3) @(negedge clk);
      rst_n = 1'b0;
      expected.delete();
      @(negedge clk);
      rst_n = 1'b1;
      total = emitted;
      run_batch(num_vectors, 0);
      drain();
      check("outputs after reset", emitted - total == num_vectors, $sformatf(
            "%0d outputs for %0d vectors", emitted - total, num_vectors));
    end else begin
      run_batch(num_vectors, 0);
      drain();
      check("output count", emitted == num_vectors, $sformatf(
            "%0d outputs for %0d vectors", emitted, num_vectors));
    end

    $display("latency %0d cycles from record to parameters", latency_seen);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
