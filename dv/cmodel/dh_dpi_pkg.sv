// DPI-C imports of the bit-exact reference model
package dh_dpi_pkg;

  import dh_pkg::*;

  parameter int unsigned CFG_W = $bits(dh_cfg_t);
  parameter int unsigned LAYER_PARAM_W = $bits(dh_layer_param_t);
  parameter int unsigned SO_PARAM_W = $bits(dh_so_param_t);
  parameter int unsigned SURV_W = $bits(dh_surv_t);
  parameter int unsigned LIST_W = $bits(dh_list_t);
  parameter int unsigned CHILDREN_W = $bits(dh_children_t);

  // Unit level
  import "DPI-C" function void dh_dpi_preproc(
    input bit [N_ANT*N_ANT*32-1:0] h,
    input int nvar,
    output bit [REC_W-1:0] rec
  );

  import "DPI-C" function void dh_dpi_rotate(
    input bit [REC_W-1:0] rec,
    input bit [N_ANT*32-1:0] y,
    input bit [CFG_W-1:0] cfg,
    input int err,
    output bit [N_ANT*LAYER_PARAM_W-1:0] layer_param,
    output bit [SO_PARAM_W-1:0] so_param
  );

  import "DPI-C" function void dh_dpi_child_gen(
    input bit [LAYER_PARAM_W-1:0] param,
    input int layer,
    input int rank,
    input bit [SURV_W-1:0] surv,
    output bit [CHILDREN_W-1:0] children
  );

  import "DPI-C" function void dh_dpi_layer(
    input bit [LAYER_PARAM_W-1:0] param,
    input int layer,
    input bit [LIST_W-1:0] list_in,
    output bit [LIST_W-1:0] list_out
  );

  import "DPI-C" function void dh_dpi_soft_out(
    input bit [SO_PARAM_W-1:0] param,
    input bit [LIST_W-1:0] list,
    output bit [LLR_DATA_W-1:0] data,
    output bit [LLR_KEEP_W-1:0] keep
  );

  import "DPI-C" function void dh_dpi_detect(
    input bit [REC_W-1:0] rec,
    input bit [N_ANT*32-1:0] y,
    input bit [CFG_W-1:0] cfg,
    input int err,
    output bit [LLR_DATA_W-1:0] data,
    output bit [LLR_KEEP_W-1:0] keep
  );

  // Transaction level
  import "DPI-C" function void dh_dpi_reset();

  import "DPI-C" function void dh_dpi_chan_beat(
    input bit [N_ANT*32-1:0] tdata,
    input int tuser,
    input int tlast
  );

  import "DPI-C" function void dh_dpi_commit();

  import "DPI-C" function void dh_dpi_vector(
    input bit [N_ANT*32-1:0] tdata,
    input int tuser,
    input int tlast,
    input bit [CFG_W-1:0] cfg
  );

  import "DPI-C" function int dh_dpi_expect(
    output bit [LLR_DATA_W-1:0] data,
    output bit [LLR_KEEP_W-1:0] keep,
    output int tuser,
    output int tlast
  );

  import "DPI-C" function int dh_dpi_status_events();

  import "DPI-C" function int dh_dpi_tones_dropped();

  // Counters: 0 VEC_IN, 1 VEC_ERR, 2 SETS, 3 TONES_DROPPED, 4 expected beats pending,
  // 5 calls out of protocol order (a channel beat while a commit is pending, a commit with no set)
  import "DPI-C" function int dh_dpi_counter(input int which);

  // BANK_STATE as the model sees it
  import "DPI-C" function int dh_dpi_bank_state();

  // Widths seen by the C side: 0 record, 1 cfg, 2 layer param, 3 soft-output param, 4 survivor,
  // 5 list, 6 children, 7 LLR data, 8 LLR keep
  import "DPI-C" function int dh_dpi_width(input int which);

  // Unpack and pack again: 0 record, 1 layer parameters, 2 soft-output parameters, 3 list
  import "DPI-C" function void dh_dpi_roundtrip(
    input int which,
    input bit [4095:0] in_bits,
    output bit [4095:0] out_bits
  );

endpackage
