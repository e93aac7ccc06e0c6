// Output buffer of the data pass: OUT_DEPTH credits, one per RAM entry, taken by a slot read and returned
// when the beat is read from the RAM. Beats land in order in the RAM, and up to two of them wait in an
// output register and a skid register, so m_y can take one beat per cycle. A beat is offered only once its packet's set has
// been released, so the packet's first beats wait here for the consumer's commit.
`include "dh_assert.svh"

module dh_est_rotate_out
  import dh_pkg::TONE_W;
  import dh_pkg::TAG_W;
  import dh_est_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Credits, and the beats issued and not yet accepted on m_y
    output logic credit_ok_o,
    output logic [$clog2(OUT_DEPTH):0] count_o,
    output logic pop_o,
    input logic issue_i,

    // Rotated beats, in issue order
    input logic                 in_valid_i,
    input logic [SAMPLES_W-1:0] in_data_i,
    input logic [  TONE_AW-1:0] in_tone_i,
    input logic                 in_last_i,
    input logic                 in_ctx_i,
    input logic [    TAG_W-1:0] in_tag_i,

    // Sets released per context
    input logic [N_CTX-1:0] released_i,

    output logic                              m_y_tvalid_o,
    input  logic                              m_y_tready_i,
    output logic [             SAMPLES_W-1:0] m_y_tdata_o,
    output logic [$bits(dh_est_y_user_t)-1:0] m_y_tuser_o,
    output logic                              m_y_tlast_o,

    // Last beat of a symbol accepted
    output logic symbol_sent_o
);

  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned HELD_MAX = 2;

  typedef struct packed {
    logic                 ctx;
    logic                 last;
    logic [TAG_W-1:0]     tag;
    logic [TONE_AW-1:0]   tone;
    logic [SAMPLES_W-1:0] data;
  } beat_t;

  // Credits and RAM pointers
  logic           [COUNT_W-1:0] count_q;
  logic           [COUNT_W-1:0] total_q;
  logic           [COUNT_W-1:0] stored_q;
  logic           [  PTR_W-1:0] write_ptr_q;
  logic           [  PTR_W-1:0] read_ptr_q;
  beat_t                        write_beat;
  beat_t                        read_beat;
  logic                         read;
  logic                         read_valid_q;
  logic           [        1:0] held;

  // Output and skid registers
  logic                         out_valid_q;
  logic                         out_valid_d;
  beat_t                        out_q;
  logic                         out_load;
  logic                         skid_valid_q;
  logic                         skid_valid_d;
  beat_t                        skid_q;
  logic                         pop;
  logic                         sent_q;
  dh_est_y_user_t               user;

  // Credits
  assign credit_ok_o = (count_q < COUNT_W'(OUT_DEPTH));
  assign count_o     = total_q;
  assign pop_o       = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      total_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(issue_i) - COUNT_W'(read);
      total_q <= total_q + COUNT_W'(issue_i) - COUNT_W'(pop);
    end
  end

  // Beat RAM
  assign write_beat.ctx  = in_ctx_i;
  assign write_beat.last = in_last_i;
  assign write_beat.tag  = in_tag_i;
  assign write_beat.tone = in_tone_i;
  assign write_beat.data = in_data_i;

  dh_ram_1r1w #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_ram (
      .clk_i  (clk_i),
      .we_i   (in_valid_i),
      .waddr_i(write_ptr_q),
      .wdata_i(write_beat),
      .re_i   (read),
      .raddr_i(read_ptr_q),
      .rdata_o(read_beat)
  );

  // Read the oldest stored beat while fewer than two are held after this cycle's pop
  assign pop  = m_y_tvalid_o && m_y_tready_i;
  assign held = 2'(out_valid_q) + 2'(skid_valid_q) + 2'(read_valid_q);
  assign read = (stored_q != '0) && ((held < 2'(HELD_MAX)) || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q     <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      read_valid_q <= 1'b0;
    end else begin
      stored_q <= stored_q + COUNT_W'(in_valid_i) - COUNT_W'(read);
      if (in_valid_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      read_valid_q <= read;
    end
  end

  // Output and skid registers. Ready only enables the output register, and the skid register takes every
  // landing beat while it is empty, so ready reaches no data select.
  assign out_load = !out_valid_q || pop;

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
      sent_q       <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      sent_q       <= pop && out_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= skid_valid_q ? skid_q : read_beat;
    end
    if (!skid_valid_q) begin
      skid_q <= read_beat;
    end
  end

  // Port
  assign user.tone = TONE_W'(out_q.tone);
  assign user.tag = out_q.tag;
  assign m_y_tvalid_o = out_valid_q && released_i[out_q.ctx];
  assign m_y_tdata_o = out_q.data;
  assign m_y_tuser_o = user;
  assign m_y_tlast_o = out_q.last;
  assign symbol_sent_o = sent_q;

  // Checks
  `DH_ASSERT_STABLE(YStable, m_y_tvalid_o, m_y_tready_i, {m_y_tdata_o, m_y_tuser_o, m_y_tlast_o})
  `DH_ASSERT(CreditsInRange, count_q <= COUNT_W'(OUT_DEPTH))
  `DH_ASSERT(NoIssueWithoutCredit, issue_i |-> credit_ok_o)
  `DH_ASSERT(StoredWithinCredits, stored_q <= count_q)
  `DH_ASSERT(HeldWithinTotal, count_q + COUNT_W'(held) <= total_q)
  `DH_ASSERT(NoLandingOnFullSkid, read_valid_q |-> !skid_valid_q)
  `DH_ASSERT(NoBeatWithoutCredit, in_valid_i |-> count_q != '0)
  `DH_ASSERT(NoPopWithoutBeat, pop |-> total_q != '0)
  `DH_COVER(HeldForRelease, out_valid_q && !released_i[out_q.ctx])
  `DH_COVER(SkidUsed, skid_valid_q)

endmodule
