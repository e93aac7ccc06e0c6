// Stimulus and checks of the child generator testbench
package tb_child_gen_pkg;
  import dh_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned Latency = 14;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned SideLevels = 4;
  localparam int DefaultT1 = 3277;
  localparam int DefaultT2 = 4915;
  localparam int DefaultEdge = 1872;
  localparam int MaxCap = (N_CAND < N_CHILD) ? N_CAND : N_CHILD;

  // One survivor for every layer's instance; each instance sees the symbols of the layers above it
  typedef struct {
    logic reset;
    logic valid;
    logic [RANK_W-1:0] rank;
    dh_surv_t surv;
    // Metric of the list's first entry, at most the survivor's
    logic [MET_W-1:0] base;
    dh_layer_param_t [N_ANT-1:0] param;
  } stim_t;

  typedef struct {
    dh_children_t children;
    logic surv_valid;
    logic [MET_W-1:0] metric;
    dh_mod_e modulation;
  } expect_t;

  // Stimulus helpers. They are kept out of line because Verilator otherwise inlines them at every
  // call site, which made the generated C++ too large to compile.
  function automatic int rand_int(input int lo, input int hi);
    /* verilator no_inline_task */
    return lo + int'($urandom_range(32'(hi - lo)));
  endfunction

  function automatic int levels_of(input dh_mod_e modulation);
    /* verilator no_inline_task */
    return int'(axis_levels(modulation));
  endfunction

  function automatic dh_mod_e rand_mod();
    /* verilator no_inline_task */
    return dh_mod_e'($urandom_range(3));
  endfunction

  function automatic logic signed [SYM_W-1:0] rand_level(input dh_mod_e modulation);
    /* verilator no_inline_task */
    return SYM_W'(2 * rand_int(0, levels_of(modulation) - 1) - (levels_of(modulation) - 1));
  endfunction

  function automatic int clamp_e(input longint value);
    /* verilator no_inline_task */
    if (value > longint'((1 << (E_W - 1)) - 1)) return (1 << (E_W - 1)) - 1;
    if (value < -longint'(1 << (E_W - 1))) return -(1 << (E_W - 1));
    return int'(value);
  endfunction

  // Parameters that place the estimate at e (in 2^-8 grid units) with no interference
  function automatic dh_layer_param_t flat_param(input dh_mod_e modulation, input int e_re,
                                                 input int e_im, input int gain, input int t1,
                                                 input int t2, input int tb, input int weight);
    /* verilator no_inline_task */
    dh_layer_param_t param;
    param            = '0;
    param.k          = KREG_W'(K_MAX);
    param.t1         = THR_W'(t1);
    param.t2         = THR_W'(t2);
    param.tb         = THR_W'(tb);
    param.modulation = modulation;
    param.gain       = GAIN_W'(gain);
    param.weight     = WT_W'(weight);
    param.ztg.re     = E_W'(e_re);
    param.ztg.im     = E_W'(e_im);
    return param;
  endfunction

  function automatic int rand_gain();
    /* verilator no_inline_task */
    case ($urandom_range(
        3
    ))
      0: return rand_int(0, DefaultT1 - 1);
      1: return rand_int(DefaultT1, DefaultT2);
      2: return rand_int(DefaultT2 + 1, 20000);
      default: return rand_int(0, 65535);
    endcase
  endfunction

  function automatic int rand_weight();
    /* verilator no_inline_task */
    case ($urandom_range(
        7
    ))
      0: return (1 << WT_W) - 1;
      1: return rand_int(0, (1 << WT_W) - 1);
      2: return rand_int(0, 255);
      default: return rand_int(1 << 8, 1 << 17);
    endcase
  endfunction

  // Estimate target of one axis, mostly around the constellation
  function automatic int rand_target(input dh_mod_e modulation);
    /* verilator no_inline_task */
    int span;
    span = (levels_of(modulation) + 3) * 256;
    case ($urandom_range(
        9
    ))
      0: return rand_int(-(1 << (E_W - 1)), (1 << (E_W - 1)) - 1);
      1: return 64 * rand_int(-span / 64, span / 64);
      default: return rand_int(-span, span);
    endcase
  endfunction

  // Random vector: modulations, survivor symbols and every layer's parameters
  function automatic stim_t rand_stim(input int strength);
    /* verilator no_inline_task */
    stim_t stim;
    dh_mod_e [N_ANT-1:0] mods;
    int t1;
    int t2;
    int tb;
    for (int layer = 0; layer < N_ANT; layer++) mods[layer] = rand_mod();
    stim.reset = 1'b0;
    stim.valid = 1'b1;
    stim.rank = RANK_W'($urandom_range(K_MAX - 1));
    stim.surv = '0;
    stim.surv.valid = ($urandom_range(15) != 0);
    case ($urandom_range(
        7
    ))
      0: stim.surv.metric = MET_W'(MET_MAX - $urandom_range(255));
      1: stim.surv.metric = MET_W'($urandom_range(MET_MAX));
      default: stim.surv.metric = MET_W'($urandom_range(1 << 16));
    endcase
    case ($urandom_range(
        7
    ))
      0, 1, 2, 3: stim.base = '0;
      4: stim.base = stim.surv.metric;
      default: stim.base = MET_W'($urandom_range(32'(stim.surv.metric)));
    endcase
    for (int layer = 0; layer < N_ANT; layer++) begin
      stim.surv.sym[layer].re = rand_level(mods[layer]);
      stim.surv.sym[layer].im = rand_level(mods[layer]);
    end
    t1 = DefaultT1;
    t2 = DefaultT2;
    tb = DefaultEdge;
    if ($urandom_range(3) == 0) begin
      t1 = rand_int(0, 65535);
      t2 = rand_int(0, 65535);
    end
    case ($urandom_range(
        7
    ))
      0: tb = 0;
      1: tb = rand_int(0, 65535);
      2: tb = rand_int(0, 8000);
      default: tb = DefaultEdge;
    endcase
    for (int layer = 0; layer < N_ANT; layer++) begin
      longint cancel_re;
      longint cancel_im;
      dh_layer_param_t param;
      param = flat_param(mods[layer], 0, 0, rand_gain(), t1, t2, tb, rand_weight());
      cancel_re = 0;
      cancel_im = 0;
      for (int j = 0; j < N_ANT - 1 - layer; j++) begin
        int limit;
        dh_sym_t sym;
        limit = (strength > 0 || $urandom_range(15) == 0) ? (1 << (RHOG_W - 1)) - 1 : 1 << 13;
        param.rhog[j].re = RHOG_W'(rand_int(-limit, limit));
        param.rhog[j].im = RHOG_W'(rand_int(-limit, limit));
        sym = stim.surv.sym[layer+1+j];
        cancel_re += longint'(param.rhog[j].re) * sym.re - longint'(param.rhog[j].im) * sym.im;
        cancel_im += longint'(param.rhog[j].re) * sym.im + longint'(param.rhog[j].im) * sym.re;
      end
      // Aim the estimate at the target through ztg, unless ztg itself is random
      param.ztg.re = E_W'(clamp_e(longint'(rand_target(mods[layer])) + (cancel_re >>> 4)));
      param.ztg.im = E_W'(clamp_e(longint'(rand_target(mods[layer])) + (cancel_im >>> 4)));
      if (strength > 0 && $urandom_range(1) == 0) begin
        param.ztg.re = E_W'(rand_int(-(1 << (E_W - 1)), (1 << (E_W - 1)) - 1));
        param.ztg.im = E_W'(rand_int(-(1 << (E_W - 1)), (1 << (E_W - 1)) - 1));
      end
      stim.param[layer] = param;
    end
    return stim;
  endfunction

  // Same flat parameters for every layer, so that e is exactly ztg everywhere
  function automatic stim_t flat_stim(input dh_layer_param_t param, input logic [MET_W-1:0] metric);
    /* verilator no_inline_task */
    stim_t stim;
    stim.reset       = 1'b0;
    stim.valid       = 1'b1;
    stim.rank        = RANK_W'($urandom_range(K_MAX - 1));
    stim.surv        = '0;
    stim.surv.valid  = 1'b1;
    stim.surv.metric = metric;
    stim.base        = '0;
    for (int layer = 0; layer < N_ANT; layer++) begin
      stim.surv.sym[layer].re = rand_level(rand_mod());
      stim.surv.sym[layer].im = rand_level(rand_mod());
      stim.param[layer] = param;
    end
    return stim;
  endfunction

  function automatic stim_t idle_stim();
    /* verilator no_inline_task */
    stim_t stim;
    stim       = rand_stim(0);
    stim.valid = 1'b0;
    return stim;
  endfunction

  // What the instance of one layer sees: no symbols at or below its layer
  function automatic dh_surv_t layer_survivor(input stim_t stim, input int layer);
    dh_surv_t surv;
    surv = stim.surv;
    for (int j = 0; j <= layer; j++) surv.sym[j] = '0;
    return surv;
  endfunction

  // Model expectations and the checks of every output
  class scoreboard;
    string test_name;
    int unsigned checks;
    int unsigned errors;
    int unsigned outputs_seen;
    int unsigned saturations_seen;
    int unsigned grown_seen;
    int unsigned dropped_seen;
    expect_t expect_q[N_ANT][$];

    function new(input string name);
      test_name = name;
      checks = 0;
      errors = 0;
      outputs_seen = 0;
      saturations_seen = 0;
      grown_seen = 0;
      dropped_seen = 0;
    endfunction

    // Ask the model for the children of one survivor at every layer
    function void expect_survivor(input stim_t stim);
      for (int layer = 0; layer < N_ANT; layer++) begin
        bit [CHILDREN_W-1:0] children;
        expect_t exp;
        dh_surv_t surv;
        surv = layer_survivor(stim, layer);
        surv.metric = stim.surv.metric - stim.base;
        dh_dpi_child_gen(stim.param[layer], layer, int'(stim.rank), surv, children);
        exp.children   = dh_children_t'(children);
        exp.surv_valid = surv.valid;
        exp.metric     = surv.metric;
        exp.modulation = stim.param[layer].modulation;
        expect_q[layer].push_back(exp);
      end
    endfunction

    function void flush();
      for (int layer = 0; layer < N_ANT; layer++) expect_q[layer].delete();
    endfunction

    // Checks that need no model
    function void check_shape(input int layer, input dh_children_t got, input expect_t exp);
      int width_i;
      int width_q;
      int levels;
      int missing;
      int corner_re;
      int corner_im;
      bit corner_set;
      levels = levels_of(exp.modulation);
      corner_set = 0;

      checks++;
      if (got.rank != exp.children.rank) begin
        report(layer, $sformatf("rank %0d, expected %0d", got.rank, exp.children.rank));
      end

      for (int slot = 0; slot < N_CHILD; slot++) begin
        if (!got.valid[slot]) begin
          checks++;
          if (got.metric[slot] != '0 || got.sym[slot] != '0) begin
            report(layer, $sformatf("invalid slot %0d not zero", slot));
          end
        end
      end

      if (!exp.surv_valid) begin
        checks++;
        if (got.valid != '0) report(layer, "children of an invalid survivor");
        return;
      end

      // Rectangle of 2 to 4 levels per axis, within the cap, less at most one corner when it holds
      // more than 4 points
      width_i = 0;
      width_q = 0;
      for (int slot = 0; slot < N_CHILD; slot++) begin
        if (got.valid[slot] && slot % SideLevels + 1 > width_i) width_i = slot % SideLevels + 1;
        if (got.valid[slot] && slot / SideLevels + 1 > width_q) width_q = slot / SideLevels + 1;
      end
      checks++;
      if (width_i < 2 || width_q < 2 || width_i * width_q > MaxCap) begin
        report(layer, $sformatf(
               "box %0dx%0d outside 2..4 per axis or over the cap %0d", width_i, width_q, MaxCap));
      end
      if (width_i > levels || width_q > levels) begin
        report(layer, $sformatf("box %0dx%0d wider than %0d levels", width_i, width_q, levels));
      end
      if (levels == 2 && width_i * width_q != 4) begin
        report(layer, "QPSK box grown");
      end
      missing = 0;
      for (int slot = 0; slot < N_CHILD; slot++) begin
        int io;
        int qo;
        io = slot % SideLevels;
        qo = slot / SideLevels;
        checks++;
        if (got.valid[slot] && !(io < width_i && qo < width_q)) begin
          report(layer, $sformatf("valid mask %h not a rectangle", got.valid));
        end
        if (!got.valid[slot] && io < width_i && qo < width_q) begin
          missing++;
          if (!((io == 0 || io == width_i - 1) && (qo == 0 || qo == width_q - 1))) begin
            report(layer, $sformatf("valid mask %h misses slot %0d, not a corner", got.valid, slot
                   ));
          end
        end
      end
      checks++;
      if (missing > 1 || (missing == 1 && width_i * width_q <= 4)) begin
        report(
            layer, $sformatf(
            "valid mask %h misses %0d points of a %0dx%0d box", got.valid, missing, width_i, width_q
            ));
      end

      // Consecutive points inside the constellation, every one distinct
      for (int slot = 0; slot < N_CHILD; slot++) begin
        if (got.valid[slot]) begin
          int re;
          int im;
          re = int'(got.sym[slot].re);
          im = int'(got.sym[slot].im);
          checks++;
          if (re % 2 == 0 || im % 2 == 0 || re > levels - 1 || re < -(levels - 1) ||
              im > levels - 1 || im < -(levels - 1)) begin
            report(layer, $sformatf(
                   "slot %0d symbol (%0d, %0d) outside the constellation", slot, re, im));
          end
          if (!corner_set) begin
            corner_re  = re - 2 * (slot % SideLevels);
            corner_im  = im - 2 * (slot / SideLevels);
            corner_set = 1;
          end
          if (re != corner_re + 2 * (slot % SideLevels)) begin
            report(layer, $sformatf("slot %0d I level not consecutive", slot));
          end
          if (im != corner_im + 2 * (slot / SideLevels)) begin
            report(layer, $sformatf("slot %0d Q level not consecutive", slot));
          end
          for (int other = 0; other < slot; other++) begin
            if (got.valid[other] && got.sym[other] == got.sym[slot]) begin
              report(layer, $sformatf("slots %0d and %0d repeat a point", other, slot));
            end
          end
          if (got.metric[slot] < exp.metric) begin
            report(layer, $sformatf("slot %0d metric below the parent's", slot));
          end
          if (got.metric[slot] == MET_MAX) saturations_seen++;
        end
      end
      if (width_i * width_q > 4 && levels > 2) grown_seen++;
      if (missing == 1) dropped_seen++;
    endfunction

    function void report(input int layer, input string message);
      errors++;
      if (errors <= MaxReports) begin
        $display("ERROR: %s layer %0d at %0t: %s", test_name, layer, $time, message);
      end
    endfunction

    // Bit-exact comparison with the model
    function void check_output(input int layer, input dh_children_t got);
      expect_t exp;
      if (expect_q[layer].size() == 0) begin
        report(layer, "output with nothing expected");
        return;
      end
      exp = expect_q[layer].pop_front();
      outputs_seen++;
      checks++;
      if (got != exp.children) begin
        report(layer, "children differ from the model");
        if (errors <= MaxReports) begin
          $display("  rank %0d/%0d valid %h/%h", got.rank, exp.children.rank, got.valid,
                   exp.children.valid);
          for (int slot = 0; slot < N_CHILD; slot++) begin
            $display("  slot %2d: got %b %7d (%3d,%3d)  model %b %7d (%3d,%3d)", slot,
                     got.valid[slot], got.metric[slot], got.sym[slot].re, got.sym[slot].im,
                     exp.children.valid[slot], exp.children.metric[slot],
                     exp.children.sym[slot].re, exp.children.sym[slot].im);
          end
        end
      end
      check_shape(layer, got, exp);
    endfunction

  endclass

  // Stimulus plan, played one entry per cycle
  class planner;
    stim_t plan_q[$];

    // Stimulus plan, played one entry per cycle

    function void plan(input stim_t stim);
      plan_q.push_back(stim);
    endfunction

    function void plan_reset();
      stim_t stim;
      stim       = idle_stim();
      stim.reset = 1'b1;
      plan_q.push_back(stim);
    endfunction

    // Directed tests
    function void test_modulations();
      for (int m = 0; m < 4; m++) begin
        for (int n = 0; n < 300; n++) begin
          stim_t stim;
          stim = rand_stim(0);
          for (int layer = 0; layer < N_ANT; layer++) stim.param[layer].modulation = dh_mod_e'(m);
          plan(stim);
        end
      end
    endfunction

    // Every point, every decision boundary and the clamp limits, for three gain classes and edges
    function void test_points();
      int gains[3] = '{1000, 4000, 9000};
      int edges[3] = '{DefaultEdge, 0, 65535};
      for (int m = 0; m < 4; m++) begin
        int levels;
        levels = levels_of(dh_mod_e'(m));
        for (int vi = -(levels + 1); vi <= levels + 1; vi++) begin
          for (int vq = -(levels + 1); vq <= levels + 1; vq++) begin
            for (int g = 0; g < 3; g++) begin
              for (int t = 0; t < 3; t++) begin
                plan(flat_stim(
                     flat_param(
                         dh_mod_e'(m),
                         256 * vi,
                         256 * vq,
                         gains[g],
                         DefaultT1,
                         DefaultT2,
                         edges[t],
                         rand_weight()
                     ),
                     MET_W'(0)
                     ));
              end
            end
          end
          // Just inside and outside the clamp limit
          for (int d = -1; d <= 1; d++) begin
            plan(flat_stim(
                 flat_param(
                     dh_mod_e'(m),
                     256 * (levels + 1) + d,
                     256 * vi - d,
                     1000,
                     DefaultT1,
                     DefaultT2,
                     DefaultEdge,
                     50000
                 ),
                 MET_W'(0)
                 ));
            plan(flat_stim(
                 flat_param(
                     dh_mod_e'(m),
                     -256 * (levels + 1) + d,
                     256 * vi + d,
                     9000,
                     DefaultT1,
                     DefaultT2,
                     DefaultEdge,
                     50000
                 ),
                 MET_W'(0)
                 ));
          end
        end
      end
    endfunction

    // e = (4.4, +/-1.9) grid units and its mirror images
    function void test_fallback();
      int gains[3] = '{1000, 4000, 9000};
      for (int m = 0; m < 4; m++) begin
        for (int sign_i = -1; sign_i <= 1; sign_i += 2) begin
          for (int sign_q = -1; sign_q <= 1; sign_q += 2) begin
            for (int g = 0; g < 3; g++) begin
              for (int swap = 0; swap < 2; swap++) begin
                int e_re;
                int e_im;
                e_re = sign_i * 1126;
                e_im = sign_q * 486;
                if (swap == 1) begin
                  e_re = sign_q * 486;
                  e_im = sign_i * 1126;
                end
                plan(flat_stim(
                     flat_param(
                         dh_mod_e'(m),
                         e_re,
                         e_im,
                         gains[g],
                         DefaultT1,
                         DefaultT2,
                         DefaultEdge,
                         rand_weight()
                     ),
                     MET_W'($urandom_range(
                         1000))
                     ));
              end
            end
          end
        end
      end
    endfunction

    function void test_far();
      int values[6] = '{(1 << (E_W - 1)) - 1, -(1 << (E_W - 1)), 40000, -40000, 4097, -4353};
      for (int m = 0; m < 4; m++) begin
        for (int a = 0; a < 6; a++) begin
          for (int b = 0; b < 6; b++) begin
            plan(flat_stim(
                 flat_param(
                     dh_mod_e'(m),
                     values[a],
                     values[b],
                     rand_gain(),
                     DefaultT1,
                     DefaultT2,
                     DefaultEdge,
                     rand_weight()
                 ),
                 MET_W'(0)
                 ));
          end
        end
      end
      // Interference large enough to saturate the estimate
      for (int n = 0; n < 2000; n++) plan(rand_stim(1));
    endfunction

    // Gains on either side of each threshold, also with T1 above T2
    function void test_gain();
      int pairs[3][2] = '{'{DefaultT1, DefaultT2}, '{5000, 3000}, '{4000, 4000}};
      for (int p = 0; p < 3; p++) begin
        int t1;
        int t2;
        t1 = pairs[p][0];
        t2 = pairs[p][1];
        for (int n = 0; n < 400; n++) begin
          int gain;
          dh_mod_e modulation;
          case ($urandom_range(
              6
          ))
            0: gain = t1 - 1;
            1: gain = t1;
            2: gain = t1 + 1;
            3: gain = t2 - 1;
            4: gain = t2;
            5: gain = t2 + 1;
            default: gain = rand_int(0, 10000);
          endcase
          modulation = rand_mod();
          plan(flat_stim(
               flat_param(
                   modulation,
                   rand_target(
                       modulation
                   ),
                   rand_target(
                       modulation
                   ),
                   gain,
                   t1,
                   t2,
                   DefaultEdge,
                   rand_weight()
               ),
               MET_W'(0)
               ));
        end
      end
    endfunction

    function void test_qpsk_weak();
      for (int n = 0; n < 1000; n++) begin
        plan(flat_stim(
             flat_param(
                 DH_MOD_QPSK,
                 rand_target(
                     DH_MOD_QPSK
                 ),
                 rand_target(
                     DH_MOD_QPSK
                 ),
                 rand_int(
                     0, DefaultT1 - 1
                 ),
                 DefaultT1,
                 DefaultT2,
                 ($urandom_range(
                     1
                 ) == 0) ? DefaultEdge : rand_int(
                     0, 65535
                 ),
                 rand_weight()
             ),
             MET_W'(0)
             ));
      end
    endfunction

    // Edge thresholds on both sides of one cluster's exact ratio, on a fine grid of estimates
    function void test_edge_ratio();
      for (int n = 0; n < 3000; n++) begin
        dh_mod_e modulation;
        int e_re;
        int e_im;
        int tb;
        longint ratio;
        modulation = rand_mod();
        e_re = rand_target(modulation);
        e_im = rand_target(modulation);
        ratio = edge_ratio(modulation, e_re, e_im, $urandom_range(1), $urandom_range(1));
        tb = int'(ratio) + rand_int(-1, 1);
        if (tb < 0) tb = 0;
        if (tb > 65535) tb = 65535;
        plan(flat_stim(
             flat_param(
                 modulation, e_re, e_im, rand_gain(), DefaultT1, DefaultT2, tb, rand_weight()
             ),
             MET_W'(0)
             ));
      end
    endfunction

    // floor(mn_I mn_Q 2^16 / (mx_I mx_Q)) of one cluster, only to steer the stimulus
    function automatic longint edge_ratio(input dh_mod_e modulation, input int e_re, input int e_im,
                                          input int window_i, input int window_q);
      longint mn[2];
      longint mx[2];
      int values[2];
      int windows[2];
      int levels;
      levels  = levels_of(modulation);
      values  = '{e_re, e_im};
      windows = '{window_i, window_q};
      for (int axis = 0; axis < 2; axis++) begin
        int es;
        int k0;
        int start;
        int d1;
        int d2;
        es = values[axis];
        if (es > (levels + 1) * 256) es = (levels + 1) * 256;
        if (es < -(levels + 1) * 256) es = -(levels + 1) * 256;
        k0 = (es + 256 * levels) >>> 9;
        if (k0 < 0) k0 = 0;
        if (k0 > levels - 1) k0 = levels - 1;
        start = (windows[axis] == 0) ? k0 - 1 : k0;
        if (start < 0) start = 0;
        if (start > levels - 2) start = levels - 2;
        d1 = es - (2 * start - levels) * 256;
        d2 = (2 * start + 4 - levels) * 256 - es;
        mn[axis] = longint'((d1 < d2) ? d1 : d2);
        if (mn[axis] < 0) mn[axis] = 0;
        mx[axis] = longint'((d1 > d2) ? d1 : d2);
      end
      return (mn[0] * mn[1] * 65536) / (mx[0] * mx[1]);
    endfunction

    // Largest weights and parent metrics, and invalid survivors
    function void test_saturation();
      for (int n = 0; n < 1500; n++) begin
        stim_t   stim;
        dh_mod_e modulation;
        modulation = rand_mod();
        stim = flat_stim(
            flat_param(
                modulation,
                rand_target(
                    modulation
                ),
                rand_target(
                    modulation
                ),
                rand_gain(),
                DefaultT1,
                DefaultT2,
                DefaultEdge,
                ($urandom_range(
                    1) == 0) ? (1 << WT_W) - 1 : rand_weight()
            ),
            ($urandom_range(
                1
            ) == 0) ? MET_MAX : MET_W'(MET_MAX - $urandom_range(
                4095))
        );
        stim.surv.valid = ($urandom_range(3) != 0);
        plan(stim);
      end
    endfunction

    // Back to back with fresh parameters every cycle
    function void test_random(input int count);
      for (int n = 0; n < count; n++) plan(rand_stim(($urandom_range(9) == 0) ? 1 : 0));
    endfunction

    // Vectors of a few survivors under one set of parameters, with idle gaps
    function void test_vectors(input int count);
      for (int v = 0; v < count; v++) begin
        stim_t base;
        int survivors;
        base = rand_stim(0);
        survivors = rand_int(1, K_MAX);
        for (int s = 0; s < survivors; s++) begin
          stim_t stim;
          stim = rand_stim(0);
          stim.param = base.param;
          stim.rank = RANK_W'(s);
          plan(stim);
          if ($urandom_range(3) == 0) plan(idle_stim());
        end
        repeat (rand_int(0, 3)) plan(idle_stim());
      end
    endfunction

    // Reset in mid-traffic drops what is in flight, and the first survivor after it is served
    function void test_reset();
      for (int round = 0; round < 20; round++) begin
        repeat (rand_int(1, 3 * Latency)) plan(rand_stim(0));
        plan_reset();
        plan(rand_stim(0));
        repeat (rand_int(0, 2 * Latency)) plan(rand_stim(0));
      end
    endfunction

  endclass

endpackage
