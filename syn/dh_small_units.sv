// Layout group of the small units: reset synchronizer, registers and both stream ingresses, wired as
// in dh_mimo_top, so that they are laid out together and the rest of the top meets them at these ports.
module dh_small_units
  import dh_pkg::*;
  import dh_reg_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,

    // Received vectors
    input  logic                   s_y_tvalid_i,
    output logic                   s_y_tready_o,
    input  dh_iq_t     [N_ANT-1:0] s_y_tdata_i,
    input  dh_y_user_t             s_y_tuser_i,
    input  logic                   s_y_tlast_i,

    // Channel sets
    input  logic                      s_chan_tvalid_i,
    output logic                      s_chan_tready_o,
    input  dh_iq_t        [N_ANT-1:0] s_chan_tdata_i,
    input  dh_chan_user_t             s_chan_tuser_i,
    input  logic                      s_chan_tlast_i,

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

    // Channel assembly towards the preprocessor and the store
    input  logic                            start_allowed_i,
    output logic                            set_start_o,
    output logic                            set_end_o,
    output logic                            tone_valid_o,
    output logic   [TONE_AW-1:0]            tone_index_o,
    output dh_iq_t [  N_ANT-1:0][N_ANT-1:0] tone_h_o,
    output logic   [ NVAR_W-1:0]            tone_nvar_o,

    // Vector acceptance
    input  logic                  credit_ok_i,
    input  logic    [ SLOT_W-1:0] alloc_slot_i,
    output logic                  alloc_o,
    input  logic                  active_bank_i,
    input  logic                  active_valid_i,
    output logic                  vec_valid_o,
    output logic    [ SLOT_W-1:0] vec_slot_o,
    output logic    [TONE_AW-1:0] vec_tone_o,
    output logic                  vec_bank_o,
    output dh_err_e               vec_err_o,
    output dh_iq_t  [  N_ANT-1:0] vec_y_o,
    output dh_cfg_t               vec_cfg_o,
    output dh_ctx_t               ctx_o,

    // Status from the store and the output buffer
    input logic           vec_out_i,
    input logic           vec_err_i,
    input logic           set_commit_i,
    input dh_bank_state_t bank_state_i,
    input logic           ev_no_set_i,
    input logic           ev_vec_tone_i,
    input logic           ev_unwritten_i
);

  // Reset
  dh_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  // Registers
  dh_cfg_t    cfg;
  dh_events_t events;
  logic       vec_in;
  logic       tone_drop;
  logic       ev_align;
  logic       ev_order;
  logic       ev_chan_tone;
  logic       ev_tlast;

  always_comb begin
    events               = '0;
    events.vec_no_set    = ev_no_set_i;
    events.vec_tone      = ev_vec_tone_i;
    events.vec_unwritten = ev_unwritten_i;
    events.chan_align    = ev_align;
    events.chan_order    = ev_order;
    events.chan_tone     = ev_chan_tone;
    events.chan_tlast    = ev_tlast;
    events.set_commit    = set_commit_i;
  end

  dh_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_no),
      .paddr_i     (paddr_i),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .cfg_o       (cfg),
      .events_i    (events),
      .vec_in_i    (vec_in),
      .vec_out_i   (vec_out_i),
      .vec_err_i   (vec_err_i),
      .set_commit_i(set_commit_i),
      .tone_drop_i (tone_drop),
      .bank_state_i(bank_state_i),
      .irq_o       (irq_o)
  );

  // Channel assembly
  dh_chan_ingress u_chan_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_no),
      .s_chan_tvalid_i(s_chan_tvalid_i),
      .s_chan_tready_o(s_chan_tready_o),
      .s_chan_tdata_i (s_chan_tdata_i),
      .s_chan_tuser_i (s_chan_tuser_i),
      .s_chan_tlast_i (s_chan_tlast_i),
      .start_allowed_i(start_allowed_i),
      .set_start_o    (set_start_o),
      .set_end_o      (set_end_o),
      .tone_valid_o   (tone_valid_o),
      .tone_index_o   (tone_index_o),
      .tone_h_o       (tone_h_o),
      .tone_nvar_o    (tone_nvar_o),
      .ev_align_o     (ev_align),
      .ev_order_o     (ev_order),
      .ev_tone_o      (ev_chan_tone),
      .ev_tlast_o     (ev_tlast),
      .tone_drop_o    (tone_drop)
  );

  // Vector acceptance
  dh_vec_ingress u_vec_ingress (
      .clk_i         (clk_i),
      .rst_ni        (rst_no),
      .s_y_tvalid_i  (s_y_tvalid_i),
      .s_y_tready_o  (s_y_tready_o),
      .s_y_tdata_i   (s_y_tdata_i),
      .s_y_tuser_i   (s_y_tuser_i),
      .s_y_tlast_i   (s_y_tlast_i),
      .cfg_i         (cfg),
      .credit_ok_i   (credit_ok_i),
      .alloc_slot_i  (alloc_slot_i),
      .alloc_o       (alloc_o),
      .active_bank_i (active_bank_i),
      .active_valid_i(active_valid_i),
      .vec_valid_o   (vec_valid_o),
      .vec_slot_o    (vec_slot_o),
      .vec_tone_o    (vec_tone_o),
      .vec_bank_o    (vec_bank_o),
      .vec_err_o     (vec_err_o),
      .vec_y_o       (vec_y_o),
      .vec_cfg_o     (vec_cfg_o),
      .ctx_o         (ctx_o),
      .vec_in_o      (vec_in)
  );

endmodule
