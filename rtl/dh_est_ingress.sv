// Ingress: symbol and packet rules, slot and context allocation, slot writes, noise sums and the queues.
// An accepted beat is registered with its tone check and tone map entry, and the packet rules run on that
// register a cycle later: a symbol is classified at its first beat and settled at its TLAST beat. TREADY and
// the context take are decided at the port from flops and the beat's flags, looking through the registered
// beat, so no rule sits between the FFT pins and a flop. A packet's training group is queued once the sum
// of its noise power is out of the noise pipeline.
`include "dh_assert.svh"

module dh_est_ingress
  import dh_pkg::TONE_W;
  import dh_pkg::TAG_W;
  import dh_est_pkg::*;
(
    input logic clk_i,
    // Only the assertions' disable condition and the reset gating of TREADY sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // FFT symbols
    input  logic                                s_fft_tvalid_i,
    output logic                                s_fft_tready_o,
    input  logic [               SAMPLES_W-1:0] s_fft_tdata_i,
    input  logic [$bits(dh_est_fft_user_t)-1:0] s_fft_tuser_i,
    input  logic                                s_fft_tlast_i,

    // Configuration and tone map
    input  dh_est_cfg_t     cfg_i,
    input  dh_est_tmap_wr_t tmap_wr_i,
    output dh_est_kind_e    tmap_kind_o,
    output logic            tmap_noise_o,
    input  logic            close_i,

    // Slots
    input  logic                               slot_free_valid_i,
    input  logic              [SLOT_IDX_W-1:0] slot_free_index_i,
    output logic                               slot_alloc_o,
    output logic                               slot_wr_en_o,
    output logic              [SLOT_IDX_W-1:0] slot_wr_index_o,
    output logic              [   TONE_AW-1:0] slot_wr_addr_o,
    output dh_est_slot_word_t                  slot_wr_data_o,
    output logic              [   N_SLOTS-1:0] slot_release_o,
    input  logic                               slots_in_use_i,

    // Contexts
    output logic                    ctx_take_o,
    output logic                    ctx_take_id_o,
    input  logic                    ctx_release_i,
    input  logic                    ctx_release_id_i,
    output dh_est_cfg_t [N_CTX-1:0] ctx_cfg_o,
    output logic        [N_CTX-1:0] ctx_busy_o,
    output logic                    ctx_oldest_o,

    // Queues
    output logic               train_valid_o,
    input  logic               train_ready_i,
    output dh_est_train_desc_t train_desc_o,
    output logic               data_valid_o,
    input  logic               data_ready_i,
    output dh_est_data_desc_t  data_desc_o,

    output logic               tmap_busy_o,
    output dh_est_ingress_ev_t ev_o
);

  localparam int unsigned LTF_CNT_W = $clog2(N_LTF + 1);
  localparam int unsigned TONES_CNT_W = TONE_AW + 1;
  localparam int unsigned SYMBOL_W = 16;
  localparam logic [TONE_AW-1:0] LAST_TONE = TONE_AW'(N_TONES - 1);
  // Room for every slot and every end marker, rounded up to a power of two so that no pointer value
  // reads past the end of the array
  localparam int unsigned DATA_DEPTH = 1 << $clog2(N_SLOTS + N_CTX);
  localparam int unsigned DATA_PTR_W = $clog2(DATA_DEPTH);
  localparam int unsigned DATA_FILL_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned TRAIN_DEPTH = N_CTX;
  localparam int unsigned TRAIN_PTR_W = $clog2(TRAIN_DEPTH);
  localparam int unsigned TRAIN_FILL_W = $clog2(TRAIN_DEPTH + 1);

  if (N_TONES < 2) begin : g_tones_check
    $error("dh_est_ingress takes a one-beat symbol for malformed and needs N_TONES of 2 or more");
  end

  typedef enum logic [1:0] {
    PKT_NONE  = 2'd0,
    PKT_TRAIN = 2'd1,
    PKT_OPEN  = 2'd2,
    PKT_BAD   = 2'd3
  } packet_state_e;

  typedef enum logic [1:0] {
    SYM_DROP  = 2'd0,
    SYM_TRAIN = 2'd1,
    SYM_DATA  = 2'd2
  } symbol_mode_e;

  typedef struct packed {
    logic         noise;
    dh_est_kind_e kind;
  } tone_info_t;

  typedef logic [N_LTF-1:0][SLOT_IDX_W-1:0] train_slots_t;


  function automatic logic [DATA_PTR_W-1:0] data_ptr_next(input logic [DATA_PTR_W-1:0] ptr);
    return (ptr == DATA_PTR_W'(DATA_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  dh_est_fft_user_t user;
  assign user = dh_est_fft_user_t'(s_fft_tuser_i);

  // Symbol state
  logic                            in_symbol_q;
  logic          [    TONE_AW-1:0] expected_q;
  symbol_mode_e                    sym_mode_q;
  logic                            malformed_q;
  logic          [ SLOT_IDX_W-1:0] sym_slot_q;
  logic          [   SYMBOL_W-1:0] sym_index_q;
  logic          [TONES_CNT_W-1:0] data_tones_q;
  logic          [PILOT_CNT_W-1:0] pilot_tones_q;
  logic                            close_pending_q;

  // Packet state
  packet_state_e                   pkt_q;
  logic                            pkt_ctx_q;
  logic          [      TAG_W-1:0] pkt_tag_q;
  logic          [  LTF_CNT_W-1:0] ltf_q;
  train_slots_t                    train_slots_q;
  logic          [    N_SLOTS-1:0] pkt_mask_q;
  logic          [   SYMBOL_W-1:0] next_symbol_q;

  // Contexts
  logic          [      N_CTX-1:0] ctx_busy_q;
  logic                            next_ctx_q;
  dh_est_cfg_t   [      N_CTX-1:0] ctx_cfg_q;
  logic          [      N_CTX-1:0] self_free_q;
  logic                            held_q;

  // Next state
  logic                            in_symbol_d;
  logic          [    TONE_AW-1:0] expected_d;
  symbol_mode_e                    sym_mode_d;
  logic                            malformed_d;
  logic          [ SLOT_IDX_W-1:0] sym_slot_d;
  logic          [   SYMBOL_W-1:0] sym_index_d;
  logic          [TONES_CNT_W-1:0] data_tones_d;
  logic          [PILOT_CNT_W-1:0] pilot_tones_d;
  logic                            close_pending_d;
  packet_state_e                   pkt_d;
  logic                            pkt_ctx_d;
  logic          [      TAG_W-1:0] pkt_tag_d;
  logic          [  LTF_CNT_W-1:0] ltf_d;
  train_slots_t                    train_slots_d;
  logic          [    N_SLOTS-1:0] pkt_mask_d;
  logic                            release_pkt;
  logic                            release_one;
  logic          [    N_SLOTS-1:0] slot_now_mask;
  logic          [   SYMBOL_W-1:0] next_symbol_d;
  logic          [      N_CTX-1:0] ctx_busy_d;
  logic          [      N_CTX-1:0] self_free_d;
  logic                            held_d;

  // Beat at the port
  logic                            accept;
  logic                            port_first;
  logic                            port_tone_ok;
  logic                            port_tlast_fault;

  assign port_first       = !in_symbol_q;
  assign accept           = s_fft_tvalid_i && s_fft_tready_o;
  assign port_tone_ok     = (user.tone == TONE_W'(expected_q));
  assign port_tlast_fault = (s_fft_tlast_i != (expected_q == LAST_TONE));

  // Accepted beat, for the packet rules in the next cycle
  logic                          beat_valid_q;
  logic                          beat_first_q;
  logic                          beat_flag_first_q;
  logic                          beat_flag_train_q;
  logic            [  TAG_W-1:0] beat_tag_q;
  logic                          beat_last_q;
  logic                          beat_tone_ok_q;
  logic                          beat_tlast_fault_q;
  logic                          beat_ctx_q;
  logic            [TONE_AW-1:0] beat_tone_q;
  dh_est_samples_t               beat_samples_q;
  tone_info_t                    beat_info_q;

  // Packet rules on the registered beat
  logic                          beat;
  logic                          first_beat;
  logic                          symbol_end;
  logic                          checking;
  logic                          malformed_now;
  logic                          proc_in_symbol_q;

  assign beat          = beat_valid_q;
  assign first_beat    = beat_first_q;
  assign symbol_end    = beat && beat_last_q;
  assign checking      = first_beat || !malformed_q;
  assign malformed_now = !checking || !beat_tone_ok_q || beat_tlast_fault_q;

  // Tone map copy: control state, reset to all null, so it sits in flops rather than a RAM
  tone_info_t [N_TONES-1:0] tmap_q;
  tone_info_t               tmap_entry;
  tone_info_t               prefetch_q;
  tone_info_t               readback_q;

  assign tmap_entry.noise = tmap_wr_i.entry.noise;
  assign tmap_entry.kind  = tmap_wr_i.entry.kind;

  // The registers offer every legal TMAP_DATA write, and the copies take it unless a packet is held. The
  // hold is formed here, late in the cycle from the FFT handshake, so it gates the write here.
  logic tmap_we;

  assign tmap_we = tmap_wr_i.we && !held_d;

  // Entry of the next expected tone. Both candidates are read from flops, so the beat handshake only
  // steers the last mux, and a write at this edge is forwarded.
  logic       [TONE_AW-1:0] next_tone;
  tone_info_t               entry_next;
  tone_info_t               entry_zero;
  tone_info_t               prefetch_d;

  assign next_tone = expected_q + 1'b1;

  always_comb begin
    entry_next = tmap_q[next_tone];
    entry_zero = tmap_q[0];
    prefetch_d = prefetch_q;
    if (tmap_we && (tmap_wr_i.index == next_tone)) begin
      entry_next = tmap_entry;
    end
    if (tmap_we && (tmap_wr_i.index == '0)) begin
      entry_zero = tmap_entry;
    end
    if (tmap_we && (tmap_wr_i.index == expected_q)) begin
      prefetch_d = tmap_entry;
    end
    if (accept) begin
      prefetch_d = s_fft_tlast_i ? entry_zero : entry_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmap_q     <= '0;
      prefetch_q <= '0;
      readback_q <= '0;
    end else begin
      if (tmap_we) begin
        tmap_q[tmap_wr_i.index] <= tmap_entry;
      end
      prefetch_q <= prefetch_d;
      readback_q <= tmap_q[tmap_wr_i.index];
    end
  end

  assign tmap_kind_o  = readback_q.kind;
  assign tmap_noise_o = readback_q.noise;

  // Packet close, after the beats accepted up to its write edge. The close comes from a register a cycle
  // after its write, in step with the beat accepted at that edge, so it acts after that beat and waits
  // for the TLAST of a symbol still in progress.
  logic close_late;
  logic close_after;
  logic in_symbol_after;

  assign in_symbol_after = beat ? !beat_last_q : proc_in_symbol_q;
  assign close_late = close_pending_q || close_i;
  assign close_after = close_late && !in_symbol_after;
  assign close_pending_d = close_late && in_symbol_after;

  // First beat classification
  logic                  opening;
  logic                  take;
  logic                  alloc;
  logic [SLOT_IDX_W-1:0] slot_now;
  logic                  want_train;
  logic                  want_data;
  logic                  needs_slot;
  logic                  start_ok;
  logic                  ends_packet;
  logic                  early_end;

  assign opening = beat_flag_first_q && beat_flag_train_q;
  assign want_train = !beat_flag_first_q && beat_flag_train_q && (pkt_q == PKT_TRAIN);
  assign want_data = !beat_flag_first_q && !beat_flag_train_q && (pkt_q == PKT_OPEN);
  assign needs_slot = opening || want_train || want_data;
  // A one-beat symbol is malformed and dropped at once, so it takes no slot. Every slot taken is then
  // for a symbol that goes on, and the beat behind it at the port is no first beat.
  assign alloc = beat && first_beat && needs_slot && !beat_last_q;

  // Start condition at the port for each combination of the flags, on the packet state after the
  // registered beat, so TUSER only steers the last mux
  logic slot_ok;
  logic start_ok_open;
  logic start_ok_train;
  logic start_ok_data;

  assign slot_ok        = slot_free_valid_i;
  assign start_ok_open  = slot_ok && !ctx_busy_q[next_ctx_q];
  assign start_ok_train = (pkt_d != PKT_TRAIN) || slot_ok;
  assign start_ok_data  = (pkt_d != PKT_OPEN) || slot_ok;

  always_comb begin
    unique case ({
      user.first, user.train
    })
      2'b11:   start_ok = start_ok_open;
      2'b10:   start_ok = 1'b1;
      2'b01:   start_ok = start_ok_train;
      default: start_ok = start_ok_data;
    endcase
  end

  // Without a beat offered the flags are not looked at, so TREADY stays known while TUSER is idle
  assign s_fft_tready_o = rst_ni && (in_symbol_q || !s_fft_tvalid_i || start_ok);

  assign ends_packet = beat_flag_first_q || (beat_flag_train_q && (pkt_q == PKT_OPEN)) ||
      (!beat_flag_train_q && (pkt_q == PKT_TRAIN));
  assign early_end = beat && first_beat && ends_packet;

  // Context take at the accepting edge, from flops and the beat's flags, because it reaches the tone map
  // refusal in the same cycle
  assign take = rst_ni && s_fft_tvalid_i && port_first && user.first && user.train && start_ok_open;

  // Slot of the symbol at this beat, and the release of the packet's training slots or of this one. The
  // packet mask already holds the slot of a training symbol in progress, so every release is a mask from
  // flops gated by the rules.
  assign slot_now = first_beat ? slot_free_index_i : sym_slot_q;

  always_comb begin
    slot_now_mask = '0;
    slot_now_mask[slot_now] = 1'b1;
  end


  // Symbol and packet rules
  symbol_mode_e            mode_now;
  logic                    group_capture;
  logic                    ev_bad;
  logic                    ev_no_packet;
  logic                    ev_dropped;
  logic                    nz_first;
  logic                    nz_last;
  logic              [1:0] push_valid_d;
  dh_est_data_desc_t [1:0] push_desc_d;
  dh_est_data_desc_t       data_entry;
  dh_est_data_desc_t       end_entry;

  always_comb begin
    pkt_d             = pkt_q;
    pkt_ctx_d         = pkt_ctx_q;
    pkt_tag_d         = pkt_tag_q;
    ltf_d             = ltf_q;
    train_slots_d     = train_slots_q;
    pkt_mask_d        = pkt_mask_q;
    release_pkt       = 1'b0;
    release_one       = 1'b0;
    next_symbol_d     = next_symbol_q;
    sym_mode_d        = sym_mode_q;
    sym_slot_d        = sym_slot_q;
    sym_index_d       = sym_index_q;
    self_free_d       = '0;
    group_capture     = 1'b0;
    ev_bad            = 1'b0;
    ev_no_packet      = 1'b0;
    ev_dropped        = 1'b0;
    nz_first          = 1'b0;
    nz_last           = 1'b0;
    push_valid_d      = '0;
    data_entry        = '0;
    data_entry.slot   = sym_slot_q;
    data_entry.ctx    = pkt_ctx_q;
    data_entry.tag    = pkt_tag_q;
    data_entry.symbol = sym_index_q;
    data_entry.n_data = data_tones_d;
    end_entry         = '0;
    end_entry.last    = 1'b1;
    end_entry.ctx     = pkt_ctx_q;
    push_desc_d[0]    = data_entry;
    push_desc_d[1]    = end_entry;


    // End of the open packet before this beat
    if (early_end) begin
      if (pkt_q == PKT_OPEN) begin
        push_valid_d[0] = 1'b1;
        push_desc_d[0]  = end_entry;
      end else if (pkt_q == PKT_TRAIN) begin
        release_pkt = 1'b1;
        self_free_d[pkt_ctx_q] = 1'b1;
      end
    end

    // First beat
    mode_now = sym_mode_q;
    if (beat && first_beat) begin
      mode_now = SYM_DROP;
      if (opening) begin
        pkt_d         = PKT_TRAIN;
        pkt_ctx_d     = beat_ctx_q;
        pkt_tag_d     = beat_tag_q;
        ltf_d         = '0;
        next_symbol_d = '0;
        mode_now      = SYM_TRAIN;
        nz_first      = 1'b1;
      end else if (beat_flag_first_q) begin
        pkt_d  = PKT_BAD;
        ev_bad = 1'b1;
      end else if (want_train) begin
        mode_now = SYM_TRAIN;
      end else if (want_data) begin
        mode_now      = SYM_DATA;
        sym_index_d   = next_symbol_q;
        next_symbol_d = next_symbol_q + 1'b1;
      end else if (beat_flag_train_q && (pkt_q == PKT_OPEN)) begin
        pkt_d  = PKT_BAD;
        ev_bad = 1'b1;
      end else if (!beat_flag_train_q && (pkt_q == PKT_TRAIN)) begin
        pkt_d  = PKT_BAD;
        ev_bad = 1'b1;
      end else if (pkt_q == PKT_NONE) begin
        ev_no_packet = 1'b1;
      end
      sym_mode_d = mode_now;
      sym_slot_d = slot_free_index_i;
      if (mode_now == SYM_TRAIN) begin
        train_slots_d[ltf_d] = slot_free_index_i;
        pkt_mask_d = (opening ? '0 : pkt_mask_q) | slot_now_mask;
      end
    end

    // A fault in a training symbol makes its packet bad
    if (beat && checking && (!beat_tone_ok_q || beat_tlast_fault_q) && (mode_now == SYM_TRAIN)) begin
      ev_bad = 1'b1;
    end

    // End of the symbol
    if (symbol_end) begin
      unique case (mode_now)
        SYM_TRAIN: begin
          if (malformed_now) begin
            // A one-beat opener has no earlier training slots (the mask still holds the old packet's),
            // and a one-beat symbol took no slot
            release_pkt            = !(first_beat && opening);
            release_one            = !first_beat;
            self_free_d[pkt_ctx_d] = 1'b1;
            pkt_d                  = PKT_BAD;
            ev_dropped             = 1'b1;
          end else begin
            ltf_d = ltf_d + 1'b1;
            if (ltf_d == LTF_CNT_W'(N_LTF)) begin
              pkt_d         = PKT_OPEN;
              group_capture = 1'b1;
              nz_last       = 1'b1;
            end
          end
        end
        SYM_DATA: begin
          if (malformed_now) begin
            release_one = !first_beat;
            ev_dropped  = 1'b1;
          end else begin
            push_valid_d[0] = 1'b1;
          end
        end
        default: ev_dropped = 1'b1;
      endcase
    end

    // Close, after this beat and after the symbol in progress, which belongs to the packet
    if (close_after) begin
      if (pkt_d == PKT_OPEN) begin
        push_valid_d[1]    = 1'b1;
        push_desc_d[1].ctx = pkt_ctx_d;
        pkt_d              = PKT_NONE;
      end else if (pkt_d == PKT_TRAIN) begin
        release_pkt = 1'b1;
        self_free_d[pkt_ctx_d] = 1'b1;
        pkt_d = PKT_NONE;
      end
    end
  end

  // Symbol counters
  logic is_data_tone;
  logic is_pilot_tone;
  logic [TONES_CNT_W-1:0] data_tones_now;
  logic [PILOT_CNT_W-1:0] pilot_tones_now;

  assign is_data_tone = (beat_info_q.kind == DH_EST_KIND_DATA);
  assign is_pilot_tone = (beat_info_q.kind == DH_EST_KIND_PILOT);
  assign data_tones_now = first_beat ? '0 : data_tones_q;
  assign pilot_tones_now = first_beat ? '0 : pilot_tones_q;

  assign in_symbol_d = accept ? !s_fft_tlast_i : in_symbol_q;
  assign expected_d = accept ? (s_fft_tlast_i ? '0 : expected_q + 1'b1) : expected_q;

  always_comb begin
    malformed_d   = malformed_q;
    data_tones_d  = data_tones_q;
    pilot_tones_d = pilot_tones_q;
    if (beat) begin
      malformed_d   = !beat_last_q && malformed_now;
      data_tones_d  = data_tones_now + TONES_CNT_W'(is_data_tone);
      pilot_tones_d = pilot_tones_now + PILOT_CNT_W'(is_pilot_tone);
    end
  end

  // Contexts
  always_comb begin
    ctx_busy_d = ctx_busy_q & ~self_free_q;
    if (ctx_release_i) begin
      ctx_busy_d[ctx_release_id_i] = 1'b0;
    end
    if (take) begin
      ctx_busy_d[next_ctx_q] = 1'b1;
    end
  end

  // A packet is held from its context take until contexts, slots and input are all idle
  assign held_d = take || (held_q && ((ctx_busy_q != '0) || slots_in_use_i || in_symbol_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_symbol_q      <= 1'b0;
      proc_in_symbol_q <= 1'b0;
      beat_valid_q     <= 1'b0;
      expected_q       <= '0;
      sym_mode_q       <= SYM_DROP;
      malformed_q      <= 1'b0;
      sym_slot_q       <= '0;
      sym_index_q      <= '0;
      data_tones_q     <= '0;
      pilot_tones_q    <= '0;
      close_pending_q  <= 1'b0;
      pkt_q            <= PKT_NONE;
      pkt_ctx_q        <= 1'b0;
      pkt_tag_q        <= '0;
      ltf_q            <= '0;
      train_slots_q    <= '0;
      pkt_mask_q       <= '0;
      next_symbol_q    <= '0;
      ctx_busy_q       <= '0;
      next_ctx_q       <= 1'b0;
      ctx_cfg_q        <= '0;
      self_free_q      <= '0;
      held_q           <= 1'b0;
    end else begin
      in_symbol_q  <= in_symbol_d;
      beat_valid_q <= accept;
      if (beat) begin
        proc_in_symbol_q <= !beat_last_q;
      end
      expected_q      <= expected_d;
      sym_mode_q      <= sym_mode_d;
      malformed_q     <= malformed_d;
      sym_slot_q      <= sym_slot_d;
      sym_index_q     <= sym_index_d;
      data_tones_q    <= data_tones_d;
      pilot_tones_q   <= pilot_tones_d;
      close_pending_q <= close_pending_d;
      pkt_q           <= pkt_d;
      pkt_ctx_q       <= pkt_ctx_d;
      pkt_tag_q       <= pkt_tag_d;
      ltf_q           <= ltf_d;
      train_slots_q   <= train_slots_d;
      pkt_mask_q      <= pkt_mask_d;
      next_symbol_q   <= next_symbol_d;
      ctx_busy_q      <= ctx_busy_d;
      self_free_q     <= self_free_d;
      held_q          <= held_d;
      if (take) begin
        next_ctx_q            <= !next_ctx_q;
        ctx_cfg_q[next_ctx_q] <= cfg_i;
      end
    end
  end

  assign slot_alloc_o  = alloc;
  assign ctx_take_o    = take;
  assign ctx_take_id_o = next_ctx_q;
  assign ctx_cfg_o     = ctx_cfg_q;
  assign ctx_busy_o    = ctx_busy_q;
  // With both busy the older is the one a new packet would take next
  assign ctx_oldest_o  = (&ctx_busy_q) ? next_ctx_q : ctx_busy_q[1];
  assign tmap_busy_o   = held_d;

  // Slot write and release
  logic                             wr_en_d;
  logic            [   TONE_AW-1:0] wr_addr_d;
  logic                             wr_en_q;
  logic            [SLOT_IDX_W-1:0] wr_index_q;
  logic            [   TONE_AW-1:0] wr_addr_q;
  logic            [   TONE_AW-1:0] wr_tone_q;
  dh_est_samples_t                  wr_samples_q;
  logic                             release_pkt_q;
  logic                             release_one_q;
  logic            [   N_SLOTS-1:0] release_mask_q;
  logic            [   N_SLOTS-1:0] release_slot_q;

  always_comb begin
    wr_en_d   = 1'b0;
    wr_addr_d = beat_tone_q;
    if (beat && !malformed_now) begin
      if (mode_now == SYM_TRAIN) begin
        wr_en_d = 1'b1;
      end else if (mode_now == SYM_DATA) begin
        wr_en_d = is_data_tone || is_pilot_tone;
        if (is_pilot_tone) begin
          wr_addr_d = LAST_TONE - TONE_AW'(pilot_tones_now);
        end else begin
          wr_addr_d = TONE_AW'(data_tones_now);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
      release_pkt_q <= 1'b0;
      release_one_q <= 1'b0;
      release_mask_q <= '0;
      release_slot_q <= '0;
    end else begin
      wr_en_q <= wr_en_d;
      release_pkt_q <= release_pkt;
      release_one_q <= release_one;
      release_mask_q <= pkt_mask_q;
      release_slot_q <= slot_now_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en_d) begin
      wr_index_q <= slot_now;
      wr_addr_q  <= wr_addr_d;
    end
    if (wr_en_d) begin
      wr_tone_q    <= beat_tone_q;
      wr_samples_q <= beat_samples_q;
    end
    if (accept) begin
      beat_first_q       <= port_first;
      beat_flag_first_q  <= user.first;
      beat_flag_train_q  <= user.train;
      beat_tag_q         <= user.tag;
      beat_last_q        <= s_fft_tlast_i;
      beat_tone_ok_q     <= port_tone_ok;
      beat_tlast_fault_q <= port_tlast_fault;
      beat_ctx_q         <= next_ctx_q;
      beat_tone_q        <= expected_q;
      beat_samples_q     <= dh_est_samples_t'(s_fft_tdata_i);
      beat_info_q        <= prefetch_q;
    end
  end

  assign slot_wr_en_o = wr_en_q;
  assign slot_wr_index_o = wr_index_q;
  assign slot_wr_addr_o = wr_addr_q;
  assign slot_wr_data_o.tone = wr_tone_q;
  assign slot_wr_data_o.samples = wr_samples_q;
  // The masks are captured every cycle and only the two decisions depend on the beat, which keeps the
  // packet rules off the mask flops
  assign slot_release_o = (release_pkt_q ? release_mask_q : '0) | (release_one_q ? release_slot_q : '0);

  // Noise power of the training symbols
  logic              noise_beat;
  logic              noise_valid;
  logic [NSUM_W-1:0] noise_sum;
  logic [NCNT_W-1:0] noise_count;

  assign noise_beat = beat && (mode_now == SYM_TRAIN) && beat_info_q.noise;

  dh_est_ingress_noise u_noise (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .beat_i   (noise_beat),
      .first_i  (nz_first),
      .last_i   (nz_last),
      .samples_i(beat_samples_q),
      .valid_o  (noise_valid),
      .sum_o    (noise_sum),
      .count_o  (noise_count)
  );

  // Training group of the packet whose training just completed
  train_slots_t       group_slots_q;
  logic               group_ctx_q;
  dh_est_train_desc_t group_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_slots_q <= '0;
      group_ctx_q   <= 1'b0;
    end else if (group_capture) begin
      group_slots_q <= train_slots_d;
      group_ctx_q   <= pkt_ctx_d;
    end
  end

  always_comb begin
    group_desc.slots       = group_slots_q;
    group_desc.ctx         = group_ctx_q;
    group_desc.noise_sum   = noise_sum;
    group_desc.noise_count = noise_count;
  end

  // Training queue
  dh_est_train_desc_t [ TRAIN_DEPTH-1:0] train_mem_q;
  logic               [ TRAIN_PTR_W-1:0] train_wptr_q;
  logic               [ TRAIN_PTR_W-1:0] train_rptr_q;
  logic               [TRAIN_FILL_W-1:0] train_fill_q;
  logic                                  train_push;
  logic                                  train_pop;

  assign train_push = noise_valid;
  assign train_pop  = train_valid_o && train_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_wptr_q <= '0;
      train_rptr_q <= '0;
      train_fill_q <= '0;
    end else begin
      train_wptr_q <= train_wptr_q + TRAIN_PTR_W'(train_push);
      train_rptr_q <= train_rptr_q + TRAIN_PTR_W'(train_pop);
      train_fill_q <= train_fill_q + TRAIN_FILL_W'(train_push) - TRAIN_FILL_W'(train_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_push) begin
      train_mem_q[train_wptr_q] <= group_desc;
    end
  end

  assign train_valid_o = (train_fill_q != '0);
  assign train_desc_o  = train_mem_q[train_rptr_q];

  // Data queue, up to two entries a cycle (a symbol and the end of its packet) through a push register
  logic              [            1:0] push_valid_q;
  dh_est_data_desc_t [            1:0] push_desc_q;
  dh_est_data_desc_t [ DATA_DEPTH-1:0] data_mem_q;
  logic              [ DATA_PTR_W-1:0] data_wptr_q;
  logic              [ DATA_PTR_W-1:0] data_rptr_q;
  logic              [DATA_FILL_W-1:0] data_fill_q;
  logic              [            1:0] push_count;
  logic                                data_pop;
  logic              [ DATA_PTR_W-1:0] data_wptr_next;

  assign push_count = {1'b0, push_valid_q[0]} + {1'b0, push_valid_q[1]};
  assign data_pop = data_valid_o && data_ready_i;
  assign data_wptr_next = data_ptr_next(data_wptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= '0;
      data_wptr_q  <= '0;
      data_rptr_q  <= '0;
      data_fill_q  <= '0;
    end else begin
      push_valid_q <= push_valid_d;
      if (push_count == 2'd1) begin
        data_wptr_q <= data_wptr_next;
      end else if (push_count == 2'd2) begin
        data_wptr_q <= data_ptr_next(data_wptr_next);
      end
      if (data_pop) begin
        data_rptr_q <= data_ptr_next(data_rptr_q);
      end
      data_fill_q <= data_fill_q + DATA_FILL_W'(push_count) - DATA_FILL_W'(data_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    push_desc_q <= push_desc_d;
    if (push_valid_q[0]) begin
      data_mem_q[data_wptr_q] <= push_desc_q[0];
      if (push_valid_q[1]) begin
        data_mem_q[data_wptr_next] <= push_desc_q[1];
      end
    end else if (push_valid_q[1]) begin
      data_mem_q[data_wptr_q] <= push_desc_q[1];
    end
  end

  // Registered head: the entry at the read pointer after this edge's writes, taken from the memory or
  // from a write to that entry, so the valid and the descriptor leave from flops. The ready arrives late
  // from the pilot pass, so it only picks between the two candidates.
  logic                                head_valid_q;
  dh_est_data_desc_t                   head_desc_q;
  logic                                head_valid_d;
  dh_est_data_desc_t                   head_stay;
  dh_est_data_desc_t                   head_pop;
  dh_est_data_desc_t                   push_first_desc;
  logic              [ DATA_PTR_W-1:0] data_rptr_next;
  logic              [DATA_FILL_W-1:0] fill_pushed;

  assign data_rptr_next  = data_ptr_next(data_rptr_q);
  assign push_first_desc = push_valid_q[0] ? push_desc_q[0] : push_desc_q[1];
  assign fill_pushed     = data_fill_q + DATA_FILL_W'(push_count);

  always_comb begin
    head_stay = head_desc_q;
    head_pop  = data_mem_q[data_rptr_next];
    if (push_count == 2'd2) begin
      if (data_wptr_next == data_rptr_q) begin
        head_stay = push_desc_q[1];
      end
      if (data_wptr_next == data_rptr_next) begin
        head_pop = push_desc_q[1];
      end
    end
    if (push_count != 2'd0) begin
      if (data_wptr_q == data_rptr_q) begin
        head_stay = push_first_desc;
      end
      if (data_wptr_q == data_rptr_next) begin
        head_pop = push_first_desc;
      end
    end
  end

  assign head_valid_d = data_pop ? (fill_pushed > DATA_FILL_W'(1)) : (fill_pushed != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_desc_q <= data_pop ? head_pop : head_stay;
  end

  assign data_valid_o = head_valid_q;
  assign data_desc_o  = head_desc_q;

  // Events, one fault a beat: a beat out of order reports TONE_ORDER even if its TLAST is wrong too
  dh_est_ingress_ev_t ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q.tone_order <= beat && checking && !beat_tone_ok_q;
      ev_q.tlast      <= beat && checking && beat_tone_ok_q && beat_tlast_fault_q;
      ev_q.bad_packet <= ev_bad;
      ev_q.no_packet  <= ev_no_packet;
      ev_q.dropped    <= ev_dropped;
    end
  end

  assign ev_o = ev_q;

  // Input handshake
  `DH_ASSERT_STABLE(FftStable, s_fft_tvalid_i, s_fft_tready_o, {s_fft_tdata_i, s_fft_tuser_i,
                                                                s_fft_tlast_i})
  `DH_ASSERT(ReadyWithinSymbol, in_symbol_q |-> s_fft_tready_o)
  `DH_ASSERT(IdleExpectsToneZero, !in_symbol_q |-> (expected_q == '0))
  `DH_ASSERT_KNOWN(ReadyKnown, s_fft_tready_o)

  // Slots and contexts
  `DH_ASSERT(AllocOnlyFree, slot_alloc_o |-> slot_free_valid_i)
  `DH_ASSERT(TakeOnlyFree, take |-> !ctx_busy_q[next_ctx_q])
  `DH_ASSERT(TakeIsOpeningBeat, take == (accept && port_first && user.first && user.train))
  `DH_ASSERT(AllocNotAtPortFirst, alloc |-> in_symbol_q)
  `DH_ASSERT(OpenerTookContext, (beat && first_beat && opening) |-> ctx_busy_q[beat_ctx_q])
  `DH_ASSERT(ReleaseOnlyBusy, ctx_release_i |-> ctx_busy_q[ctx_release_id_i])
  `DH_ASSERT(SelfFreeOnlyBusy, (self_free_q & ~ctx_busy_q) == '0)
  `DH_ASSERT(SelfFreeNotReleased, ctx_release_i |-> !self_free_q[ctx_release_id_i])
  `DH_ASSERT(PacketHoldsContext, (pkt_q inside {PKT_TRAIN, PKT_OPEN}) |-> ctx_busy_q[pkt_ctx_q])
  `DH_ASSERT(TrainingIncomplete, (pkt_q == PKT_TRAIN) |-> (ltf_q < LTF_CNT_W'(N_LTF)))
  `DH_ASSERT(HeldWhileBusy, ((ctx_busy_q != '0) || slots_in_use_i) |-> held_q)
  `DH_ASSERT(MapWrittenOnlyIdle, tmap_we |-> (ctx_busy_q == '0) && !slots_in_use_i)

  // Queues
  `DH_ASSERT(TrainQueueRoom,
             train_push |-> (train_fill_q < TRAIN_FILL_W'(TRAIN_DEPTH)) || train_pop)
  `DH_ASSERT(TrainGroupContextBusy, train_push |-> ctx_busy_q[group_ctx_q])
  `DH_ASSERT(DataQueueRoom,
             (32'(data_fill_q) + 32'(push_count)) <= (DATA_DEPTH + ((data_pop) ? 1 : 0)))
  `DH_ASSERT(DataEntryContextBusy, push_valid_q[0] |-> ctx_busy_q[push_desc_q[0].ctx])
  `DH_ASSERT(DataEndAfterSymbol, push_valid_q[1] |-> push_desc_q[1].last)
  `DH_ASSERT(DataHeadValid, data_valid_o == (data_fill_q != '0))
  `DH_ASSERT(DataHeadEntry, data_valid_o |-> (data_desc_o == data_mem_q[data_rptr_q]))
`ifndef SYNTHESIS
  // Contexts whose end has been queued: nothing of theirs follows until they are taken again
  logic [N_CTX-1:0] ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (push_valid_q[p] && push_desc_q[p].last) begin
          ended_q[push_desc_q[p].ctx] <= 1'b1;
        end
      end
      if (take) begin
        ended_q[next_ctx_q] <= 1'b0;
      end
    end
  end

  `DH_ASSERT(NothingAfterEnd0, push_valid_q[0] |-> !ended_q[push_desc_q[0].ctx])
  `DH_ASSERT(
      NothingAfterEnd1,
      push_valid_q[1] |-> !ended_q[push_desc_q[1].ctx] && !(push_valid_q[0] && push_desc_q[0].last))
`endif
  `DH_ASSERT_STABLE(TrainStable, train_valid_o, train_ready_i, train_desc_o)
  `DH_ASSERT_STABLE(DataStable, data_valid_o, data_ready_i, data_desc_o)

  `DH_COVER(WaitForContext, s_fft_tvalid_i && !in_symbol_q && opening && ctx_busy_q[next_ctx_q])
  `DH_COVER(WaitForSlot, s_fft_tvalid_i && !in_symbol_q && needs_slot && !slot_free_valid_i)
  `DH_COVER(SymbolAndEndPushed, push_valid_q == 2'b11)
  `DH_COVER(CloseInSymbol, close_after)

endmodule
