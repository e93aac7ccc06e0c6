// DPI-C imports of the channel estimator's bit-exact reference model
package dh_est_dpi_pkg;

  import dh_est_pkg::*;

  // Complex values wider than a sample travel as 32-bit two's complement fields, re below im
  parameter int unsigned WIDE_W = 32;
  parameter int unsigned GREF_BITS = N_ANT * 2 * WIDE_W;

  // Flags of dh_est_dpi_fft_beat
  parameter int BEAT_OPENS = 1;
  parameter int BEAT_CTX_HELD = 2;
  parameter int BEAT_DROPPED = 4;

  // Arithmetic steps
  import "DPI-C" function void dh_est_dpi_cordic_rot(
    input longint x,
    input longint y,
    input int angle,
    output longint x_out,
    output longint y_out
  );

  import "DPI-C" function int dh_est_dpi_cordic_vec(
    input longint x,
    input longint y
  );

  import "DPI-C" function int dh_est_dpi_polarity(input int index);

  import "DPI-C" function int dh_est_dpi_recip(
    input  int d,
    output int e
  );

  // Rotation of one data tone; returns 1 when a part saturated
  import "DPI-C" function int dh_est_dpi_rotate(
    input bit [SAMPLES_W-1:0] y,
    input int tone,
    input int phase,
    input int slope,
    input int kbar,
    output bit [SAMPLES_W-1:0] y_out
  );

  // Transaction level, called in edge order (see dh_est_model.h)
  import "DPI-C" function void dh_est_dpi_reset();

  // Returns PSLVERR
  import "DPI-C" function int dh_est_dpi_apb(
    input  int write,
    input  int addr,
    input  int wdata,
    output int rdata
  );

  // Returns BEAT_* flags
  import "DPI-C" function int dh_est_dpi_fft_beat(
    input bit [SAMPLES_W-1:0] tdata,
    input int tuser,
    input int tlast
  );

  import "DPI-C" function void dh_est_dpi_clock(input int commit);

  import "DPI-C" function int dh_est_dpi_chan_pending();

  // Returns 0 when no beat is expected; packet is the set's number since reset
  import "DPI-C" function int dh_est_dpi_chan_pop(
    output bit [SAMPLES_W-1:0] tdata,
    output int tuser,
    output int tlast,
    output int packet
  );

  // Next expected beat without taking it; returns 0 when none is expected
  import "DPI-C" function int dh_est_dpi_chan_peek(
    output int tuser,
    output int tlast,
    output int packet
  );

  // 1 when the next expected m_chan beat may be offered: not a TLAST beat, or the previous packet's
  // vectors have all been accepted
  import "DPI-C" function int dh_est_dpi_chan_tlast_allowed();

  import "DPI-C" function int dh_est_dpi_y_pending();

  import "DPI-C" function int dh_est_dpi_y_pop(
    output bit [SAMPLES_W-1:0] tdata,
    output int tuser,
    output int tlast,
    output int packet,
    output int symbol
  );

  import "DPI-C" function int dh_est_dpi_y_peek(
    output int tuser,
    output int tlast,
    output int packet,
    output int symbol
  );

  // 1 when the next expected m_y beat's packet has been released by a commit or the time-out
  import "DPI-C" function int dh_est_dpi_y_released();

  // 1 while a packet is held (a TMAP_DATA write is refused)
  import "DPI-C" function int dh_est_dpi_busy();

  import "DPI-C" function int dh_est_dpi_in_symbol();

  // 1 while the context that the next packet would take is held
  import "DPI-C" function int dh_est_dpi_next_ctx_busy();

  // Per packet and per data symbol
  import "DPI-C" function int dh_est_dpi_packets();

  import "DPI-C" function int dh_est_dpi_packet_info(
    input int index,
    output int ctx,
    output int tag,
    output int n_pilots,
    output int kbar,
    output int q_zero,
    output int inv_q,
    output int q_bits,
    output int nvar,
    output longint noise_sum,
    output int noise_count
  );

  import "DPI-C" function int dh_est_dpi_pilot_ref(
    input int index,
    input int m,
    output int tone,
    output bit [GREF_BITS-1:0] gref
  );

  import "DPI-C" function int dh_est_dpi_symbols();

  import "DPI-C" function int dh_est_dpi_symbol_info(
    input  int index,
    output int packet,
    output int number,
    output int phase,
    output int slope,
    output int no_pilot
  );

  // Returns the number of failures
  import "DPI-C" function int dh_est_dpi_self_test(input int verbose);

endpackage
