// Build parameters, fixed-point widths and shared types of the detector
`ifndef DH_N_ANT
`define DH_N_ANT 4
`endif
`ifndef DH_K_MAX
`define DH_K_MAX 12
`endif
`ifndef DH_N_CAND
`define DH_N_CAND 16
`endif
`ifndef DH_N_TONES
`define DH_N_TONES 1024
`endif
`ifndef DH_OUT_DEPTH
`define DH_OUT_DEPTH 32
`endif
`ifndef DH_MET_W
`define DH_MET_W 28
`endif

package dh_pkg;

  // Build
  parameter int unsigned N_ANT = `DH_N_ANT;
  parameter int unsigned K_MAX = `DH_K_MAX;
  parameter int unsigned N_CAND = `DH_N_CAND;
  parameter int unsigned N_TONES = `DH_N_TONES;

  parameter int unsigned VEC_II = (N_ANT > 4) ? 16 : 8;
  parameter int unsigned CHAN_II = (N_ANT > 4) ? 128 : 16;
  parameter int unsigned LATENCY_TARGET = (N_ANT > 4) ? 320 : 160;

  // Output buffer and slot numbering
  parameter int unsigned OUT_DEPTH = `DH_OUT_DEPTH;
  parameter int unsigned SLOT_W = $clog2(OUT_DEPTH);
  // Vectors in flight inside one unit never exceed this, so unit-local arrays index by slot[LSLOT_W-1:0]
  parameter int unsigned LOCAL_SLOTS = 16;
  parameter int unsigned LSLOT_W = $clog2(LOCAL_SLOTS);

  // Derived sizes
  parameter int unsigned ANT_W = (N_ANT > 1) ? $clog2(N_ANT) : 1;
  parameter int unsigned N_OFF = N_ANT * (N_ANT - 1) / 2;
  parameter int unsigned TONE_AW = $clog2(N_TONES);
  parameter int unsigned RANK_W = 4;
  parameter int unsigned SLOT16_W = 4;
  parameter int unsigned INDEX_W = RANK_W + SLOT16_W;
  parameter int unsigned N_CHILD = 16;
  parameter int unsigned KREG_W = 5;

  // Port fields
  parameter int unsigned IQ_W = 16;
  parameter int unsigned TONE_W = 12;
  parameter int unsigned TAG_W = 16;
  parameter int unsigned COL_W = 3;
  parameter int unsigned NVAR_W = 16;
  parameter int unsigned LLR_W = 6;
  parameter int unsigned LLR_LANES = 8;
  parameter int unsigned ERR_W = 2;

  // Fixed-point widths (formats in the algorithm specification)
  parameter int unsigned Q_W = 16;
  // The diagonal's root is formed in SQRT_W bits, and its value always fits RD_W
  parameter int unsigned SQRT_W = 18;
  parameter int unsigned RD_W = (N_ANT > 4) ? 18 : 17;
  parameter int unsigned RO_W = 20;
  parameter int unsigned INVR_W = 22;
  parameter int unsigned GAIN_W = 16;
  parameter int unsigned INVN_W = 23;
  parameter int unsigned Z_W = 20;
  parameter int unsigned ZT_W = 24;
  parameter int unsigned E_W = 24;
  parameter int unsigned RHO_W = 22;
  parameter int unsigned RHOG_W = 24;
  parameter int unsigned WT_W = 24;
  parameter int unsigned MET_W = `DH_MET_W;
  parameter int unsigned SYM_W = 5;
  parameter int unsigned CORR_W = 20;
  parameter int unsigned THR_W = 16;

  parameter logic [MET_W-1:0] MET_MAX = '1;
  parameter logic [INVN_W-1:0] INVN_MAX = '1;

  // Diagonal floor: FLOOR2 = R_FLOOR^2 = 2^-10 in units of 2^-24
  parameter int unsigned FLOOR2 = 1 << 14;
  // Least noise term of the Gram diagonal, 2^-8 in units of 2^-24
  parameter int unsigned DIAG_LOAD = 1 << 16;

  // Block exponent of a tone: H and nvar enter the QR scaled by 2^bexp and 2^(2 bexp)
  parameter int unsigned BEXP_W = 4;
  parameter int unsigned EXP_MAX = 15;

  // Modulation per stream
  typedef enum logic [1:0] {
    DH_MOD_QPSK   = 2'd0,
    DH_MOD_16QAM  = 2'd1,
    DH_MOD_64QAM  = 2'd2,
    DH_MOD_256QAM = 2'd3
  } dh_mod_e;

  // Per-vector error outcome
  typedef enum logic [ERR_W-1:0] {
    DH_ERR_NONE      = 2'd0,
    DH_ERR_NO_SET    = 2'd1,
    DH_ERR_TONE      = 2'd2,
    DH_ERR_UNWRITTEN = 2'd3
  } dh_err_e;

  // Complex sample at a port: I in the low half, Q in the high half
  typedef struct packed {
    logic signed [IQ_W-1:0] im;
    logic signed [IQ_W-1:0] re;
  } dh_iq_t;

  typedef struct packed {
    logic signed [Q_W-1:0] im;
    logic signed [Q_W-1:0] re;
  } dh_q_t;

  typedef struct packed {
    logic signed [RO_W-1:0] im;
    logic signed [RO_W-1:0] re;
  } dh_roff_t;

  typedef struct packed {
    logic signed [E_W-1:0] im;
    logic signed [E_W-1:0] re;
  } dh_cplx_e_t;

  typedef struct packed {
    logic signed [RHOG_W-1:0] im;
    logic signed [RHOG_W-1:0] re;
  } dh_rhog_t;

  // Symbol in grid units (odd integers)
  typedef struct packed {
    logic signed [SYM_W-1:0] im;
    logic signed [SYM_W-1:0] re;
  } dh_sym_t;

  // Port user fields
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [TONE_W-1:0] tone;
  } dh_y_user_t;

  typedef struct packed {
    logic [NVAR_W-1:0] nvar;
    logic [COL_W-1:0]  column;
    logic [TONE_W-1:0] tone;
  } dh_chan_user_t;

  typedef struct packed {
    logic [ERR_W-1:0]  err;
    logic              bank;
    logic [TAG_W-1:0]  tag;
    logic [TONE_W-1:0] tone;
  } dh_llr_user_t;

  // Channel record, in layer order (layer N_ANT-1 is the root)
  typedef struct packed {
    logic [BEXP_W-1:0]                 bexp;
    logic [INVN_W-1:0]                 inv_nvar;
    logic [NVAR_W-1:0]                 nvar;
    logic [N_ANT-1:0][GAIN_W-1:0]      gain;
    dh_roff_t [N_OFF-1:0]              r_off;
    logic [N_ANT-1:0][INVR_W-1:0]      inv_r;
    logic [N_ANT-1:0][RD_W-1:0]        r_diag;
    dh_q_t [N_ANT-1:0][N_ANT-1:0]      qh;
    logic [N_ANT-1:0][ANT_W-1:0]       perm;
  } dh_chan_rec_t;

  parameter int unsigned REC_W = $bits(dh_chan_rec_t);
  parameter int unsigned RAM_WORD_W = 256;
  parameter int unsigned REC_WORDS = (REC_W + RAM_WORD_W - 1) / RAM_WORD_W;

  // Configuration snapshot taken at vector acceptance
  typedef struct packed {
    logic [N_ANT-1:0][1:0] modulation;
    logic [KREG_W-1:0]     k;
    logic [THR_W-1:0]      t1;
    logic [THR_W-1:0]      t2;
    logic [THR_W-1:0]      tb;
    logic [LLR_W-2:0]      clip;
  } dh_cfg_t;

  // Vector context kept with the output slot
  typedef struct packed {
    logic              last;
    logic              bank;
    logic [TAG_W-1:0]  tag;
    logic [TONE_W-1:0] tone;
  } dh_ctx_t;

  // Per-layer parameters from the rotation unit
  typedef struct packed {
    logic [KREG_W-1:0]            k;
    logic [THR_W-1:0]             t1;
    logic [THR_W-1:0]             t2;
    logic [THR_W-1:0]             tb;
    dh_mod_e                      modulation;
    logic [GAIN_W-1:0]            gain;
    logic [WT_W-1:0]              weight;
    dh_cplx_e_t                   ztg;
    dh_rhog_t [N_ANT-2:0]         rhog;
  } dh_layer_param_t;

  // Per-vector parameters of the soft output: corr by layer, modulation by stream
  typedef struct packed {
    dh_err_e                      err;
    logic [LLR_W-2:0]             clip;
    logic [INVN_W-1:0]            inv_nvar;
    logic [N_ANT-1:0][CORR_W-1:0] corr;
    logic [N_ANT-1:0][1:0]        modulation;
    logic [N_ANT-1:0][ANT_W-1:0]  perm;
  } dh_so_param_t;

  // Survivor path: symbols indexed by layer, entries below the current layer are zero
  typedef struct packed {
    logic                  valid;
    logic [MET_W-1:0]      metric;
    dh_sym_t [N_ANT-1:0]   sym;
  } dh_surv_t;

  typedef dh_surv_t [K_MAX-1:0] dh_list_t;

  // Sorter key: smaller {metric, index} wins
  typedef struct packed {
    logic               valid;
    logic [MET_W-1:0]   metric;
    logic [INDEX_W-1:0] index;
  } dh_key_t;

  // Children of one survivor from the child generator
  typedef struct packed {
    logic [RANK_W-1:0]                rank;
    logic [N_CHILD-1:0]               valid;
    logic [N_CHILD-1:0][MET_W-1:0]    metric;
    dh_sym_t [N_CHILD-1:0]            sym;
  } dh_children_t;

  // Output beat payload
  parameter int unsigned LLR_DATA_W = N_ANT * LLR_LANES * 8;
  parameter int unsigned LLR_KEEP_W = N_ANT * LLR_LANES;

  // Constellation constants, grid factor a = sqrt(2 (M^2 - 1) / 3)
  // ka = round(a * 2^12), ia2 = round(2^20 / a^2), kr[i][j] = round(a_i / a_j * 2^14)
  function automatic logic [15:0] grid_scale(input dh_mod_e m);
    case (m)
      DH_MOD_QPSK:   return 16'd5793;
      DH_MOD_16QAM:  return 16'd12953;
      DH_MOD_64QAM:  return 16'd26545;
      default:       return 16'd53405;
    endcase
  endfunction

  function automatic logic [19:0] inv_energy(input dh_mod_e m);
    case (m)
      DH_MOD_QPSK:   return 20'd524288;
      DH_MOD_16QAM:  return 20'd104858;
      DH_MOD_64QAM:  return 20'd24966;
      default:       return 20'd6168;
    endcase
  endfunction

  function automatic logic [17:0] scale_ratio(input dh_mod_e mi, input dh_mod_e mj);
    logic [17:0] table_q [4][4];
    table_q[0] = '{18'd16384, 18'd7327, 18'd3575, 18'd1777};
    table_q[1] = '{18'd36636, 18'd16384, 18'd7995, 18'd3974};
    table_q[2] = '{18'd75081, 18'd33577, 18'd16384, 18'd8144};
    table_q[3] = '{18'd151053, 18'd67553, 18'd32962, 18'd16384};
    return table_q[mi][mj];
  endfunction

  // Levels per axis
  function automatic logic [4:0] axis_levels(input dh_mod_e m);
    case (m)
      DH_MOD_QPSK:   return 5'd2;
      DH_MOD_16QAM:  return 5'd4;
      DH_MOD_64QAM:  return 5'd8;
      default:       return 5'd16;
    endcase
  endfunction

  // Index of r_ij (i < j) in r_off
  function automatic int unsigned tri_index(input int unsigned i, input int unsigned j);
    return j * (j - 1) / 2 + i;
  endfunction

  // Sorter key order: smaller {metric, index} first, invalid last. Written as a tree of (less, equal)
  // pairs, because synthesis otherwise builds a ripple compare.
  function automatic logic key_before(input dh_key_t x, input dh_key_t y);
    localparam int unsigned KeyW = $bits(dh_key_t);
    logic [KeyW-1:0] a;
    logic [KeyW-1:0] b;
    logic [KeyW-1:0] less;
    logic [KeyW-1:0] equal;
    int unsigned count;
    a = {~x.valid, x.metric, x.index};
    b = {~y.valid, y.metric, y.index};
    less = ~a & b;
    equal = ~(a ^ b);
    count = KeyW;
    for (int level = 0; level < $clog2(KeyW); level++) begin
      for (int i = 0; i < KeyW; i++) begin
        if (2 * i + 1 < count) begin
          less[i]  = less[2*i+1] | (equal[2*i+1] & less[2*i]);
          equal[i] = equal[2*i+1] & equal[2*i];
        end else if (2 * i < count) begin
          less[i]  = less[2*i];
          equal[i] = equal[2*i];
        end
      end
      count = (count + 1) / 2;
    end
    return less[0];
  endfunction

  // Carry-save 3:2 reduction of ROWS rows to at most a given count, whose first KEPT rows are returned.
  // Rows past the used ones are zero, and the leftover rows of each level pass through unchanged.
  virtual class dh_csa #(
      parameter int unsigned WIDTH = 1,
      parameter int unsigned ROWS  = 3,
      parameter int unsigned KEPT  = 2
  );
    typedef logic [WIDTH-1:0] row_t;

    static function row_t [KEPT-1:0] reduce(input row_t [ROWS-1:0] rows, input int unsigned target);
      row_t [ROWS-1:0] level;
      row_t [ROWS-1:0] next;
      int unsigned count;
      int unsigned kept;
      level = rows;
      count = ROWS;
      while (count > target) begin
        next = '0;
        kept = 0;
        for (int i = 0; i + 3 <= int'(count); i += 3) begin
          next[kept] = level[i] ^ level[i+1] ^ level[i+2];
          next[kept+1] = ((level[i] & level[i+1]) | (level[i] & level[i+2]) |
                          (level[i+1] & level[i+2])) << 1;
          kept += 2;
        end
        for (int i = int'(count - count % 3); i < int'(count); i++) begin
          next[kept] = level[i];
          kept++;
        end
        level = next;
        count = kept;
      end
      return level[KEPT-1:0];
    endfunction
  endclass

endpackage
