// The channel pass's copy of the tone map (KIND and TRAIN), with its data tone count.
// The copy is a reset register array rather than a RAM, because the tone map must read as all null after
// reset and it is read at two indices at once (the scan and the register read-back). Both reads are
// registered, and the data tone count follows every write using the entry it replaces.
`include "dh_assert.svh"

module dh_est_channel_tmap
  import dh_est_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Taken TMAP_DATA writes, and the read-back at their index
    input  dh_est_tmap_wr_t tmap_wr_i,
    output dh_est_train_e   tmap_train_o,

    // Scan read, data one cycle after the request
    input  logic                        rd_en_i,
    input  logic          [TONE_AW-1:0] rd_addr_i,
    output dh_est_kind_e                rd_kind_o,
    output dh_est_train_e               rd_train_o,

    output logic [TONE_AW:0] n_data_o
);

  typedef struct packed {
    dh_est_train_e train;
    dh_est_kind_e  kind;
  } entry_t;

  entry_t        [N_TONES-1:0] map_q;
  entry_t                      written;
  dh_est_kind_e                replaced_kind;
  entry_t                      scan_q;
  dh_est_train_e               readback_q;
  logic          [  TONE_AW:0] n_data_q;

  assign written = '{train: tmap_wr_i.entry.train, kind: tmap_wr_i.entry.kind};
  assign replaced_kind = map_q[tmap_wr_i.index].kind;

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // All null and untrained
      map_q <= '0;
    end else if (tmap_wr_i.we) begin
      map_q[tmap_wr_i.index] <= written;
    end
  end

  // Data tone count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_data_q <= '0;
    end else if (tmap_wr_i.we) begin
      n_data_q <= n_data_q + (TONE_AW + 1)'(written.kind == DH_EST_KIND_DATA)
          - (TONE_AW + 1)'(replaced_kind == DH_EST_KIND_DATA);
    end
  end

  // Reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q     <= '{train: DH_EST_TRAIN_NONE, kind: DH_EST_KIND_NULL};
      readback_q <= DH_EST_TRAIN_NONE;
    end else begin
      if (rd_en_i) begin
        scan_q <= map_q[rd_addr_i];
      end
      readback_q <= map_q[tmap_wr_i.index].train;
    end
  end

  assign rd_kind_o    = scan_q.kind;
  assign rd_train_o   = scan_q.train;
  assign tmap_train_o = readback_q;
  assign n_data_o     = n_data_q;

  `DH_ASSERT(WriteLegal,
             tmap_wr_i.we |-> ((tmap_wr_i.entry.kind != 2'd3) && (tmap_wr_i.entry.train != 2'd3)))
  `DH_ASSERT(WriteIndexInRange, tmap_wr_i.we |-> (32'(tmap_wr_i.index) < N_TONES))
  `DH_ASSERT(ReadIndexInRange, rd_en_i |-> (32'(rd_addr_i) < N_TONES))
  `DH_ASSERT(DataCountInRange, 32'(n_data_q) <= N_TONES)

endmodule
