// Scan of the training slots: reads every tone of a packet's training symbols together and prepares one
// step per tone for the window. A step carries the entering tone's first-level LS sums and the weight
// constants of the tone three behind it, which depend only on the tone map, so we form them from the map
// while the slot words are on their way. Reads are issued against free lookahead entries and the scan runs
// three steps past the band so that the last tones reach the window centre.
`include "dh_assert.svh"

module dh_est_channel_scan
  import dh_est_pkg::*;
  import dh_est_channel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass
    input logic                             start_i,
    input logic                             active_i,
    input logic [N_LTF-1:0][SLOT_IDX_W-1:0] slots_i,
    input logic [      3:0][     TAP_W-1:0] taps_i,

    // Tone map copy
    input  dh_est_tmap_wr_t  tmap_wr_i,
    output dh_est_train_e    tmap_train_o,
    output logic [TONE_AW:0] n_data_o,

    // Slot reads and release
    output logic                                            rd_en_o,
    output logic              [  N_LTF-1:0][SLOT_IDX_W-1:0] rd_index_o,
    output logic              [TONE_AW-1:0]                 rd_addr_o,
    input  dh_est_slot_word_t [  N_LTF-1:0]                 rd_data_i,
    output logic              [N_SLOTS-1:0]                 slot_release_o,

    // Steps for the window
    output logic  step_valid_o,
    output step_t step_o,
    input  logic  pop_i
);

  localparam int unsigned LOOK_COUNT_W = $clog2(LOOKAHEAD + 1);
  localparam int unsigned READ_STAGES = SLOT_RD_LAT;

  // Read path stage: one scan step on its way from the request to the lookahead buffer
  typedef struct packed {
    logic              valid;
    logic              in_band;
    logic              last;
    logic [STEP_W-1:0] step;
    logic              trained;
    logic              negate;
    dh_est_kind_e      centre_kind;
  } read_meta_t;

  if (SLOT_RD_LAT != 3) begin : g_latency_check
    $error(
        "dh_est_channel_scan forms the weight constants in three cycles, SLOT_RD_LAT is %0d",
        SLOT_RD_LAT
    );
  end

  // Tone map copy
  dh_est_kind_e                     map_kind;
  dh_est_train_e                    map_train;
  logic                             read_issue;
  logic          [      STEP_W-1:0] issue_step_q;
  logic          [LOOK_COUNT_W-1:0] look_credit_q;
  logic                             issue_in_band;

  assign issue_in_band = (issue_step_q < STEP_W'(N_TONES));
  assign read_issue = active_i && (issue_step_q < STEP_W'(STEPS)) && (look_credit_q != '0);

  dh_est_channel_tmap u_tmap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tmap_wr_i   (tmap_wr_i),
      .tmap_train_o(tmap_train_o),
      .rd_en_i     (read_issue && issue_in_band),
      .rd_addr_i   (TONE_AW'(issue_step_q)),
      .rd_kind_o   (map_kind),
      .rd_train_o  (map_train),
      .n_data_o    (n_data_o)
  );

  // Read requests, each against a lookahead entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_step_q  <= '0;
      look_credit_q <= '0;
    end else if (start_i) begin
      issue_step_q  <= '0;
      look_credit_q <= LOOK_COUNT_W'(LOOKAHEAD);
    end else begin
      if (read_issue) begin
        issue_step_q <= issue_step_q + 1'b1;
      end
      look_credit_q <= look_credit_q - LOOK_COUNT_W'(read_issue) + LOOK_COUNT_W'(pop_i);
    end
  end

  assign rd_en_o    = read_issue && issue_in_band;
  assign rd_index_o = slots_i;
  assign rd_addr_o  = TONE_AW'(issue_step_q);

  // Read path: training values and histories, weight sum, normalization
  read_meta_t   [READ_STAGES:1] meta_q;
  logic         [   WINDOW-1:0] trained_hist_q;
  dh_est_kind_e [  HALF_TAPS:0] kind_hist_q;
  logic         [   WSUM_W-1:0] weight_sum_q;
  logic                         map_trained;
  dh_est_kind_e                 map_kind_in_band;

  assign map_trained = meta_q[1].in_band && (map_train != DH_EST_TRAIN_NONE);
  assign map_kind_in_band = meta_q[1].in_band ? map_kind : DH_EST_KIND_NULL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q         <= '0;
      trained_hist_q <= '0;
      kind_hist_q    <= '{default: DH_EST_KIND_NULL};
      weight_sum_q   <= '0;
    end else if (start_i) begin
      meta_q         <= '0;
      trained_hist_q <= '0;
      kind_hist_q    <= '{default: DH_EST_KIND_NULL};
    end else begin
      // Stage 1: the request
      meta_q[1] <= '{
          valid: read_issue,
          in_band: issue_in_band,
          last: (issue_step_q == STEP_W'(STEPS - 1)),
          step: issue_step_q,
          trained: 1'b0,
          negate: 1'b0,
          centre_kind: DH_EST_KIND_NULL
      };

      // Stage 2: tone map entry, histories
      meta_q[2] <= meta_q[1];
      meta_q[2].trained <= map_trained;
      meta_q[2].negate <= (map_train == DH_EST_TRAIN_MINUS);
      if (meta_q[1].valid) begin
        trained_hist_q <= {trained_hist_q[WINDOW-2:0], map_trained};
        kind_hist_q    <= {kind_hist_q[HALF_TAPS-1:0], map_kind_in_band};
      end

      // Stage 3: weight sum of the tone HALF_TAPS behind
      meta_q[3] <= meta_q[2];
      meta_q[3].centre_kind <= kind_hist_q[HALF_TAPS];
      if (meta_q[2].valid) begin
        weight_sum_q <= weight_sum(trained_hist_q, taps_i);
      end
    end
  end

  // D = sum of c_|j| over the trained tones of the window, as four terms for a shallow adder tree. History
  // bit i is tone t - i, so the window centre is bit HALF_TAPS.
  function automatic logic [WSUM_W-1:0] weight_sum(input logic [WINDOW-1:0] trained,
                                                   input logic [3:0][TAP_W-1:0] taps);
    logic [3:0][WSUM_W-1:0] term;
    term[0] = trained[HALF_TAPS] ? WSUM_W'(taps[0]) : '0;
    for (int unsigned i = 1; i <= HALF_TAPS; i++) begin
      unique case ({
        trained[HALF_TAPS+i], trained[HALF_TAPS-i]
      })
        2'b00:   term[i] = '0;
        2'b11:   term[i] = WSUM_W'({taps[i], 1'b0});
        default: term[i] = WSUM_W'(taps[i]);
      endcase
    end
    return (term[0] + term[1]) + (term[2] + term[3]);
  endfunction

  // Normalization: e = 10 - floor(log2 D), Dn = D 2^e, and the reciprocal's start
  function automatic centre_t normalize(input logic [WSUM_W-1:0] sum);
    centre_t               centre;
    logic    [SHIFT_W-1:0] shift_amount;
    logic    [ WSUM_W-1:0] divisor;
    shift_amount = '0;
    for (int unsigned i = 0; i < WSUM_W; i++) begin
      if (sum[i]) begin
        shift_amount = SHIFT_W'(WSUM_W - 1 - i);
      end
    end
    divisor          = sum << shift_amount;
    centre           = '0;
    centre.zero      = (sum == '0);
    centre.shift     = centre.zero ? '0 : shift_amount;
    centre.divisor   = divisor;
    centre.divisor3  = (WSUM_W + 2)'(divisor) + (WSUM_W + 2)'({divisor, 1'b0});
    centre.remainder = WSUM_W'((WSUM_W + 1)'(1) << WSUM_W) - divisor;
    centre.exact     = (divisor == (WSUM_W'(1) << (WSUM_W - 1)));
    return centre;
  endfunction

  step_t               step_in;
  logic  [TONE_AW-1:0] centre_step;

  assign centre_step = TONE_AW'(meta_q[READ_STAGES].step - STEP_W'(HALF_TAPS));

  always_comb begin
    step_in = '0;
    step_in.last = meta_q[READ_STAGES].last;
    step_in.trained = meta_q[READ_STAGES].trained;
    step_in.pre = ls_first(slot_samples(rd_data_i), meta_q[READ_STAGES].negate);
    step_in.centre = normalize(weight_sum_q);
    step_in.centre.valid = (meta_q[READ_STAGES].step >= STEP_W'(HALF_TAPS));
    step_in.centre.kind = step_in.centre.valid ? meta_q[READ_STAGES].centre_kind : DH_EST_KIND_NULL;
    step_in.centre.tone = centre_step;
  end

  function automatic dh_est_samples_t [N_LTF-1:0] slot_samples(
      input dh_est_slot_word_t [N_LTF-1:0] words);
    dh_est_samples_t [N_LTF-1:0] samples;
    for (int unsigned n = 0; n < N_LTF; n++) begin
      samples[n] = words[n].samples;
    end
    return samples;
  endfunction

  // Training slots are released once the last tone's words are in
  logic [N_SLOTS-1:0] release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= '0;
      if (meta_q[READ_STAGES].valid && meta_q[READ_STAGES].in_band
          && (meta_q[READ_STAGES].step == STEP_W'(N_TONES - 1))) begin
        for (int unsigned n = 0; n < N_LTF; n++) begin
          release_q[slots_i[n]] <= 1'b1;
        end
      end
    end
  end

  assign slot_release_o = release_q;

  // Ownership: the group's slots are read only before their one release
  logic released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else if (start_i) begin
      released_q <= 1'b0;
    end else if (release_q != '0) begin
      released_q <= 1'b1;
    end
  end

  // Lookahead buffer
  logic [LOOK_COUNT_W-1:0] look_count;

  dh_est_channel_fifo #(
      .DEPTH(LOOKAHEAD),
      .WIDTH($bits(step_t))
  ) u_lookahead (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (meta_q[READ_STAGES].valid),
      .data_i (step_in),
      .pop_i  (pop_i),
      .valid_o(step_valid_o),
      .data_o (step_o),
      .count_o(look_count)
  );

  `DH_ASSERT(LookCreditInRange, (32'(look_credit_q) + 32'(look_count)) <= LOOKAHEAD)
  `DH_ASSERT(NoStepOverrun, meta_q[READ_STAGES].valid |-> ((32'(look_count) < LOOKAHEAD) || pop_i))
  `DH_ASSERT(
      ReadTone,
      (meta_q[READ_STAGES].valid && meta_q[READ_STAGES].in_band) |-> (rd_data_i[0].tone == TONE_AW'(meta_q[READ_STAGES].step)))
  `DH_ASSERT(NoReadOutsidePass, rd_en_o |-> active_i)
  logic [READ_STAGES:1] meta_valid;

  for (genvar i = 1; i <= READ_STAGES; i++) begin : g_meta_valid
    assign meta_valid[i] = meta_q[i].valid;
  end

  `DH_ASSERT(NoReadAfterRelease, rd_en_o |-> !released_q)
  `DH_ASSERT(ReleaseOnce, (release_q != '0) |-> !released_q)
  `DH_ASSERT(ReleaseBeforeNextPass,
             start_i |-> (released_q || (release_q != '0) || (issue_step_q == '0)))
  `DH_ASSERT(StartEmpty, start_i |-> ((look_count == '0) && (meta_valid == '0)))

endmodule
