// Order harness: the vector ingress and the output buffer, with the datapath between them replaced by an
// in-order return of each vector's LLR write by slot. With LATENCY_MIN = LATENCY_MAX the return is a fixed
// delay line, as the real pipeline is; otherwise a queue returns the oldest vector between LATENCY_MIN and
// LATENCY_MAX cycles after the ingress issues it, at a cycle that the free input release_i picks. Each
// accepted vector carries its acceptance number modulo 2^SEQ_W in its tag and in y, and the datapath copies
// it from y into TKEEP, so the checks at m_llr see order, loss, duplication and the pairing of the context
// with the LLRs.
`include "dh_assert.svh"

module dh_order_harness
  import dh_pkg::*;
#(
    parameter int unsigned LATENCY_MIN = 20,
    parameter int unsigned LATENCY_MAX = 20
) (
    input  logic clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic s_y_tvalid_i,
    input  logic s_y_tlast_i,
    input  logic release_i,
    input  logic m_llr_tready_i,
    output logic s_y_tready_o,
    output logic m_llr_tvalid_o,
    output logic accept_o,
    output logic pop_o
);

  // Acceptance numbers tell apart every vector that can be in flight at once
  localparam int unsigned SEQ_W = SLOT_W + 1;
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned AGE_W = $clog2(LATENCY_MAX + 1);
  localparam int unsigned GAP_W = $clog2(VEC_II + 1);
  // Output buffer cycles from an LLR write to TVALID
  localparam int unsigned FIFO_LATENCY = 3;
  // Cycles from the acceptance edge to the first cycle with TVALID, at most
  localparam int unsigned PROGRESS_BOUND = 1 + LATENCY_MAX + FIFO_LATENCY;
  localparam int unsigned WAIT_W = $clog2(PROGRESS_BOUND + 1);
  localparam bit FIXED_DELAY = (LATENCY_MIN == LATENCY_MAX);

  // Ingress side
  dh_iq_t       [     N_ANT-1:0] s_y_tdata;
  dh_y_user_t                    s_y_tuser;
  logic                          credit_ok;
  logic         [    SLOT_W-1:0] alloc_slot;
  logic                          alloc;
  logic                          vec_valid;
  logic         [    SLOT_W-1:0] vec_slot;
  dh_iq_t       [     N_ANT-1:0] vec_y;
  dh_ctx_t                       vec_ctx;

  // Abstract datapath
  logic                          llr_valid;
  logic         [    SLOT_W-1:0] llr_slot;
  logic         [     SEQ_W-1:0] llr_seq;

  // Output side
  logic         [LLR_DATA_W-1:0] m_llr_tdata;
  logic         [LLR_KEEP_W-1:0] m_llr_tkeep;
  dh_llr_user_t                  m_llr_tuser;
  logic                          m_llr_tlast;

  // Reference counters
  logic         [     SEQ_W-1:0] in_seq_q;
  logic         [     SEQ_W-1:0] out_seq_q;
  logic         [   COUNT_W-1:0] outstanding_q;
  logic         [     GAP_W-1:0] since_accept_q;
  logic         [    WAIT_W-1:0] wait_q;
  logic                          held_q;
  logic         [     TAG_W-1:0] held_tag_q;
  logic         [LLR_KEEP_W-1:0] held_keep_q;
  logic                          expected_ready;

  // Vector source
  always_comb begin
    s_y_tdata = '0;
    s_y_tdata[0].re = IQ_W'(in_seq_q);
    s_y_tuser = '0;
    s_y_tuser.tag = TAG_W'(in_seq_q);
  end

  dh_vec_ingress u_vec_ingress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_y_tvalid_i  (s_y_tvalid_i),
      .s_y_tready_o  (s_y_tready_o),
      .s_y_tdata_i   (s_y_tdata),
      .s_y_tuser_i   (s_y_tuser),
      .s_y_tlast_i   (s_y_tlast_i),
      .cfg_i         ('0),
      .credit_ok_i   (credit_ok),
      .alloc_slot_i  (alloc_slot),
      .alloc_o       (alloc),
      .active_bank_i (1'b0),
      .active_valid_i(1'b1),
      .vec_valid_o   (vec_valid),
      .vec_slot_o    (vec_slot),
      .vec_tone_o    (),
      .vec_bank_o    (),
      .vec_err_o     (),
      .vec_y_o       (vec_y),
      .vec_cfg_o     (),
      .ctx_o         (vec_ctx),
      .vec_in_o      ()
  );

  if (FIXED_DELAY) begin : g_fixed
    // Delay line, stage LATENCY_MAX-1 is the oldest
    logic [LATENCY_MAX-1:0]             line_valid_q;
    logic [LATENCY_MAX-1:0][SLOT_W-1:0] line_slot_q;
    logic [LATENCY_MAX-1:0][ SEQ_W-1:0] line_seq_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_valid_q <= '0;
      end else begin
        line_valid_q <= {line_valid_q[LATENCY_MAX-2:0], vec_valid};
      end
    end

    always_ff @(posedge clk_i) begin
      line_slot_q <= {line_slot_q[LATENCY_MAX-2:0], vec_slot};
      line_seq_q  <= {line_seq_q[LATENCY_MAX-2:0], vec_y[0].re[SEQ_W-1:0]};
    end

    assign llr_valid = line_valid_q[LATENCY_MAX-1];
    assign llr_slot  = line_slot_q[LATENCY_MAX-1];
    assign llr_seq   = line_seq_q[LATENCY_MAX-1];

    // Only the bounded queue uses the release choice
    logic unused_release;
    assign unused_release = release_i;
  end else begin : g_bounded
    typedef struct packed {
      logic [SLOT_W-1:0] slot;
      logic [SEQ_W-1:0]  seq;
      logic [AGE_W-1:0]  age;
    } flight_t;

    flight_t [OUT_DEPTH-1:0] flight_q;
    logic    [   SLOT_W-1:0] head_q;
    logic    [   SLOT_W-1:0] tail_q;
    logic    [  COUNT_W-1:0] flight_count_q;
    logic                    head_due;

    assign head_due = (flight_count_q != '0) && (32'(flight_q[head_q].age) >= LATENCY_MIN) &&
        (release_i || (32'(flight_q[head_q].age) >= LATENCY_MAX));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q         <= '0;
        tail_q         <= '0;
        flight_count_q <= '0;
        flight_q       <= '0;
      end else begin
        for (int unsigned index = 0; index < OUT_DEPTH; index++) begin
          if (32'(flight_q[index].age) < LATENCY_MAX) begin
            flight_q[index].age <= flight_q[index].age + 1'b1;
          end
        end
        if (vec_valid) begin
          flight_q[tail_q].slot <= vec_slot;
          flight_q[tail_q].seq  <= vec_y[0].re[SEQ_W-1:0];
          flight_q[tail_q].age  <= AGE_W'(1);
          tail_q                <= tail_q + 1'b1;
        end
        if (head_due) begin
          head_q <= head_q + 1'b1;
        end
        flight_count_q <= flight_count_q + COUNT_W'(vec_valid) - COUNT_W'(head_due);
      end
    end

    assign llr_valid = head_due;
    assign llr_slot  = flight_q[head_q].slot;
    assign llr_seq   = flight_q[head_q].seq;

    // The queue never holds more than the credits allow
    QueueBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(flight_count_q) <= OUT_DEPTH)
    else $error("%m: datapath queue past the credit pool");
  end

  dh_out_fifo u_out_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .credit_ok_o   (credit_ok),
      .alloc_slot_o  (alloc_slot),
      .alloc_i       (alloc),
      .ctx_valid_i   (vec_valid),
      .ctx_slot_i    (vec_slot),
      .ctx_i         (vec_ctx),
      .llr_valid_i   (llr_valid),
      .llr_slot_i    (llr_slot),
      .llr_data_i    ('0),
      .llr_keep_i    (LLR_KEEP_W'(llr_seq)),
      .llr_err_i     (DH_ERR_NONE),
      .m_llr_tvalid_o(m_llr_tvalid_o),
      .m_llr_tready_i(m_llr_tready_i),
      .m_llr_tdata_o (m_llr_tdata),
      .m_llr_tkeep_o (m_llr_tkeep),
      .m_llr_tuser_o (m_llr_tuser),
      .m_llr_tlast_o (m_llr_tlast),
      .vec_out_o     ()
  );

  assign accept_o = s_y_tvalid_i && s_y_tready_o;
  assign pop_o = m_llr_tvalid_o && m_llr_tready_i;

  // Reference counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q       <= '0;
      out_seq_q      <= '0;
      outstanding_q  <= '0;
      since_accept_q <= GAP_W'(VEC_II);
      wait_q         <= '0;
      held_q         <= 1'b0;
    end else begin
      if (accept_o) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (pop_o) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
      outstanding_q <= outstanding_q + COUNT_W'(accept_o) - COUNT_W'(pop_o);
      if (accept_o) begin
        since_accept_q <= GAP_W'(1);
      end else if (32'(since_accept_q) < VEC_II) begin
        since_accept_q <= since_accept_q + 1'b1;
      end
      // Cycles in a row with work outstanding and no beat offered
      if ((outstanding_q != '0) && !m_llr_tvalid_o) begin
        if (32'(wait_q) < PROGRESS_BOUND) begin
          wait_q <= wait_q + 1'b1;
        end
      end else begin
        wait_q <= '0;
      end
      held_q <= m_llr_tvalid_o && !m_llr_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_tag_q  <= m_llr_tuser.tag;
    held_keep_q <= m_llr_tkeep;
  end

  // The reset term keeps the rule exact on the release edge, where the simulators sample the old reset
  assign expected_ready = rst_ni && (32'(outstanding_q) < OUT_DEPTH) && (32'(since_accept_q) >= VEC_II);

`ifdef FORMAL

  // Start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Properties, one expression each
  always_comb begin
    if (rst_ni) begin
      // Beats leave in acceptance order, none lost or duplicated
      assert (!pop_o || (m_llr_tuser.tag == TAG_W'(out_seq_q)));
      // The LLRs of a beat are those of its own vector
      assert (!pop_o || (m_llr_tkeep == LLR_KEEP_W'(out_seq_q)));
      // No beat without an accepted vector
      assert (!pop_o || (outstanding_q != '0));
      // Ready exactly when an entry is free and the interval has passed
      assert (s_y_tready_o == expected_ready);
      // Progress: TVALID within PROGRESS_BOUND cycles of the acceptance edge
      assert (32'(wait_q) < PROGRESS_BOUND);
      // A beat that is not taken stays
      assert (!held_q || (m_llr_tvalid_o && (m_llr_tuser.tag == held_tag_q) &&
                          (m_llr_tkeep == held_keep_q)));
    end
  end

  if (FIXED_DELAY) begin : g_strengthen
    // The properties above are not inductive alone, because a counterexample to induction can start
    // from a state that traffic never reaches. These invariants place every vector in flight, oldest
    // first: output register, skid register, read in progress, written entries from the read pointer,
    // the delay line, the ingress register. Each one carries the acceptance number that its slot gives.
    localparam int unsigned PAYLOAD_W = $bits(dh_err_e) + LLR_KEEP_W + LLR_DATA_W;

    logic [SLOT_W-1:0] release_slot;
    logic [COUNT_W-1:0] count;
    int unsigned written_count;
    int unsigned line_count;
    int unsigned held_count;
    int unsigned time_left;
    logic [SEQ_W-1:0] second_seq;
    logic [SEQ_W-1:0] newest_seq;

    function automatic logic [SEQ_W-1:0] seq_of_slot(logic [SEQ_W-1:0] oldest,
                                                     logic [SLOT_W-1:0] slot);
      // The offset wraps at the slot width
      logic [SLOT_W-1:0] offset;
      offset = slot - oldest[SLOT_W-1:0];
      return oldest + SEQ_W'(offset);
    endfunction

    function automatic logic [LLR_KEEP_W-1:0] keep_of(logic [PAYLOAD_W-1:0] word);
      return word[LLR_DATA_W+:LLR_KEEP_W];
    endfunction

    assign count = u_out_fifo.count_q;
    assign second_seq = out_seq_q + 1'b1;
    assign newest_seq = in_seq_q - 1'b1;
    assign release_slot = u_out_fifo.alloc_ptr_q - count[SLOT_W-1:0];
    assign held_count = 32'(u_out_fifo.out_valid_q) + 32'(u_out_fifo.skid_valid_q) +
        32'(u_out_fifo.read_valid_q);

    always_comb begin
      written_count = 0;
      for (int unsigned slot = 0; slot < OUT_DEPTH; slot++) begin
        written_count += 32'(u_out_fifo.written_q[slot]);
      end
      line_count = 0;
      for (int unsigned stage = 0; stage < LATENCY_MAX; stage++) begin
        line_count += 32'(g_fixed.line_valid_q[stage]);
      end
    end

    // Cycles until TVALID for the oldest vector while no beat is offered
    always_comb begin
      time_left = 0;
      if (u_out_fifo.read_valid_q) begin
        time_left = 1;
      end else if (written_count != 0) begin
        time_left = 2;
      end else if (line_count != 0) begin
        for (int unsigned stage = 0; stage < LATENCY_MAX; stage++) begin
          if (g_fixed.line_valid_q[stage]) begin
            time_left = LATENCY_MAX - stage + 2;
          end
        end
      end else if (u_vec_ingress.vec_valid_q) begin
        time_left = LATENCY_MAX + FIFO_LATENCY;
      end
    end

    always_comb begin
      if (rst_ni) begin
        // Counters
        assert (outstanding_q == count);
        assert (32'(count) <= OUT_DEPTH);
        assert (in_seq_q == out_seq_q + SEQ_W'(count));
        assert (u_out_fifo.alloc_ptr_q == in_seq_q[SLOT_W-1:0]);
        assert (32'(count) == held_count + written_count + line_count +
                32'(u_vec_ingress.vec_valid_q));
        assert ((u_vec_ingress.gap_q == '0) ? (32'(since_accept_q) >= VEC_II) :
                (32'(since_accept_q) + 32'(u_vec_ingress.gap_q) == VEC_II));
        assert (!u_vec_ingress.vec_valid_q || (32'(u_vec_ingress.gap_q) == VEC_II - 1));

        // Output, skid and read registers
        assert (!u_out_fifo.skid_valid_q || u_out_fifo.out_valid_q);
        assert (!(u_out_fifo.skid_valid_q && u_out_fifo.read_valid_q));
        assert (u_out_fifo.read_ptr_q == release_slot + SLOT_W'(held_count));
        assert (u_out_fifo.read_head_q == (OUT_DEPTH'(1) << u_out_fifo.read_ptr_q));
        assert (!u_out_fifo.out_valid_q ||
                ((u_out_fifo.out_q.slot == release_slot) &&
                 (u_out_fifo.out_q.user.tag == TAG_W'(out_seq_q)) &&
                 (u_out_fifo.out_q.keep == LLR_KEEP_W'(out_seq_q))));
        assert (!u_out_fifo.skid_valid_q ||
                ((u_out_fifo.skid_q.slot == release_slot + 1'b1) &&
                 (u_out_fifo.skid_q.user.tag == TAG_W'(second_seq)) &&
                 (u_out_fifo.skid_q.keep == LLR_KEEP_W'(second_seq))));
        assert (!u_out_fifo.read_valid_q ||
                ((u_out_fifo.read_slot_q == u_out_fifo.read_ptr_q - 1'b1) &&
                 (keep_of(
            u_out_fifo.u_payload_ram.g_flops.rdata_q
        ) == LLR_KEEP_W'(seq_of_slot(
            out_seq_q, u_out_fifo.read_slot_q
        )))));

        // Ingress register
        assert (!u_vec_ingress.vec_valid_q ||
                ((u_vec_ingress.vec_slot_q == u_out_fifo.alloc_ptr_q - 1'b1) &&
                 (u_vec_ingress.ctx_q.tag == TAG_W'(newest_seq)) &&
                 (u_vec_ingress.vec_y_q[0].re == IQ_W'(newest_seq))));

        // Beat held from the last cycle
        assert (!held_q || ((held_tag_q == TAG_W'(out_seq_q)) &&
                            (held_keep_q == LLR_KEEP_W'(out_seq_q))));

        // Progress
        assert ((count != '0) || (wait_q == '0));
        assert (u_out_fifo.out_valid_q || (count == '0) ||
                (32'(wait_q) + time_left < PROGRESS_BOUND));
      end
    end

    // Entries by slot
    for (genvar slot = 0; slot < OUT_DEPTH; slot++) begin : g_slot
      logic [SLOT_W-1:0] from_read;
      logic [SLOT_W-1:0] from_release;
      assign from_read = SLOT_W'(slot) - u_out_fifo.read_ptr_q;
      assign from_release = SLOT_W'(slot) - release_slot;

      always_comb begin
        if (rst_ni) begin
          assert (u_out_fifo.written_q[slot] == (32'(from_read) < written_count));
          assert (!u_out_fifo.written_q[slot] || (keep_of(
              u_out_fifo.u_payload_ram.g_flops.mem_q[slot]
          ) == LLR_KEEP_W'(seq_of_slot(
              out_seq_q, SLOT_W'(slot)
          ))));
          assert (!(32'(from_release) + 32'(u_vec_ingress.vec_valid_q) < 32'(count)) ||
                  (u_out_fifo.ctx_q[slot].tag == TAG_W'(seq_of_slot(
              out_seq_q, SLOT_W'(slot)
          ))));
        end
      end
    end

    // Delay line, oldest first, follows the written entries
    for (genvar stage = 0; stage < LATENCY_MAX; stage++) begin : g_stage
      int unsigned older;
      logic [SLOT_W-1:0] expected_slot;

      always_comb begin
        older = 0;
        for (int unsigned other = stage + 1; other < LATENCY_MAX; other++) begin
          older += 32'(g_fixed.line_valid_q[other]);
        end
      end
      assign expected_slot = u_out_fifo.read_ptr_q + SLOT_W'(written_count) + SLOT_W'(older);

      always_comb begin
        if (rst_ni) begin
          assert (!g_fixed.line_valid_q[stage] ||
                  ((g_fixed.line_slot_q[stage] == expected_slot) &&
                   (g_fixed.line_seq_q[stage] == seq_of_slot(out_seq_q, expected_slot))));
        end
      end
    end
  end

`else

  // The same properties as concurrent assertions for the simulators
  int unsigned failures = 0;

  OrderTag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o |-> (m_llr_tuser.tag == TAG_W'(out_seq_q)))
  else begin
    failures++;
    $error("%m: beat tag %0d, expected %0d", m_llr_tuser.tag, out_seq_q);
  end

  OrderPayload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o |-> (m_llr_tkeep == LLR_KEEP_W'(out_seq_q)))
  else begin
    failures++;
    $error("%m: beat LLRs of vector %0d, expected %0d", m_llr_tkeep, out_seq_q);
  end

  NoSpuriousBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o |-> (outstanding_q != '0))
  else begin
    failures++;
    $error("%m: beat with no vector outstanding");
  end

  ReadyRule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_y_tready_o == expected_ready)
  else begin
    failures++;
    $error("%m: s_y_tready_o is %0b, expected %0b", s_y_tready_o, expected_ready);
  end

  Progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((outstanding_q != '0) && !m_llr_tvalid_o) |-> ##[1:PROGRESS_BOUND-1] m_llr_tvalid_o)
  else begin
    failures++;
    $error("%m: no beat offered within %0d cycles", PROGRESS_BOUND - 1);
  end

  BeatHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_llr_tvalid_o && !m_llr_tready_i) |=>
                   (m_llr_tvalid_o && $stable(
      m_llr_tuser.tag
  ) && $stable(
      m_llr_tkeep
  )))
  else begin
    failures++;
    $error("%m: beat dropped or changed while held");
  end

  `DH_COVER(BufferFull, !credit_ok)
  `DH_COVER(BeatEveryCycle, pop_o ##1 pop_o ##1 pop_o)

`endif

  // Unused port fields
  logic unused;
  assign unused = ^{m_llr_tdata, m_llr_tlast, m_llr_tuser, wait_q, held_q, held_tag_q, held_keep_q};

endmodule
