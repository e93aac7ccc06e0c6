// Symbol slots: N_SLOTS single-port RAMs of one symbol each, the free bitmap and four ports.
// A slot has one owner at a time, so each RAM takes at most one request a cycle and we only steer the
// request of whichever port names it. Requests are registered before the RAMs and read data is muxed and
// registered after them, so every read returns SLOT_RD_LAT cycles after its request. The lowest free slot
// and the in-use flag are precomputed from the next bitmap and offered from registers.
`include "dh_assert.svh"

module dh_est_slots
  import dh_est_pkg::*;
(
    input logic clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation
    output logic                  free_valid_o,
    output logic [SLOT_IDX_W-1:0] free_index_o,
    input  logic                  alloc_i,

    // Ingress writes
    input logic                               wr_en_i,
    input logic              [SLOT_IDX_W-1:0] wr_index_i,
    input logic              [   TONE_AW-1:0] wr_addr_i,
    input dh_est_slot_word_t                  wr_data_i,

    // Channel pass reads, one slot per training symbol
    input  logic                                            ch_rd_en_i,
    input  logic              [  N_LTF-1:0][SLOT_IDX_W-1:0] ch_rd_index_i,
    input  logic              [TONE_AW-1:0]                 ch_rd_addr_i,
    output dh_est_slot_word_t [  N_LTF-1:0]                 ch_rd_data_o,

    // Pilot pass reads
    input  logic                               ph_rd_en_i,
    input  logic              [SLOT_IDX_W-1:0] ph_rd_index_i,
    input  logic              [   TONE_AW-1:0] ph_rd_addr_i,
    output dh_est_slot_word_t                  ph_rd_data_o,

    // Data pass reads
    input  logic                               dp_rd_en_i,
    input  logic              [SLOT_IDX_W-1:0] dp_rd_index_i,
    input  logic              [   TONE_AW-1:0] dp_rd_addr_i,
    output dh_est_slot_word_t                  dp_rd_data_o,

    // Release masks
    input logic [N_SLOTS-1:0] release_ingress_i,
    input logic [N_SLOTS-1:0] release_channel_i,
    input logic [N_SLOTS-1:0] release_rotate_i,

    output logic in_use_o
);

  // Request register, RAM, read data register
  localparam int unsigned READ_STAGES = 3;
  // Ports that can name a slot: the write, the channel lanes, the pilot and data passes
  localparam int unsigned N_PORTS = N_LTF + 3;

  if (SLOT_RD_LAT != READ_STAGES) begin : g_latency_check
    $error("dh_est_slots reads in %0d cycles, the package expects %0d", READ_STAGES, SLOT_RD_LAT);
  end

  // Free bitmap
  logic [   N_SLOTS-1:0] taken_q;
  logic [   N_SLOTS-1:0] taken_d;
  logic [   N_SLOTS-1:0] alloc_mask;
  logic [   N_SLOTS-1:0] release_mask;
  logic                  free_valid_q;
  logic                  free_valid_d;
  logic [SLOT_IDX_W-1:0] free_index_q;
  logic [SLOT_IDX_W-1:0] free_index_d;
  logic                  in_use_q;

  always_comb begin
    alloc_mask = '0;
    if (alloc_i) begin
      alloc_mask[free_index_q] = 1'b1;
    end
  end

  assign release_mask = release_ingress_i | release_channel_i | release_rotate_i;
  assign taken_d = (taken_q & ~release_mask) | alloc_mask;

  // Lowest free slot of the next bitmap
  always_comb begin
    free_valid_d = 1'b0;
    free_index_d = '0;
    for (int s = N_SLOTS - 1; s >= 0; s--) begin
      if (!taken_d[s]) begin
        free_valid_d = 1'b1;
        free_index_d = SLOT_IDX_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      free_valid_q <= 1'b1;
      free_index_q <= '0;
      in_use_q     <= 1'b0;
    end else begin
      taken_q      <= taken_d;
      free_valid_q <= free_valid_d;
      free_index_q <= free_index_d;
      in_use_q     <= |taken_d;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_index_o = free_index_q;
  assign in_use_o     = in_use_q;

  // Port hits per slot
  logic [N_SLOTS-1:0][N_PORTS-1:0] hit;
  logic [N_SLOTS-1:0]              hit_write;
  logic [N_SLOTS-1:0]              hit_channel;
  logic [N_SLOTS-1:0]              hit_pilot;

  always_comb begin
    hit = '0;
    for (int unsigned s = 0; s < N_SLOTS; s++) begin
      hit[s][0] = wr_en_i && (wr_index_i == SLOT_IDX_W'(s));
      for (int unsigned n = 0; n < N_LTF; n++) begin
        hit[s][1+n] = ch_rd_en_i && (ch_rd_index_i[n] == SLOT_IDX_W'(s));
      end
      hit[s][N_LTF+1] = ph_rd_en_i && (ph_rd_index_i == SLOT_IDX_W'(s));
      hit[s][N_LTF+2] = dp_rd_en_i && (dp_rd_index_i == SLOT_IDX_W'(s));
      hit_write[s]    = hit[s][0];
      hit_channel[s]  = |hit[s][N_LTF:1];
      hit_pilot[s]    = hit[s][N_LTF+1];
    end
  end

  // Request register
  logic              [N_SLOTS-1:0]              ram_en_q;
  logic              [N_SLOTS-1:0]              ram_we_q;
  logic              [N_SLOTS-1:0][TONE_AW-1:0] ram_addr_q;
  dh_est_slot_word_t                            ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_en_q <= '0;
      ram_we_q <= '0;
    end else begin
      for (int unsigned s = 0; s < N_SLOTS; s++) begin
        ram_en_q[s] <= |hit[s];
        ram_we_q[s] <= hit_write[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < N_SLOTS; s++) begin
      if (hit_write[s]) begin
        ram_addr_q[s] <= wr_addr_i;
      end else if (hit_channel[s]) begin
        ram_addr_q[s] <= ch_rd_addr_i;
      end else if (hit_pilot[s]) begin
        ram_addr_q[s] <= ph_rd_addr_i;
      end else begin
        ram_addr_q[s] <= dp_rd_addr_i;
      end
    end
    if (wr_en_i) begin
      ram_wdata_q <= wr_data_i;
    end
  end

  // Slot RAMs
  dh_est_slot_word_t [N_SLOTS-1:0] ram_rdata;

  for (genvar s = 0; s < N_SLOTS; s++) begin : g_slot
    dh_ram_sp #(
        .DEPTH(N_TONES),
        .WIDTH(SLOT_WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en_q[s]),
        .we_i   (ram_we_q[s]),
        .addr_i (ram_addr_q[s]),
        .wdata_i(ram_wdata_q),
        .rdata_o(ram_rdata[s])
    );
  end

  // Read lanes: the channel lanes, then the pilot and data passes
  localparam int unsigned N_LANES = N_LTF + 2;

  logic              [N_LANES-1:0]                 lane_en;
  logic              [N_LANES-1:0][SLOT_IDX_W-1:0] lane_index;
  logic              [N_LANES-1:0]                 lane_en_q1;
  logic              [N_LANES-1:0]                 lane_en_q2;
  logic              [N_LANES-1:0][SLOT_IDX_W-1:0] lane_index_q1;
  logic              [N_LANES-1:0][SLOT_IDX_W-1:0] lane_index_q2;
  dh_est_slot_word_t [N_LANES-1:0]                 lane_data_q;

  always_comb begin
    for (int unsigned n = 0; n < N_LTF; n++) begin
      lane_en[n]    = ch_rd_en_i;
      lane_index[n] = ch_rd_index_i[n];
    end
    lane_en[N_LTF]      = ph_rd_en_i;
    lane_index[N_LTF]   = ph_rd_index_i;
    lane_en[N_LTF+1]    = dp_rd_en_i;
    lane_index[N_LTF+1] = dp_rd_index_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_en_q1 <= '0;
      lane_en_q2 <= '0;
    end else begin
      lane_en_q1 <= lane_en;
      lane_en_q2 <= lane_en_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      if (lane_en[l]) begin
        lane_index_q1[l] <= lane_index[l];
      end
      if (lane_en_q1[l]) begin
        lane_index_q2[l] <= lane_index_q1[l];
      end
      if (lane_en_q2[l]) begin
        lane_data_q[l] <= ram_rdata[lane_index_q2[l]];
      end
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < N_LTF; n++) begin
      ch_rd_data_o[n] = lane_data_q[n];
    end
  end

  assign ph_rd_data_o = lane_data_q[N_LTF];
  assign dp_rd_data_o = lane_data_q[N_LTF+1];

  // Allocation and release
  `DH_ASSERT(AllocOnlyFree, alloc_i |-> free_valid_q && !taken_q[free_index_q])
  `DH_ASSERT(ReleaseOnlyTaken, (release_mask & ~taken_q) == '0)
  `DH_ASSERT(
      ReleaseByOneUnit,
      ((release_ingress_i & release_channel_i) | (release_ingress_i & release_rotate_i) | (release_channel_i & release_rotate_i)) == '0)
  `DH_ASSERT(FreeValidExact, free_valid_q == !(&taken_q))
  `DH_ASSERT(InUseExact, in_use_q == (taken_q != '0))
  `DH_ASSERT(
      FreeIndexLowest,
      free_valid_q |-> !taken_q[free_index_q] && ((taken_q & ((N_SLOTS'(1) << free_index_q) - N_SLOTS'(1))) == ((N_SLOTS'(1) << free_index_q) - N_SLOTS'(1))))
  `DH_ASSERT_KNOWN(ControlKnown, {
                   alloc_i, wr_en_i, ch_rd_en_i, ph_rd_en_i, dp_rd_en_i, release_mask})

  // Ownership of every access
  `DH_ASSERT(WriteIndexInRange, wr_en_i |-> (32'(wr_index_i) < N_SLOTS))
  `DH_ASSERT(PilotIndexInRange, ph_rd_en_i |-> (32'(ph_rd_index_i) < N_SLOTS))
  `DH_ASSERT(DataIndexInRange, dp_rd_en_i |-> (32'(dp_rd_index_i) < N_SLOTS))
  `DH_ASSERT(WriteOnlyTaken, wr_en_i |-> taken_q[wr_index_i])
  `DH_ASSERT(PilotReadOnlyTaken, ph_rd_en_i |-> taken_q[ph_rd_index_i])
  `DH_ASSERT(DataReadOnlyTaken, dp_rd_en_i |-> taken_q[dp_rd_index_i])

  for (genvar n = 0; n < N_LTF; n++) begin : g_channel_checks
    `DH_ASSERT(ChannelIndexInRange, ch_rd_en_i |-> (32'(ch_rd_index_i[n]) < N_SLOTS))
    `DH_ASSERT(ChannelReadOnlyTaken, ch_rd_en_i |-> taken_q[ch_rd_index_i[n]])
  end

  for (genvar s = 0; s < N_SLOTS; s++) begin : g_slot_checks
    `DH_ASSERT(OnePortPerSlot, $onehot0(hit[s]))
  end

  `DH_COVER(AllTaken, &taken_q)
  `DH_COVER(AllocMeetsRelease, alloc_i && (release_mask != '0))
  `DH_COVER(ThreeReadersAtOnce, ch_rd_en_i && ph_rd_en_i && dp_rd_en_i)

endmodule
