// APB4 register file: configuration, sticky status, counters and interrupt.
// Every access completes without wait states. A write takes effect at the edge that ends its access
// phase, so a vector accepted at that edge still samples the old configuration from cfg_o. Illegal
// writes and accesses to unmapped or read-only addresses complete with PSLVERR and change nothing.
`include "dh_assert.svh"

module dh_regs
  import dh_pkg::*;
  import dh_reg_pkg::*;
(
    input  logic                          clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [  ADDR_W-1:0] paddr_i,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic           [  DATA_W-1:0] pwdata_i,
    // Every write writes the whole register, and protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [DATA_W/8-1:0] pstrb_i,
    input  logic           [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [  DATA_W-1:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output dh_cfg_t                       cfg_o,
    input  dh_events_t                    events_i,
    input  logic                          vec_in_i,
    input  logic                          vec_out_i,
    input  logic                          vec_err_i,
    input  logic                          set_commit_i,
    input  logic                          tone_drop_i,
    input  dh_bank_state_t                bank_state_i,
    output logic                          irq_o
);

  localparam int unsigned MOD_FIELDS = DATA_W / MOD_FIELD_W;
  localparam int unsigned N_COUNTERS = 5;
  localparam int unsigned CNT_VEC_IN = 0;
  localparam int unsigned CNT_VEC_OUT = 1;
  localparam int unsigned CNT_VEC_ERR = 2;
  localparam int unsigned CNT_SETS = 3;
  localparam int unsigned CNT_TONES_DROPPED = 4;

  localparam logic [DATA_W-1:0] BUILD_VALUE = {8'(TONE_AW), 8'(N_CAND), 8'(K_MAX), 8'(N_ANT)};

  if (N_ANT > MOD_FIELDS) begin : g_too_many_streams
    $error("MODULATION holds at most %0d streams", MOD_FIELDS);
  end

  // Registers
  logic [     N_ANT-1:0][       1:0] modulation_q;
  logic [    KREG_W-1:0]             k_q;
  logic [     THR_W-1:0]             gain_low_q;
  logic [     THR_W-1:0]             gain_high_q;
  logic [     THR_W-1:0]             edge_q;
  logic [     LLR_W-2:0]             clip_q;
  logic [  STATUS_W-1:0]             status_q;
  logic [  STATUS_W-1:0]             status_d;
  logic [  STATUS_W-1:0]             irq_enable_q;
  logic                              irq_q;
  logic [N_COUNTERS-1:0][DATA_W-1:0] counter_q;
  logic [N_COUNTERS-1:0]             counter_inc;

  // Access decode
  logic                              access;
  logic                              write_access;
  logic                              mapped;
  logic                              writable;
  logic                              legal;
  logic                              write_ok;
  logic [    DATA_W-1:0]             read_data;
  logic [    DATA_W-1:0]             modulation_read;
  logic                              modulation_legal;
  logic [    KREG_W-1:0]             k_write;
  logic [     LLR_W-2:0]             clip_write;

  // The synchronized reset releases on a clock edge, so the completer is ready from the first cycle after it
  assign pready_o = rst_ni;
  assign access = psel_i && penable_i;
  assign write_access = access && pwrite_i;

  // Modulation fields
  always_comb begin
    modulation_legal = 1'b1;
    modulation_read  = '0;
    for (int unsigned s = 0; s < MOD_FIELDS; s++) begin
      if (s < N_ANT) begin
        modulation_legal &= (pwdata_i[s*MOD_FIELD_W+2+:2] == 2'b00);
        modulation_read[s*MOD_FIELD_W+:2] = modulation_q[s];
      end else begin
        modulation_legal &= (pwdata_i[s*MOD_FIELD_W+:MOD_FIELD_W] == '0);
      end
    end
  end

  assign k_write = pwdata_i[KREG_W-1:0];
  assign clip_write = pwdata_i[LLR_W-2:0];

  // Address map
  always_comb begin
    mapped    = 1'b1;
    writable  = 1'b0;
    legal     = 1'b1;
    read_data = '0;
    unique case (paddr_i)
      REG_ID:            read_data = ID_VALUE;
      REG_VERSION:       read_data = VERSION_VALUE;
      REG_BUILD:         read_data = BUILD_VALUE;
      REG_MODULATION: begin
        writable  = 1'b1;
        legal     = modulation_legal;
        read_data = modulation_read;
      end
      REG_K: begin
        writable  = 1'b1;
        legal     = (k_write != '0) && (32'(k_write) <= K_MAX);
        read_data = DATA_W'(k_q);
      end
      REG_GAIN_LOW: begin
        writable  = 1'b1;
        read_data = DATA_W'(gain_low_q);
      end
      REG_GAIN_HIGH: begin
        writable  = 1'b1;
        read_data = DATA_W'(gain_high_q);
      end
      REG_EDGE: begin
        writable  = 1'b1;
        read_data = DATA_W'(edge_q);
      end
      REG_CLIP: begin
        writable  = 1'b1;
        legal     = (clip_write != '0);
        read_data = DATA_W'(clip_q);
      end
      REG_STATUS: begin
        writable  = 1'b1;
        read_data = DATA_W'(status_q);
      end
      REG_IRQ_ENABLE: begin
        writable  = 1'b1;
        read_data = DATA_W'(irq_enable_q);
      end
      REG_BANK_STATE:    read_data = DATA_W'(bank_state_i);
      REG_VEC_IN:        read_data = counter_q[CNT_VEC_IN];
      REG_VEC_OUT:       read_data = counter_q[CNT_VEC_OUT];
      REG_VEC_ERR:       read_data = counter_q[CNT_VEC_ERR];
      REG_SETS:          read_data = counter_q[CNT_SETS];
      REG_TONES_DROPPED: read_data = counter_q[CNT_TONES_DROPPED];
      default:           mapped = 1'b0;
    endcase
  end

  assign write_ok  = write_access && writable && legal;

  // Response
  assign pslverr_o = pready_o && access && (!mapped || (pwrite_i && !(writable && legal)));
  assign prdata_o  = (pready_o && access && !pwrite_i) ? read_data : '0;

  // Configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulation_q <= '0;
      k_q          <= K_RESET;
      gain_low_q   <= GAIN_LOW_RESET;
      gain_high_q  <= GAIN_HIGH_RESET;
      edge_q       <= EDGE_RESET;
      clip_q       <= CLIP_RESET;
      irq_enable_q <= '0;
    end else if (write_ok) begin
      unique case (paddr_i)
        REG_MODULATION: begin
          for (int unsigned s = 0; s < N_ANT; s++) begin
            modulation_q[s] <= pwdata_i[s*MOD_FIELD_W+:2];
          end
        end
        REG_K: k_q <= k_write;
        REG_GAIN_LOW: gain_low_q <= pwdata_i[THR_W-1:0];
        REG_GAIN_HIGH: gain_high_q <= pwdata_i[THR_W-1:0];
        REG_EDGE: edge_q <= pwdata_i[THR_W-1:0];
        REG_CLIP: clip_q <= clip_write;
        REG_IRQ_ENABLE: irq_enable_q <= pwdata_i[STATUS_W-1:0];
        default: ;
      endcase
    end
  end

  // Sticky status, an event in the cycle of a clear keeps its bit set
  always_comb begin
    status_d = status_q;
    if (write_ok && (paddr_i == REG_STATUS)) begin
      status_d &= ~pwdata_i[STATUS_W-1:0];
    end
    status_d |= events_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_q    <= |(status_q & irq_enable_q);
    end
  end

  // Counters
  assign counter_inc[CNT_VEC_IN] = vec_in_i;
  assign counter_inc[CNT_VEC_OUT] = vec_out_i;
  assign counter_inc[CNT_VEC_ERR] = vec_err_i;
  assign counter_inc[CNT_SETS] = set_commit_i;
  assign counter_inc[CNT_TONES_DROPPED] = tone_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int unsigned c = 0; c < N_COUNTERS; c++) begin
        if (counter_inc[c]) begin
          counter_q[c] <= counter_q[c] + 1'b1;
        end
      end
    end
  end

  // Outputs
  always_comb begin
    cfg_o            = '0;
    cfg_o.modulation = modulation_q;
    cfg_o.k          = k_q;
    cfg_o.t1         = gain_low_q;
    cfg_o.t2         = gain_high_q;
    cfg_o.tb         = edge_q;
    cfg_o.clip       = clip_q;
  end

  assign irq_o = irq_q;

  // Requester protocol
  `DH_ASSERT(SetupBeforeAccess, (psel_i && penable_i) |-> $past(psel_i))
  `DH_ASSERT(AccessFollowsSetup, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `DH_ASSERT(RequestStable, (psel_i && !penable_i) |=> $stable({paddr_i, pwrite_i, pwdata_i}))
  `DH_ASSERT_KNOWN(RequestKnown, psel_i)

  // Completer invariants
  `DH_ASSERT_KNOWN(ResponseKnown, {pready_o, pslverr_o, irq_o})
  `DH_ASSERT(ConfigLegal, (cfg_o.k != '0) && (32'(cfg_o.k) <= K_MAX) && (cfg_o.clip != '0))
  `DH_ASSERT(EventSetsStatus, (|events_i) |=> ((status_q & $past(events_i)) == $past(events_i)))
  `DH_ASSERT(ErrorChangesNothing, pslverr_o |=> $stable(cfg_o))
  `DH_COVER(ClearMeetsEvent,
            write_ok && (paddr_i == REG_STATUS) && |(pwdata_i[STATUS_W-1:0] & events_i))

endmodule
