// Channel pass: reads a packet's training slots together tone by tone, forms the LS sums, smooths them
// over a seven-tone window, normalizes each tone by its weight sum and sends the data tones on m_chan,
// one column per beat. Pilot tones go through the same column datapath into the pilot references, and the
// slope constants and the noise variance are formed by sequential dividers beside the scan. Columns are
// issued only against output credits, so nothing in the datapath stalls and m_chan alone paces the pass.
`include "dh_assert.svh"

module dh_est_channel
  import dh_pkg::IQ_W;
  import dh_pkg::TONE_W;
  import dh_pkg::COL_W;
  import dh_pkg::NVAR_W;
  import dh_pkg::dh_iq_t;
  import dh_est_pkg::*;
  import dh_est_channel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Training groups
    input  logic                           train_valid_i,
    output logic                           train_ready_o,
    input  dh_est_train_desc_t             train_desc_i,
    input  dh_est_cfg_t        [N_CTX-1:0] ctx_cfg_i,
    input  logic               [N_CTX-1:0] ctx_busy_i,
    input  logic                           ctx_oldest_i,

    // Tone map copy
    input  dh_est_tmap_wr_t tmap_wr_i,
    input  logic            tmap_busy_i,
    output dh_est_train_e   tmap_train_o,

    // Slot reads and release
    output logic                                            rd_en_o,
    output logic              [  N_LTF-1:0][SLOT_IDX_W-1:0] rd_index_o,
    output logic              [TONE_AW-1:0]                 rd_addr_o,
    input  dh_est_slot_word_t [  N_LTF-1:0]                 rd_data_i,
    output logic              [N_SLOTS-1:0]                 slot_release_o,

    // Channel set
    output logic                                 m_chan_tvalid_o,
    input  logic                                 m_chan_tready_i,
    output logic [                SAMPLES_W-1:0] m_chan_tdata_o,
    output logic [$bits(dh_est_chan_user_t)-1:0] m_chan_tuser_o,
    output logic                                 m_chan_tlast_o,

    // Results for the pilot and data passes
    output dh_est_pilot_wr_t   pilot_wr_o,
    output dh_est_packet_t     packet_o,
    output logic               set_sent_o,
    output logic               set_sent_ctx_o,
    output logic               set_empty_o,
    output dh_est_channel_ev_t ev_o
);

  localparam int unsigned OUT_DEPTH = COLUMN_LAT + 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_SCAN,
    PASS_DRAIN,
    PASS_CONSTANTS,
    PASS_SENDING
  } pass_state_e;

  typedef struct packed {
    logic               last;
    logic [COL_W-1:0]   col;
    logic [TONE_AW-1:0] tone;
    dh_est_samples_t    samples;
  } beat_t;

  // Pass state
  pass_state_e                              state_q;
  logic                                     ctx_q;
  logic        [ N_LTF-1:0][SLOT_IDX_W-1:0] slots_q;
  logic        [       3:0][     TAP_W-1:0] taps_q;
  logic        [ N_ANT-1:0]                 stream_signs_q;
  logic        [ TONE_AW:0]                 n_data_q;
  logic                                     noise_ready_q;
  logic        [NVAR_W-1:0]                 noise_q;
  logic                                     sent_q;
  // The channel pass reads only its own fields of the snapshot
  /* verilator lint_off UNUSEDSIGNAL */
  dh_est_cfg_t                              cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     pass_start;
  logic                                     tlast_accept;
  logic                                     scan_complete;
  logic                                     columns_in_flight;

  assign cfg = ctx_cfg_i[train_desc_i.ctx];
  assign train_ready_o = (state_q == PASS_IDLE);
  assign pass_start = train_valid_i && train_ready_o;

  // The registers offer every legal TMAP_DATA write, and the copy takes it unless the ingress holds a
  // packet
  dh_est_tmap_wr_t tmap_taken;

  always_comb begin
    tmap_taken    = tmap_wr_i;
    tmap_taken.we = tmap_wr_i.we && !tmap_busy_i;
  end

  // Scan of the training slots
  logic  [TONE_AW:0] tmap_n_data;
  logic              look_valid;
  step_t             look_head;
  logic              shift;

  dh_est_channel_scan u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (pass_start),
      .active_i      (state_q == PASS_SCAN),
      .slots_i       (slots_q),
      .taps_i        (taps_q),
      .tmap_wr_i     (tmap_taken),
      .tmap_train_o  (tmap_train_o),
      .n_data_o      (tmap_n_data),
      .rd_en_o       (rd_en_o),
      .rd_index_o    (rd_index_o),
      .rd_addr_o     (rd_addr_o),
      .rd_data_i     (rd_data_i),
      .slot_release_o(slot_release_o),
      .step_valid_o  (look_valid),
      .step_o        (look_head),
      .pop_i         (shift)
  );

  // Pass control
  logic shifted_last_q;
  logic packet_seen;

  assign packet_seen  = packet_o.valid;
  assign tlast_accept = m_chan_tvalid_o && m_chan_tready_i && m_chan_tlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PASS_IDLE;
      ctx_q          <= 1'b0;
      slots_q        <= '0;
      taps_q         <= '0;
      stream_signs_q <= '0;
      n_data_q       <= '0;
      sent_q         <= 1'b0;
    end else begin
      if (tlast_accept) begin
        sent_q <= 1'b1;
      end
      unique case (state_q)
        PASS_IDLE: begin
          if (pass_start) begin
            ctx_q          <= train_desc_i.ctx;
            slots_q        <= train_desc_i.slots;
            taps_q         <= cfg.smooth_en ? cfg.taps : {{3{TAP_W'(0)}}, TAP_W'(1)};
            stream_signs_q <= cfg.stream_signs;
            n_data_q       <= tmap_n_data;
            sent_q         <= 1'b0;
            state_q        <= PASS_SCAN;
          end
        end
        PASS_SCAN: begin
          if (scan_complete) begin
            state_q <= PASS_DRAIN;
          end
        end
        PASS_DRAIN: begin
          if (!columns_in_flight) begin
            state_q <= PASS_CONSTANTS;
          end
        end
        PASS_CONSTANTS: begin
          if (packet_seen) begin
            if ((n_data_q == '0) || sent_q || tlast_accept) begin
              state_q <= PASS_IDLE;
            end else begin
              state_q <= PASS_SENDING;
            end
          end
        end
        PASS_SENDING: begin
          if (tlast_accept) begin
            state_q <= PASS_IDLE;
          end
        end
        default: state_q <= PASS_IDLE;
      endcase
    end
  end

  // Noise variance
  logic noise_done;
  logic [NVAR_W-1:0] noise_value;
  logic noise_saturated;

  dh_est_channel_noise u_noise (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (pass_start),
      .noise_sum_i   (train_desc_i.noise_sum),
      .noise_count_i (train_desc_i.noise_count),
      .use_register_i(cfg.noise_reg),
      .register_i    (cfg.noise_var),
      .done_o        (noise_done),
      .value_o       (noise_value),
      .saturated_o   (noise_saturated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_ready_q <= 1'b0;
      noise_q       <= '0;
    end else if (pass_start) begin
      noise_ready_q <= 1'b0;
    end else if (noise_done) begin
      noise_ready_q <= 1'b1;
      noise_q       <= noise_value;
    end
  end

  // Window centre: one column per cycle for data and pilot tones
  // The reciprocal's operands in the centre stay inside the smoothing unit
  /* verilator lint_off UNUSEDSIGNAL */
  centre_t                   centre;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      centre_busy_q;
  logic    [      COL_W-1:0] col_q;
  logic                      centre_last_data_q;
  logic    [PILOT_IDX_W-1:0] centre_pilot_q;
  logic    [      TONE_AW:0] data_seen_q;
  logic    [OUT_COUNT_W-1:0] out_credit_q;
  logic                      column_issue;
  logic                      last_column;
  logic                      centre_data;
  logic                      centre_pilot;
  logic                      head_needs_columns;
  logic                      head_pilot;
  logic                      head_data;
  logic    [PILOT_IDX_W-1:0] pilot_next;
  logic                      chan_accept;

  assign centre_data = (centre.kind == DH_EST_KIND_DATA);
  assign centre_pilot = (centre.kind == DH_EST_KIND_PILOT);
  assign column_issue = centre_busy_q && noise_ready_q && (centre_pilot || (out_credit_q != '0));
  assign last_column = (col_q == COL_W'(N_ANT - 1));
  assign head_pilot = look_head.centre.valid && (look_head.centre.kind == DH_EST_KIND_PILOT);
  assign head_data = look_head.centre.valid && (look_head.centre.kind == DH_EST_KIND_DATA);
  assign head_needs_columns = head_pilot || head_data;
  assign shift = (state_q == PASS_SCAN) && look_valid && !shifted_last_q
      && (!centre_busy_q || (column_issue && last_column));
  assign scan_complete = shifted_last_q && !centre_busy_q;
  assign chan_accept = m_chan_tvalid_o && m_chan_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centre_busy_q      <= 1'b0;
      col_q              <= '0;
      centre_last_data_q <= 1'b0;
      centre_pilot_q     <= '0;
      data_seen_q        <= '0;
      shifted_last_q     <= 1'b0;
    end else if (pass_start) begin
      centre_busy_q  <= 1'b0;
      col_q          <= '0;
      data_seen_q    <= '0;
      shifted_last_q <= 1'b0;
    end else begin
      if (column_issue) begin
        col_q <= last_column ? '0 : col_q + 1'b1;
        if (last_column) begin
          centre_busy_q <= 1'b0;
        end
      end
      if (shift) begin
        centre_busy_q      <= head_needs_columns;
        centre_last_data_q <= head_data && ((data_seen_q + 1'b1) == n_data_q);
        centre_pilot_q     <= pilot_next;
        shifted_last_q     <= look_head.last;
        if (head_data) begin
          data_seen_q <= data_seen_q + 1'b1;
        end
      end
    end
  end

  // Output credits: free output entries less the data columns in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_credit_q <= OUT_COUNT_W'(OUT_DEPTH);
    end else begin
      out_credit_q <= out_credit_q - OUT_COUNT_W'(column_issue && centre_data)
          + OUT_COUNT_W'(chan_accept);
    end
  end

  // Weighted sums and reciprocals
  num_iq_t [N_ANT-1:0] num;
  logic [RECIP_W-1:0] recip;

  dh_est_channel_smooth u_smooth (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (pass_start),
      .shift_i (shift),
      .step_i  (look_head),
      .centre_o(centre),
      .taps_i  (taps_q),
      .issue_i (column_issue),
      .col_i   (col_q),
      .num_o   (num),
      .recip_o (recip)
  );

  // Columns in flight
  column_t [COLUMN_LAT-1:0] column_q;
  logic    [COLUMN_LAT-1:0] column_valid_q;
  column_t                  column_in;

  assign column_in = '{
          data: centre_data,
          pilot: centre_pilot,
          tone: centre.tone,
          col: col_q,
          last_col: last_column,
          negate: stream_signs_q[ANT_W'(col_q)],
          tlast: centre_data && centre_last_data_q && last_column,
          zero: centre.zero,
          pilot_index: centre_pilot_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_valid_q <= '0;
    end else begin
      column_valid_q <= {column_valid_q[COLUMN_LAT-2:0], column_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    column_q <= {column_q[COLUMN_LAT-2:0], column_in};
  end

  assign columns_in_flight = |column_valid_q;

  // Scale, round and saturate
  dh_iq_t  [N_ANT-1:0] h;
  logic                h_saturated;
  column_t             done_column;
  logic                done_valid;

  assign done_column = column_q[COLUMN_LAT-1];
  assign done_valid  = column_valid_q[COLUMN_LAT-1];

  dh_est_channel_scale u_scale (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (column_valid_q[SMOOTH_LAT-1] && !column_q[SMOOTH_LAT-1].zero),
      .num_i      (num),
      .recip_i    (recip),
      .h_o        (h),
      .saturated_o(h_saturated)
  );

  // Pilot references and constants
  dh_est_channel_pilots u_pilots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (pass_start),
      .ctx_i         (ctx_q),
      .record_i      (shift && head_pilot),
      .record_tone_i (look_head.centre.tone),
      .next_index_o  (pilot_next),
      .column_valid_i(done_valid && done_column.pilot),
      .column_i      (done_column.col),
      .last_column_i (done_column.last_col),
      .negate_i      (done_column.negate),
      .column_index_i(done_column.pilot_index),
      .column_tone_i (done_column.tone),
      .h_i           (h),
      .finish_i      ((state_q == PASS_DRAIN) && !columns_in_flight),
      .pilot_wr_o    (pilot_wr_o),
      .packet_o      (packet_o)
  );

  // Output buffer and m_chan
  beat_t                   beat_in;
  beat_t                   head;
  logic                    out_valid;
  logic  [OUT_COUNT_W-1:0] out_count;
  logic                    offered_q;
  logic                    tlast_hold;
  logic                    tlast_hold_q;

  assign beat_in = '{
          last: done_column.tlast,
          col: done_column.col,
          tone: done_column.tone,
          samples: h
      };

  dh_est_channel_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (done_valid && done_column.data),
      .data_i (beat_in),
      .pop_i  (chan_accept),
      .valid_o(out_valid),
      .data_o (head),
      .count_o(out_count)
  );

  // The set's TLAST waits while the other context holds an older packet. The hold is registered: it can
  // only end late by a cycle, because a context taken meanwhile is younger than ours.
  assign tlast_hold = ctx_busy_i[!ctx_q] && (ctx_oldest_i != ctx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlast_hold_q <= 1'b1;
    end else begin
      tlast_hold_q <= tlast_hold;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= m_chan_tvalid_o && !m_chan_tready_i;
    end
  end

  assign m_chan_tvalid_o = out_valid && (!head.last || !tlast_hold_q || offered_q);
  assign m_chan_tdata_o = head.samples;
  assign m_chan_tuser_o = dh_est_chan_user_t'{
          nvar: noise_q,
          col: head.col,
          tone: TONE_W'(head.tone)
      };
  assign m_chan_tlast_o = head.last;

  // Set sent, events
  logic               empty_sent_q;
  logic               empty_done;
  dh_est_channel_ev_t ev_q;
  logic               saturated_acc_q;
  logic               tone_saturated;

  assign empty_done = (state_q == PASS_CONSTANTS) && packet_seen && (n_data_q == '0);
  assign tone_saturated = h_saturated || ((done_column.col != '0) && saturated_acc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_sent_q    <= 1'b0;
      ev_q            <= '0;
      saturated_acc_q <= 1'b0;
    end else begin
      empty_sent_q <= empty_done;
      if (done_valid) begin
        saturated_acc_q <= tone_saturated;
      end
      ev_q.set_sent <= tlast_accept || empty_done;
      ev_q.no_trained <= done_valid && done_column.data && done_column.last_col && done_column.zero;
      ev_q.saturation <= (done_valid && done_column.last_col && tone_saturated) || noise_saturated;
      ev_q.noise_valid <= noise_done;
      ev_q.noise <= noise_value;
    end
  end

  // A set is sent at the edge that accepts its TLAST beat, an empty set the cycle after its constants
  assign set_sent_o     = tlast_accept || empty_sent_q;
  assign set_sent_ctx_o = ctx_q;
  assign set_empty_o    = empty_sent_q;
  assign ev_o           = ev_q;

  // Checks
  `DH_ASSERT_STABLE(ChanStable, m_chan_tvalid_o, m_chan_tready_i, {m_chan_tdata_o, m_chan_tuser_o,
                                                                   m_chan_tlast_o})
  `DH_ASSERT(TlastOrder, (m_chan_tvalid_o && m_chan_tlast_o && !offered_q) |-> !tlast_hold)
  `DH_ASSERT(TrainStable, (train_valid_i && !train_ready_o) |=> train_valid_i)
  `DH_ASSERT(OwnContextBusy, (m_chan_tvalid_o && m_chan_tlast_o) |-> ctx_busy_i[ctx_q])
  // A context stays taken from its group's queueing to the end of its pass, so no result lands in a
  // context taken since
  `DH_ASSERT(QueuedGroupHeld, train_valid_i |-> ctx_busy_i[train_desc_i.ctx])
  `DH_ASSERT(PassHoldsContext, (state_q != PASS_IDLE) |-> ctx_busy_i[ctx_q])
  `DH_ASSERT(MapWrittenOnlyIdle, tmap_taken.we |-> (ctx_busy_i == '0))
  `DH_ASSERT(BeatsOnlyInPass, out_valid |-> (state_q != PASS_IDLE))
  `DH_ASSERT(OutCreditInRange, (32'(out_credit_q) + 32'(out_count)) <= OUT_DEPTH)
  `DH_ASSERT(OneSaturationEvent,
             !(noise_saturated && done_valid && done_column.last_col && tone_saturated))
  `DH_ASSERT(NoiseBeforeColumns, column_issue |-> noise_ready_q)
  `DH_ASSERT(PassEndsEmpty,
             (state_q == PASS_IDLE) |-> (!out_valid && !look_valid && !columns_in_flight))
  `DH_ASSERT(TlastIsLastData, (done_valid && done_column.tlast) |-> (data_seen_q == n_data_q))
  `DH_COVER(TlastHeld, out_valid && head.last && tlast_hold_q && !offered_q)
  `DH_COVER(ToneWithoutTraining, done_valid && done_column.data && done_column.zero)
  `DH_COVER(ToneSaturated, done_valid && done_column.last_col && tone_saturated)

  for (genvar a = 0; a < N_LTF; a++) begin : g_slot_check
    for (genvar b = a + 1; b < N_LTF; b++) begin : g_pair
      `DH_ASSERT(DistinctSlots, pass_start |-> (train_desc_i.slots[a] != train_desc_i.slots[b]))
    end
  end

endmodule
