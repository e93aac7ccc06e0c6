// One step (layer ROW) of the Cholesky factorization and forward substitution for Q
//
// We receive the pivot d = S[ROW][ROW] at offset 0 and floor it, take the square root rounded up and
// the reciprocal 2^28 / r_diag by digit recurrence, then scale the pivot row of S into r_off and
// the pivot column of T into q, one complex item per cycle through a shared scaler. Two update
// lanes then apply the rank-one correction to the trailing S (conj(r) r) and T (r q) and write the
// results into the next step's storage, the next pivot first, so the next step starts PERIOD
// cycles after this one. Everything runs at fixed offsets from the token of the tone, and the
// storage is banked by tone parity because a value lives up to two tone intervals.
`include "dh_assert.svh"

module dh_chan_column_step
  import dh_pkg::*;
#(
    parameter int unsigned ROW    = 0,
    parameter int unsigned BASE   = 6,
    parameter int unsigned TOK_N  = 128,
    parameter int unsigned TONE_SLOT_W = 3,
    parameter int unsigned S_W    = 43,
    parameter int unsigned T_W    = 38,
    localparam int unsigned N_TRI = N_ANT * (N_ANT + 1) / 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic        [      TOK_N-1:0]                  tok_valid_i,
    input  logic        [      TOK_N-1:0][TONE_SLOT_W-1:0] tok_slot_i,
    // pivot at offset 0
    input  logic signed [        S_W-1:0]                  d_i,
    // storage load from the Gram unit (first step), all entries at once
    input  logic        [      N_TRI-1:0]                  s_wr_en_i,
    input  logic                                           s_wr_bank_i,
    input  logic        [      N_TRI-1:0][        S_W-1:0] s_wr_re_i,
    input  logic        [      N_TRI-1:0][        S_W-1:0] s_wr_im_i,
    input  logic        [N_ANT*N_ANT-1:0]                  t_wr_en_i,
    input  logic                                           t_wr_bank_i,
    input  logic        [N_ANT*N_ANT-1:0][        T_W-1:0] t_wr_re_i,
    input  logic        [N_ANT*N_ANT-1:0][        T_W-1:0] t_wr_im_i,
    // storage writes from the previous step, one entry per cycle
    input  logic        [      N_TRI-1:0]                  s_link_en_i,
    input  logic                                           s_link_bank_i,
    input  logic signed [        S_W-1:0]                  s_link_re_i,
    input  logic signed [        S_W-1:0]                  s_link_im_i,
    input  logic        [N_ANT*N_ANT-1:0]                  t_link_en_i,
    input  logic                                           t_link_bank_i,
    input  logic signed [        T_W-1:0]                  t_link_re_i,
    input  logic signed [        T_W-1:0]                  t_link_im_i,
    // next pivot and writes into the next step's storage
    output logic signed [        S_W-1:0]                  d_o,
    output logic        [      N_TRI-1:0]                  next_s_en_o,
    output logic                                           next_s_bank_o,
    output logic signed [        S_W-1:0]                  next_s_re_o,
    output logic signed [        S_W-1:0]                  next_s_im_o,
    output logic        [N_ANT*N_ANT-1:0]                  next_t_en_o,
    output logic                                           next_t_bank_o,
    output logic signed [        T_W-1:0]                  next_t_re_o,
    output logic signed [        T_W-1:0]                  next_t_im_o,
    // record fields of this layer
    output logic                                           rdiag_wr_o,
    output logic        [TONE_SLOT_W-1:0]                  rdiag_slot_o,
    output logic        [       RD_W-1:0]                  rdiag_o,
    output logic                                           invr_wr_o,
    output logic        [TONE_SLOT_W-1:0]                  invr_slot_o,
    output logic        [     INVR_W-1:0]                  invr_o,
    output logic        [      N_ANT-1:0]                  roff_wr_o,
    output logic        [TONE_SLOT_W-1:0]                  roff_slot_o,
    output dh_roff_t                                       roff_o,
    output logic        [      N_ANT-1:0]                  q_wr_o,
    output logic        [TONE_SLOT_W-1:0]                  q_slot_o,
    output dh_q_t                                          q_o
);

  // Schedule (offsets from BASE)
  localparam int unsigned RADICAND_W = 2 * SQRT_W;
  localparam int unsigned OFF_DIV = RADICAND_W / 4;
  localparam int unsigned OFF_INV = OFF_DIV + INVR_W / 2;
  // Operand registers ahead of the scaler (four stages) and of the update lanes (four stages)
  localparam int unsigned OFF_OUT = OFF_INV + 5;
  localparam int unsigned LANE_DELAY = 5;
  localparam int unsigned PERIOD = OFF_OUT + LANE_DELAY;
  localparam int unsigned N_TRAIL = N_ANT - 1 - ROW;
  localparam int unsigned N_SCALE = N_TRAIL + N_ANT;
  localparam int unsigned N_LANE_A = N_TRAIL * (N_TRAIL + 1) / 2;
  localparam int unsigned R_SLOTS = (N_TRAIL > 0) ? N_TRAIL : 1;
  localparam int unsigned OP_W = 38;
  localparam int unsigned DIVIDEND_W = 29;
  // Every read of a tone's S and T ends before OFF_OUT + N_ANT^2, and the next tone's writes start
  // CHAN_II after this tone's, so a second bank is only needed when tones come closer than that
  localparam int unsigned BANKS = (CHAN_II >= OFF_OUT + N_ANT * N_ANT) ? 1 : 2;

  // Upper-triangle index of S[j][l], j <= l
  function automatic int unsigned upper_index(input int unsigned j, input int unsigned l);
    return l * (l + 1) / 2 + j;
  endfunction

  // Lane A walks the trailing triangle row by row: item -> (j, l)
  function automatic int unsigned lane_a_row(input int unsigned item);
    int unsigned count;
    count = 0;
    for (int unsigned j = ROW + 1; j < N_ANT; j++) begin
      for (int unsigned l = j; l < N_ANT; l++) begin
        if (count == item) begin
          return j;
        end
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned lane_a_col(input int unsigned item);
    int unsigned count;
    count = 0;
    for (int unsigned j = ROW + 1; j < N_ANT; j++) begin
      for (int unsigned l = j; l < N_ANT; l++) begin
        if (count == item) begin
          return l;
        end
        count++;
      end
    end
    return 0;
  endfunction

  // Clamp to the scaler's operand width; saturation of the scaled result is unchanged by it
  function automatic logic signed [OP_W-1:0] clamp_operand(input logic signed [S_W-1:0] value);
    logic signed [S_W-1:0] high;
    logic signed [S_W-1:0] low;
    high = S_W'((64'sd1 <<< (OP_W - 1)) - 1);
    low  = ~high;
    if (value > high) begin
      return OP_W'(high);
    end else if (value < low) begin
      return OP_W'(low);
    end
    return OP_W'(value);
  endfunction

  function automatic logic tok(input int unsigned offset);
    return tok_valid_i[BASE+offset];
  endfunction

  function automatic logic parity(input int unsigned offset);
    return tok_slot_i[BASE+offset][0];
  endfunction

  function automatic int unsigned bank_index(input logic odd);
    return (BANKS > 1) ? int'(odd) : 0;
  endfunction

  function automatic int unsigned bank(input int unsigned offset);
    return bank_index(parity(offset));
  endfunction

  // Which of COUNT consecutive items from offset FIRST has its token now, and its tone's parity.
  // The lanes take their operands by this index, so each lane is one multiplexer.
  localparam int unsigned ITEM_W = $clog2(N_ANT * N_ANT + 1);

  typedef struct packed {
    logic              valid;
    logic              odd;
    logic [ITEM_W-1:0] index;
  } item_t;

  function automatic item_t item_at(input int unsigned first, input int unsigned count);
    item_t item;
    item = '0;
    for (int unsigned i = 0; i < count; i++) begin
      if (tok(first + i)) begin
        item.valid = 1'b1;
        item.odd   = parity(first + i);
        item.index = ITEM_W'(i);
      end
    end
    return item;
  endfunction

  // Lane operand tables: lane A item i -> S entry and the slots of r[j] and r[l]; lane B item
  // i -> slot of r[j] (j - ROW - 1) and row r
  localparam int unsigned N_LANE_B = N_TRAIL * N_ANT;
  localparam int unsigned A_ITEMS = (N_LANE_A > 0) ? N_LANE_A : 1;
  localparam int unsigned B_ITEMS = (N_LANE_B > 0) ? N_LANE_B : 1;
  localparam int unsigned ENTRY_W = $clog2(N_ANT * N_ANT);
  localparam int unsigned R_INDEX_W = (R_SLOTS > 1) ? $clog2(R_SLOTS) : 1;
  localparam int unsigned R_TABLE = 1 << R_INDEX_W;
  localparam int unsigned ROW_INDEX_W = $clog2(N_ANT);

  typedef logic [A_ITEMS-1:0][ENTRY_W-1:0] entry_table_t;
  typedef logic [A_ITEMS-1:0][R_INDEX_W-1:0] a_slot_table_t;
  typedef logic [B_ITEMS-1:0][R_INDEX_W-1:0] b_slot_table_t;
  typedef logic [B_ITEMS-1:0][ROW_INDEX_W-1:0] b_row_table_t;

  function automatic entry_table_t lane_a_entries();
    entry_table_t table_value;
    table_value = '0;
    for (int i = 0; i < int'(N_LANE_A); i++) begin
      table_value[i] = ENTRY_W'(upper_index(lane_a_row(i), lane_a_col(i)));
    end
    return table_value;
  endfunction

  function automatic a_slot_table_t lane_a_slots(input logic column);
    a_slot_table_t table_value;
    table_value = '0;
    for (int i = 0; i < int'(N_LANE_A); i++) begin
      table_value[i] = column ? R_INDEX_W'(lane_a_col(i) - ROW - 1) :
          R_INDEX_W'(lane_a_row(i) - ROW - 1);
    end
    return table_value;
  endfunction

  function automatic b_slot_table_t lane_b_slots();
    b_slot_table_t table_value;
    table_value = '0;
    for (int i = 0; i < int'(N_LANE_B); i++) begin
      table_value[i] = R_INDEX_W'(i / N_ANT);
    end
    return table_value;
  endfunction

  function automatic b_row_table_t lane_b_rows();
    b_row_table_t table_value;
    table_value = '0;
    for (int i = 0; i < int'(N_LANE_B); i++) begin
      table_value[i] = ROW_INDEX_W'(i % N_ANT);
    end
    return table_value;
  endfunction

  localparam entry_table_t A_ENTRY = lane_a_entries();
  localparam a_slot_table_t A_U_SLOT = lane_a_slots(1'b0);
  localparam a_slot_table_t A_V_SLOT = lane_a_slots(1'b1);
  localparam b_slot_table_t B_SLOT = lane_b_slots();
  localparam b_row_table_t B_ROW = lane_b_rows();

  // Storage of S and T for this step, banked by tone parity. The next state of the whole array is
  // formed first, so that a simulator updates it as one value rather than entry by entry.
  logic signed [S_W-1:0] s_re_q[BANKS][N_TRI];
  logic signed [S_W-1:0] s_im_q[BANKS][N_TRI];
  logic signed [T_W-1:0] t_re_q[BANKS][N_ANT*N_ANT];
  logic signed [T_W-1:0] t_im_q[BANKS][N_ANT*N_ANT];
  logic signed [S_W-1:0] s_re_d[BANKS][N_TRI];
  logic signed [S_W-1:0] s_im_d[BANKS][N_TRI];
  logic signed [T_W-1:0] t_re_d[BANKS][N_ANT*N_ANT];
  logic signed [T_W-1:0] t_im_d[BANKS][N_ANT*N_ANT];

  always_comb begin
    s_re_d = s_re_q;
    s_im_d = s_im_q;
    for (int unsigned e = 0; e < N_TRI; e++) begin
      if (s_wr_en_i[e]) begin
        s_re_d[bank_index(s_wr_bank_i)][e] = s_wr_re_i[e];
        s_im_d[bank_index(s_wr_bank_i)][e] = s_wr_im_i[e];
      end
      if (s_link_en_i[e]) begin
        s_re_d[bank_index(s_link_bank_i)][e] = s_link_re_i;
        s_im_d[bank_index(s_link_bank_i)][e] = s_link_im_i;
      end
    end
    t_re_d = t_re_q;
    t_im_d = t_im_q;
    for (int unsigned e = 0; e < N_ANT * N_ANT; e++) begin
      if (t_wr_en_i[e]) begin
        t_re_d[bank_index(t_wr_bank_i)][e] = t_wr_re_i[e];
        t_im_d[bank_index(t_wr_bank_i)][e] = t_wr_im_i[e];
      end
      if (t_link_en_i[e]) begin
        t_re_d[bank_index(t_link_bank_i)][e] = t_link_re_i;
        t_im_d[bank_index(t_link_bank_i)][e] = t_link_im_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s_re_q <= s_re_d;
    s_im_q <= s_im_d;
    t_re_q <= t_re_d;
    t_im_q <= t_im_d;
  end

  // Pivot floor and square root
  logic                  floored;
  logic [RADICAND_W-1:0] radicand;
  logic [    SQRT_W-1:0] root;
  logic [    SQRT_W+1:0] root3;
  logic                  root_floored;

  assign floored  = (d_i < $signed(S_W'(FLOOR2)));
  assign radicand = floored ? RADICAND_W'(FLOOR2) : d_i[RADICAND_W-1:0];

  dh_isqrt #(
      .RADICAND_W(RADICAND_W),
      .AUX_W     (1)
  ) u_isqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (tok_valid_i[BASE]),
      .radicand_i(radicand),
      .aux_i     (floored),
      .root_o    (root),
      .root3_o   (root3),
      .aux_o     (root_floored)
  );

  // Reciprocal of the diagonal
  logic [INVR_W-1:0] recip;
  logic              recip_floored;

  dh_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (SQRT_W),
      .QUOTIENT_W(INVR_W),
      .AUX_W     (1)
  ) u_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (tok_valid_i[BASE+OFF_DIV]),
      .dividend_i(DIVIDEND_W'(1) << 28),
      .divisor_i (root),
      .divisor3_i(root3),
      .aux_i     (root_floored),
      .quotient_o(recip),
      .aux_o     (recip_floored)
  );

  // The divider is restarted by the next tone before the last item is scaled, so we hold it. The
  // scaler reads only the held copy, which keeps the token select off its multipliers.
  logic [INVR_W-1:0] recip_hold_q;
  logic              floor_hold_q;

  always_ff @(posedge clk_i) begin
    if (tok(OFF_INV)) begin
      recip_hold_q <= recip;
      floor_hold_q <= recip_floored;
    end
  end


  // Scaler operand: pivot row of S, then pivot column of T
  logic signed [OP_W-1:0] operand_re_q;
  logic signed [OP_W-1:0] operand_im_q;
  logic                   narrow_q;
  logic signed [ S_W-1:0] pick_re;
  logic signed [ S_W-1:0] pick_im;
  logic                   pick_narrow;

  always_comb begin
    pick_re     = '0;
    pick_im     = '0;
    pick_narrow = 1'b0;
    for (int c = 0; c < int'(N_SCALE); c++) begin
      if (tok(OFF_INV + c)) begin
        if (c < int'(N_TRAIL)) begin
          pick_re = s_re_q[bank(OFF_INV+c)][upper_index(ROW, ROW+1+c)];
          pick_im = s_im_q[bank(OFF_INV+c)][upper_index(ROW, ROW+1+c)];
        end else begin
          pick_re     = S_W'(t_re_q[bank(OFF_INV+c)][ROW*N_ANT+c-N_TRAIL]);
          pick_im     = S_W'(t_im_q[bank(OFF_INV+c)][ROW*N_ANT+c-N_TRAIL]);
          pick_narrow = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    operand_re_q <= clamp_operand(pick_re);
    operand_im_q <= clamp_operand(pick_im);
    narrow_q     <= pick_narrow;
  end

  logic signed [RO_W-1:0] scaled_re;
  logic signed [RO_W-1:0] scaled_im;

  dh_chan_scale #(
      .OP_W    (OP_W),
      .RECIP_W (INVR_W),
      .OUT_W   (RO_W),
      .NARROW_W(Q_W)
  ) u_scale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .operand_re_i(operand_re_q),
      .operand_im_i(operand_im_q),
      .recip_i     (recip_hold_q),
      .narrow_i    (narrow_q),
      .result_re_o (scaled_re),
      .result_im_o (scaled_im)
  );

  // Scaled items: r_off of the pivot row, then q (both zero when the floor applied)
  logic signed [RO_W-1:0] r_value_re;
  logic signed [RO_W-1:0] r_value_im;
  dh_q_t q_value;

  assign r_value_re = floor_hold_q ? '0 : scaled_re;
  assign r_value_im = floor_hold_q ? '0 : scaled_im;

  assign q_value.re = floor_hold_q ? '0 : scaled_re[Q_W-1:0];
  assign q_value.im = floor_hold_q ? '0 : scaled_im[Q_W-1:0];

  // Record writes
  always_comb begin
    rdiag_wr_o   = tok(OFF_DIV);
    rdiag_slot_o = tok_slot_i[BASE+OFF_DIV];
    rdiag_o      = RD_W'(root);
    invr_wr_o    = tok(OFF_INV);
    invr_slot_o  = tok_slot_i[BASE+OFF_INV];
    invr_o       = recip;
    roff_wr_o    = '0;
    roff_slot_o  = '0;
    q_wr_o       = '0;
    q_slot_o     = '0;
    for (int c = 0; c < int'(N_SCALE); c++) begin
      if (tok(OFF_OUT + c)) begin
        if (c < int'(N_TRAIL)) begin
          roff_wr_o[ROW+1+c] = 1'b1;
          roff_slot_o        = tok_slot_i[BASE+OFF_OUT+c];
        end else begin
          q_wr_o[c-N_TRAIL] = 1'b1;
          q_slot_o          = tok_slot_i[BASE+OFF_OUT+c];
        end
      end
    end
    roff_o.re = r_value_re;
    roff_o.im = r_value_im;
    q_o       = q_value;
  end

  if (N_TRAIL > 0) begin : g_update
    // Scaled values kept for the update lanes, with a bypass in the cycle they appear. The slot
    // index can name a slot past N_TRAIL, which reads as zero.
    logic signed [RO_W-1:0] r_re_q[R_SLOTS];
    logic signed [RO_W-1:0] r_im_q[R_SLOTS];
    logic signed [ Q_W-1:0] q_re_q[  N_ANT];
    logic signed [ Q_W-1:0] q_im_q[  N_ANT];
    logic signed [RO_W-1:0] r_re  [R_TABLE];
    logic signed [RO_W-1:0] r_im  [R_TABLE];
    logic signed [ Q_W-1:0] q_re  [  N_ANT];
    logic signed [ Q_W-1:0] q_im  [  N_ANT];

    always_ff @(posedge clk_i) begin
      for (int unsigned c = 0; c < N_TRAIL; c++) begin
        if (tok(OFF_OUT + c)) begin
          r_re_q[c] <= r_value_re;
          r_im_q[c] <= r_value_im;
        end
      end
      for (int unsigned r = 0; r < N_ANT; r++) begin
        if (tok(OFF_OUT + N_TRAIL + r)) begin
          q_re_q[r] <= q_value.re;
          q_im_q[r] <= q_value.im;
        end
      end
    end

    always_comb begin
      for (int unsigned c = 0; c < R_TABLE; c++) begin
        r_re[c] = '0;
        r_im[c] = '0;
      end
      for (int unsigned c = 0; c < N_TRAIL; c++) begin
        r_re[c] = tok(OFF_OUT + c) ? r_value_re : r_re_q[c];
        r_im[c] = tok(OFF_OUT + c) ? r_value_im : r_im_q[c];
      end
      for (int unsigned r = 0; r < N_ANT; r++) begin
        q_re[r] = tok(OFF_OUT + N_TRAIL + r) ? q_value.re : q_re_q[r];
        q_im[r] = tok(OFF_OUT + N_TRAIL + r) ? q_value.im : q_im_q[r];
      end
    end

    // Lane A: S[j][l] - conj(r[j]) r[l], next pivot first
    item_t a_item;
    item_t b_item;
    logic [ENTRY_W-1:0] b_entry;
    logic [R_INDEX_W-1:0] b_slot;
    logic [ROW_INDEX_W-1:0] b_row;

    logic signed [S_W-1:0] a_acc_re;
    logic signed [S_W-1:0] a_acc_im;
    logic signed [RO_W-1:0] a_u_re;
    logic signed [RO_W-1:0] a_u_im;
    logic signed [RO_W-1:0] a_v_re;
    logic signed [RO_W-1:0] a_v_im;
    logic signed [S_W-1:0] a_result_re;
    logic signed [S_W-1:0] a_result_im;
    logic [A_ITEMS-1:0][S_W-1:0] a_s_re;
    logic [A_ITEMS-1:0][S_W-1:0] a_s_im;

    // S entry of every item, so that the lane selects by item index, which stays below N_LANE_A
    always_comb begin
      a_item = item_at(OFF_OUT, N_LANE_A);
      for (int i = 0; i < int'(A_ITEMS); i++) begin
        a_s_re[i] = s_re_q[bank_index(a_item.odd)][A_ENTRY[i]];
        a_s_im[i] = s_im_q[bank_index(a_item.odd)][A_ENTRY[i]];
      end
    end

    always_comb begin
      a_acc_re = '0;
      a_acc_im = '0;
      a_u_re   = '0;
      a_u_im   = '0;
      a_v_re   = '0;
      a_v_im   = '0;
      if (a_item.valid) begin
        a_acc_re = a_s_re[a_item.index];
        a_acc_im = a_s_im[a_item.index];
        a_u_re   = r_re[A_U_SLOT[a_item.index]];
        a_u_im   = r_im[A_U_SLOT[a_item.index]];
        a_v_re   = r_re[A_V_SLOT[a_item.index]];
        a_v_im   = r_im[A_V_SLOT[a_item.index]];
      end
    end

    // Operands are registered before the lane's multipliers
    logic signed [ S_W-1:0] a_acc_re_q;
    logic signed [ S_W-1:0] a_acc_im_q;
    logic signed [RO_W-1:0] a_u_re_q;
    logic signed [RO_W-1:0] a_u_im_q;
    logic signed [RO_W-1:0] a_v_re_q;
    logic signed [RO_W-1:0] a_v_im_q;

    always_ff @(posedge clk_i) begin
      a_acc_re_q <= a_acc_re;
      a_acc_im_q <= a_acc_im;
      a_u_re_q   <= a_u_re;
      a_u_im_q   <= a_u_im;
      a_v_re_q   <= a_v_re;
      a_v_im_q   <= a_v_im;
    end

    dh_chan_update #(
        .ACC_W(S_W),
        .U_W  (RO_W),
        .V_W  (RO_W),
        .CONJ (1'b1)
    ) u_lane_a (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .acc_re_i   (a_acc_re_q),
        .acc_im_i   (a_acc_im_q),
        .u_re_i     (a_u_re_q),
        .u_im_i     (a_u_im_q),
        .v_re_i     (a_v_re_q),
        .v_im_i     (a_v_im_q),
        .result_re_o(a_result_re),
        .result_im_o(a_result_im)
    );

    // Lane B: T[j][r] - r[j] q[r], column by column
    logic signed [ T_W-1:0] b_acc_re;
    logic signed [ T_W-1:0] b_acc_im;
    logic signed [RO_W-1:0] b_u_re;
    logic signed [RO_W-1:0] b_u_im;
    logic signed [ Q_W-1:0] b_v_re;
    logic signed [ Q_W-1:0] b_v_im;
    logic signed [ T_W-1:0] b_result_re;
    logic signed [ T_W-1:0] b_result_im;

    always_comb begin
      b_item   = item_at(OFF_OUT + N_TRAIL, N_LANE_B);
      b_slot   = B_SLOT[b_item.index];
      b_row    = B_ROW[b_item.index];
      b_entry  = ENTRY_W'((ROW + 1) * N_ANT) + ENTRY_W'(b_item.index);
      b_acc_re = '0;
      b_acc_im = '0;
      b_u_re   = '0;
      b_u_im   = '0;
      b_v_re   = '0;
      b_v_im   = '0;
      if (b_item.valid) begin
        b_acc_re = t_re_q[bank_index(b_item.odd)][b_entry];
        b_acc_im = t_im_q[bank_index(b_item.odd)][b_entry];
        b_u_re   = r_re[b_slot];
        b_u_im   = r_im[b_slot];
        b_v_re   = q_re[b_row];
        b_v_im   = q_im[b_row];
      end
    end

    logic signed [ T_W-1:0] b_acc_re_q;
    logic signed [ T_W-1:0] b_acc_im_q;
    logic signed [RO_W-1:0] b_u_re_q;
    logic signed [RO_W-1:0] b_u_im_q;
    logic signed [ Q_W-1:0] b_v_re_q;
    logic signed [ Q_W-1:0] b_v_im_q;

    always_ff @(posedge clk_i) begin
      b_acc_re_q <= b_acc_re;
      b_acc_im_q <= b_acc_im;
      b_u_re_q   <= b_u_re;
      b_u_im_q   <= b_u_im;
      b_v_re_q   <= b_v_re;
      b_v_im_q   <= b_v_im;
    end

    dh_chan_update #(
        .ACC_W(T_W),
        .U_W  (RO_W),
        .V_W  (Q_W),
        .CONJ (1'b0)
    ) u_lane_b (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .acc_re_i   (b_acc_re_q),
        .acc_im_i   (b_acc_im_q),
        .u_re_i     (b_u_re_q),
        .u_im_i     (b_u_im_q),
        .v_re_i     (b_v_re_q),
        .v_im_i     (b_v_im_q),
        .result_re_o(b_result_re),
        .result_im_o(b_result_im)
    );

    // Writes into the next step's storage; item 0 of lane A is the next pivot, which goes by d_o.
    // The write enables are decoded a cycle ahead and registered, since each drives a whole entry.
    item_t a_done;
    item_t b_done;
    logic [N_TRI-1:0] s_en_d;
    logic [N_TRI-1:0] s_en_q;
    logic s_bank_d;
    logic s_bank_q;
    logic [N_ANT*N_ANT-1:0] t_en_d;
    logic [N_ANT*N_ANT-1:0] t_en_q;
    logic t_bank_d;
    logic t_bank_q;

    always_comb begin
      a_done   = item_at(OFF_OUT + LANE_DELAY - 1, N_LANE_A);
      b_done   = item_at(OFF_OUT + N_TRAIL + LANE_DELAY - 1, N_LANE_B);
      s_en_d   = '0;
      s_bank_d = 1'b0;
      if (a_done.valid && (a_done.index != '0)) begin
        s_en_d[A_ENTRY[a_done.index]] = 1'b1;
        s_bank_d = a_done.odd;
      end
      t_en_d   = '0;
      t_bank_d = 1'b0;
      if (b_done.valid) begin
        t_en_d[(ROW+1)*N_ANT+int'(b_done.index)] = 1'b1;
        t_bank_d = b_done.odd;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s_en_q   <= '0;
        s_bank_q <= 1'b0;
        t_en_q   <= '0;
        t_bank_q <= 1'b0;
      end else begin
        s_en_q   <= s_en_d;
        s_bank_q <= s_bank_d;
        t_en_q   <= t_en_d;
        t_bank_q <= t_bank_d;
      end
    end

    assign next_s_en_o   = s_en_q;
    assign next_s_bank_o = s_bank_q;
    assign next_t_en_o   = t_en_q;
    assign next_t_bank_o = t_bank_q;

    assign d_o           = a_result_re;
    assign next_s_re_o   = a_result_re;
    assign next_s_im_o   = a_result_im;
    assign next_t_re_o   = b_result_re;
    assign next_t_im_o   = b_result_im;

    // The next pivot is real
    `DH_ASSERT(PivotReal, tok_valid_i[BASE+PERIOD] |-> (a_result_im == '0))

    // Lane operands come from stored items and filled slots only
    `DH_ASSERT(LaneAItemStored, a_item.valid |-> (int'(a_item.index) < int'(N_LANE_A)))
    `DH_ASSERT(LaneASlotFilled,
               a_item.valid |-> ((int'(A_U_SLOT[a_item.index]) < int'(N_TRAIL)) &&
                                                  (int'(A_V_SLOT[a_item.index]) < int'(N_TRAIL))))
    `DH_ASSERT(LaneBSlotFilled, b_item.valid |-> (int'(b_slot) < int'(N_TRAIL)))
  end else begin : g_last
    assign d_o           = '0;
    assign next_s_en_o   = '0;
    assign next_s_bank_o = 1'b0;
    assign next_s_re_o   = '0;
    assign next_s_im_o   = '0;
    assign next_t_en_o   = '0;
    assign next_t_bank_o = 1'b0;
    assign next_t_re_o   = '0;
    assign next_t_im_o   = '0;
  end

  // The assertions index the token directly. Through tok(), the simulator reads the token's
  // current value instead of the sampled one, which checks the root one cycle early.
  `DH_ASSERT(RadicandFits, (tok_valid_i[BASE] && !floored) |-> (d_i < $signed
                           (S_W'(1) << RADICAND_W)))
  `DH_ASSERT(DiagonalAtFloor, tok_valid_i[BASE+OFF_DIV] |-> (root >= SQRT_W'(128)))
  `DH_ASSERT(DiagonalFitsRecord,
             tok_valid_i[BASE+OFF_DIV] |-> ((SQRT_W + 1)'(root) < ((SQRT_W + 1)'(1) << RD_W)))

endmodule
