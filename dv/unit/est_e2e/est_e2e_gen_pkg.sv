// DPI-C imports of the end-to-end bench's additions to the packet generator
package est_e2e_gen_pkg;

  import "DPI-C" function void e2e_gen_packet(
    input int  tag,
    input int  n_data,
    input int  modulation,
    input int  channel,
    input real snr_db,
    input real amplitude,
    input real phase_step,
    input real slope_step,
    input real walk,
    input int  record_levels
  );

  import "DPI-C" function void e2e_gen_record_clear();

  import "DPI-C" function int e2e_gen_recorded();

  import "DPI-C" function int e2e_gen_level(
    input int vector,
    input int stream,
    input int axis
  );

  import "DPI-C" function int e2e_gen_side(
    input int vector,
    input int stream,
    input int axis
  );

endpackage
