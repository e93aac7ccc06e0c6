// Channel estimator top level.
// FFT symbols enter through the ingress into single-port symbol slots. Once a packet's training symbols are
// in, the channel pass forms the smoothed LS channel and sends it on m_chan, then every data symbol gets a
// pilot pass (phase and slope from the tracking loop) and a data pass that rotates its data tones onto m_y.
// Two per-packet contexts let one packet's channel pass run while the previous packet's data still leaves.
`include "dh_assert.svh"

module dh_est_top
  import dh_pkg::IQ_W;
  import dh_pkg::TONE_W;
  import dh_pkg::TAG_W;
  import dh_pkg::COL_W;
  import dh_pkg::NVAR_W;
  import dh_est_pkg::*;
  import dh_est_reg_pkg::ADDR_W;
  import dh_est_reg_pkg::DATA_W;
(
    input logic clk_i,
    input logic rst_ni,

    // FFT symbols
    input  logic                              s_fft_tvalid_i,
    output logic                              s_fft_tready_o,
    input  logic [             SAMPLES_W-1:0] s_fft_tdata_i,
    input  logic [$bits(dh_est_fft_user_t)-1:0] s_fft_tuser_i,
    input  logic                              s_fft_tlast_i,

    // Channel sets, in the detector's s_chan format
    output logic                                 m_chan_tvalid_o,
    input  logic                                 m_chan_tready_i,
    output logic [                SAMPLES_W-1:0] m_chan_tdata_o,
    output logic [$bits(dh_est_chan_user_t)-1:0] m_chan_tuser_o,
    output logic                                 m_chan_tlast_o,

    // Data tones, in the detector's s_y format
    output logic                              m_y_tvalid_o,
    input  logic                              m_y_tready_i,
    output logic [             SAMPLES_W-1:0] m_y_tdata_o,
    output logic [$bits(dh_est_y_user_t)-1:0] m_y_tuser_o,
    output logic                              m_y_tlast_o,

    // The consumer's set commit
    input logic commit_i,

    // Registers
    input  logic [  ADDR_W-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  DATA_W-1:0] pwdata_i,
    input  logic [DATA_W/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [  DATA_W-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output logic irq_o
);

  // Reset
  logic rst_n;

  dh_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Configuration and tone map
  dh_est_cfg_t           cfg;
  logic [TIMEOUT_W-1:0]  commit_timeout;
  dh_est_tmap_wr_t       tmap_wr;
  dh_est_kind_e          tmap_kind;
  logic                  tmap_noise;
  dh_est_train_e         tmap_train;
  logic                  tmap_busy;
  logic                  close_packet;

  // Events
  dh_est_ingress_ev_t    ingress_ev;
  dh_est_channel_ev_t    channel_ev;
  dh_est_phase_ev_t      phase_ev;
  dh_est_rotate_ev_t     rotate_ev;

  // Contexts
  logic                  ctx_take;
  logic                  ctx_take_id;
  logic                  ctx_release;
  logic                  ctx_release_id;
  dh_est_cfg_t [N_CTX-1:0] ctx_cfg;
  logic [N_CTX-1:0]      ctx_busy;
  logic                  ctx_oldest;

  // Slots
  logic                  slot_free_valid;
  logic [SLOT_IDX_W-1:0] slot_free_index;
  logic                  slot_alloc;
  logic                  slot_wr_en;
  logic [SLOT_IDX_W-1:0] slot_wr_index;
  logic [TONE_AW-1:0]    slot_wr_addr;
  dh_est_slot_word_t     slot_wr_data;
  logic [N_SLOTS-1:0]    release_ingress;
  logic [N_SLOTS-1:0]    release_channel;
  logic [N_SLOTS-1:0]    release_rotate;
  logic                  slots_in_use;

  logic                  ch_rd_en;
  logic [N_LTF-1:0][SLOT_IDX_W-1:0] ch_rd_index;
  logic [TONE_AW-1:0]    ch_rd_addr;
  dh_est_slot_word_t [N_LTF-1:0] ch_rd_data;
  logic                  ph_rd_en;
  logic [SLOT_IDX_W-1:0] ph_rd_index;
  logic [TONE_AW-1:0]    ph_rd_addr;
  dh_est_slot_word_t     ph_rd_data;
  logic                  dp_rd_en;
  logic [SLOT_IDX_W-1:0] dp_rd_index;
  logic [TONE_AW-1:0]    dp_rd_addr;
  dh_est_slot_word_t     dp_rd_data;

  // Queues between the passes
  logic                  train_valid;
  logic                  train_ready;
  dh_est_train_desc_t    train_desc;
  logic                  data_valid;
  logic                  data_ready;
  dh_est_data_desc_t     data_desc;
  logic                  rot_valid;
  logic                  rot_ready;
  dh_est_rot_desc_t      rot_desc;

  // Channel pass results
  dh_est_pilot_wr_t      pilot_wr;
  dh_est_packet_t        packet;
  logic                  set_sent;
  logic                  set_sent_ctx;
  logic                  set_empty;

  dh_est_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .cfg_o           (cfg),
      .commit_timeout_o(commit_timeout),
      .tmap_wr_o       (tmap_wr),
      .tmap_kind_i     (tmap_kind),
      .tmap_noise_i    (tmap_noise),
      .tmap_train_i    (tmap_train),
      .tmap_busy_i     (tmap_busy),
      .close_o         (close_packet),
      .ingress_ev_i    (ingress_ev),
      .channel_ev_i    (channel_ev),
      .phase_ev_i      (phase_ev),
      .rotate_ev_i     (rotate_ev),
      .irq_o           (irq_o)
  );

  dh_est_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .s_fft_tvalid_i   (s_fft_tvalid_i),
      .s_fft_tready_o   (s_fft_tready_o),
      .s_fft_tdata_i    (s_fft_tdata_i),
      .s_fft_tuser_i    (s_fft_tuser_i),
      .s_fft_tlast_i    (s_fft_tlast_i),
      .cfg_i            (cfg),
      .tmap_wr_i        (tmap_wr),
      .tmap_kind_o      (tmap_kind),
      .tmap_noise_o     (tmap_noise),
      .close_i          (close_packet),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_index_i(slot_free_index),
      .slot_alloc_o     (slot_alloc),
      .slot_wr_en_o     (slot_wr_en),
      .slot_wr_index_o  (slot_wr_index),
      .slot_wr_addr_o   (slot_wr_addr),
      .slot_wr_data_o   (slot_wr_data),
      .slot_release_o   (release_ingress),
      .slots_in_use_i   (slots_in_use),
      .ctx_take_o       (ctx_take),
      .ctx_take_id_o    (ctx_take_id),
      .ctx_release_i    (ctx_release),
      .ctx_release_id_i (ctx_release_id),
      .ctx_cfg_o        (ctx_cfg),
      .ctx_busy_o       (ctx_busy),
      .ctx_oldest_o     (ctx_oldest),
      .train_valid_o    (train_valid),
      .train_ready_i    (train_ready),
      .train_desc_o     (train_desc),
      .data_valid_o     (data_valid),
      .data_ready_i     (data_ready),
      .data_desc_o      (data_desc),
      .tmap_busy_o      (tmap_busy),
      .ev_o             (ingress_ev)
  );

  dh_est_slots u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .free_valid_o     (slot_free_valid),
      .free_index_o     (slot_free_index),
      .alloc_i          (slot_alloc),
      .wr_en_i          (slot_wr_en),
      .wr_index_i       (slot_wr_index),
      .wr_addr_i        (slot_wr_addr),
      .wr_data_i        (slot_wr_data),
      .ch_rd_en_i       (ch_rd_en),
      .ch_rd_index_i    (ch_rd_index),
      .ch_rd_addr_i     (ch_rd_addr),
      .ch_rd_data_o     (ch_rd_data),
      .ph_rd_en_i       (ph_rd_en),
      .ph_rd_index_i    (ph_rd_index),
      .ph_rd_addr_i     (ph_rd_addr),
      .ph_rd_data_o     (ph_rd_data),
      .dp_rd_en_i       (dp_rd_en),
      .dp_rd_index_i    (dp_rd_index),
      .dp_rd_addr_i     (dp_rd_addr),
      .dp_rd_data_o     (dp_rd_data),
      .release_ingress_i(release_ingress),
      .release_channel_i(release_channel),
      .release_rotate_i (release_rotate),
      .in_use_o         (slots_in_use)
  );

  dh_est_channel u_channel (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .train_valid_i  (train_valid),
      .train_ready_o  (train_ready),
      .train_desc_i   (train_desc),
      .ctx_cfg_i      (ctx_cfg),
      .ctx_busy_i     (ctx_busy),
      .ctx_oldest_i   (ctx_oldest),
      .tmap_wr_i      (tmap_wr),
      .tmap_busy_i    (tmap_busy),
      .tmap_train_o   (tmap_train),
      .rd_en_o        (ch_rd_en),
      .rd_index_o     (ch_rd_index),
      .rd_addr_o      (ch_rd_addr),
      .rd_data_i      (ch_rd_data),
      .slot_release_o (release_channel),
      .m_chan_tvalid_o(m_chan_tvalid_o),
      .m_chan_tready_i(m_chan_tready_i),
      .m_chan_tdata_o (m_chan_tdata_o),
      .m_chan_tuser_o (m_chan_tuser_o),
      .m_chan_tlast_o (m_chan_tlast_o),
      .pilot_wr_o     (pilot_wr),
      .packet_o       (packet),
      .set_sent_o     (set_sent),
      .set_sent_ctx_o (set_sent_ctx),
      .set_empty_o    (set_empty),
      .ev_o           (channel_ev)
  );

  dh_est_phase u_phase (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .data_valid_i (data_valid),
      .data_ready_o (data_ready),
      .data_desc_i  (data_desc),
      .ctx_cfg_i    (ctx_cfg),
      .ctx_take_i   (ctx_take),
      .ctx_take_id_i(ctx_take_id),
      .pilot_wr_i   (pilot_wr),
      .packet_i     (packet),
      .rd_en_o      (ph_rd_en),
      .rd_index_o   (ph_rd_index),
      .rd_addr_o    (ph_rd_addr),
      .rd_data_i    (ph_rd_data),
      .rot_valid_o  (rot_valid),
      .rot_ready_i  (rot_ready),
      .rot_desc_o   (rot_desc),
      .ev_o         (phase_ev)
  );

  dh_est_rotate u_rotate (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .rot_valid_i     (rot_valid),
      .rot_ready_o     (rot_ready),
      .rot_desc_i      (rot_desc),
      .set_sent_i      (set_sent),
      .set_sent_ctx_i  (set_sent_ctx),
      .set_empty_i     (set_empty),
      .commit_i        (commit_i),
      .commit_timeout_i(commit_timeout),
      .ctx_take_i      (ctx_take),
      .ctx_take_id_i   (ctx_take_id),
      .rd_en_o         (dp_rd_en),
      .rd_index_o      (dp_rd_index),
      .rd_addr_o       (dp_rd_addr),
      .rd_data_i       (dp_rd_data),
      .slot_release_o  (release_rotate),
      .ctx_release_o   (ctx_release),
      .ctx_release_id_o(ctx_release_id),
      .m_y_tvalid_o    (m_y_tvalid_o),
      .m_y_tready_i    (m_y_tready_i),
      .m_y_tdata_o     (m_y_tdata_o),
      .m_y_tuser_o     (m_y_tuser_o),
      .m_y_tlast_o     (m_y_tlast_o),
      .ev_o            (rotate_ev)
  );

  // Output streams
  `DH_ASSERT_STABLE(ChanStable, m_chan_tvalid_o, m_chan_tready_i,
                    {m_chan_tdata_o, m_chan_tuser_o, m_chan_tlast_o}, clk_i, rst_n)
  `DH_ASSERT_STABLE(YStable, m_y_tvalid_o, m_y_tready_i, {m_y_tdata_o, m_y_tuser_o, m_y_tlast_o}, clk_i,
                    rst_n)
  // Checked from the second edge, because a random start state with the reset already low reaches the
  // flops only at the first edge in a two-state simulation
  `DH_CHECKS_START(checks_on_q)
  `DH_ASSERT(NoReadyInReset, checks_on_q && !rst_n |-> !s_fft_tready_o && !m_chan_tvalid_o && !m_y_tvalid_o,
             clk_i, 1'b1)

endmodule
