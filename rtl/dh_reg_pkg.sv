// APB register map of the detector
package dh_reg_pkg;

  import dh_pkg::*;

  parameter int unsigned ADDR_W = 12;
  parameter int unsigned DATA_W = 32;

  // Addresses
  parameter logic [ADDR_W-1:0] REG_ID = 12'h000;
  parameter logic [ADDR_W-1:0] REG_VERSION = 12'h004;
  parameter logic [ADDR_W-1:0] REG_BUILD = 12'h008;
  parameter logic [ADDR_W-1:0] REG_MODULATION = 12'h010;
  parameter logic [ADDR_W-1:0] REG_K = 12'h014;
  parameter logic [ADDR_W-1:0] REG_GAIN_LOW = 12'h018;
  parameter logic [ADDR_W-1:0] REG_GAIN_HIGH = 12'h01C;
  parameter logic [ADDR_W-1:0] REG_EDGE = 12'h020;
  parameter logic [ADDR_W-1:0] REG_CLIP = 12'h024;
  parameter logic [ADDR_W-1:0] REG_STATUS = 12'h030;
  parameter logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  parameter logic [ADDR_W-1:0] REG_BANK_STATE = 12'h038;
  parameter logic [ADDR_W-1:0] REG_VEC_IN = 12'h040;
  parameter logic [ADDR_W-1:0] REG_VEC_OUT = 12'h044;
  parameter logic [ADDR_W-1:0] REG_VEC_ERR = 12'h048;
  parameter logic [ADDR_W-1:0] REG_SETS = 12'h04C;
  parameter logic [ADDR_W-1:0] REG_TONES_DROPPED = 12'h050;

  // Read-only values
  parameter logic [DATA_W-1:0] ID_VALUE = 32'h4448_4D31;
  parameter logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Reset values
  parameter logic [KREG_W-1:0] K_RESET = KREG_W'(K_MAX);
  parameter logic [THR_W-1:0] GAIN_LOW_RESET = 16'd3277;
  parameter logic [THR_W-1:0] GAIN_HIGH_RESET = 16'd4915;
  parameter logic [THR_W-1:0] EDGE_RESET = 16'd1872;
  parameter logic [LLR_W-2:0] CLIP_RESET = 5'd31;

  // Modulation field per stream
  parameter int unsigned MOD_FIELD_W = 4;

  // Sticky status bits
  typedef enum int unsigned {
    ST_VEC_NO_SET    = 0,
    ST_VEC_TONE      = 1,
    ST_VEC_UNWRITTEN = 2,
    ST_CHAN_ALIGN    = 3,
    ST_CHAN_ORDER    = 4,
    ST_CHAN_TONE     = 5,
    ST_CHAN_TLAST    = 6,
    ST_SET_COMMIT    = 7
  } dh_status_bit_e;

  parameter int unsigned STATUS_W = 8;

  // Status events from the datapath, one cycle each
  typedef struct packed {
    logic set_commit;
    logic chan_tlast;
    logic chan_tone;
    logic chan_order;
    logic chan_align;
    logic vec_unwritten;
    logic vec_tone;
    logic vec_no_set;
  } dh_events_t;

  // Bank state seen by software
  typedef struct packed {
    logic commit_pending;
    logic loading;
    logic active_valid;
    logic active_bank;
  } dh_bank_state_t;

endpackage
