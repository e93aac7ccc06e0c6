// APB4 registers of the estimator: configuration, tone map window, sticky status, counters and interrupt.
// Every access completes without wait states, and a write takes effect at the edge that ends its access
// phase, so a packet opened at that edge snapshots the old configuration. The tone map itself lives in the
// units' copies; we broadcast each legal TMAP_DATA write, which the copies take unless a packet is held, and
// keep the data and pilot counts here, using the old entry that the copies show at TMAP_INDEX.
`include "dh_assert.svh"

module dh_est_regs
  import dh_pkg::NVAR_W;
  import dh_est_pkg::*;
  import dh_est_reg_pkg::*;
(
    input logic clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 completer
    input  logic [  ADDR_W-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  DATA_W-1:0] pwdata_i,
    // Every write writes the whole register, and protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [DATA_W/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  DATA_W-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Configuration
    output dh_est_cfg_t                 cfg_o,
    output logic        [TIMEOUT_W-1:0] commit_timeout_o,

    // Tone map
    output dh_est_tmap_wr_t tmap_wr_o,
    input  dh_est_kind_e    tmap_kind_i,
    input  logic            tmap_noise_i,
    input  dh_est_train_e   tmap_train_i,
    input  logic            tmap_busy_i,

    output logic close_o,

    // Events
    input dh_est_ingress_ev_t ingress_ev_i,
    input dh_est_channel_ev_t channel_ev_i,
    input dh_est_phase_ev_t   phase_ev_i,
    input dh_est_rotate_ev_t  rotate_ev_i,

    output logic irq_o
);

  localparam int unsigned CTRL_W = 5;
  localparam logic [CTRL_W-1:0] CTRL_RESET = 5'h1D;
  localparam int unsigned POLARITY_OFFSET_W = 7;
  localparam logic [POLARITY_OFFSET_W-1:0] POLARITY_OFFSET_ILLEGAL = 7'd127;
  localparam int unsigned DATA_COUNT_W = 11;
  localparam int unsigned STREAM_SIGNS_W = 8;

  localparam int unsigned N_COUNTERS = 8;
  localparam int unsigned CNT_SETS = 0;
  localparam int unsigned CNT_SYMBOLS = 1;
  localparam int unsigned CNT_DROPPED = 2;
  localparam int unsigned CNT_BAD_PACKETS = 3;
  localparam int unsigned CNT_TIMEOUTS = 4;
  localparam int unsigned CNT_NO_TRAINED = 5;
  localparam int unsigned CNT_SATURATION = 6;
  localparam int unsigned CNT_NO_PILOT = 7;

  localparam logic [DATA_W-1:0] BUILD_VALUE = {16'(N_TONES), 8'(N_SLOTS), 4'd0, 4'(N_ANT)};

  if (N_ANT > STREAM_SIGNS_W) begin : g_too_many_streams
    $error("PILOT_CFG holds at most %0d stream signs", STREAM_SIGNS_W);
  end

  // Registers
  logic [           CTRL_W-1:0]            ctrl_q;
  logic [                  3:0][TAP_W-1:0] taps_q;
  logic [           NVAR_W-1:0]            noise_var_q;
  logic [       MAX_PILOTS-1:0]            pilot_signs_q;
  logic [POLARITY_OFFSET_W-1:0]            polarity_offset_q;
  logic [            N_ANT-1:0]            stream_signs_q;
  logic [     GAIN_SHIFT_W-1:0]            phase_shift_q;
  logic [     GAIN_SHIFT_W-1:0]            slope_shift_q;
  logic [        TIMEOUT_W-1:0]            commit_timeout_q;
  logic [          TONE_AW-1:0]            tmap_index_q;
  logic [     DATA_COUNT_W-1:0]            data_count_q;
  logic [      PILOT_CNT_W-1:0]            pilot_count_q;
  logic [         STATUS_W-1:0]            status_q;
  logic [         STATUS_W-1:0]            status_d;
  logic [         STATUS_W-1:0]            events;
  logic [         STATUS_W-1:0]            irq_enable_q;
  logic [       N_COUNTERS-1:0][CNT_W-1:0] counter_q;
  logic [       N_COUNTERS-1:0][      1:0] counter_inc;
  logic [           NVAR_W-1:0]            last_noise_q;
  logic [          ANGLE_W-1:0]            last_phase_q;
  logic [          ANGLE_W-1:0]            last_slope_q;

  // Access decode
  logic                                    access;
  logic                                    write_access;
  logic                                    mapped;
  logic                                    writable;
  logic                                    legal;
  logic                                    write_ok;
  logic [           DATA_W-1:0]            read_data;

  // The synchronized reset releases on a clock edge, so the completer is ready from the first cycle after it
  assign pready_o     = rst_ni;
  assign access       = psel_i && penable_i;
  assign write_access = access && pwrite_i;

  // Written fields
  logic [  GAIN_SHIFT_W-1:0] phase_shift_write;
  logic [  GAIN_SHIFT_W-1:0] slope_shift_write;
  logic [               1:0] kind_write;
  logic [               1:0] train_write;
  logic                      noise_write;
  logic [STREAM_SIGNS_W-1:0] stream_signs_read;

  assign phase_shift_write = pwdata_i[4:0];
  assign slope_shift_write = pwdata_i[12:8];
  assign kind_write = pwdata_i[1:0];
  assign train_write = pwdata_i[3:2];
  assign noise_write = pwdata_i[4];
  assign stream_signs_read = STREAM_SIGNS_W'(stream_signs_q);

  // Tone counts after a TMAP_DATA write, from the entry it replaces
  logic                    old_pilot;
  logic                    old_data;
  logic                    new_pilot;
  logic                    new_data;
  logic [   PILOT_CNT_W:0] pilot_count_next;
  logic [DATA_COUNT_W-1:0] data_count_next;

  assign old_pilot = (tmap_kind_i == DH_EST_KIND_PILOT);
  assign old_data = (tmap_kind_i == DH_EST_KIND_DATA);
  assign new_pilot = (kind_write == DH_EST_KIND_PILOT);
  assign new_data = (kind_write == DH_EST_KIND_DATA);
  assign pilot_count_next = {1'b0, pilot_count_q} - (PILOT_CNT_W + 1)'(old_pilot) +
      (PILOT_CNT_W + 1)'(new_pilot);
  assign data_count_next = data_count_q - DATA_COUNT_W'(old_data) + DATA_COUNT_W'(new_data);

  // A TMAP_DATA write is offered to the copies when its value is legal, and taken when no packet is held.
  // The hold comes late in the cycle from the FFT handshake, so the copies gate the offer with it
  // themselves, and here it only reaches the response and the window's flops.
  logic tmap_legal;
  logic tmap_offer;
  logic tmap_write;

  assign tmap_legal = (kind_write != 2'd3) && (train_write != 2'd3) &&
      (pilot_count_next <= (PILOT_CNT_W + 1)'(MAX_PILOTS));
  assign tmap_offer = write_access && (paddr_i == REG_TMAP_DATA) && tmap_legal;
  assign tmap_write = tmap_offer && !tmap_busy_i;

  // Address map
  always_comb begin
    mapped    = 1'b1;
    writable  = 1'b0;
    legal     = 1'b1;
    read_data = '0;
    unique case (paddr_i)
      REG_ID:              read_data = ID_VALUE;
      REG_VERSION:         read_data = VERSION_VALUE;
      REG_BUILD:           read_data = BUILD_VALUE;
      REG_CTRL: begin
        writable  = 1'b1;
        read_data = DATA_W'(ctrl_q);
      end
      REG_CMD:             writable = 1'b1;
      REG_TAPS: begin
        writable  = 1'b1;
        legal     = (pwdata_i != '0);
        read_data = taps_q;
      end
      REG_NOISE_VAR: begin
        writable  = 1'b1;
        read_data = DATA_W'(noise_var_q);
      end
      REG_PILOT_SIGNS: begin
        writable  = 1'b1;
        read_data = DATA_W'(pilot_signs_q);
      end
      REG_PILOT_CFG: begin
        writable  = 1'b1;
        legal     = (pwdata_i[POLARITY_OFFSET_W-1:0] != POLARITY_OFFSET_ILLEGAL);
        read_data = {8'd0, stream_signs_read, 9'd0, polarity_offset_q};
      end
      REG_LOOP_GAIN: begin
        writable = 1'b1;
        legal     = (32'(phase_shift_write) <= GAIN_SHIFT_MAX) &&
            (32'(slope_shift_write) <= GAIN_SHIFT_MAX);
        read_data = {19'd0, slope_shift_q, 3'd0, phase_shift_q};
      end
      REG_COMMIT_TIMEOUT: begin
        writable  = 1'b1;
        legal     = (pwdata_i[TIMEOUT_W-1:0] != '0);
        read_data = DATA_W'(commit_timeout_q);
      end
      // The index check covers the whole word, since TONE_AW bits cannot hold N_TONES
      REG_TMAP_INDEX: begin
        writable  = 1'b1;
        legal     = (pwdata_i < DATA_W'(N_TONES));
        read_data = DATA_W'(tmap_index_q);
      end
      REG_TMAP_DATA: begin
        writable = 1'b1;
        legal = tmap_legal && !tmap_busy_i;
        read_data = DATA_W'({tmap_noise_i, tmap_train_i, tmap_kind_i});
      end
      REG_TMAP_COUNT:      read_data = {11'd0, pilot_count_q, 5'd0, data_count_q};
      REG_STATUS: begin
        writable  = 1'b1;
        read_data = DATA_W'(status_q);
      end
      REG_IRQ_ENABLE: begin
        writable  = 1'b1;
        read_data = DATA_W'(irq_enable_q);
      end
      REG_CNT_SETS:        read_data = DATA_W'(counter_q[CNT_SETS]);
      REG_CNT_SYMBOLS:     read_data = DATA_W'(counter_q[CNT_SYMBOLS]);
      REG_CNT_DROPPED:     read_data = DATA_W'(counter_q[CNT_DROPPED]);
      REG_CNT_BAD_PACKETS: read_data = DATA_W'(counter_q[CNT_BAD_PACKETS]);
      REG_CNT_TIMEOUTS:    read_data = DATA_W'(counter_q[CNT_TIMEOUTS]);
      REG_CNT_NO_TRAINED:  read_data = DATA_W'(counter_q[CNT_NO_TRAINED]);
      REG_CNT_SATURATION:  read_data = DATA_W'(counter_q[CNT_SATURATION]);
      REG_CNT_NO_PILOT:    read_data = DATA_W'(counter_q[CNT_NO_PILOT]);
      REG_LAST_NOISE:      read_data = DATA_W'(last_noise_q);
      REG_LAST_PHASE:      read_data = DATA_W'(last_phase_q);
      REG_LAST_SLOPE:      read_data = DATA_W'(last_slope_q);
      default:             mapped = 1'b0;
    endcase
  end

  assign write_ok  = write_access && writable && legal;

  // Response
  assign pslverr_o = pready_o && access && (!mapped || (pwrite_i && !(writable && legal)));
  assign prdata_o  = (pready_o && access && !pwrite_i) ? read_data : '0;

  // Configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q            <= CTRL_RESET;
      taps_q            <= TAPS_RESET;
      noise_var_q       <= NOISE_VAR_RESET;
      pilot_signs_q     <= '0;
      polarity_offset_q <= POLARITY_OFFSET_RESET;
      stream_signs_q    <= STREAM_SIGNS_RESET[N_ANT-1:0];
      phase_shift_q     <= PHASE_SHIFT_RESET;
      slope_shift_q     <= SLOPE_SHIFT_RESET;
      commit_timeout_q  <= COMMIT_TIMEOUT_RESET;
      irq_enable_q      <= '0;
    end else if (write_ok) begin
      unique case (paddr_i)
        REG_CTRL:           ctrl_q <= pwdata_i[CTRL_W-1:0];
        REG_TAPS:           taps_q <= pwdata_i;
        REG_NOISE_VAR:      noise_var_q <= pwdata_i[NVAR_W-1:0];
        REG_PILOT_SIGNS:    pilot_signs_q <= pwdata_i[MAX_PILOTS-1:0];
        REG_PILOT_CFG: begin
          polarity_offset_q <= pwdata_i[POLARITY_OFFSET_W-1:0];
          stream_signs_q    <= pwdata_i[16+:N_ANT];
        end
        REG_LOOP_GAIN: begin
          phase_shift_q <= phase_shift_write;
          slope_shift_q <= slope_shift_write;
        end
        REG_COMMIT_TIMEOUT: commit_timeout_q <= pwdata_i[TIMEOUT_W-1:0];
        REG_IRQ_ENABLE:     irq_enable_q <= pwdata_i[STATUS_W-1:0];
        default:            ;
      endcase
    end
  end

  // Tone map window

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmap_index_q  <= '0;
      data_count_q  <= '0;
      pilot_count_q <= '0;
    end else if (tmap_write) begin
      tmap_index_q  <= tmap_index_q + 1'b1;
      data_count_q  <= data_count_next;
      pilot_count_q <= pilot_count_next[PILOT_CNT_W-1:0];
    end else if (write_ok && (paddr_i == REG_TMAP_INDEX)) begin
      tmap_index_q <= pwdata_i[TONE_AW-1:0];
    end
  end

  always_comb begin
    tmap_wr_o             = '0;
    tmap_wr_o.we          = tmap_offer;
    tmap_wr_o.index       = tmap_index_q;
    tmap_wr_o.entry.noise = noise_write;
    tmap_wr_o.entry.train = dh_est_train_e'(train_write);
    tmap_wr_o.entry.kind  = dh_est_kind_e'(kind_write);
  end

  // CLOSE reaches the ingress one cycle after its write edge, from a flop, so no path runs from the APB
  // pins through the packet rules to s_fft_tready_o or back to PSLVERR
  logic close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
    end else begin
      close_q <= write_ok && (paddr_i == REG_CMD) && pwdata_i[0];
    end
  end

  assign close_o = close_q;

  // Sticky status, an event at the edge of a clear keeps its bit set
  always_comb begin
    events                = '0;
    events[ST_TONE_ORDER] = ingress_ev_i.tone_order;
    events[ST_TLAST]      = ingress_ev_i.tlast;
    events[ST_BAD_PACKET] = ingress_ev_i.bad_packet;
    events[ST_NO_PACKET]  = ingress_ev_i.no_packet;
    events[ST_NO_TRAINED] = channel_ev_i.no_trained;
    events[ST_SATURATION] = channel_ev_i.saturation || rotate_ev_i.saturation;
    events[ST_NO_PILOT]   = phase_ev_i.no_pilot;
    events[ST_TIMEOUT]    = rotate_ev_i.timeout;
    events[ST_SET_SENT]   = channel_ev_i.set_sent;
  end

  always_comb begin
    status_d = status_q;
    if (write_ok && (paddr_i == REG_STATUS)) begin
      status_d &= ~pwdata_i[STATUS_W-1:0];
    end
    status_d |= events;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  // Gated by the reset like pready_o, so irq_o is low in reset even from a random start in which the
  // synchronized reset never fell and the flops wait for the first edge
  assign irq_o = rst_ni && |(status_q & irq_enable_q);

  // Counters, two events of one counter at an edge add two
  always_comb begin
    counter_inc                  = '0;
    counter_inc[CNT_SETS]        = 2'(channel_ev_i.set_sent);
    counter_inc[CNT_SYMBOLS]     = 2'(rotate_ev_i.symbol_sent);
    counter_inc[CNT_DROPPED]     = 2'(ingress_ev_i.dropped);
    counter_inc[CNT_BAD_PACKETS] = 2'(ingress_ev_i.bad_packet);
    counter_inc[CNT_TIMEOUTS]    = 2'(rotate_ev_i.timeout);
    counter_inc[CNT_NO_TRAINED]  = 2'(channel_ev_i.no_trained);
    counter_inc[CNT_SATURATION]  = 2'(channel_ev_i.saturation) + 2'(rotate_ev_i.saturation);
    counter_inc[CNT_NO_PILOT]    = 2'(phase_ev_i.no_pilot);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int unsigned c = 0; c < N_COUNTERS; c++) begin
        if (counter_inc[c] != '0) begin
          counter_q[c] <= counter_q[c] + CNT_W'(counter_inc[c]);
        end
      end
    end
  end

  // Last results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_noise_q <= '0;
      last_phase_q <= '0;
      last_slope_q <= '0;
    end else begin
      if (channel_ev_i.noise_valid) begin
        last_noise_q <= channel_ev_i.noise;
      end
      if (phase_ev_i.phase_valid) begin
        last_phase_q <= phase_ev_i.phase;
        last_slope_q <= phase_ev_i.slope;
      end
    end
  end

  // Outputs
  always_comb begin
    cfg_o                 = '0;
    cfg_o.smooth_en       = ctrl_q[0];
    cfg_o.noise_reg       = ctrl_q[1];
    cfg_o.slope_en        = ctrl_q[2];
    cfg_o.pilot_rot_en    = ctrl_q[3];
    cfg_o.polarity_en     = ctrl_q[4];
    cfg_o.taps            = taps_q;
    cfg_o.noise_var       = noise_var_q;
    cfg_o.pilot_signs     = pilot_signs_q;
    cfg_o.polarity_offset = polarity_offset_q;
    cfg_o.stream_signs    = stream_signs_q;
    cfg_o.phase_shift     = phase_shift_q;
    cfg_o.slope_shift     = slope_shift_q;
  end

  assign commit_timeout_o = commit_timeout_q;

  // Requester protocol
  `DH_ASSERT(SetupBeforeAccess, (psel_i && penable_i) |-> $past(psel_i))
  `DH_ASSERT(AccessFollowsSetup, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `DH_ASSERT(RequestStable, (psel_i && !penable_i) |=> $stable({paddr_i, pwrite_i, pwdata_i}))
  `DH_ASSERT_KNOWN(RequestKnown, psel_i)

  // Completer invariants
  `DH_ASSERT_KNOWN(ResponseKnown, {pready_o, pslverr_o, irq_o})
  `DH_ASSERT(
      ConfigLegal,
      (taps_q != '0) && (polarity_offset_q != POLARITY_OFFSET_ILLEGAL) && (32'(phase_shift_q) <= GAIN_SHIFT_MAX) && (32'(slope_shift_q) <= GAIN_SHIFT_MAX) && (commit_timeout_q != '0))
  `DH_ASSERT(ToneCountsInRange,
             (32'(pilot_count_q) <= MAX_PILOTS) && (32'(data_count_q) <= N_TONES))
  `DH_ASSERT(TmapRefusedWithError, (tmap_wr_o.we && tmap_busy_i) |-> pslverr_o)
  `DH_ASSERT(EventSetsStatus, (|events) |=> ((status_q & $past(events)) == $past(events)))
  `DH_ASSERT(ErrorChangesNothing, pslverr_o |=> $stable({cfg_o, commit_timeout_o, tmap_index_q,
                                                         data_count_q, pilot_count_q, irq_enable_q}
                                                           ))
  `DH_ASSERT(ErrorWritesNoToneMap, pslverr_o |-> !tmap_write)
  `DH_COVER(ClearMeetsEvent,
            write_ok && (paddr_i == REG_STATUS) && |(pwdata_i[STATUS_W-1:0] & events))
  `DH_COVER(TmapRefusedWhileHeld, write_access && (paddr_i == REG_TMAP_DATA) && tmap_busy_i)
  `DH_COVER(TwoSaturationsAtOnce, counter_inc[CNT_SATURATION] == 2'd2)

endmodule
