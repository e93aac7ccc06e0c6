// Channel store: two banks of tone records in single-port SRAM, with the set commit protocol
//
// Each bank has its own RAM. Vectors read the bank they were tagged with, and records are registered
// with their tone and bank and written to the loading bank a cycle after the preprocessor gives them.
// A written bit per tone and bank (resettable flops, cleared when a set starts loading) is looked up
// beside the RAM read and applied to the response, so an error vector gets an all-zero record and never
// sees unwritten SRAM. A set commits in the cycle after its last record write, or once the preprocessor
// is empty after the set ended.
`include "dh_assert.svh"

module dh_chan_store
  import dh_pkg::*;
  import dh_reg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // set boundaries from channel assembly
    input  logic                         set_start_i,
    input  logic                         set_end_i,
    output logic                         start_allowed_o,
    // records from the preprocessor
    input  logic                         rec_valid_i,
    input  logic           [TONE_AW-1:0] rec_tone_i,
    input  dh_chan_rec_t                 rec_i,
    input  logic                         busy_i,
    // lookups
    input  logic                         req_valid_i,
    input  logic           [ SLOT_W-1:0] req_slot_i,
    input  logic           [TONE_AW-1:0] req_tone_i,
    input  logic                         req_bank_i,
    input  dh_err_e                      req_err_i,
    output logic                         rsp_valid_o,
    output logic           [ SLOT_W-1:0] rsp_slot_o,
    output dh_chan_rec_t                 rsp_rec_o,
    output dh_err_e                      rsp_err_o,
    // bank state
    output logic                         active_bank_o,
    output logic                         active_valid_o,
    output logic                         commit_o,
    output dh_bank_state_t               bank_state_o,
    // vector error events
    output logic                         ev_no_set_o,
    output logic                         ev_tone_o,
    output logic                         ev_unwritten_o,
    output logic                         vec_err_o
);

  localparam int unsigned LOOKUP_LATENCY = 2;
  localparam int unsigned N_BANKS = 2;

  // Bank state
  logic active_bank_q;
  logic active_valid_q;
  logic loading_q;
  logic pending_q;
  logic commit_q;
  logic load_bank;
  logic flip;

  // A record leaving the preprocessor reaches the RAM one edge later, so the flip waits a cycle for it
  // and falls on the edge of that write
  assign load_bank = !active_bank_q;
  assign flip      = pending_q && !busy_i && !rec_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q  <= 1'b1;
      active_valid_q <= 1'b0;
      loading_q      <= 1'b0;
      pending_q      <= 1'b0;
      commit_q       <= 1'b0;
    end else begin
      commit_q <= flip;
      if (flip) begin
        active_bank_q  <= load_bank;
        active_valid_q <= 1'b1;
        loading_q      <= 1'b0;
        pending_q      <= 1'b0;
      end else begin
        if (set_start_i) begin
          loading_q <= 1'b1;
        end
        if (set_end_i) begin
          loading_q <= 1'b0;
          pending_q <= 1'b1;
        end
      end
    end
  end

  // A vector tagged with the load bank can still look up in the commit cycle, so a new set waits
  assign start_allowed_o = !pending_q && !commit_q;

  // Write register
  // The tone and record come through the preprocessor's logic, and the macros of a bank spread across
  // the die, so the write port is registered here before it fans out to them
  logic                       wr_valid_q;
  logic                       wr_bank_q;
  logic         [TONE_AW-1:0] wr_tone_q;
  dh_chan_rec_t               wr_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= rec_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i) begin
      wr_bank_q <= load_bank;
      wr_tone_q <= rec_tone_i;
      wr_rec_q  <= rec_i;
    end
  end

  // Written bits
  logic [N_TONES-1:0] written_q[N_BANKS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < N_BANKS; b++) begin
        written_q[b] <= '0;
      end
    end else begin
      if (set_start_i) begin
        written_q[load_bank] <= '0;
      end
      if (wr_valid_q) begin
        written_q[wr_bank_q][wr_tone_q] <= 1'b1;
      end
    end
  end

  // Lookup check
  // Every request without an error at the port reads the RAM, and the written bit of its tone is applied
  // at the response, which keeps the wide select of the written bits off the RAM enable. The bit is taken
  // in the request cycle, in two steps: the bank and the high tone bits pick a group of bits, which is
  // registered, and the low bits pick one of them in the next cycle.
  localparam int unsigned LowW = (TONE_AW + 2) / 2;
  localparam int unsigned HighW = TONE_AW - LowW;
  localparam int unsigned GroupBits = 2 ** LowW;

  logic                                req_read;
  logic [ 2**HighW-1:0][GroupBits-1:0] written_groups[N_BANKS];
  logic [GroupBits-1:0]                read_group_q;
  logic [     LowW-1:0]                read_low_q;
  logic                                read_written;

  assign req_read = req_valid_i && (req_err_i == DH_ERR_NONE);

  for (genvar b = 0; b < N_BANKS; b++) begin : g_groups
    assign written_groups[b] = (2 ** TONE_AW)'(written_q[b]);
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      read_group_q <= written_groups[req_bank_i][req_tone_i[TONE_AW-1:LowW]];
      read_low_q   <= req_tone_i[LowW-1:0];
    end
  end

  assign read_written = read_group_q[read_low_q];

  // Records are written only while a set loads, so the address select can follow the bank state. A
  // request for the loading bank can only find its tone unwritten, so it leaves the RAM alone.
  logic loading_any;

  assign loading_any = loading_q || pending_q;

  // One RAM per bank
  logic [REC_W-1:0] rdata[N_BANKS];

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic write;
    logic read;
    logic loading;

    assign write   = wr_valid_q && (wr_bank_q == 1'(b));
    assign read    = req_read && (req_bank_i == 1'(b));
    assign loading = loading_any && (load_bank == 1'(b));

    dh_ram_sp #(
        .DEPTH(N_TONES),
        .WIDTH(REC_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write || (read && !loading)),
        .we_i   (write),
        .addr_i (loading ? wr_tone_q : req_tone_i),
        .wdata_i(wr_rec_q),
        .rdata_o(rdata[b])
    );

    `DH_ASSERT(NoReadWhileLoading, !(read && loading && written_q[b][req_tone_i]))
  end

  // Response pipeline
  // The error code at the port must settle early in the cycle, so it has a flop of its own. A one-hot
  // copy clears the record and forms the events, and it is decoded, because synthesis would join two
  // equal registers into one.
  localparam int unsigned N_CODES = 2 ** ERR_W;

  logic                       read_valid_q;
  logic         [ SLOT_W-1:0] read_slot_q;
  dh_err_e                    read_err_q;
  logic                       read_bank_q;
  dh_err_e                    read_err;
  logic                       rsp_valid_q;
  logic         [ SLOT_W-1:0] rsp_slot_q;
  dh_err_e                    rsp_err_q;
  logic         [N_CODES-1:0] rsp_code_q;
  dh_chan_rec_t               rsp_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= req_valid_i;
      rsp_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      read_slot_q <= req_slot_i;
      read_err_q  <= req_err_i;
      read_bank_q <= req_bank_i;
    end
    if (read_valid_q) begin
      rsp_slot_q <= read_slot_q;
      rsp_err_q  <= read_err;
      rsp_code_q <= N_CODES'(1) << read_err;
      rsp_rec_q  <= rdata[read_bank_q];
    end
  end

  always_comb begin
    read_err = read_err_q;
    if ((read_err_q == DH_ERR_NONE) && !read_written) begin
      read_err = DH_ERR_UNWRITTEN;
    end
  end

  assign rsp_valid_o                 = rsp_valid_q;
  assign rsp_slot_o                  = rsp_slot_q;
  assign rsp_err_o                   = rsp_err_q;
  // The record is cleared after its register, so that the written bit does not reach every bit of it
  // in the cycle it is read
  assign rsp_rec_o                   = rsp_code_q[DH_ERR_NONE] ? rsp_rec_q : '0;

  // Outputs
  assign active_bank_o               = active_bank_q;
  assign active_valid_o              = active_valid_q;
  assign commit_o                    = commit_q;
  assign bank_state_o.commit_pending = pending_q;
  assign bank_state_o.loading        = loading_q;
  assign bank_state_o.active_valid   = active_valid_q;
  assign bank_state_o.active_bank    = active_bank_q;
  assign ev_no_set_o                 = rsp_valid_q && rsp_code_q[DH_ERR_NO_SET];
  assign ev_tone_o                   = rsp_valid_q && rsp_code_q[DH_ERR_TONE];
  assign ev_unwritten_o              = rsp_valid_q && rsp_code_q[DH_ERR_UNWRITTEN];
  assign vec_err_o                   = rsp_valid_q && !rsp_code_q[DH_ERR_NONE];

  // Protocol checks
  `DH_ASSERT(CommitWhenEmpty, flip |-> !busy_i)
  `DH_ASSERT(CommitPulse, commit_q |=> !commit_q)
  `DH_ASSERT(WriteWhileLoading, rec_valid_i |-> loading_any)
  // The address select follows the bank state, so a write after the flip would meet the lookups of the
  // new bank
  `DH_ASSERT(WriteToLoadBank, wr_valid_q |-> (loading_any && (wr_bank_q == load_bank)))
  `DH_ASSERT(WrittenAfterWrite, wr_valid_q |=> written_q[$past(wr_bank_q)][$past(wr_tone_q)])
  `DH_ASSERT(NoWriteInCommit, commit_q |-> !wr_valid_q)
  `DH_ASSERT(EndAfterStart, set_end_i |-> (loading_q || set_start_i))
  `DH_ASSERT(StartWhenAllowed, set_start_i |-> $past(start_allowed_o))
  `DH_ASSERT(
      NoClearUnderLookup,
      (set_start_i && req_read && written_q[req_bank_i][req_tone_i]) |-> (req_bank_i != load_bank))
  `DH_ASSERT(LookupLatency, rsp_valid_o |-> $past(req_valid_i, LOOKUP_LATENCY))
  `DH_ASSERT(CodeCopy, rsp_valid_o |-> (rsp_code_q == (N_CODES'(1) << rsp_err_o)))
  `DH_ASSERT(ErrorRecordZero, (rsp_valid_o && (rsp_err_o != DH_ERR_NONE)) |-> (rsp_rec_o == '0))
  `DH_ASSERT_KNOWN(ResponseKnown, rsp_valid_o ? {rsp_err_o, rsp_rec_o} : '0)

endmodule
