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
    RecError,
    RecLimit
  } rec_kind_e;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    layer_params_t     layer_param;
    dh_so_param_t      so_param;
    longint            rec_cycle;
  } expect_t;

  // A directed vector at the limits of the arithmetic
  typedef struct {
    string              name;
    dh_chan_rec_t       rec;
    dh_iq_t [N_ANT-1:0] y;
    dh_cfg_t            cfg;
  } limit_case_t;

  // Constellation constants of the algorithm specification, by modulation code
  localparam longint Ka[4] = '{5793, 12953, 26545, 53405};
  localparam longint Ia2[4] = '{524288, 104858, 24966, 6168};
  localparam longint Kr[4][4] = '{
      '{16384, 7327, 3575, 1777},
      '{36636, 16384, 7995, 3974},
      '{75081, 33577, 16384, 8144},
      '{151053, 67553, 32962, 16384}
  };
  localparam int unsigned LimitRepeats = 4;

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

  // Rotation arithmetic of the algorithm specification, written apart from the C model, so that the
  // directed cases check the model too and show which saturation each one reaches
  typedef enum int {
    SatZ,
    SatZt,
    SatZtg,
    SatRho,
    SatRhog,
    SatWeight,
    SatCorr,
    SatKinds
  } sat_kind_e;

  // Saturations reached, two bits per kind: low side at 2 kind, high side at 2 kind + 1
  typedef bit [2*SatKinds-1:0] sat_set_t;

  sat_set_t spec_seen;

  function automatic sat_set_t sat_bit(input sat_kind_e kind, input bit high);
    return sat_set_t'(1) << (2 * int'(kind) + int'(high));
  endfunction

  function automatic sat_set_t both_sides(input sat_kind_e kind);
    return sat_bit(kind, 1'b0) | sat_bit(kind, 1'b1);
  endfunction

  function automatic string sat_names(input sat_set_t set);
    string names[7] = '{"z", "zt", "ztg", "rho", "rhog", "weight", "corr"};
    string text = "";
    for (int k = 0; k < SatKinds; k++) begin
      if (set[2*k]) text = {text, " ", names[k], "-low"};
      if (set[2*k+1]) text = {text, " ", names[k], "-high"};
    end
    return (text == "") ? " none" : text;
  endfunction

  function automatic longint spec_rnd(input longint x, input int s);
    if (s == 0) return x;
    return (x + (longint'(1) << (s - 1))) >>> s;
  endfunction

  function automatic longint spec_sat(input longint x, input int w, input sat_kind_e kind);
    longint hi = (longint'(1) << (w - 1)) - 1;
    longint lo = -(longint'(1) << (w - 1));
    if (x > hi) begin
      spec_seen |= sat_bit(kind, 1'b1);
      return hi;
    end
    if (x < lo) begin
      spec_seen |= sat_bit(kind, 1'b0);
      return lo;
    end
    return x;
  endfunction

  function automatic longint spec_usat(input longint x, input int w, input sat_kind_e kind);
    longint hi = (longint'(1) << w) - 1;
    if (x > hi) begin
      spec_seen |= sat_bit(kind, 1'b1);
      return hi;
    end
    if (x < 0) begin
      spec_seen |= sat_bit(kind, 1'b0);
      return 0;
    end
    return x;
  endfunction

  // ztg, rhog and weight of every layer and corr, from the definitions of the rotation table
  function automatic void spec_rotate(input dh_chan_rec_t rec, input dh_iq_t [N_ANT-1:0] y,
                                      input dh_cfg_t cfg, output layer_params_t layer,
                                      output dh_so_param_t so);
    int     lmod  [N_ANT];
    int     bexp;
    longint inv_r;
    bexp  = int'(rec.bexp);
    layer = '0;
    so    = '0;
    for (int i = 0; i < N_ANT; i++) lmod[i] = int'(cfg.modulation[rec.perm[i]]);
    for (int i = 0; i < N_ANT; i++) begin
      longint acc_re = 0;
      longint acc_im = 0;
      longint z_re, z_im, zt_re, zt_im;
      longint r_diag, weight, corr;
      inv_r = longint'(rec.inv_r[i]);

      // z, zt and ztg
      for (int r = 0; r < N_ANT; r++) begin
        longint a = longint'($signed(rec.qh[i][r].re));
        longint b = longint'($signed(rec.qh[i][r].im));
        longint c = longint'($signed(y[r].re));
        longint d = longint'($signed(y[r].im));
        acc_re += a * c - b * d;
        acc_im += a * d + b * c;
      end
      z_re = spec_sat(spec_rnd(acc_re, 14), Z_W, SatZ);
      z_im = spec_sat(spec_rnd(acc_im, 14), Z_W, SatZ);
      zt_re = spec_sat(spec_rnd(z_re * inv_r, 16 - bexp), ZT_W, SatZt);
      zt_im = spec_sat(spec_rnd(z_im * inv_r, 16 - bexp), ZT_W, SatZt);
      layer[i].ztg.re = E_W'(spec_sat(spec_rnd(zt_re * Ka[lmod[i]], 16), E_W, SatZtg));
      layer[i].ztg.im = E_W'(spec_sat(spec_rnd(zt_im * Ka[lmod[i]], 16), E_W, SatZtg));

      // rho and rhog
      for (int j = i + 1; j < N_ANT; j++) begin
        dh_roff_t off;
        longint rho_re, rho_im, ratio;
        off = rec.r_off[j*(j-1)/2+i];
        rho_re = spec_sat(spec_rnd(longint'($signed(off.re)) * inv_r, 16), RHO_W, SatRho);
        rho_im = spec_sat(spec_rnd(longint'($signed(off.im)) * inv_r, 16), RHO_W, SatRho);
        ratio = Kr[lmod[i]][lmod[j]];
        layer[i].rhog[j-i-1].re = RHOG_W'(spec_sat(spec_rnd(rho_re * ratio, 14), RHOG_W, SatRhog));
        layer[i].rhog[j-i-1].im = RHOG_W'(spec_sat(spec_rnd(rho_im * ratio, 14), RHOG_W, SatRhog));
      end

      // weight and corr
      r_diag = longint'(rec.r_diag[i]);
      weight = spec_usat(spec_rnd(r_diag * r_diag * Ia2[lmod[i]], 28 + 2 * bexp), WT_W, SatWeight);
      corr = spec_usat(spec_rnd(longint'(rec.nvar) * Ia2[lmod[i]], 16), CORR_W, SatCorr);
      layer[i].weight = WT_W'(weight);
      so.corr[i] = CORR_W'(corr);
    end
  endfunction

  // Directed cases at the limits of the rotation arithmetic
  limit_case_t limit_cases[$];
  sat_set_t    limit_reach[$];

  function automatic limit_case_t base_case(input string name);
    limit_case_t c;
    c.name = name;
    c.rec  = '0;
    for (int i = 0; i < N_ANT; i++) c.rec.perm[i] = ANT_W'(i);
    c.y        = '0;
    c.cfg      = '0;
    c.cfg.k    = KREG_W'(K_MAX);
    c.cfg.t1   = THR_W'(3277);
    c.cfg.t2   = THR_W'(4915);
    c.cfg.tb   = THR_W'(1872);
    c.cfg.clip = (LLR_W - 1)'(31);
    return c;
  endfunction

  // Modulations of layers 0 to 3 through the case's permutation; any further layers keep QPSK
  function automatic void set_layer_mods(inout limit_case_t c, input dh_mod_e m0, input dh_mod_e m1,
                                         input dh_mod_e m2, input dh_mod_e m3);
    dh_mod_e mods[4] = '{m0, m1, m2, m3};
    for (int i = 0; i < 4; i++) c.cfg.modulation[c.rec.perm[i]] = mods[i];
  endfunction

  function automatic dh_q_t q_of(input int re, input int im);
    dh_q_t q;
    q.re = Q_W'(re);
    q.im = Q_W'(im);
    return q;
  endfunction

  function automatic dh_iq_t iq_of(input int re, input int im);
    dh_iq_t v;
    v.re = IQ_W'(re);
    v.im = IQ_W'(im);
    return v;
  endfunction

  function automatic dh_roff_t roff_of(input int re, input int im);
    dh_roff_t v;
    v.re = RO_W'(re);
    v.im = RO_W'(im);
    return v;
  endfunction

  function automatic void add_limit_case(input limit_case_t c, input sat_set_t reach);
    limit_cases.push_back(c);
    limit_reach.push_back(reach);
  endfunction

  // A record from the model's preprocessing of a diagonal channel, with y saturated on every antenna
  function automatic limit_case_t diagonal_case(input string name, input int gain, input int nvar,
                                                input int y_re, input int y_im);
    limit_case_t c;
    dh_iq_t [N_ANT-1:0][N_ANT-1:0] h;
    bit [REC_W-1:0] bits;
    c = base_case(name);
    h = '0;
    for (int i = 0; i < N_ANT; i++) h[i][i] = iq_of(gain, 0);
    dh_dpi_preproc(h, nvar, bits);
    c.rec = dh_chan_rec_t'(bits);
    for (int r = 0; r < N_ANT; r++) c.y[r] = iq_of(y_re, y_im);
    return c;
  endfunction

  // ztg and corr cannot saturate (|zt| <= 2^23 with ka < 2^16, and nvar ia2 / 2^16 <= 524,280), so
  // their cases check the largest values instead
  function automatic void build_limit_cases();
    limit_case_t c;
    sat_set_t z_reach;
    int unsigned r_diag_max = (1 << RD_W) - 1;
    int inv_r_max = (1 << INVR_W) - 1;
    int r_off_max = (1 << (RO_W - 1)) - 1;

    // z at its limits. With qh = y = -1 - 1j on every antenna the imaginary sum is N_ANT 2^31, above
    // the 20-bit range for four antennas or more. Layers 2 and 3 take the largest real sums of either
    // sign, 2^19 - 8 and -(2^19 - 8) in the 4x4 build, saturated in the 8x8 build. zt = 15 z keeps one
    // LSB of z visible in ztg.
    c = base_case("z saturated");
    set_layer_mods(c, DH_MOD_256QAM, DH_MOD_QPSK, DH_MOD_256QAM, DH_MOD_256QAM);
    for (int r = 0; r < N_ANT; r++) begin
      c.y[r] = iq_of(-32768, -32768);
      c.rec.qh[0][r] = q_of(-32768, -32768);
      c.rec.qh[1][r] = q_of(-32768, -32768);
      c.rec.qh[2][r] = q_of(-32768, 32767);
      c.rec.qh[3][r] = q_of(32767, -32768);
    end
    for (int i = 0; i < 4; i++) c.rec.inv_r[i] = INVR_W'(15 << 16);
    z_reach = sat_bit(SatZ, 1'b1);
    if (N_ANT > 4) z_reach |= sat_bit(SatZ, 1'b0);
    add_limit_case(c, z_reach);

    // zt saturated on both sides at bexp 15 (shift 1), which gives the largest ztg of every modulation,
    // and the weight's shift of 58, which leaves zero
    c = base_case("zt saturated at bexp 15");
    set_layer_mods(c, DH_MOD_QPSK, DH_MOD_16QAM, DH_MOD_64QAM, DH_MOD_256QAM);
    c.rec.bexp = BEXP_W'(15);
    c.y[0] = iq_of(32767, -32768);
    for (int i = 0; i < N_ANT; i++) begin
      c.rec.qh[i][0]  = q_of(16384, 0);
      c.rec.inv_r[i]  = INVR_W'(inv_r_max);
      c.rec.r_diag[i] = RD_W'(r_diag_max);
    end
    add_limit_case(c, both_sides(SatZt));

    // rho saturated on both sides by the largest r_off and inv_r; rhog saturates where the grid ratio
    // is above 1.75 (256-QAM over QPSK and 16-QAM) and equals rho between equal modulations
    c = base_case("rho and rhog saturated, 256-QAM over QPSK and 16-QAM");
    set_layer_mods(c, DH_MOD_256QAM, DH_MOD_QPSK, DH_MOD_16QAM, DH_MOD_256QAM);
    for (int i = 0; i < N_ANT; i++) c.rec.inv_r[i] = INVR_W'(inv_r_max);
    for (int k = 0; k < N_OFF; k++) c.rec.r_off[k] = roff_of(r_off_max, -r_off_max - 1);
    add_limit_case(c, both_sides(SatRho) | both_sides(SatRhog));

    // The same with the signs swapped: 64-QAM over QPSK saturates, 64-QAM over 16-QAM and 16-QAM over
    // QPSK stay just inside (4,297,854 and 4,689,406 at most)
    c = base_case("rhog saturated, 64-QAM over QPSK, and the largest unsaturated ratios");
    set_layer_mods(c, DH_MOD_64QAM, DH_MOD_QPSK, DH_MOD_16QAM, DH_MOD_QPSK);
    for (int i = 0; i < N_ANT; i++) c.rec.inv_r[i] = INVR_W'(inv_r_max);
    for (int k = 0; k < N_OFF; k++) c.rec.r_off[k] = roff_of(-r_off_max - 1, r_off_max);
    add_limit_case(c, both_sides(SatRho) | both_sides(SatRhog));

    // weight at bexp 0: the QPSK weight saturates from r_diag 92,682 up (92,681 gives 16,776,890), the
    // 16-QAM one at the largest r_diag
    c = base_case("weight saturated at bexp 0");
    set_layer_mods(c, DH_MOD_QPSK, DH_MOD_QPSK, DH_MOD_QPSK, DH_MOD_16QAM);
    c.rec.r_diag[0] = RD_W'(r_diag_max);
    c.rec.r_diag[1] = RD_W'(92682);
    c.rec.r_diag[2] = RD_W'(92681);
    c.rec.r_diag[3] = RD_W'(r_diag_max);
    add_limit_case(c, sat_bit(SatWeight, 1'b1));

    // weight at bexp 1: QPSK saturates from r_diag 185,364 up (185,363 gives 16,777,071), which only
    // the 18-bit diagonal of the 8x8 build holds
    if (r_diag_max >= 185364) begin
      c = base_case("weight saturated at bexp 1");
      set_layer_mods(c, DH_MOD_QPSK, DH_MOD_QPSK, DH_MOD_QPSK, DH_MOD_16QAM);
      c.rec.bexp = BEXP_W'(1);
      c.rec.r_diag[0] = RD_W'(r_diag_max);
      c.rec.r_diag[1] = RD_W'(185364);
      c.rec.r_diag[2] = RD_W'(185363);
      c.rec.r_diag[3] = RD_W'(r_diag_max);
      add_limit_case(c, sat_bit(SatWeight, 1'b1));
    end

    // corr at the largest noise variance, through a reversed permutation, with every passed-through
    // field at its largest value. QPSK gives 65,535 x 8 = 524,280, the largest corr there is.
    c = base_case("corr at the largest noise variance");
    for (int i = 0; i < N_ANT; i++) begin
      c.rec.perm[i] = ANT_W'(N_ANT - 1 - i);
      c.rec.gain[i] = '1;
    end
    set_layer_mods(c, DH_MOD_QPSK, DH_MOD_16QAM, DH_MOD_64QAM, DH_MOD_256QAM);
    c.rec.nvar     = '1;
    c.rec.inv_nvar = '1;
    c.cfg.t1       = '1;
    c.cfg.t2       = '1;
    c.cfg.tb       = '1;
    add_limit_case(c, '0);

    // Halves round towards plus infinity at every step: z (-8192 and 8192 over 2^14), zt (-11 over 2),
    // ztg (-2^15 x 12953 over 2^16), rho (-32768 over 2^16) and rhog (-8192 x 7327 over 2^14). bexp 15
    // and inv_r 2^20 make one LSB of z 46,344 LSBs of a QPSK ztg, and zt of -5 or -6 gives a QPSK ztg
    // of 0 or -1.
    c = base_case("halves round up");
    set_layer_mods(c, DH_MOD_QPSK, DH_MOD_QPSK, DH_MOD_16QAM, DH_MOD_QPSK);
    c.rec.bexp = BEXP_W'(15);
    c.rec.inv_r[0] = INVR_W'(1 << 20);
    c.rec.inv_r[1] = INVR_W'(1 << 20);
    c.rec.inv_r[2] = INVR_W'(2);
    c.rec.inv_r[3] = INVR_W'(1);
    c.rec.qh[0][0] = q_of(1, 0);
    c.rec.qh[1][1] = q_of(1, 0);
    c.rec.qh[2][2] = q_of(16384, 0);
    c.rec.qh[3][3] = q_of(16384, 0);
    c.y[0] = iq_of(-8192, 8192);
    c.y[1] = iq_of(-8193, 8191);
    c.y[2] = iq_of(-32768, 32767);
    c.y[3] = iq_of(-11, 11);
    c.rec.r_off[2*1/2+1] = roff_of(-512, 0);
    c.rec.r_off[3*2/2+2] = roff_of(-16384, 16384);
    add_limit_case(c, '0);

    // Records of the model's preprocessing with saturated y: a channel of one LSB per element
    // (bexp 14) saturates zt on both sides; unit gain with the largest noise variance; H = 0 with zero
    // noise, where R is the floor alone
    c = diagonal_case("weakest diagonal channel, saturated y", 1, 0, -32768, 32767);
    add_limit_case(c, both_sides(SatZt));
    c = diagonal_case("unit channel, largest noise, saturated y", 4096, 65535, 32767, -32768);
    add_limit_case(c, '0);
    c = diagonal_case("zero channel and noise, saturated y", 0, 0, -32768, -32768);
    add_limit_case(c, '0);
  endfunction

  // The model's values of every directed case against the specification's arithmetic above, and the
  // saturations each case must reach
  task automatic check_limit_model();
    sat_set_t all_seen = '0;
    for (int n = 0; n < limit_cases.size(); n++) begin
      limit_case_t c;
      bit [N_ANT*$bits(dh_layer_param_t)-1:0] lp_bits;
      bit [$bits(dh_so_param_t)-1:0] sp_bits;
      layer_params_t model_layer;
      layer_params_t spec_layer;
      dh_so_param_t model_so;
      dh_so_param_t spec_so;
      c = limit_cases[n];
      dh_dpi_rotate(c.rec, c.y, c.cfg, int'(DH_ERR_NONE), lp_bits, sp_bits);
      model_layer = layer_params_t'(lp_bits);
      model_so    = dh_so_param_t'(sp_bits);
      spec_seen   = '0;
      spec_rotate(c.rec, c.y, c.cfg, spec_layer, spec_so);
      for (int i = 0; i < N_ANT; i++) begin
        check($sformatf("%s: model ztg of layer %0d", c.name, i),
              model_layer[i].ztg === spec_layer[i].ztg, $sformatf(
              "model %h, specification %h", model_layer[i].ztg, spec_layer[i].ztg));
        check($sformatf("%s: model rhog of layer %0d", c.name, i),
              model_layer[i].rhog === spec_layer[i].rhog, $sformatf(
              "model %h, specification %h", model_layer[i].rhog, spec_layer[i].rhog));
        check($sformatf("%s: model weight of layer %0d", c.name, i),
              model_layer[i].weight === spec_layer[i].weight, $sformatf(
              "model %0d, specification %0d", model_layer[i].weight, spec_layer[i].weight));
        check($sformatf("%s: model corr of layer %0d", c.name, i),
              model_so.corr[i] === spec_so.corr[i], $sformatf(
              "model %0d, specification %0d", model_so.corr[i], spec_so.corr[i]));
      end
      check($sformatf("%s: saturations reached", c.name),
            (spec_seen & limit_reach[n]) == limit_reach[n], $sformatf(
            "reached%s, needed%s", sat_names(spec_seen), sat_names(limit_reach[n])));
      $display("limit case %0d (%s): saturates%s", n, c.name, sat_names(spec_seen));
      all_seen |= spec_seen;
    end

    $display("limit cases reach:%s", sat_names(all_seen));
  endtask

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
    if (test_name == "limits") return RecLimit;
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
      if (kind == RecLimit) begin
        ys.push_back(limit_cases[n%limit_cases.size()].y);
        cfgs.push_back(limit_cases[n%limit_cases.size()].cfg);
      end else begin
        ys.push_back(random_y(kind == RecExtreme));
        cfgs.push_back(random_cfg(pick_mod_mode(n)));
      end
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
        RecLimit: begin
          recs.push_back(limit_cases[n%limit_cases.size()].rec);
          errs.push_back(DH_ERR_NONE);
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

    // Directed cases, checked against the specification's arithmetic before they run
    if (test_name == "limits") begin
      if (N_ANT < 4) begin
        check("limit cases", 1'b0, "the limit cases need four layers or more");
        num_vectors = 0;
      end else begin
        build_limit_cases();
        check_limit_model();
        num_vectors = LimitRepeats * limit_cases.size();
      end
    end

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
