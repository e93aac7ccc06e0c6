// DPI-C imports of the top-level bench's packet generator
package est_top_gen_pkg;

  import dh_est_pkg::SAMPLES_W;

  // Tone map styles
  parameter int MAP_STANDARD = 0;
  parameter int MAP_EDGES = 1;
  parameter int MAP_RANDOM = 2;
  parameter int MAP_EMPTY = 3;
  parameter int MAP_SPREAD = 4;

  // Training styles
  parameter int TRAIN_ALL = 0;
  parameter int TRAIN_SECOND = 1;
  parameter int TRAIN_SPARSE = 2;

  // Symbol faults
  parameter int FAULT_NONE = 0;
  parameter int FAULT_TONE_ORDER = 1;
  parameter int FAULT_TLAST_EARLY = 2;
  parameter int FAULT_TLAST_MISSING = 3;
  parameter int FAULT_FIRST_TONE = 4;

  // Raw sample sources
  parameter int RAW_RANDOM = 0;
  parameter int RAW_ZERO = 1;
  parameter int RAW_EXTREME = 2;

  // Modulations
  parameter int MOD_BPSK = 0;
  parameter int MOD_QPSK = 1;
  parameter int MOD_16QAM = 2;
  parameter int MOD_64QAM = 3;
  parameter int MOD_256QAM = 4;
  parameter int MOD_1024QAM = 5;

  // Channels
  parameter int CHAN_FLAT = 0;
  parameter int CHAN_TAPS = 1;
  parameter int CHAN_PER_TONE = 2;

  import "DPI-C" function void est_gen_seed(input int seed);

  import "DPI-C" function void est_gen_pilot_config(
    input int ctrl,
    input int pilot_signs,
    input int polarity_offset,
    input int stream_signs
  );

  import "DPI-C" function int est_gen_tmap(
    input int style,
    input int training,
    input int noise,
    input int pilots
  );

  import "DPI-C" function int est_gen_tmap_entry(input int k);

  import "DPI-C" function int est_gen_set_tmap_entry(
    input int k,
    input int entry
  );

  import "DPI-C" function int est_gen_data_tones();

  import "DPI-C" function int est_gen_pilot_tones();

  import "DPI-C" function void est_gen_packet(
    input int  tag,
    input int  n_data,
    input int  modulation,
    input int  channel,
    input real snr_db,
    input real amplitude,
    input real phase_step,
    input real slope_step,
    input real walk
  );

  import "DPI-C" function void est_gen_symbol(
    input int flags,
    input int tag,
    input int source,
    input int fault,
    input int position
  );

  import "DPI-C" function void est_gen_full_scale_training(
    input int symbol,
    input int tag
  );

  import "DPI-C" function int est_gen_pending();

  import "DPI-C" function void est_gen_clear();

  import "DPI-C" function int est_gen_next(
    output bit [SAMPLES_W-1:0] tdata,
    output int tuser,
    output int tlast
  );

  import "DPI-C" function int est_gen_random(input int n);

  import "DPI-C" function int est_gen_rotation_edges(
    input  int tag,
    input  int amplitude,
    input  int pilot_re,
    input  int pilot_im,
    input  int with_saturation,
    output int phase,
    output int exact_minimum
  );

endpackage
