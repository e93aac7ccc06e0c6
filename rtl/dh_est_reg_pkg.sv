// APB register map of the channel estimator
package dh_est_reg_pkg;

  import dh_est_pkg::*;

  parameter int unsigned ADDR_W = 12;
  parameter int unsigned DATA_W = 32;

  // Addresses
  parameter logic [ADDR_W-1:0] REG_ID = 12'h000;
  parameter logic [ADDR_W-1:0] REG_VERSION = 12'h004;
  parameter logic [ADDR_W-1:0] REG_BUILD = 12'h008;
  parameter logic [ADDR_W-1:0] REG_CTRL = 12'h00C;
  parameter logic [ADDR_W-1:0] REG_CMD = 12'h010;
  parameter logic [ADDR_W-1:0] REG_TAPS = 12'h014;
  parameter logic [ADDR_W-1:0] REG_NOISE_VAR = 12'h018;
  parameter logic [ADDR_W-1:0] REG_PILOT_SIGNS = 12'h01C;
  parameter logic [ADDR_W-1:0] REG_PILOT_CFG = 12'h020;
  parameter logic [ADDR_W-1:0] REG_LOOP_GAIN = 12'h024;
  parameter logic [ADDR_W-1:0] REG_COMMIT_TIMEOUT = 12'h028;
  parameter logic [ADDR_W-1:0] REG_TMAP_INDEX = 12'h02C;
  parameter logic [ADDR_W-1:0] REG_TMAP_DATA = 12'h030;
  parameter logic [ADDR_W-1:0] REG_TMAP_COUNT = 12'h034;
  parameter logic [ADDR_W-1:0] REG_STATUS = 12'h038;
  parameter logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h03C;
  parameter logic [ADDR_W-1:0] REG_CNT_SETS = 12'h040;
  parameter logic [ADDR_W-1:0] REG_CNT_SYMBOLS = 12'h044;
  parameter logic [ADDR_W-1:0] REG_CNT_DROPPED = 12'h048;
  parameter logic [ADDR_W-1:0] REG_CNT_BAD_PACKETS = 12'h04C;
  parameter logic [ADDR_W-1:0] REG_CNT_TIMEOUTS = 12'h050;
  parameter logic [ADDR_W-1:0] REG_CNT_NO_TRAINED = 12'h054;
  parameter logic [ADDR_W-1:0] REG_CNT_SATURATION = 12'h058;
  parameter logic [ADDR_W-1:0] REG_CNT_NO_PILOT = 12'h05C;
  parameter logic [ADDR_W-1:0] REG_LAST_NOISE = 12'h060;
  parameter logic [ADDR_W-1:0] REG_LAST_PHASE = 12'h064;
  parameter logic [ADDR_W-1:0] REG_LAST_SLOPE = 12'h068;

  // Read-only values
  parameter logic [DATA_W-1:0] ID_VALUE = 32'h4448_4531;
  parameter logic [DATA_W-1:0] VERSION_VALUE = 32'h0000_0001;

  // Reset values
  parameter logic [3:0][TAP_W-1:0] TAPS_RESET = {8'd1, 8'd2, 8'd3, 8'd4};
  parameter logic [15:0] NOISE_VAR_RESET = 16'h0100;
  parameter logic [6:0] POLARITY_OFFSET_RESET = 7'd4;
  parameter logic [7:0] STREAM_SIGNS_RESET = (N_ANT == 2) ? 8'h00 : (N_ANT == 4) ? 8'h08 : 8'h88;
  parameter logic [GAIN_SHIFT_W-1:0] PHASE_SHIFT_RESET = 5'd2;
  parameter logic [GAIN_SHIFT_W-1:0] SLOPE_SHIFT_RESET = 5'd2;
  parameter int unsigned GAIN_SHIFT_MAX = 23;
  parameter logic [TIMEOUT_W-1:0] COMMIT_TIMEOUT_RESET = 16'd256;

  // STATUS and IRQ_ENABLE bits
  parameter int unsigned ST_TONE_ORDER = 0;
  parameter int unsigned ST_TLAST = 1;
  parameter int unsigned ST_BAD_PACKET = 2;
  parameter int unsigned ST_NO_PACKET = 3;
  parameter int unsigned ST_NO_TRAINED = 4;
  parameter int unsigned ST_SATURATION = 5;
  parameter int unsigned ST_NO_PILOT = 6;
  parameter int unsigned ST_TIMEOUT = 7;
  parameter int unsigned ST_SET_SENT = 8;
  parameter int unsigned STATUS_W = 9;

endpackage
