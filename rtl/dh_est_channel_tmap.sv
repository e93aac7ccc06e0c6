// The channel pass's copy of the tone map (KIND and TRAIN), with its data tone count.
// The copy is a reset register array rather than a RAM, because the tone map must read as all null after
// reset and it is read at two indices at once (the scan and the register read-back). Both reads are
// registered. The data tone count follows every write a cycle late, from the kind of the entry it replaces,
// which is read at the write's edge so that no count waits for the index select.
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
  logic                        count_we_q;
  logic                        written_data_q;
  logic                        replaced_data_q;
  entry_t                      scan_q;
  dh_est_train_e               readback_q;
  logic          [  TONE_AW:0] n_data_q;

  assign written = '{train: tmap_wr_i.entry.train, kind: tmap_wr_i.entry.kind};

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
      count_we_q      <= 1'b0;
      written_data_q  <= 1'b0;
      replaced_data_q <= 1'b0;
      n_data_q        <= '0;
    end else begin
      count_we_q <= tmap_wr_i.we;
      if (tmap_wr_i.we) begin
        written_data_q  <= (written.kind == DH_EST_KIND_DATA);
        replaced_data_q <= (map_q[tmap_wr_i.index].kind == DH_EST_KIND_DATA);
      end
      if (count_we_q) begin
        n_data_q <= n_data_q + (TONE_AW + 1)'(written_data_q) - (TONE_AW + 1)'(replaced_data_q);
      end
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
