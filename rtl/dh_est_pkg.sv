// Build parameters, formats and shared types of the channel estimator
`ifndef DH_N_ANT
`define DH_N_ANT 4
`endif
`ifndef DH_N_TONES
`define DH_N_TONES 1024
`endif

package dh_est_pkg;

  import dh_pkg::IQ_W;
  import dh_pkg::TONE_W;
  import dh_pkg::TAG_W;
  import dh_pkg::COL_W;
  import dh_pkg::NVAR_W;
  import dh_pkg::dh_iq_t;

  // Build
  parameter int unsigned N_ANT = `DH_N_ANT;
  parameter int unsigned N_TONES = `DH_N_TONES;
  parameter int unsigned N_LTF = N_ANT;
  parameter int unsigned LTF_SHIFT = $clog2(N_LTF);
  parameter int unsigned ANT_W = $clog2(N_ANT);
  parameter int unsigned TONE_AW = $clog2(N_TONES);

  // Symbol slots: N_LTF + ceil((996 CHAN_II + 256) / T_sym) + 2
  parameter int unsigned DEFAULT_SLOTS = (N_ANT == 2) ? 6 : (N_ANT == 4) ? 8 : 18;
`ifdef DH_EST_SLOTS
  parameter int unsigned N_SLOTS = `DH_EST_SLOTS;
`else
  parameter int unsigned N_SLOTS = DEFAULT_SLOTS;
`endif
  parameter int unsigned SLOT_IDX_W = $clog2(N_SLOTS);
  parameter int unsigned SAMPLES_W = N_ANT * 2 * IQ_W;
  parameter int unsigned SLOT_WORD_W = SAMPLES_W + TONE_AW;
  // Cycles from a read request on a slot port to its data
  parameter int unsigned SLOT_RD_LAT = 3;

  // Per-packet contexts, taken alternately
  parameter int unsigned N_CTX = 2;

  // Pilots
  parameter int unsigned MAX_PILOTS = 16;
  parameter int unsigned PILOT_IDX_W = 4;
  parameter int unsigned PILOT_CNT_W = 5;
  parameter int unsigned POLARITY_LEN = 127;

  // Fixed-point widths (formats in the estimator's algorithm specification)
  parameter int unsigned LS_W = IQ_W + LTF_SHIFT + 1;
  parameter int unsigned TAP_W = 8;
  parameter int unsigned WSUM_W = 11;
  parameter int unsigned RECIP_W = 18;
  parameter int unsigned GREF_W = IQ_W + ANT_W + 1;
  parameter int unsigned ANGLE_W = 24;
  parameter int unsigned GAIN_SHIFT_W = 5;
  parameter int unsigned NSUM_W = 48;
  parameter int unsigned NCNT_W = TONE_AW + LTF_SHIFT + 1;
  parameter int unsigned KBAR_W = TONE_AW;
  parameter int unsigned QSUM_W = 24;
  parameter int unsigned INVQ_W = 19;
  parameter int unsigned QBITS_W = 5;
  parameter int unsigned TIMEOUT_W = 16;
  parameter int unsigned CNT_W = 32;

  // CORDIC
  parameter int unsigned CORDIC_ITER = 18;
  parameter int unsigned CORDIC_LAT = CORDIC_ITER + 1;
  parameter int signed CORDIC_X0 = 19898;

  // s_fft TUSER
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic              first;
    logic              train;
    logic [TONE_W-1:0] tone;
  } dh_est_fft_user_t;

  // m_chan TUSER, the detector's s_chan TUSER
  typedef struct packed {
    logic [NVAR_W-1:0] nvar;
    logic [COL_W-1:0]  col;
    logic [TONE_W-1:0] tone;
  } dh_est_chan_user_t;

  // m_y TUSER, the detector's s_y TUSER
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [TONE_W-1:0] tone;
  } dh_est_y_user_t;

  typedef dh_iq_t [N_ANT-1:0] dh_est_samples_t;

  // Slot word
  typedef struct packed {
    logic [TONE_AW-1:0] tone;
    dh_est_samples_t    samples;
  } dh_est_slot_word_t;

  // Tone map
  typedef enum logic [1:0] {
    DH_EST_KIND_NULL  = 2'd0,
    DH_EST_KIND_DATA  = 2'd1,
    DH_EST_KIND_PILOT = 2'd2
  } dh_est_kind_e;

  typedef enum logic [1:0] {
    DH_EST_TRAIN_NONE = 2'd0,
    DH_EST_TRAIN_PLUS = 2'd1,
    DH_EST_TRAIN_MINUS = 2'd2
  } dh_est_train_e;

  typedef struct packed {
    logic          noise;
    dh_est_train_e train;
    dh_est_kind_e  kind;
  } dh_est_tmap_t;

  // Write of one tone map entry, broadcast to every copy
  typedef struct packed {
    logic               we;
    logic [TONE_AW-1:0] index;
    dh_est_tmap_t       entry;
  } dh_est_tmap_wr_t;

  // Configuration snapshot taken at a packet's first beat
  typedef struct packed {
    logic                          smooth_en;
    logic                          noise_reg;
    logic                          slope_en;
    logic                          pilot_rot_en;
    logic                          polarity_en;
    logic [3:0][TAP_W-1:0]         taps;
    logic [NVAR_W-1:0]             noise_var;
    logic [MAX_PILOTS-1:0]         pilot_signs;
    logic [6:0]                    polarity_offset;
    logic [N_ANT-1:0]              stream_signs;
    logic [GAIN_SHIFT_W-1:0]       phase_shift;
    logic [GAIN_SHIFT_W-1:0]       slope_shift;
  } dh_est_cfg_t;

  // Training group of a packet, queued for the channel pass
  typedef struct packed {
    logic [N_LTF-1:0][SLOT_IDX_W-1:0] slots;
    logic                             ctx;
    logic [NSUM_W-1:0]                noise_sum;
    logic [NCNT_W-1:0]                noise_count;
  } dh_est_train_desc_t;

  // Data symbol, or the end of a packet, queued for the pilot and data passes
  typedef struct packed {
    logic                    last;
    logic [SLOT_IDX_W-1:0]   slot;
    logic                    ctx;
    logic [TAG_W-1:0]        tag;
    logic [15:0]             symbol;
    logic [TONE_AW:0]        n_data;
  } dh_est_data_desc_t;

  // Data symbol with its correction, from the pilot pass to the data pass
  typedef struct packed {
    logic                    last;
    logic [SLOT_IDX_W-1:0]   slot;
    logic                    ctx;
    logic [TAG_W-1:0]        tag;
    logic [TONE_AW:0]        n_data;
    logic [ANGLE_W-1:0]      phase;
    logic [ANGLE_W-1:0]      slope;
    logic [KBAR_W-1:0]       kbar;
  } dh_est_rot_desc_t;

  // Pilot reference of one pilot, written by the channel pass
  typedef struct packed {
    logic                    we;
    logic                    ctx;
    logic [PILOT_IDX_W-1:0]  index;
    logic [TONE_AW-1:0]      tone;
    logic [N_ANT-1:0][1:0][GREF_W-1:0] gref;
  } dh_est_pilot_wr_t;

  // Packet constants, written by the channel pass at the end of its scan
  typedef struct packed {
    logic                    valid;
    logic                    ctx;
    logic [PILOT_CNT_W-1:0]  n_pilots;
    logic [KBAR_W-1:0]       kbar;
    logic                    q_zero;
    logic [INVQ_W-1:0]       inv_q;
    logic [QBITS_W-1:0]      q_bits;
  } dh_est_packet_t;

  // Events for STATUS and the counters, one pulse each
  typedef struct packed {
    logic tone_order;
    logic tlast;
    logic bad_packet;
    logic no_packet;
    logic dropped;
  } dh_est_ingress_ev_t;

  typedef struct packed {
    logic              set_sent;
    logic              no_trained;
    logic              saturation;
    logic              noise_valid;
    logic [NVAR_W-1:0] noise;
  } dh_est_channel_ev_t;

  typedef struct packed {
    logic               no_pilot;
    logic               phase_valid;
    logic [ANGLE_W-1:0] phase;
    logic [ANGLE_W-1:0] slope;
  } dh_est_phase_ev_t;

  typedef struct packed {
    logic timeout;
    logic symbol_sent;
    logic saturation;
  } dh_est_rotate_ev_t;

  // 802.11 P matrix entry: true for -1
  function automatic logic p_minus(input int unsigned row, input int unsigned col);
    logic [3:0][3:0] p4;
    logic            base;
    // Rows of P4: (1 -1 1 1), (1 1 -1 1), (1 1 1 -1), (-1 1 1 1)
    p4 = {4'b0001, 4'b1000, 4'b0100, 4'b0010};
    base = p4[row%4][col%4];
    return (row >= 4 && col >= 4) ? !base : base;
  endfunction

  // Pilot polarity sequence of 802.11 (scrambler x^7 + x^4 + 1 from all ones), bit i set for -1
  parameter logic [POLARITY_LEN-1:0] POLARITY_TABLE = 127'h7f1d8a5f542de72b306d746440934f70;

  // CORDIC arc tangents, turns times 2^24
  function automatic logic [ANGLE_W-1:0] cordic_atan(input int unsigned i);
    logic [CORDIC_ITER-1:0][ANGLE_W-1:0] table_q;
    table_q = {
      24'd20, 24'd41, 24'd81, 24'd163, 24'd326, 24'd652, 24'd1304, 24'd2608, 24'd5215,
      24'd10430, 24'd20860, 24'd41718, 24'd83416, 24'd166669, 24'd332050, 24'd654136,
      24'd1238021, 24'd2097152
    };
    return table_q[i];
  endfunction

endpackage
