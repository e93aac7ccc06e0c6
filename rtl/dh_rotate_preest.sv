// Rotation of a vector into the triangular domain and the per-layer search parameters
`include "dh_assert.svh"

// We keep y and the configuration by slot until the vector's channel record arrives, hold the record,
// and then walk the layers one per cycle through one shared datapath: z = Q^H y, zt, the grid-scaled
// ztg, the interference ratios rhog, the PED weight and the soft-output correction. Every step is timed
// so that layer i lands in the output registers at the same depth, and the parameter set leaves in one
// cycle after the last layer. Wide products are split in two halves over two stages, and the tone's
// block exponent moves the rounding point of zt and of the weight by a barrel shift after the sums.
module dh_rotate_preest
  import dh_pkg::*;
(
    input  logic                         clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         vec_valid_i,
    input  logic            [SLOT_W-1:0] vec_slot_i,
    input  dh_iq_t          [ N_ANT-1:0] vec_y_i,
    input  dh_cfg_t                      vec_cfg_i,
    input  logic                         rec_valid_i,
    input  logic            [SLOT_W-1:0] rec_slot_i,
    input  dh_chan_rec_t                 rec_i,
    input  dh_err_e                      rec_err_i,
    output logic                         param_valid_o,
    output logic            [SLOT_W-1:0] param_slot_o,
    output dh_layer_param_t [ N_ANT-1:0] layer_param_o,
    output dh_so_param_t                 so_param_o
);

  // Taps: cycles after a layer's issue at which each step sees it
  localparam int unsigned TapZProd = 0;
  localparam int unsigned TapScale = 3;
  localparam int unsigned TapZtSum = 4;
  localparam int unsigned TapShift = 5;
  localparam int unsigned TapGrid = 6;
  localparam int unsigned TapWrite = 7;
  localparam int unsigned NumTaps = TapWrite + 1;
  // Weight and correction steps
  localparam int unsigned TapSquare = 2;
  localparam int unsigned TapWtProd = 4;
  localparam int unsigned TapWtHigh = 6;
  localparam int unsigned TapCorrProd = 5;
  // Last tap that reads the held record, and the taps that see the layer's side values
  localparam int unsigned TapLastRead = 4;
  localparam int unsigned TapSideLast = TapGrid;

  // Cycles from rec_valid_i to param_valid_o
  localparam int unsigned Latency = TapWrite + N_ANT + 1;

  // z = Q^H y
  localparam int unsigned ZProdW = 2 * Q_W;
  localparam int unsigned ZAccW = ZProdW + ANT_W + 2;
  localparam int unsigned ZHalfAnt = N_ANT / 2;

  // Products with 1/r_ii, split into two halves of inv_r
  localparam int unsigned InvLoW = INVR_W / 2;
  localparam int unsigned InvHiW = INVR_W - InvLoW;
  localparam int unsigned ZtPartW = Z_W + InvHiW + 1;
  localparam int unsigned ZtFullW = Z_W + INVR_W + 1;
  localparam int unsigned ZtShiftW = $clog2(16 + 1);
  localparam int unsigned RhoPartW = RO_W + InvHiW + 1;
  localparam int unsigned RhoFullW = RO_W + INVR_W + 1;

  // Grid scale ka (16 bits) and ratio kr (18 bits), split into halves
  localparam int unsigned KaW = 16;
  localparam int unsigned KaLoW = KaW / 2;
  localparam int unsigned KaHiW = KaW - KaLoW;
  localparam int unsigned ZtgPartW = ZT_W + KaHiW + 1;
  localparam int unsigned ZtgFullW = ZT_W + KaW + 1;
  localparam int unsigned KrW = 18;
  localparam int unsigned KrLoW = KrW / 2;
  localparam int unsigned KrHiW = KrW - KrLoW;
  localparam int unsigned RhogPartW = RHO_W + KrHiW + 1;
  localparam int unsigned RhogFullW = RHO_W + KrW + 1;

  // Weight r_ii^2 ia2 and correction nvar ia2, ia2 split into halves. The weight's rounding point
  // 28 + 2 bexp lies at or above WtSplit, so the bits below it only pass a carry up.
  localparam int unsigned Ia2W = 20;
  localparam int unsigned Ia2LoW = Ia2W / 2;
  localparam int unsigned Ia2HiW = Ia2W - Ia2LoW;
  localparam int unsigned RdLoW = RD_W / 2;
  localparam int unsigned RdHiW = RD_W - RdLoW;
  localparam int unsigned SqPartW = RD_W + RdHiW;
  localparam int unsigned SqW = 2 * RD_W;
  localparam int unsigned WtPartW = SqW + Ia2HiW;
  localparam int unsigned WtSplit = 27;
  localparam int unsigned WtLowW = WtSplit + 1;
  localparam int unsigned WtHighW = SqW + Ia2W - WtSplit + 2;
  localparam int unsigned WtShiftW = $clog2(2 * (2 ** BEXP_W - 1) + 2);
  localparam int unsigned CorrPartW = NVAR_W + Ia2HiW;
  localparam int unsigned CorrFullW = NVAR_W + Ia2W + 1;
  localparam int unsigned CorrShift = 16;

  typedef logic [N_ANT-1:0][1:0] mod_vec_t;

  // Saturation of the rounded products
  function automatic logic signed [Z_W-1:0] sat_z(input logic signed [ZAccW-15:0] x);
    if (x > (ZAccW - 14)'((1 << (Z_W - 1)) - 1)) return {1'b0, {(Z_W - 1) {1'b1}}};
    if (x < -(ZAccW - 14)'(1 << (Z_W - 1))) return {1'b1, {(Z_W - 1) {1'b0}}};
    return x[Z_W-1:0];
  endfunction

  // The shift by at least one leaves the top bit a copy of the sign
  function automatic logic signed [ZT_W-1:0] sat_zt(input logic signed [ZtFullW-2:0] x);
    if (x > (ZtFullW - 1)'((1 << (ZT_W - 1)) - 1)) return {1'b0, {(ZT_W - 1) {1'b1}}};
    if (x < -(ZtFullW - 1)'(1 << (ZT_W - 1))) return {1'b1, {(ZT_W - 1) {1'b0}}};
    return x[ZT_W-1:0];
  endfunction

  function automatic logic signed [E_W-1:0] sat_ztg(input logic signed [ZtgFullW-17:0] x);
    if (x > (ZtgFullW - 16)'((1 << (E_W - 1)) - 1)) return {1'b0, {(E_W - 1) {1'b1}}};
    if (x < -(ZtgFullW - 16)'(1 << (E_W - 1))) return {1'b1, {(E_W - 1) {1'b0}}};
    return x[E_W-1:0];
  endfunction

  function automatic logic signed [RHO_W-1:0] sat_rho(input logic signed [RhoFullW-17:0] x);
    if (x > (RhoFullW - 16)'((1 << (RHO_W - 1)) - 1)) return {1'b0, {(RHO_W - 1) {1'b1}}};
    if (x < -(RhoFullW - 16)'(1 << (RHO_W - 1))) return {1'b1, {(RHO_W - 1) {1'b0}}};
    return x[RHO_W-1:0];
  endfunction

  function automatic logic signed [RHOG_W-1:0] sat_rhog(input logic signed [RhogFullW-15:0] x);
    if (x > (RhogFullW - 14)'((1 << (RHOG_W - 1)) - 1)) return {1'b0, {(RHOG_W - 1) {1'b1}}};
    if (x < -(RhogFullW - 14)'(1 << (RHOG_W - 1))) return {1'b1, {(RHOG_W - 1) {1'b0}}};
    return x[RHOG_W-1:0];
  endfunction

  // Layer modulations: layer i carries stream perm[i]
  function automatic mod_vec_t layer_mods(input logic [N_ANT-1:0][1:0] stream_mods,
                                          input logic [N_ANT-1:0][ANT_W-1:0] perm);
    mod_vec_t mods;
    for (int i = 0; i < N_ANT; i++) begin
      mods[i] = stream_mods[perm[i]];
    end
    return mods;
  endfunction

  // Vector store
  dh_iq_t       [      N_ANT-1:0] y_mem         [  LOCAL_SLOTS];
  dh_cfg_t                        cfg_mem       [  LOCAL_SLOTS];
  logic         [LOCAL_SLOTS-1:0] pending_q;
  logic         [LOCAL_SLOTS-1:0] pending_d;

  // Held record. Each multiplier of z reads its own copy of y, and synthesis must not merge the copies
  // back, because the shared register would drive twice the load.
  dh_chan_rec_t                   hold_rec_q;
  (* keep *)dh_iq_t       [      N_ANT-1:0] hold_y_a_q;
  (* keep *)dh_iq_t       [      N_ANT-1:0] hold_y_b_q;
  dh_cfg_t                        hold_cfg_q;
  dh_err_e                        hold_err_q;
  logic         [     SLOT_W-1:0] hold_slot_q;
  mod_vec_t                       hold_mods;

  // Layer sequence, with the layer's modulation and the tone's exponent beside it
  logic         [    NumTaps-1:0] tap_valid_q;
  logic         [      ANT_W-1:0] tap_layer_q   [      NumTaps];
  dh_mod_e                        side_mod_q    [1:TapSideLast];
  logic         [     BEXP_W-1:0] side_bexp_q   [1:TapSideLast];
  logic                           issue_valid_d;
  logic         [      ANT_W-1:0] issue_layer_d;

  always_ff @(posedge clk_i) begin
    if (vec_valid_i) begin
      y_mem[vec_slot_i[LSLOT_W-1:0]]   <= vec_y_i;
      cfg_mem[vec_slot_i[LSLOT_W-1:0]] <= vec_cfg_i;
    end
  end

  always_comb begin
    pending_d = pending_q;
    if (rec_valid_i) begin
      pending_d[rec_slot_i[LSLOT_W-1:0]] = 1'b0;
    end
    if (vec_valid_i) begin
      pending_d[vec_slot_i[LSLOT_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i) begin
      hold_rec_q  <= rec_i;
      hold_y_a_q  <= y_mem[rec_slot_i[LSLOT_W-1:0]];
      hold_y_b_q  <= y_mem[rec_slot_i[LSLOT_W-1:0]];
      hold_cfg_q  <= cfg_mem[rec_slot_i[LSLOT_W-1:0]];
      hold_err_q  <= rec_err_i;
      hold_slot_q <= rec_slot_i;
    end else if (tap_valid_q[TapZProd]) begin
      // Rows of Q^H move down as layers issue, so the multipliers read row 0 without a select
      for (int i = 0; i < N_ANT - 1; i++) begin
        hold_rec_q.qh[i] <= hold_rec_q.qh[i+1];
      end
    end
  end

  // The held record is replaced VEC_II cycles after it was taken at the earliest, so every tap that
  // reads it must see the last layer by then. Each multiplier's layer operands are selected one tap
  // ahead into registers, which keeps the selects out of the multiply stages.
  assign hold_mods = layer_mods(hold_cfg_q.modulation, hold_rec_q.perm);

  // Issue layers 0 .. N_ANT-1 on consecutive cycles
  always_comb begin
    issue_valid_d = 1'b0;
    issue_layer_d = '0;
    if (rec_valid_i) begin
      issue_valid_d = 1'b1;
    end else if (tap_valid_q[0] && int'(tap_layer_q[0]) != N_ANT - 1) begin
      issue_valid_d = 1'b1;
      issue_layer_d = tap_layer_q[0] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      tap_valid_q <= '0;
      for (int t = 0; t < NumTaps; t++) begin
        tap_layer_q[t] <= '0;
      end
    end else begin
      pending_q      <= pending_d;
      tap_valid_q    <= {tap_valid_q[NumTaps-2:0], issue_valid_d};
      tap_layer_q[0] <= issue_layer_d;
      for (int t = 1; t < NumTaps; t++) begin
        tap_layer_q[t] <= tap_layer_q[t-1];
      end
    end
  end

  // Later taps take the modulation and the exponent from here rather than from the held record
  always_ff @(posedge clk_i) begin
    side_mod_q[1]  <= dh_mod_e'(hold_mods[tap_layer_q[0]]);
    side_bexp_q[1] <= hold_rec_q.bexp;
    for (int t = 2; t <= TapSideLast; t++) begin
      side_mod_q[t]  <= side_mod_q[t-1];
      side_bexp_q[t] <= side_bexp_q[t-1];
    end
  end

  // z = Q^H y

  logic signed [ZProdW-1:0] z_ac_q[N_ANT];
  logic signed [ZProdW-1:0] z_bd_q[N_ANT];
  logic signed [ZProdW-1:0] z_ad_q[N_ANT];
  logic signed [ZProdW-1:0] z_bc_q[N_ANT];
  logic signed [ZAccW-1:0] z_half_re_q[2];
  logic signed [ZAccW-1:0] z_half_im_q[2];
  // Bits below each rounding point only feed the carry into the kept bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ZAccW-1:0] z_sum_re;
  logic signed [ZAccW-1:0] z_sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [Z_W-1:0] z_re_q;
  logic signed [Z_W-1:0] z_im_q;

  // Complex products
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < N_ANT; r++) begin
      dh_q_t q;
      q = hold_rec_q.qh[0][r];
      z_ac_q[r] <= ZProdW'(q.re) * ZProdW'(hold_y_a_q[r].re);
      z_ad_q[r] <= ZProdW'(q.re) * ZProdW'(hold_y_a_q[r].im);
      z_bd_q[r] <= ZProdW'(q.im) * ZProdW'(hold_y_b_q[r].im);
      z_bc_q[r] <= ZProdW'(q.im) * ZProdW'(hold_y_b_q[r].re);
    end
  end

  // Two half sums over the antennas
  always_ff @(posedge clk_i) begin
    for (int h = 0; h < 2; h++) begin
      logic signed [ZAccW-1:0] acc_re;
      logic signed [ZAccW-1:0] acc_im;
      acc_re = '0;
      acc_im = '0;
      for (int r = h * ZHalfAnt; r < (h + 1) * ZHalfAnt; r++) begin
        acc_re = acc_re + ZAccW'(z_ac_q[r]) - ZAccW'(z_bd_q[r]);
        acc_im = acc_im + ZAccW'(z_ad_q[r]) + ZAccW'(z_bc_q[r]);
      end
      z_half_re_q[h] <= acc_re;
      z_half_im_q[h] <= acc_im;
    end
  end

  // Round
  assign z_sum_re = z_half_re_q[0] + z_half_re_q[1] + ZAccW'(1 << 13);
  assign z_sum_im = z_half_im_q[0] + z_half_im_q[1] + ZAccW'(1 << 13);

  always_ff @(posedge clk_i) begin
    z_re_q <= sat_z(z_sum_re[ZAccW-1:14]);
    z_im_q <= sat_z(z_sum_im[ZAccW-1:14]);
  end

  // zt = sat(rnd(z inv_r, 16 - bexp), 24)

  (* keep *) logic [INVR_W-1:0] zt_inv_re_q;
  (* keep *) logic [INVR_W-1:0] zt_inv_im_q;
  logic signed [ZtPartW-1:0] zt_lo_re_q;
  logic signed [ZtPartW-1:0] zt_hi_re_q;
  logic signed [ZtPartW-1:0] zt_lo_im_q;
  logic signed [ZtPartW-1:0] zt_hi_im_q;
  logic [15:0] zt_round_q;
  logic signed [ZtFullW-1:0] zt_sum_re_q;
  logic signed [ZtFullW-1:0] zt_sum_im_q;
  (* keep *) logic [ZtShiftW-1:0] zt_shift_re_q;
  (* keep *) logic [ZtShiftW-1:0] zt_shift_im_q;
  // The low bits of the shifted sums are always dropped by the saturation's narrower result
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ZtFullW-1:0] zt_shifted_re;
  logic signed [ZtFullW-1:0] zt_shifted_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ZT_W-1:0] zt_re_q;
  logic signed [ZT_W-1:0] zt_im_q;

  always_ff @(posedge clk_i) begin
    zt_inv_re_q <= hold_rec_q.inv_r[tap_layer_q[TapScale-1]];
    zt_inv_im_q <= hold_rec_q.inv_r[tap_layer_q[TapScale-1]];
  end

  always_ff @(posedge clk_i) begin
    zt_lo_re_q <= ZtPartW'(z_re_q) * ZtPartW'($signed({1'b0, zt_inv_re_q[InvLoW-1:0]}));
    zt_hi_re_q <= ZtPartW'(z_re_q) * ZtPartW'($signed({1'b0, zt_inv_re_q[INVR_W-1:InvLoW]}));
    zt_lo_im_q <= ZtPartW'(z_im_q) * ZtPartW'($signed({1'b0, zt_inv_im_q[InvLoW-1:0]}));
    zt_hi_im_q <= ZtPartW'(z_im_q) * ZtPartW'($signed({1'b0, zt_inv_im_q[INVR_W-1:InvLoW]}));
    zt_round_q <= 16'(1) << (15 - int'(side_bexp_q[TapZtSum-1]));
  end

  // Rounding constant 2^(15 - bexp) joins the sum of the halves
  always_ff @(posedge clk_i) begin
    zt_sum_re_q <= (ZtFullW'(zt_hi_re_q) <<< InvLoW) + ZtFullW'(zt_lo_re_q) + ZtFullW'(zt_round_q);
    zt_sum_im_q <= (ZtFullW'(zt_hi_im_q) <<< InvLoW) + ZtFullW'(zt_lo_im_q) + ZtFullW'(zt_round_q);
    zt_shift_re_q <= ZtShiftW'(16 - int'(side_bexp_q[TapShift-1]));
    zt_shift_im_q <= ZtShiftW'(16 - int'(side_bexp_q[TapShift-1]));
  end

  // Barrel shift and saturation, in a stage of their own
  assign zt_shifted_re = zt_sum_re_q >>> zt_shift_re_q;
  assign zt_shifted_im = zt_sum_im_q >>> zt_shift_im_q;

  always_ff @(posedge clk_i) begin
    zt_re_q <= sat_zt(zt_shifted_re[ZtFullW-2:0]);
    zt_im_q <= sat_zt(zt_shifted_im[ZtFullW-2:0]);
  end

  // ztg = sat(rnd(zt ka, 16), 24)

  (* keep *) logic [KaW-1:0] grid_ka_re_q;
  (* keep *) logic [KaW-1:0] grid_ka_im_q;
  logic signed [ZtgPartW-1:0] ztg_lo_re_q;
  logic signed [ZtgPartW-1:0] ztg_hi_re_q;
  logic signed [ZtgPartW-1:0] ztg_lo_im_q;
  logic signed [ZtgPartW-1:0] ztg_hi_im_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ZtgFullW-1:0] ztg_full_re;
  logic signed [ZtgFullW-1:0] ztg_full_im;
  /* verilator lint_on UNUSEDSIGNAL */
  dh_cplx_e_t ztg_d;

  always_ff @(posedge clk_i) begin
    grid_ka_re_q <= grid_scale(side_mod_q[TapGrid-1]);
    grid_ka_im_q <= grid_scale(side_mod_q[TapGrid-1]);
  end

  always_ff @(posedge clk_i) begin
    ztg_lo_re_q <= ZtgPartW'(zt_re_q) * ZtgPartW'($signed({1'b0, grid_ka_re_q[KaLoW-1:0]}));
    ztg_hi_re_q <= ZtgPartW'(zt_re_q) * ZtgPartW'($signed({1'b0, grid_ka_re_q[KaW-1:KaLoW]}));
    ztg_lo_im_q <= ZtgPartW'(zt_im_q) * ZtgPartW'($signed({1'b0, grid_ka_im_q[KaLoW-1:0]}));
    ztg_hi_im_q <= ZtgPartW'(zt_im_q) * ZtgPartW'($signed({1'b0, grid_ka_im_q[KaW-1:KaLoW]}));
  end

  assign ztg_full_re = (ZtgFullW'(ztg_hi_re_q) <<< KaLoW) + ZtgFullW'(ztg_lo_re_q) + ZtgFullW'(1 << 15);
  assign ztg_full_im = (ZtgFullW'(ztg_hi_im_q) <<< KaLoW) + ZtgFullW'(ztg_lo_im_q) + ZtgFullW'(1 << 15);
  assign ztg_d.re = sat_ztg(ztg_full_re[ZtgFullW-1:16]);
  assign ztg_d.im = sat_ztg(ztg_full_im[ZtgFullW-1:16]);

  // rho = rnd(r_off inv_r), rhog = rnd(rho kr); lane k holds j = i + 1 + k, zero past the last layer

  dh_roff_t [N_ANT-2:0] ratio_roff;
  dh_roff_t [N_ANT-2:0] ratio_roff_q;
  (* keep *) logic [INVR_W-1:0] rho_inv_re_q[N_ANT-1];
  (* keep *) logic [INVR_W-1:0] rho_inv_im_q[N_ANT-1];
  logic [KrW-1:0] ratio_kr[N_ANT-1];
  (* keep *) logic [KrW-1:0] ratio_kr_re_q[N_ANT-1];
  (* keep *) logic [KrW-1:0] ratio_kr_im_q[N_ANT-1];
  logic signed [RhoPartW-1:0] rho_lo_re_q[N_ANT-1];
  logic signed [RhoPartW-1:0] rho_hi_re_q[N_ANT-1];
  logic signed [RhoPartW-1:0] rho_lo_im_q[N_ANT-1];
  logic signed [RhoPartW-1:0] rho_hi_im_q[N_ANT-1];
  logic signed [RHO_W-1:0] rho_re_q[N_ANT-1];
  logic signed [RHO_W-1:0] rho_im_q[N_ANT-1];
  logic signed [RhogPartW-1:0] rhog_lo_re_q[N_ANT-1];
  logic signed [RhogPartW-1:0] rhog_hi_re_q[N_ANT-1];
  logic signed [RhogPartW-1:0] rhog_lo_im_q[N_ANT-1];
  logic signed [RhogPartW-1:0] rhog_hi_im_q[N_ANT-1];
  dh_rhog_t [N_ANT-2:0] rhog_q;

  always_comb begin
    ratio_roff = '0;
    for (int li = 0; li < N_ANT; li++) begin
      if (int'(tap_layer_q[TapScale-1]) == li) begin
        for (int k = 0; li + 1 + k < N_ANT; k++) begin
          ratio_roff[k] = hold_rec_q.r_off[tri_index(li, li+1+k)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ratio_roff_q <= ratio_roff;
    for (int k = 0; k < N_ANT - 1; k++) begin
      rho_inv_re_q[k] <= hold_rec_q.inv_r[tap_layer_q[TapScale-1]];
      rho_inv_im_q[k] <= hold_rec_q.inv_r[tap_layer_q[TapScale-1]];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_ANT - 1; k++) begin
      rho_lo_re_q[k] <= RhoPartW'(ratio_roff_q[k].re) * RhoPartW'($signed(
          {1'b0, rho_inv_re_q[k][InvLoW-1:0]}
      ));
      rho_hi_re_q[k] <= RhoPartW'(ratio_roff_q[k].re) * RhoPartW'($signed(
          {1'b0, rho_inv_re_q[k][INVR_W-1:InvLoW]}
      ));
      rho_lo_im_q[k] <= RhoPartW'(ratio_roff_q[k].im) * RhoPartW'($signed(
          {1'b0, rho_inv_im_q[k][InvLoW-1:0]}
      ));
      rho_hi_im_q[k] <= RhoPartW'(ratio_roff_q[k].im) * RhoPartW'($signed(
          {1'b0, rho_inv_im_q[k][INVR_W-1:InvLoW]}
      ));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_ANT - 1; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [RhoFullW-1:0] full_re;
      logic signed [RhoFullW-1:0] full_im;
      /* verilator lint_on UNUSEDSIGNAL */
      full_re = (RhoFullW'(rho_hi_re_q[k]) <<< InvLoW) + RhoFullW'(rho_lo_re_q[k])
          + RhoFullW'(1 << 15);
      full_im = (RhoFullW'(rho_hi_im_q[k]) <<< InvLoW) + RhoFullW'(rho_lo_im_q[k])
          + RhoFullW'(1 << 15);
      rho_re_q[k] <= sat_rho(full_re[RhoFullW-1:16]);
      rho_im_q[k] <= sat_rho(full_im[RhoFullW-1:16]);
    end
  end

  // Ratio of grid factors between layer i and layer j
  always_comb begin
    for (int k = 0; k < N_ANT - 1; k++) begin
      ratio_kr[k] = '0;
      for (int li = 0; li + 1 + k < N_ANT; li++) begin
        if (int'(tap_layer_q[TapShift-1]) == li) begin
          ratio_kr[k] = scale_ratio(dh_mod_e'(hold_mods[li]), dh_mod_e'(hold_mods[li+1+k]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ratio_kr_re_q <= ratio_kr;
    ratio_kr_im_q <= ratio_kr;
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_ANT - 1; k++) begin
      rhog_lo_re_q[k] <= RhogPartW'(rho_re_q[k]) * RhogPartW'($signed(
          {1'b0, ratio_kr_re_q[k][KrLoW-1:0]}
      ));
      rhog_hi_re_q[k] <= RhogPartW'(rho_re_q[k]) * RhogPartW'($signed(
          {1'b0, ratio_kr_re_q[k][KrW-1:KrLoW]}
      ));
      rhog_lo_im_q[k] <= RhogPartW'(rho_im_q[k]) * RhogPartW'($signed(
          {1'b0, ratio_kr_im_q[k][KrLoW-1:0]}
      ));
      rhog_hi_im_q[k] <= RhogPartW'(rho_im_q[k]) * RhogPartW'($signed(
          {1'b0, ratio_kr_im_q[k][KrW-1:KrLoW]}
      ));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N_ANT - 1; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [RhogFullW-1:0] full_re;
      logic signed [RhogFullW-1:0] full_im;
      /* verilator lint_on UNUSEDSIGNAL */
      full_re = (RhogFullW'(rhog_hi_re_q[k]) <<< KrLoW) + RhogFullW'(rhog_lo_re_q[k])
          + RhogFullW'(1 << 13);
      full_im = (RhogFullW'(rhog_hi_im_q[k]) <<< KrLoW) + RhogFullW'(rhog_lo_im_q[k])
          + RhogFullW'(1 << 13);
      rhog_q[k].re <= sat_rhog(full_re[RhogFullW-1:14]);
      rhog_q[k].im <= sat_rhog(full_im[RhogFullW-1:14]);
    end
  end

  // weight = usat(rnd(r_diag^2 ia2, 28 + 2 bexp), 24)

  (* keep *) logic [RD_W-1:0] square_lo_rdiag_q;
  (* keep *) logic [RD_W-1:0] square_hi_rdiag_q;
  logic [SqPartW-1:0] sq_lo_q;
  logic [SqPartW-1:0] sq_hi_q;
  logic [SqW-1:0] sq_q;
  (* keep *) logic [Ia2W-1:0] weight_ia2_q;
  logic [WtPartW-1:0] wt_lo_q;
  logic [WtPartW-1:0] wt_hi_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WtLowW-1:0] wt_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wt_carry_q;
  logic [WtPartW-WtSplit-1:0] wt_lo_top_q;
  logic [WtPartW+Ia2LoW-WtSplit-1:0] wt_hi_top_q;
  logic [WtHighW-1:0] wt_round_q;
  logic [WtHighW-1:0] wt_high_q;
  logic [WtShiftW-1:0] wt_shift_q;
  logic [WtHighW-1:0] wt_shifted;
  logic [WT_W-1:0] weight_d;

  always_ff @(posedge clk_i) begin
    square_lo_rdiag_q <= hold_rec_q.r_diag[tap_layer_q[TapSquare-1]];
    square_hi_rdiag_q <= hold_rec_q.r_diag[tap_layer_q[TapSquare-1]];
  end

  always_ff @(posedge clk_i) begin
    sq_lo_q <= SqPartW'(square_lo_rdiag_q) * SqPartW'(square_lo_rdiag_q[RdLoW-1:0]);
    sq_hi_q <= SqPartW'(square_hi_rdiag_q) * SqPartW'(square_hi_rdiag_q[RD_W-1:RdLoW]);
  end

  always_ff @(posedge clk_i) begin
    sq_q         <= (SqW'(sq_hi_q) << RdLoW) + SqW'(sq_lo_q);
    weight_ia2_q <= inv_energy(side_mod_q[TapWtProd-1]);
  end

  always_ff @(posedge clk_i) begin
    wt_lo_q <= WtPartW'(sq_q) * WtPartW'(weight_ia2_q[Ia2LoW-1:0]);
    wt_hi_q <= WtPartW'(sq_q) * WtPartW'(weight_ia2_q[Ia2W-1:Ia2LoW]);
  end

  // The 56-bit product is summed in two parts, the carry out of the low WtSplit bits first
  assign wt_low = WtLowW'(wt_lo_q[WtSplit-1:0]) + WtLowW'({wt_hi_q[WtSplit-Ia2LoW-1:0], Ia2LoW'(0)});

  always_ff @(posedge clk_i) begin
    wt_carry_q  <= wt_low[WtSplit];
    wt_lo_top_q <= wt_lo_q[WtPartW-1:WtSplit];
    wt_hi_top_q <= wt_hi_q[WtPartW-1:WtSplit-Ia2LoW];
    wt_round_q  <= WtHighW'(1) << (2 * int'(side_bexp_q[TapWtHigh-1]));
  end

  // Rounding constant 2^(27 + 2 bexp), counted from the split
  always_ff @(posedge clk_i) begin
    wt_high_q  <= WtHighW'(wt_hi_top_q) + WtHighW'(wt_lo_top_q) + WtHighW'(wt_carry_q) + wt_round_q;
    wt_shift_q <= WtShiftW'(1 + 2 * int'(side_bexp_q[TapWrite-1]));
  end

  // Barrel shift and limit, in the write stage
  assign wt_shifted = wt_high_q >> wt_shift_q;
  assign weight_d   = (wt_shifted > WtHighW'({WT_W{1'b1}})) ? {WT_W{1'b1}} : wt_shifted[WT_W-1:0];

  // corr = usat(rnd(nvar ia2, 16), 20)

  (* keep *) logic [NVAR_W-1:0] corr_nvar_q;
  (* keep *) logic [Ia2W-1:0] corr_ia2_q;
  logic [CorrPartW-1:0] corr_lo_q;
  logic [CorrPartW-1:0] corr_hi_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CorrFullW-1:0] corr_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CorrFullW-CorrShift-1:0] corr_rounded;
  logic [CORR_W-1:0] corr_q;

  always_ff @(posedge clk_i) begin
    corr_nvar_q <= hold_rec_q.nvar;
    corr_ia2_q  <= inv_energy(side_mod_q[TapCorrProd-1]);
  end

  always_ff @(posedge clk_i) begin
    corr_lo_q <= CorrPartW'(corr_nvar_q) * CorrPartW'(corr_ia2_q[Ia2LoW-1:0]);
    corr_hi_q <= CorrPartW'(corr_nvar_q) * CorrPartW'(corr_ia2_q[Ia2W-1:Ia2LoW]);
  end

  assign corr_full = (CorrFullW'(corr_hi_q) << Ia2LoW) + CorrFullW'(corr_lo_q)
      + CorrFullW'(1 << (CorrShift - 1));
  assign corr_rounded = corr_full[CorrFullW-1:CorrShift];

  always_ff @(posedge clk_i) begin
    corr_q <= (corr_rounded > (CorrFullW - CorrShift)'({CORR_W{1'b1}})) ? {CORR_W{1'b1}}
        : corr_rounded[CORR_W-1:0];
  end

  // Output registers: layer fields as each layer arrives, vector fields with layer 0

  dh_layer_param_t [N_ANT-1:0] layer_param_q;
  dh_so_param_t so_param_q;
  logic [SLOT_W-1:0] param_slot_q;
  logic param_valid_q;
  logic write_layer;
  logic write_vector;
  logic [ANT_W-1:0] write_index;

  assign write_layer  = tap_valid_q[TapWrite];
  assign write_index  = tap_layer_q[TapWrite];
  assign write_vector = write_layer && write_index == '0;

  always_ff @(posedge clk_i) begin
    if (write_layer) begin
      layer_param_q[write_index].ztg    <= ztg_d;
      layer_param_q[write_index].rhog   <= rhog_q;
      layer_param_q[write_index].weight <= weight_d;
      so_param_q.corr[write_index]      <= corr_q;
    end
    if (write_vector) begin
      for (int i = 0; i < N_ANT; i++) begin
        layer_param_q[i].k          <= hold_cfg_q.k;
        layer_param_q[i].t1         <= hold_cfg_q.t1;
        layer_param_q[i].t2         <= hold_cfg_q.t2;
        layer_param_q[i].tb         <= hold_cfg_q.tb;
        layer_param_q[i].modulation <= dh_mod_e'(hold_mods[i]);
        layer_param_q[i].gain       <= hold_rec_q.gain[i];
      end
      so_param_q.err        <= hold_err_q;
      so_param_q.clip       <= hold_cfg_q.clip;
      so_param_q.inv_nvar   <= hold_rec_q.inv_nvar;
      so_param_q.modulation <= hold_cfg_q.modulation;
      so_param_q.perm       <= hold_rec_q.perm;
      param_slot_q          <= hold_slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_valid_q <= 1'b0;
    end else begin
      param_valid_q <= write_layer && int'(write_index) == N_ANT - 1;
    end
  end

  assign param_valid_o = param_valid_q;
  assign param_slot_o  = param_slot_q;
  assign layer_param_o = layer_param_q;
  assign so_param_o    = so_param_q;

  // Checks

  // The last read of the held record (tap TapLastRead, last layer) must come before it can be replaced
  if (1 + TapLastRead + N_ANT - 1 > VEC_II || 1 + TapWrite > VEC_II) begin : gen_schedule_check
    $error("dh_rotate_preest: the layer schedule does not fit in VEC_II cycles");
  end

`ifndef SYNTHESIS
  // Slot that filled each store entry
  logic [SLOT_W-1:0] vec_slot_mem[LOCAL_SLOTS];

  always_ff @(posedge clk_i) begin
    if (vec_valid_i) begin
      vec_slot_mem[vec_slot_i[LSLOT_W-1:0]] <= vec_slot_i;
    end
  end

  // Records in flight, to check the fixed latency
  logic [Latency-1:0] rec_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_pipe_q <= '0;
    end else begin
      rec_pipe_q <= {rec_pipe_q[Latency-2:0], rec_valid_i};
    end
  end

  // Cycles since the last record, saturating at VEC_II
  logic [$clog2(VEC_II+1)-1:0] rec_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_gap_q <= ($clog2(VEC_II + 1))'(VEC_II);
    end else if (rec_valid_i) begin
      rec_gap_q <= ($clog2(VEC_II + 1))'(1);
    end else if (int'(rec_gap_q) < VEC_II) begin
      rec_gap_q <= rec_gap_q + 1'b1;
    end
  end
`endif

  `DH_ASSERT(RecordSpacing_A, rec_valid_i |-> int'(rec_gap_q) >= VEC_II)
  `DH_ASSERT(RecordHasVector_A, rec_valid_i |-> pending_q[rec_slot_i[LSLOT_W-1:0]])
  `DH_ASSERT(VectorSlotFree_A, vec_valid_i |-> !pending_q[vec_slot_i[LSLOT_W-1:0]])
  `DH_ASSERT(ErrorRecordZero_A, rec_valid_i && rec_err_i != DH_ERR_NONE |-> rec_i == '0)
  `DH_ASSERT(FixedLatency_A, param_valid_o == rec_pipe_q[Latency-1])
  `DH_ASSERT(RecordSlotMatches_A,
             rec_valid_i |-> vec_slot_mem[rec_slot_i[LSLOT_W-1:0]] == rec_slot_i)
  `DH_ASSERT_KNOWN(ParamValidKnown_A, param_valid_o)
  `DH_ASSERT_KNOWN(ParamKnown_A, param_valid_o ? {param_slot_o, layer_param_o, so_param_o} : '0)
  `DH_COVER(ErrorVector_C, param_valid_o && so_param_o.err != DH_ERR_NONE)
  `DH_COVER(BackToBack_C, rec_valid_i && int'(rec_gap_q) == VEC_II)

endmodule
