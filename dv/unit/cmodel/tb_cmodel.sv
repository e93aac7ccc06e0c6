// Every DPI function of the reference model once on a case worked by hand, and the packing round trip
module tb_cmodel;

  import dh_pkg::*;
  import dh_dpi_pkg::*;

  localparam int unsigned TOP = N_ANT - 1;
  localparam int unsigned ROUND_TRIPS = 50;

  int checks;
  int failures;
  int seed;

  // Preprocessing probe of dv/cmodel/dh_probe.c
  import "DPI-C" function void dh_dpi_probe(
    input string seed,
    input int pairs,
    input int verbose,
    output int tones,
    output int above,
    output int floored,
    output real worst
  );

  // The model's own tests (dv/cmodel/test_dh_model.c), 0 when every check passed
  import "DPI-C" function int dh_dpi_self_test();

  // Worst case of the search in dv/cmodel/dh_worst_case.c
  import "DPI-C" function void dh_dpi_worst_case(
    input int vectors_per_case,
    input int with_ml,
    input int verbose,
    output int counts[11]
  );

  // Check helpers
  function automatic void check(input string name, input longint got, input longint expected);
    checks++;
    if (got != expected) begin
      failures++;
      $display("FAIL %s: got %0d, expected %0d", name, got, expected);
    end
  endfunction

  function automatic void check_bits(input string name, input bit [4095:0] got,
                                     input bit [4095:0] expected);
    checks++;
    if (got != expected) begin
      failures++;
      $display("FAIL %s: got %h, expected %h", name, got, expected);
    end
  endfunction

  function automatic dh_cfg_t default_cfg();
    dh_cfg_t cfg;
    cfg.modulation = '0;
    cfg.k = 5'd4;
    cfg.t1 = 16'd3277;
    cfg.t2 = 16'd4915;
    cfg.tb = 16'd1872;
    cfg.clip = 5'd9;
    return cfg;
  endfunction

  function automatic bit [N_ANT*N_ANT*32-1:0] identity_channel();
    dh_iq_t [N_ANT-1:0][N_ANT-1:0] h;
    h = '0;
    for (int c = 0; c < N_ANT; c++) begin
      h[c][c].re = 16'sd4096;
    end
    return h;
  endfunction

  // Coupled block on streams 0 and 1, 1.0 on the diagonal elsewhere
  function automatic bit [N_ANT*N_ANT*32-1:0] coupled_channel();
    dh_iq_t [N_ANT-1:0][N_ANT-1:0] h;
    h = identity_channel();
    h[0][0] = '{im: 16'sd1024, re: 16'sd2048};
    h[0][1] = '{im: 16'sd512, re: -16'sd1024};
    h[1][0] = '{im: -16'sd2048, re: 16'sd1024};
    h[1][1] = '{im: 16'sd3072, re: 16'sd3072};
    return h;
  endfunction

  // Widths seen by the C side
  task automatic test_widths();
    check("width record", dh_dpi_width(0), REC_W);
    check("width cfg", dh_dpi_width(1), CFG_W);
    check("width layer param", dh_dpi_width(2), LAYER_PARAM_W);
    check("width so param", dh_dpi_width(3), SO_PARAM_W);
    check("width survivor", dh_dpi_width(4), SURV_W);
    check("width list", dh_dpi_width(5), LIST_W);
    check("width children", dh_dpi_width(6), CHILDREN_W);
    check("width data", dh_dpi_width(7), LLR_DATA_W);
    check("width keep", dh_dpi_width(8), LLR_KEEP_W);
  endtask

  // Preprocessing of the coupled channel with noise 0.1
  task automatic test_preproc();
    bit [REC_W-1:0] rec_bits;
    dh_chan_rec_t rec;
    dh_dpi_preproc(coupled_channel(), 1638, rec_bits);
    rec = rec_bits;
    check("perm 0", rec.perm[0], 0);
    check("perm root", rec.perm[TOP], 1);
    check("gain 0", rec.gain[0], 1422);
    check("gain root", rec.gain[TOP], 5233);
    check("r_diag 0", rec.r_diag[0], 11476);
    check("r_diag root", rec.r_diag[TOP], 14664);
    check("inv_r 0", rec.inv_r[0], 23391);
    check("inv_r root", rec.inv_r[TOP], 18305);
    check("r_off re", rec.r_off[tri_index(0, TOP)].re, -2193);
    check("r_off im", rec.r_off[tri_index(0, TOP)].im, -13888);
    check("qh[0][0] re", rec.qh[0][0].re, 11696);
    check("qh[0][0] im", rec.qh[0][0].im, -5848);
    check("qh[0][1] re", rec.qh[0][1].re, -5848);
    check("qh[0][1] im", rec.qh[0][1].im, -2924);
    check("qh[root][0] re", rec.qh[TOP][0].re, 787);
    check("qh[root][1] im", rec.qh[TOP][1].im, -8628);
    check("nvar", rec.nvar, 1638);
    check("inv_nvar", rec.inv_nvar, 2560);
    check("bexp", rec.bexp, 2);
    for (int i = 1; i < TOP; i++) begin
      check("middle perm", rec.perm[i], i + 1);
      check("middle r_diag", rec.r_diag[i], 17184);
      check("middle qh", rec.qh[i][i+1].re, 15621);
    end
  endtask

  // Rotation from a record built here, then from the coupled record
  task automatic test_rotate();
    dh_chan_rec_t rec;
    dh_iq_t [N_ANT-1:0] y;
    dh_cfg_t cfg;
    dh_layer_param_t [N_ANT-1:0] param;
    dh_so_param_t so;
    bit [REC_W-1:0] rec_bits;

    rec = '0;
    for (int i = 0; i < N_ANT; i++) begin
      rec.perm[i] = ANT_W'(i);
      rec.qh[i][i].re = 16'sd16384;
      rec.r_diag[i] = 18'd4096;
      rec.inv_r[i] = 22'd65536;
      rec.gain[i] = 16'd4096;
      y[i] = '{im: -16'sd4096, re: 16'sd4096};
    end
    rec.inv_nvar = INVN_MAX;
    cfg = default_cfg();
    dh_dpi_rotate(rec, y, cfg, 0, param, so);
    for (int i = 0; i < N_ANT; i++) begin
      check("ztg re", param[i].ztg.re, 362);
      check("ztg im", param[i].ztg.im, -362);
      check("weight", param[i].weight, 32768);
      check("gain", param[i].gain, 4096);
      check("k", param[i].k, 4);
      check("t1", param[i].t1, 3277);
      check("t2", param[i].t2, 4915);
      check("tb", param[i].tb, 1872);
      check("modulation", param[i].modulation, DH_MOD_QPSK);
      check_bits("rhog", 4096'(param[i].rhog), '0);
      check("so perm", so.perm[i], i);
      check("so corr", so.corr[i], 0);
    end
    check("so err", so.err, 0);
    check("so clip", so.clip, 9);
    check("so inv_nvar", so.inv_nvar, INVN_MAX);

    // the same channel stored with bexp 2 gives the same parameters
    for (int i = 0; i < N_ANT; i++) begin
      rec.r_diag[i] = 18'd16384;
      rec.inv_r[i]  = 22'd16384;
    end
    rec.bexp = BEXP_W'(2);
    dh_dpi_rotate(rec, y, cfg, 0, param, so);
    for (int i = 0; i < N_ANT; i++) begin
      check("bexp ztg re", param[i].ztg.re, 362);
      check("bexp ztg im", param[i].ztg.im, -362);
      check("bexp weight", param[i].weight, 32768);
    end

    // coupled channel, layer 0 16-QAM and root 64-QAM
    dh_dpi_preproc(coupled_channel(), 1638, rec_bits);
    y = '0;
    y[0] = '{im: -16'sd2000, re: 16'sd1000};
    y[1] = '{im: 16'sd500, re: -16'sd3000};
    cfg.modulation[0] = DH_MOD_16QAM;
    cfg.modulation[1] = DH_MOD_64QAM;
    dh_dpi_rotate(rec_bits, y, cfg, 0, param, so);
    check("coupled ztg 0 re", param[0].ztg.re, 327);
    check("coupled ztg 0 im", param[0].ztg.im, -403);
    check("coupled ztg root re", param[TOP].ztg.re, -849);
    check("coupled ztg root im", param[TOP].ztg.im, 734);
    check("coupled rhog re", param[0].rhog[TOP-1].re, -382);
    check("coupled rhog im", param[0].rhog[TOP-1].im, -2419);
    check("coupled weight 0", param[0].weight, 3215);
    check("coupled weight root", param[TOP].weight, 1250);
    check("coupled corr 0", so.corr[0], 2621);
    check("coupled corr root", so.corr[TOP], 624);
    check("coupled so modulation", so.modulation[1], DH_MOD_64QAM);

    // an error code reads an all-zero record
    dh_dpi_rotate(rec_bits, y, cfg, 2, param, so);
    check("error ztg", param[TOP].ztg, 0);
    check("error so err", so.err, DH_ERR_TONE);
    check("error inv_nvar", so.inv_nvar, 0);
  endtask

  // QPSK root at e = (1.414, -1.414), weight 0.5
  function automatic dh_layer_param_t root_param();
    dh_layer_param_t param;
    param = '0;
    param.k = 5'd4;
    param.t1 = 16'd3277;
    param.t2 = 16'd4915;
    param.tb = 16'd1872;
    param.modulation = DH_MOD_QPSK;
    param.gain = 16'd4096;
    param.weight = 24'd32768;
    param.ztg.re = 24'sd362;
    param.ztg.im = -24'sd362;
    return param;
  endfunction

  task automatic test_child_gen();
    dh_surv_t surv;
    dh_children_t children;
    surv = '0;
    surv.valid = 1'b1;
    dh_dpi_child_gen(root_param(), TOP, 3, surv, children);
    check("children rank", children.rank, 3);
    check("children valid", children.valid, 16'h0033);
    check("children metric 0", children.metric[0], 49152);
    check("children metric 1", children.metric[1], 2816);
    check("children metric 4", children.metric[4], 95488);
    check("children metric 5", children.metric[5], 49152);
    check("children metric 2", children.metric[2], 0);
    check("children sym 0 re", children.sym[0].re, -1);
    check("children sym 0 im", children.sym[0].im, -1);
    check("children sym 1 re", children.sym[1].re, 1);
    check("children sym 4 im", children.sym[4].im, 1);
    check("children sym 15", children.sym[15], 0);
  endtask

  task automatic test_layer();
    dh_list_t list_in;
    dh_list_t list_out;
    list_in = '0;
    list_in[0].valid = 1'b1;
    dh_dpi_layer(root_param(), TOP, list_in, list_out);
    check("list 0 metric", list_out[0].metric, 2816);
    check("list 0 sym re", list_out[0].sym[TOP].re, 1);
    check("list 0 sym im", list_out[0].sym[TOP].im, -1);
    check("list 1 metric", list_out[1].metric, 49152);
    check("list 1 sym re", list_out[1].sym[TOP].re, -1);
    check("list 2 metric", list_out[2].metric, 49152);
    check("list 2 sym re", list_out[2].sym[TOP].re, 1);
    check("list 2 sym im", list_out[2].sym[TOP].im, 1);
    check("list 3 metric", list_out[3].metric, 95488);
    for (int p = 0; p < 4; p++) begin
      check("list valid", list_out[p].valid, 1);
      for (int i = 0; i < TOP; i++) begin
        check("list lower symbols zero", list_out[p].sym[i], 0);
      end
    end
    for (int p = 4; p < K_MAX; p++) begin
      check_bits("list invalid entry zero", 4096'(list_out[p]), '0);
    end
  endtask

  // Worked example of the soft output: 16-QAM stream N_ANT-1 in layer 0
  task automatic test_soft_out();
    dh_so_param_t so;
    dh_list_t list;
    bit [LLR_DATA_W-1:0] data;
    bit [LLR_KEEP_W-1:0] keep;
    bit [LLR_DATA_W-1:0] data_expected;
    bit [LLR_KEEP_W-1:0] keep_expected;

    so = '0;
    so.clip = 5'd20;
    so.inv_nvar = 23'd10240;
    so.modulation[TOP] = DH_MOD_16QAM;
    for (int i = 0; i < N_ANT; i++) begin
      so.perm[i] = ANT_W'(TOP - i);
    end
    list = '0;
    for (int p = 0; p < 2; p++) begin
      list[p].valid = 1'b1;
      for (int i = 0; i < N_ANT; i++) begin
        list[p].sym[i] = '{im: 5'sd1, re: 5'sd1};
      end
    end
    list[0].metric = 20'd1000;
    list[1].metric = 20'd1819;
    list[1].sym[0].re = -5'sd1;
    dh_dpi_soft_out(so, list, data, keep);

    data_expected = '0;
    keep_expected = '0;
    for (int s = 0; s < TOP; s++) begin
      data_expected[64*s+:16] = {8'hEC, 8'hEC};
      keep_expected[8*s+:8]   = 8'h03;
    end
    data_expected[64*TOP+:32] = {8'hEC, 8'hEC, 8'hEC, 8'hFC};
    keep_expected[8*TOP+:8]   = 8'h0F;
    check_bits("worked example data", 4096'(data), 4096'(data_expected));
    check_bits("worked example keep", 4096'(keep), 4096'(keep_expected));
  endtask

  // y = 0 through an identity channel, QPSK, K = 4
  task automatic test_detect();
    bit [REC_W-1:0] rec_bits;
    bit [LLR_DATA_W-1:0] data;
    bit [LLR_KEEP_W-1:0] keep;
    dh_dpi_preproc(identity_channel(), 1638, rec_bits);
    dh_dpi_detect(rec_bits, '0, default_cfg(), 0, data, keep);
    for (int s = 0; s < N_ANT; s++) begin
      check("detect lane 0", data[64*s+:8], (s == 0) ? 1 : 9);
      check("detect lane 1", data[64*s+8+:8], (s == 0) ? 1 : 9);
      check("detect upper lanes", data[64*s+16+:48], 0);
      check("detect keep", keep[8*s+:8], 8'h03);
    end
    dh_dpi_detect(rec_bits, '0, default_cfg(), 3, data, keep);
    check_bits("detect error data", 4096'(data), '0);
    check("detect error keep", keep[7:0], 8'h03);
  endtask

  // Transaction level: reset, a vector with no set, one set, a vector, channel errors
  task automatic test_transactions();
    bit [N_ANT*N_ANT*32-1:0] h;
    dh_iq_t [N_ANT-1:0][N_ANT-1:0] columns;
    bit [LLR_DATA_W-1:0] data;
    bit [LLR_KEEP_W-1:0] keep;
    dh_llr_user_t user;
    int tuser;
    int tlast;
    int found;

    h = identity_channel();
    columns = h;
    dh_dpi_reset();
    found = dh_dpi_expect(data, keep, tuser, tlast);
    check("empty after reset", found, 0);

    dh_dpi_vector('0, {16'hBEEF, 12'd5}, 1, default_cfg());
    found = dh_dpi_expect(data, keep, tuser, tlast);
    user  = dh_llr_user_t'(tuser[30:0]);
    check("no set found", found, 1);
    check("no set err", user.err, DH_ERR_NO_SET);
    check("no set bank", user.bank, 1);
    check("no set tag", user.tag, 16'hBEEF);
    check("no set tone", user.tone, 5);
    check("no set tlast", tlast, 1);
    check_bits("no set data", 4096'(data), '0);
    check("no set keep", keep[7:0], 8'h03);
    check("no set event", dh_dpi_status_events(), 32'h01);

    for (int c = 0; c < N_ANT; c++) begin
      dh_dpi_chan_beat(columns[c], {16'd1638, 3'(c), 12'd5}, (c == TOP) ? 1 : 0);
    end
    check("bank state pending", dh_dpi_bank_state(), 32'h9);
    dh_dpi_commit();
    check("commit event", dh_dpi_status_events(), 32'h80);
    check("bank state active", dh_dpi_bank_state(), 32'h2);

    dh_dpi_vector('0, {16'h0042, 12'd5}, 0, default_cfg());
    found = dh_dpi_expect(data, keep, tuser, tlast);
    user  = dh_llr_user_t'(tuser[30:0]);
    check("vector found", found, 1);
    check("vector err", user.err, DH_ERR_NONE);
    check("vector bank", user.bank, 0);
    check("vector tag", user.tag, 16'h0042);
    check("vector tlast", tlast, 0);
    check("vector lane 0", data[7:0], 1);
    check("vector stream 1 lane 1", data[64+8+:8], 9);

    dh_dpi_chan_beat(columns[1], {16'd0, 3'd1, 12'd6}, 0);
    check("align event", dh_dpi_status_events(), 32'h08);
    dh_dpi_chan_beat(columns[0], {16'd0, 3'd0, 12'd6}, 1);
    check("tlast event", dh_dpi_status_events(), 32'h40);
    check("tones dropped", dh_dpi_tones_dropped(), 1);
    found = dh_dpi_expect(data, keep, tuser, tlast);
    check("nothing pending", found, 0);
    check("vectors in", dh_dpi_counter(0), 2);
    check("vectors with error", dh_dpi_counter(1), 1);
    check("sets", dh_dpi_counter(2), 1);
    check("protocol order", dh_dpi_counter(5), 0);
  endtask

  // Random fields through unpack and pack
  task automatic test_round_trip();
    bit [4095:0] in_bits;
    bit [4095:0] out_bits;
    bit [4095:0] mask;
    dh_list_t list;
    int widths[4];
    widths[0] = REC_W;
    widths[1] = LAYER_PARAM_W;
    widths[2] = SO_PARAM_W;
    widths[3] = LIST_W;
    for (int which = 0; which < 4; which++) begin
      mask = '0;
      for (int b = 0; b < widths[which]; b++) begin
        mask[b] = 1'b1;
      end
      for (int n = 0; n < ROUND_TRIPS; n++) begin
        for (int w = 0; w < 128; w++) begin
          in_bits[32*w+:32] = $urandom();
        end
        in_bits &= mask;
        // invalid list entries are packed as zero, so every entry is made valid
        if (which == 3) begin
          list = in_bits[LIST_W-1:0];
          for (int p = 0; p < K_MAX; p++) begin
            list[p].valid = 1'b1;
          end
          in_bits = '0;
          in_bits[LIST_W-1:0] = list;
        end
        dh_dpi_roundtrip(which, in_bits, out_bits);
        check_bits($sformatf("round trip %0d", which), out_bits, in_bits);
      end
    end
  endtask

  // R^H R of the model against H^H H over nearly equal column pairs with zero noise, every tone within
  // 2^-10 of its largest element
  task automatic test_probe(input int pairs);
    string probe_seed;
    int tones;
    int above;
    int floored;
    real worst;
    if (!$value$plusargs("probe_seed=%s", probe_seed)) begin
      probe_seed = "near_equal_columns";
    end
    dh_dpi_probe(probe_seed, pairs, int'($test$plusargs("verbose")), tones, above, floored, worst);
    $display(
        "probe %0dx%0d seed %s: %0d tones, %0d with a zero row of Q, %0d above 2^-10, worst %e",
        N_ANT, N_ANT, probe_seed, tones, floored, above, worst);
    check("probe tones", tones, pairs);
    check("probe tones above 2^-10", above, 0);
  endtask

  // Full-scale y over the strongest diagonal channel and a channel with every element at its largest
  // magnitude, with zero and the largest noise variance, every modulation: every list against the K smallest unbounded keys, the root's and the last
  // layer's children against the per-axis distance order of the unclamped estimate, LLR signs against ML
  task automatic test_worst_case(input int vectors_per_case);
    int counts  [11];
    int with_ml;
    if (!$value$plusargs("worst_ml=%d", with_ml)) begin
      with_ml = 1;
    end
    dh_dpi_worst_case(vectors_per_case, with_ml, int'($test$plusargs("verbose")), counts);
    $display(
        "worst case %0dx%0d: %0d vectors, %0d lists, %0d child pairs in order of %0d, %0d 2-D inversions",
        N_ANT, N_ANT, counts[0], counts[1], counts[2] - counts[3], counts[2], counts[4]);
    $display(
        "worst case: %0d lists differ from the unbounded keys, %0d kept entries at MET_MAX, largest kept %0d",
        counts[5], counts[6], counts[7]);
    $display("worst case: %0d LLR signs against ML, %0d differ, %0d left out within the margin",
             counts[8], counts[10], counts[9]);
    check("worst case vectors", counts[0], 20 * vectors_per_case);
    check("worst case child order", counts[3], 0);
    check("worst case lists", counts[5], 0);
    check("worst case kept at MET_MAX", counts[6], 0);
    check("worst case LLR signs", counts[10], 0);
    checks++;
    if (counts[2] == 0 || (with_ml != 0 && counts[8] < 20 * vectors_per_case)) begin
      failures++;
      $display("FAIL worst case: too few comparisons (%0d child pairs, %0d LLR signs)", counts[2],
               counts[8]);
    end
  endtask

  initial begin
    int pairs;
    int vectors_per_case;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if ($value$plusargs("probe=%d", pairs)) begin
      test_probe(pairs);
    end else if ($value$plusargs("worst_case=%d", vectors_per_case)) begin
      test_worst_case(vectors_per_case);
    end else if ($test$plusargs("self_test")) begin
      check("model self-test", dh_dpi_self_test(), 0);
    end else begin
      test_widths();
      test_preproc();
      test_rotate();
      test_child_gen();
      test_layer();
      test_soft_out();
      test_detect();
      test_transactions();
      test_round_trip();
    end
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED (%0d of %0d checks failed)", failures, checks);
    end
    $finish;
  end

endmodule
