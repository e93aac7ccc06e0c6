// Max-log LLRs of a vector from its final survivor list
`include "dh_assert.svh"

// We keep each vector's soft-output parameters by slot in a small RAM until its final list arrives. The
// corrected metric of every path takes three stages, and one comparator per pair of paths then gives, as
// one-hot selects, the best path and one stage later for every bit the nearest path with the other bit
// value. Magnitudes are
// formed per path (distance to the best path times inv_nvar), so there is one multiplier per path rather
// than one per lane, and each lane picks the magnitude of its counter path. Lanes are put back in stream
// order at the end.
module dh_soft_out
  import dh_pkg::*;
(
    input  logic                          clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          param_valid_i,
    input  logic         [    SLOT_W-1:0] param_slot_i,
    input  dh_so_param_t                  param_i,
    input  logic                          list_valid_i,
    input  logic         [    SLOT_W-1:0] list_slot_i,
    input  dh_list_t                      list_i,
    output logic                          llr_valid_o,
    output logic         [    SLOT_W-1:0] llr_slot_o,
    output logic         [LLR_DATA_W-1:0] llr_data_o,
    output logic         [LLR_KEEP_W-1:0] llr_keep_o,
    output dh_err_e                       llr_err_o
);

  // Cycles from list_valid_i to llr_valid_o
  localparam int unsigned Latency = 10;

  localparam int unsigned NumLanes = N_ANT * LLR_LANES;
  localparam int unsigned NumPairs = K_MAX * (K_MAX - 1) / 2;
  localparam int unsigned PathW = (K_MAX > 1) ? $clog2(K_MAX) : 1;
  localparam int unsigned MagW = LLR_W - 1;

  // Corrected metric: corr_i (s.re^2 + s.im^2) summed over the layers
  localparam int unsigned SquareW = 2 * SYM_W - 1;
  localparam int unsigned EnergyW = SquareW;
  localparam int unsigned BiasW = CORR_W + EnergyW;
  localparam int unsigned CmShift = 4;
  localparam int unsigned CmSumW =
      ((MET_W + CmShift > BiasW + ANT_W) ? MET_W + CmShift : BiasW + ANT_W) + 1;
  localparam int unsigned CmW = CmSumW - CmShift;

  // Magnitude rnd(d inv_nvar, 21) with inv_nvar split into halves. A distance of 2^26 or more
  // saturates the magnitude for any nonzero inv_nvar, so d is clamped to 26 bits first.
  localparam int unsigned MagShift = 21;
  localparam int unsigned DiffW = MagShift + MagW;
  localparam int unsigned InvLoW = INVN_W / 2;
  localparam int unsigned InvHiW = INVN_W - InvLoW;
  localparam int unsigned MagPartW = DiffW + InvHiW;
  localparam int unsigned MagFullW = DiffW + INVN_W + 1;
  localparam int unsigned MagRoundW = MagFullW - MagShift;

  // Parameters still needed after the correction
  typedef struct packed {
    dh_err_e                     err;
    logic [MagW-1:0]             clip;
    logic [INVN_W-1:0]           inv_nvar;
    logic [N_ANT-1:0][1:0]       modulation;
    logic [N_ANT-1:0][ANT_W-1:0] perm;
  } ctl_t;

  typedef logic signed [CmW-1:0] cm_t;
  typedef logic [LLR_LANES-1:0] lane_bits_t;

  // Position of pair (p, q), p < q, in the comparator triangle
  function automatic int unsigned pair_index(input int unsigned p, input int unsigned q);
    return q * (q - 1) / 2 + p;
  endfunction

  // Gray-labelled bits of one symbol, lane j as in the output (I bits, then Q bits, MSB first)
  function automatic lane_bits_t label_bits(input dh_sym_t sym, input logic [1:0] modulation);
    lane_bits_t bits;
    bits = '0;
    for (int unsigned m = 1; m <= 4; m++) begin
      if (int'(modulation) + 1 == m) begin
        logic [3:0] level_re;
        logic [3:0] level_im;
        logic [3:0] gray_re;
        logic [3:0] gray_im;
        level_re = 4'((sym.re + SYM_W'((1 << m) - 1)) >> 1);
        level_im = 4'((sym.im + SYM_W'((1 << m) - 1)) >> 1);
        gray_re  = level_re ^ (level_re >> 1);
        gray_im  = level_im ^ (level_im >> 1);
        for (int unsigned j = 0; j < m; j++) begin
          bits[j]   = gray_re[m-1-j];
          bits[m+j] = gray_im[m-1-j];
        end
      end
    end
    return bits;
  endfunction

  // Parameter store
  localparam int unsigned ParamW = $bits(dh_so_param_t);

  logic [ParamW-1:0] param_rdata;
  logic [LOCAL_SLOTS-1:0] pending_q;
  logic [LOCAL_SLOTS-1:0] pending_d;

  dh_ram_1r1w #(
      .DEPTH(LOCAL_SLOTS),
      .WIDTH(ParamW)
  ) u_param_store (
      .clk_i  (clk_i),
      .we_i   (param_valid_i),
      .waddr_i(param_slot_i[LSLOT_W-1:0]),
      .wdata_i(param_i),
      .re_i   (list_valid_i),
      .raddr_i(list_slot_i[LSLOT_W-1:0]),
      .rdata_o(param_rdata)
  );

  always_comb begin
    pending_d = pending_q;
    if (list_valid_i) begin
      pending_d[list_slot_i[LSLOT_W-1:0]] = 1'b0;
    end
    if (param_valid_i) begin
      pending_d[param_slot_i[LSLOT_W-1:0]] = 1'b1;
    end
  end

  // Stage valids and slots
  logic [Latency-1:0] valid_q;
  logic [ SLOT_W-1:0] slot_q  [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      valid_q   <= '0;
    end else begin
      pending_q <= pending_d;
      valid_q   <= {valid_q[Latency-2:0], list_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q[0] <= list_slot_i;
    for (int s = 1; s < Latency; s++) begin
      slot_q[s] <= slot_q[s-1];
    end
  end

  // Capture, with the energy s.re^2 + s.im^2 of every symbol
  dh_list_t s1_list_q;
  logic [EnergyW-1:0] s1_energy_q[K_MAX][N_ANT];
  dh_so_param_t s1_param;
  ctl_t s1_ctl;

  always_ff @(posedge clk_i) begin
    s1_list_q <= list_i;
    for (int p = 0; p < K_MAX; p++) begin
      for (int i = 0; i < N_ANT; i++) begin
        logic signed [SquareW-1:0] re;
        logic signed [SquareW-1:0] im;
        re = SquareW'(list_i[p].sym[i].re);
        im = SquareW'(list_i[p].sym[i].im);
        s1_energy_q[p][i] <= EnergyW'(SquareW'(re * re)) + EnergyW'(SquareW'(im * im));
      end
    end
  end

  assign s1_param = dh_so_param_t'(param_rdata);
  assign s1_ctl = '{
          err: s1_param.err,
          clip: s1_param.clip,
          inv_nvar: s1_param.inv_nvar,
          modulation: s1_param.modulation,
          perm: s1_param.perm
      };

  // Every path takes its own copy of the correction factors, and synthesis must not merge the copies,
  // because one register would then drive every path's multipliers.
  (* keep *) logic [N_ANT-1:0][CORR_W-1:0] s2_corr_q[K_MAX];
  logic [EnergyW-1:0] s2_energy_q[K_MAX][N_ANT];
  logic [MET_W-1:0] s2_metric_q[K_MAX];
  logic [K_MAX-1:0] s2_valid_q;
  dh_sym_t [N_ANT-1:0] s2_sym_q[K_MAX];
  ctl_t s2_ctl_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < K_MAX; p++) begin
      s2_corr_q[p]   <= s1_param.corr;
      s2_energy_q[p] <= s1_energy_q[p];
      s2_metric_q[p] <= s1_list_q[p].metric;
      s2_valid_q[p]  <= s1_list_q[p].valid;
      s2_sym_q[p]    <= s1_list_q[p].sym;
    end
    s2_ctl_q <= s1_ctl;
  end

  // Correction term of every layer
  logic [BiasW-1:0] s3_bias_q[K_MAX][N_ANT];
  logic [MET_W-1:0] s3_metric_q[K_MAX];
  logic [K_MAX-1:0] s3_valid_q;
  dh_sym_t [N_ANT-1:0] s3_sym_q[K_MAX];
  ctl_t s3_ctl_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < K_MAX; p++) begin
      for (int i = 0; i < N_ANT; i++) begin
        s3_bias_q[p][i] <= BiasW'(s2_corr_q[p][i]) * BiasW'(s2_energy_q[p][i]);
      end
    end
    s3_metric_q <= s2_metric_q;
    s3_valid_q  <= s2_valid_q;
    s3_sym_q    <= s2_sym_q;
    s3_ctl_q    <= s2_ctl_q;
  end

  // Corrected metrics. metric - rnd(bias, 4) is computed as (16 metric + 7 - bias) >>> 4, which is
  // the same integer and needs one carry-propagate add instead of two.
  cm_t s4_cm_q[K_MAX];
  logic [K_MAX-1:0] s4_valid_q;
  dh_sym_t [N_ANT-1:0] s4_sym_q[K_MAX];
  ctl_t s4_ctl_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < K_MAX; p++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [CmSumW-1:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */
      sum = (CmSumW'(s3_metric_q[p]) << CmShift) + CmSumW'((1 << (CmShift - 1)) - 1);
      for (int i = 0; i < N_ANT; i++) begin
        sum = sum - CmSumW'(s3_bias_q[p][i]);
      end
      s4_cm_q[p] <= sum[CmSumW-1:CmShift];
    end
    s4_valid_q <= s3_valid_q;
    s4_sym_q   <= s3_sym_q;
    s4_ctl_q   <= s3_ctl_q;
  end

  // Pairwise order and the bits of every path
  logic [NumPairs-1:0] s5_le_q;
  lane_bits_t [N_ANT-1:0] s5_bits_q[K_MAX];
  cm_t s5_cm_q[K_MAX];
  logic [K_MAX-1:0] s5_valid_q;
  ctl_t s5_ctl_q;

  always_ff @(posedge clk_i) begin
    for (int q = 1; q < K_MAX; q++) begin
      for (int p = 0; p < q; p++) begin
        s5_le_q[pair_index(p, q)] <= s4_cm_q[p] <= s4_cm_q[q];
      end
    end
    for (int p = 0; p < K_MAX; p++) begin
      for (int i = 0; i < N_ANT; i++) begin
        s5_bits_q[p][i] <= label_bits(s4_sym_q[p][i], s4_ctl_q.modulation[s4_ctl_q.perm[i]]);
      end
    end
    s5_cm_q    <= s4_cm_q;
    s5_valid_q <= s4_valid_q;
    s5_ctl_q   <= s4_ctl_q;
  end

  // beats[p][q]: p ranks before q, the lower position on equal metrics
  function automatic logic [K_MAX-1:0][K_MAX-1:0] beats_of(input logic [NumPairs-1:0] le);
    logic [K_MAX-1:0][K_MAX-1:0] beats;
    beats = '0;
    for (int q = 1; q < K_MAX; q++) begin
      for (int p = 0; p < q; p++) begin
        beats[p][q] = le[pair_index(p, q)];
        beats[q][p] = !le[pair_index(p, q)];
      end
    end
    return beats;
  endfunction

  // First of the paths in a set: no other member ranks before it
  function automatic logic [K_MAX-1:0] first_of(input logic [K_MAX-1:0] members,
                                                input logic [K_MAX-1:0][K_MAX-1:0] beats);
    logic [K_MAX-1:0] first;
    first = members;
    for (int p = 0; p < K_MAX; p++) begin
      for (int q = 0; q < K_MAX; q++) begin
        if (q != p && members[q] && !beats[p][q]) begin
          first[p] = 1'b0;
        end
      end
    end
    return first;
  endfunction

  // Best path, the best bit of every lane and the paths that hold the other bit
  logic [K_MAX-1:0][K_MAX-1:0] s5_beats;
  logic [K_MAX-1:0] best;
  cm_t best_cm;
  logic [NumLanes-1:0] best_bit;
  logic [K_MAX-1:0] candidate[NumLanes];

  assign s5_beats = beats_of(s5_le_q);

  always_comb begin
    best    = first_of(s5_valid_q, s5_beats);
    best_cm = '0;
    for (int p = 0; p < K_MAX; p++) begin
      if (best[p]) begin
        best_cm = best_cm | s5_cm_q[p];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N_ANT; i++) begin
      for (int j = 0; j < LLR_LANES; j++) begin
        logic x;
        x = 1'b0;
        for (int p = 0; p < K_MAX; p++) begin
          x = x | (best[p] & s5_bits_q[p][i][j]);
        end
        for (int p = 0; p < K_MAX; p++) begin
          candidate[i*LLR_LANES+j][p] = s5_valid_q[p] && (s5_bits_q[p][i][j] != x);
        end
        best_bit[i*LLR_LANES+j] = x;
      end
    end
  end

  // The order bits are read by every lane, so each stream takes its own copy, and each path takes its
  // own copy of the best metric. Synthesis must keep the copies apart.
  (* keep *) logic [NumPairs-1:0] s6_le_q[N_ANT];
  (* keep *) cm_t s6_best_cm_q[K_MAX];
  logic [K_MAX-1:0] s6_candidate_q[NumLanes];
  cm_t s6_cm_q[K_MAX];
  logic any_path_q[6:Latency-1];
  logic [NumLanes-1:0] best_bit_q[6:Latency-1];
  ctl_t ctl_q[6:Latency-1];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N_ANT; i++) begin
      s6_le_q[i] <= s5_le_q;
    end
    for (int p = 0; p < K_MAX; p++) begin
      s6_best_cm_q[p] <= best_cm;
    end
    s6_candidate_q <= candidate;
    s6_cm_q        <= s5_cm_q;
    best_bit_q[6]  <= best_bit;
    any_path_q[6]  <= |s5_valid_q;
    ctl_q[6]       <= s5_ctl_q;
    for (int s = 7; s < Latency; s++) begin
      best_bit_q[s] <= best_bit_q[s-1];
      any_path_q[s] <= any_path_q[s-1];
      ctl_q[s]      <= ctl_q[s-1];
    end
  end

  // Nearest counter path of every lane
  logic [NumLanes-1:0] has_counter_q[7:Latency-1];
  logic [PathW-1:0] counter_path_q[7:Latency-1][NumLanes];
  logic [NumLanes-1:0] has_counter;
  logic [PathW-1:0] counter_path[NumLanes];

  always_comb begin
    for (int i = 0; i < N_ANT; i++) begin
      logic [K_MAX-1:0][K_MAX-1:0] beats;
      beats = beats_of(s6_le_q[i]);
      for (int j = 0; j < LLR_LANES; j++) begin
        logic [K_MAX-1:0] nearest;
        nearest = first_of(s6_candidate_q[i*LLR_LANES+j], beats);
        has_counter[i*LLR_LANES+j] = |s6_candidate_q[i*LLR_LANES+j];
        counter_path[i*LLR_LANES+j] = '0;
        for (int p = 0; p < K_MAX; p++) begin
          if (nearest[p]) begin
            counter_path[i*LLR_LANES+j] = counter_path[i*LLR_LANES+j] | PathW'(p);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    has_counter_q[7]  <= has_counter;
    counter_path_q[7] <= counter_path;
    for (int s = 8; s < Latency; s++) begin
      has_counter_q[s]  <= has_counter_q[s-1];
      counter_path_q[s] <= counter_path_q[s-1];
    end
  end

  // Distance to the best path, clamped, beside every path's own copy of inv_nvar
  logic [DiffW-1:0] s7_diff_q[K_MAX];
  (* keep *) logic [INVN_W-1:0] s7_inv_nvar_q[K_MAX];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < K_MAX; p++) begin
      logic signed [CmW:0] diff;
      diff = (CmW + 1)'(s6_cm_q[p]) - (CmW + 1)'(s6_best_cm_q[p]);
      // Only paths that are not valid can lie below the best one
      if (diff < 0) begin
        s7_diff_q[p] <= '0;
      end else if (diff > (CmW + 1)'((1 << DiffW) - 1)) begin
        s7_diff_q[p] <= '1;
      end else begin
        s7_diff_q[p] <= diff[DiffW-1:0];
      end
      s7_inv_nvar_q[p] <= ctl_q[6].inv_nvar;
    end
  end

  // Scale by inv_nvar
  logic [MagPartW-1:0] s8_lo_q[K_MAX];
  logic [MagPartW-1:0] s8_hi_q[K_MAX];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < K_MAX; p++) begin
      s8_lo_q[p] <= MagPartW'(s7_diff_q[p]) * MagPartW'(s7_inv_nvar_q[p][InvLoW-1:0]);
      s8_hi_q[p] <= MagPartW'(s7_diff_q[p]) * MagPartW'(s7_inv_nvar_q[p][INVN_W-1:InvLoW]);
    end
  end

  // Round and limit to 1 .. 31
  logic [MagW-1:0] s9_mag_q[K_MAX];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < K_MAX; p++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [ MagFullW-1:0] full;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [MagRoundW-1:0] rounded;
      full = (MagFullW'(s8_hi_q[p]) << InvLoW) + MagFullW'(s8_lo_q[p])
          + MagFullW'(1 << (MagShift - 1));
      rounded = full[MagFullW-1:MagShift];
      if (rounded == '0) begin
        s9_mag_q[p] <= MagW'(1);
      end else if (rounded > MagRoundW'({MagW{1'b1}})) begin
        s9_mag_q[p] <= '1;
      end else begin
        s9_mag_q[p] <= rounded[MagW-1:0];
      end
    end
  end

  // Lanes in stream order
  logic [LLR_DATA_W-1:0] data_d;
  logic [LLR_KEEP_W-1:0] keep_d;
  logic [LLR_W-1:0] layer_llr[NumLanes];

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      logic [MagW-1:0] mag;
      mag = ctl_q[Latency-1].clip;
      for (int p = 0; p < K_MAX; p++) begin
        if (has_counter_q[Latency-1][l] && int'(counter_path_q[Latency-1][l]) == p) begin
          mag = s9_mag_q[p];
        end
      end
      layer_llr[l] = best_bit_q[Latency-1][l] ? -{1'b0, mag} : {1'b0, mag};
    end
  end

  always_comb begin
    data_d = '0;
    keep_d = '0;
    for (int s = 0; s < N_ANT; s++) begin
      int unsigned used;
      used = 2 * (int'(ctl_q[Latency-1].modulation[s]) + 1);
      for (int j = 0; j < LLR_LANES; j++) begin
        keep_d[s*LLR_LANES+j] = j < used;
      end
      // The highest layer naming the stream wins, as in the reference model
      for (int i = 0; i < N_ANT; i++) begin
        if (int'(ctl_q[Latency-1].perm[i]) == s) begin
          for (int j = 0; j < LLR_LANES; j++) begin
            data_d[(s*LLR_LANES+j)*8+:8] = (j < used) ? 8'(signed'(layer_llr[i*LLR_LANES+j])) : '0;
          end
        end
      end
    end
    if (ctl_q[Latency-1].err != DH_ERR_NONE || !any_path_q[Latency-1]) begin
      data_d = '0;
    end
  end

  // Output registers
  logic [SLOT_W-1:0] llr_slot_q;
  logic [LLR_DATA_W-1:0] llr_data_q;
  logic [LLR_KEEP_W-1:0] llr_keep_q;
  dh_err_e llr_err_q;

  always_ff @(posedge clk_i) begin
    llr_slot_q <= slot_q[Latency-2];
    llr_data_q <= data_d;
    llr_keep_q <= keep_d;
    llr_err_q  <= ctl_q[Latency-1].err;
  end

  assign llr_valid_o = valid_q[Latency-1];
  assign llr_slot_o  = llr_slot_q;
  assign llr_data_o  = llr_data_q;
  assign llr_keep_o  = llr_keep_q;
  assign llr_err_o   = llr_err_q;

  // Checks
`ifndef SYNTHESIS
  // Bits of the best path's symbols by stream lane, found apart from the lane selects
  // Slot that wrote each parameter entry
  logic [SLOT_W-1:0] param_slot_mem[LOCAL_SLOTS];

  always_ff @(posedge clk_i) begin
    if (param_valid_i) begin
      param_slot_mem[param_slot_i[LSLOT_W-1:0]] <= param_slot_i;
    end
  end

  dh_sym_t [N_ANT-1:0] s5_sym_q[K_MAX];
  dh_sym_t [N_ANT-1:0] best_sym_q[6:Latency-1];
  logic [NumLanes-1:0] expect_bit_d;
  logic [NumLanes-1:0] expect_used_d;
  logic [NumLanes-1:0] expect_bit_q;
  logic [NumLanes-1:0] expect_used_q;
  logic [NumLanes-1:0] sign_ok;
  logic [NumLanes-1:0] mag_ok;
  logic [K_MAX-1:0] list_valid;

  always_ff @(posedge clk_i) begin
    s5_sym_q <= s4_sym_q;
    best_sym_q[6] <= '0;
    for (int p = 0; p < K_MAX; p++) begin
      if (best[p]) best_sym_q[6] <= s5_sym_q[p];
    end
    for (int s = 7; s < Latency; s++) begin
      best_sym_q[s] <= best_sym_q[s-1];
    end
  end

  always_comb begin
    lane_bits_t bits;
    bits          = '0;
    expect_bit_d  = '0;
    expect_used_d = '0;
    for (int s = 0; s < N_ANT; s++) begin
      for (int i = 0; i < N_ANT; i++) begin
        if (int'(ctl_q[Latency-1].perm[i]) == s) begin
          bits = label_bits(best_sym_q[Latency-1][i], ctl_q[Latency-1].modulation[s]);
          for (int j = 0; j < LLR_LANES; j++) begin
            expect_bit_d[s*LLR_LANES+j] = bits[j];
            expect_used_d[s*LLR_LANES+j] = keep_d[s*LLR_LANES+j] && ctl_q[Latency-1].err == DH_ERR_NONE
                && any_path_q[Latency-1];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    expect_bit_q  <= expect_bit_d;
    expect_used_q <= expect_used_d;
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      logic signed [7:0] llr;
      llr        = llr_data_o[l*8+:8];
      sign_ok[l] = (llr < 0) == expect_bit_q[l];
      mag_ok[l]  = (llr >= 1 && llr <= 31) || (llr <= -1 && llr >= -31);
    end
    for (int p = 0; p < K_MAX; p++) begin
      list_valid[p] = list_i[p].valid;
    end
  end
`endif

  `DH_ASSERT(ListHasParam_A, list_valid_i |-> pending_q[list_slot_i[LSLOT_W-1:0]])
  `DH_ASSERT(ListSlotMatches_A,
             list_valid_i |-> param_slot_mem[list_slot_i[LSLOT_W-1:0]] == list_slot_i)
  // The store cannot read an entry in the cycle it is written, so a write never meets the read of its entry
  `DH_ASSERT(ParamSlotFree_A, param_valid_i |-> !pending_q[param_slot_i[LSLOT_W-1:0]])
  `DH_ASSERT(ListValidFirst_A,
             list_valid_i |-> list_valid[0] && ((list_valid + 1'b1) & list_valid) == '0)
  `DH_ASSERT(LlrSignIsBestBit_A, llr_valid_o |-> (sign_ok | ~expect_used_q) == '1)
  `DH_ASSERT(LlrMagnitudeRange_A, llr_valid_o |-> (mag_ok | ~expect_used_q) == '1)
  `DH_ASSERT_KNOWN(LlrValidKnown_A, llr_valid_o)
  `DH_ASSERT_KNOWN(LlrKnown_A, llr_valid_o ? {llr_slot_o, llr_data_o, llr_keep_o, llr_err_o} : '0)
  `DH_COVER(
      ClipUsed_C,
      valid_q[Latency-2] && ctl_q[Latency-1].err == DH_ERR_NONE && !(&has_counter_q[Latency-1]))
  `DH_COVER(ErrorVector_C, llr_valid_o && llr_err_o != DH_ERR_NONE)

endmodule
