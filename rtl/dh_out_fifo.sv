// Output buffer: a pool of OUT_DEPTH credits, one entry per vector in flight, drained in slot order
// onto the AXI4-Stream master. The context arrives at acceptance into flops and the LLRs later into a
// RAM with a one-cycle read. We read an entry once its LLRs are written and keep up to two read beats
// in an output register and a skid register, so the port can send one beat per cycle. An entry's
// credit returns when its beat leaves.
`include "dh_assert.svh"

module dh_out_fifo
  import dh_pkg::*;
(
    input  logic                          clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                          credit_ok_o,
    output logic         [    SLOT_W-1:0] alloc_slot_o,
    input  logic                          alloc_i,
    input  logic                          ctx_valid_i,
    input  logic         [    SLOT_W-1:0] ctx_slot_i,
    input  dh_ctx_t                       ctx_i,
    input  logic                          llr_valid_i,
    input  logic         [    SLOT_W-1:0] llr_slot_i,
    input  logic         [LLR_DATA_W-1:0] llr_data_i,
    input  logic         [LLR_KEEP_W-1:0] llr_keep_i,
    input  dh_err_e                       llr_err_i,
    output logic                          m_llr_tvalid_o,
    input  logic                          m_llr_tready_i,
    output logic         [LLR_DATA_W-1:0] m_llr_tdata_o,
    output logic         [LLR_KEEP_W-1:0] m_llr_tkeep_o,
    output dh_llr_user_t                  m_llr_tuser_o,
    output logic                          m_llr_tlast_o,
    output logic                          vec_out_o
);

  // Cycles from an LLR write to TVALID when the entry is at the head
  localparam int unsigned LATENCY = 3;
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned HELD_MAX = 2;

  typedef struct packed {
    dh_err_e               err;
    logic [LLR_KEEP_W-1:0] keep;
    logic [LLR_DATA_W-1:0] data;
  } payload_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic                  last;
    dh_llr_user_t          user;
    logic [LLR_KEEP_W-1:0] keep;
    logic [LLR_DATA_W-1:0] data;
  } beat_t;

  // Credit pool
  logic     [   SLOT_W-1:0] alloc_ptr_q;
  logic     [  COUNT_W-1:0] count_q;
  logic     [   SLOT_W-1:0] release_slot;

  // Entries
  dh_ctx_t                  ctx_q         [OUT_DEPTH];
  logic     [OUT_DEPTH-1:0] written_q;
  payload_t                 write_payload;
  payload_t                 read_payload;

  // Read side, with the head also kept one-hot so that its written bit needs no decode
  logic     [   SLOT_W-1:0] read_ptr_q;
  logic     [OUT_DEPTH-1:0] read_head_q;
  logic                     head_written;
  logic                     read_valid_q;
  logic     [   SLOT_W-1:0] read_slot_q;
  logic                     issue;
  logic     [          1:0] held;
  beat_t                    land_beat;

  // Output and skid registers
  logic                     out_valid_q;
  logic                     out_valid_d;
  beat_t                    out_q;
  logic                     out_load;
  logic                     skid_valid_q;
  logic                     skid_valid_d;
  beat_t                    skid_q;
  logic                     pop;
  logic                     vec_out_q;

  // Credit pool
  assign credit_ok_o  = (32'(count_q) < OUT_DEPTH);
  assign alloc_slot_o = alloc_ptr_q;
  assign release_slot = alloc_ptr_q - count_q[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (alloc_i) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(alloc_i) - COUNT_W'(pop);
    end
  end

  // Context at acceptance
  always_ff @(posedge clk_i) begin
    if (ctx_valid_i) begin
      ctx_q[ctx_slot_i] <= ctx_i;
    end
  end

  // LLR payload
  assign write_payload.err  = llr_err_i;
  assign write_payload.keep = llr_keep_i;
  assign write_payload.data = llr_data_i;

  dh_ram_1r1w #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .clk_i  (clk_i),
      .we_i   (llr_valid_i),
      .waddr_i(llr_slot_i),
      .wdata_i(write_payload),
      .re_i   (issue),
      .raddr_i(read_ptr_q),
      .rdata_o(read_payload)
  );

  // Read the head once written, while fewer than two beats are held after this cycle's pop
  assign pop          = out_valid_q && m_llr_tready_i;
  assign held         = 2'(out_valid_q) + 2'(skid_valid_q) + 2'(read_valid_q);
  assign head_written = |(written_q & read_head_q);
  assign issue        = head_written && ((held < 2'(HELD_MAX)) || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '0;
      read_ptr_q   <= '0;
      read_head_q  <= OUT_DEPTH'(1);
      read_valid_q <= 1'b0;
    end else begin
      written_q <= (written_q & ~(issue ? read_head_q : '0))
          | (llr_valid_i ? (OUT_DEPTH'(1) << llr_slot_i) : '0);
      if (issue) begin
        read_ptr_q  <= read_ptr_q + 1'b1;
        read_head_q <= {read_head_q[OUT_DEPTH-2:0], read_head_q[OUT_DEPTH-1]};
      end
      read_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_slot_q <= read_ptr_q;
    end
  end

  // Beat from the read data and the context
  always_comb begin
    land_beat.slot      = read_slot_q;
    land_beat.last      = ctx_q[read_slot_q].last;
    land_beat.user.err  = read_payload.err;
    land_beat.user.bank = ctx_q[read_slot_q].bank;
    land_beat.user.tag  = ctx_q[read_slot_q].tag;
    land_beat.user.tone = ctx_q[read_slot_q].tone;
    land_beat.keep      = read_payload.keep;
    land_beat.data      = read_payload.data;
  end

  // Output and skid registers. The port's ready only enables the output register, and the skid register
  // takes every landing beat while it is empty, so ready reaches no data select.
  assign out_load = !out_valid_q || m_llr_tready_i;

  always_comb begin
    out_valid_d  = out_valid_q;
    skid_valid_d = skid_valid_q;
    if (out_load) begin
      // A read never lands while the skid register is full, because at most two beats are held
      out_valid_d  = skid_valid_q || read_valid_q;
      skid_valid_d = 1'b0;
    end else if (read_valid_q) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      vec_out_q    <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      vec_out_q    <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= skid_valid_q ? skid_q : land_beat;
    end
    if (!skid_valid_q) begin
      skid_q <= land_beat;
    end
  end

  assign m_llr_tvalid_o = out_valid_q;
  assign m_llr_tdata_o = out_q.data;
  assign m_llr_tkeep_o = out_q.keep;
  assign m_llr_tuser_o = out_q.user;
  assign m_llr_tlast_o = out_q.last;
  assign vec_out_o = vec_out_q;

  // Credit pool
  `DH_ASSERT(AllocNeedsCredit, alloc_i |-> credit_ok_o)
  `DH_ASSERT(CountInRange, 32'(count_q) <= OUT_DEPTH)
  `DH_ASSERT(PopNeedsEntry, pop |-> (count_q != '0))
  `DH_ASSERT(CtxForNewestSlot, ctx_valid_i |-> (ctx_slot_i == alloc_ptr_q - 1'b1))

  // An LLR arrives once, for an entry not yet read
  logic [ SLOT_W-1:0] llr_offset;
  logic [COUNT_W-1:0] unread;
  assign llr_offset = llr_slot_i - read_ptr_q;
  assign unread = count_q - COUNT_W'(held);
  `DH_ASSERT(LlrForUnreadEntry, llr_valid_i |-> (COUNT_W'(llr_offset) < unread))
  `DH_ASSERT(LlrWrittenOnce, llr_valid_i |-> !written_q[llr_slot_i])

  // Read side and output
  `DH_ASSERT(HeldBound, 32'(held) <= HELD_MAX)
  `DH_ASSERT(HeadMatchesPointer, read_head_q == (OUT_DEPTH'(1) << read_ptr_q))
  `DH_ASSERT(SkidBehindOutput, skid_valid_q |-> out_valid_q)
  `DH_ASSERT(NoLandingOnFullSkid, skid_valid_q |-> !read_valid_q)
  `DH_ASSERT(PopInOrder, pop |-> (out_q.slot == release_slot))
  `DH_ASSERT_STABLE(OutputStable, m_llr_tvalid_o, m_llr_tready_i, {m_llr_tdata_o, m_llr_tkeep_o,
                                                                   m_llr_tuser_o, m_llr_tlast_o})
  `DH_ASSERT_KNOWN(OutputValidKnown, m_llr_tvalid_o)
  `DH_ASSERT(
      LatencyBound,
      (llr_valid_i && (llr_slot_i == read_ptr_q) && (held == '0)) |-> ##LATENCY m_llr_tvalid_o)
  `DH_COVER(BeatEveryCycle, pop ##1 pop ##1 pop)
  `DH_COVER(PoolFull, !credit_ok_o)

endmodule
