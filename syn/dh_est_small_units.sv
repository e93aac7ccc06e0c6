// Layout group of the estimator's small units: reset synchronizer and registers, wired as in dh_est_top,
// so that they are laid out together and the rest of the top meets them at these ports.
module dh_est_small_units
  import dh_est_pkg::*;
  import dh_est_reg_pkg::ADDR_W;
  import dh_est_reg_pkg::DATA_W;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,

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
    output logic                irq_o,

    // Configuration
    output dh_est_cfg_t                 cfg_o,
    output logic        [TIMEOUT_W-1:0] commit_timeout_o,

    // Tone map
    output dh_est_tmap_wr_t tmap_wr_o,
    input  dh_est_kind_e    tmap_kind_i,
    input  logic            tmap_noise_i,
    input  dh_est_train_e   tmap_train_i,
    input  logic            tmap_busy_i,

    output logic close_packet_o,

    // Events
    input dh_est_ingress_ev_t ingress_ev_i,
    input dh_est_channel_ev_t channel_ev_i,
    input dh_est_phase_ev_t   phase_ev_i,
    input dh_est_rotate_ev_t  rotate_ev_i
);

  // Reset
  dh_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  // Registers
  dh_est_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_no),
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
      .cfg_o           (cfg_o),
      .commit_timeout_o(commit_timeout_o),
      .tmap_wr_o       (tmap_wr_o),
      .tmap_kind_i     (tmap_kind_i),
      .tmap_noise_i    (tmap_noise_i),
      .tmap_train_i    (tmap_train_i),
      .tmap_busy_i     (tmap_busy_i),
      .close_o         (close_packet_o),
      .ingress_ev_i    (ingress_ev_i),
      .channel_ev_i    (channel_ev_i),
      .phase_ev_i      (phase_ev_i),
      .rotate_ev_i     (rotate_ev_i),
      .irq_o           (irq_o)
  );

endmodule
