// Dunhuang-MIMO top level.
// Channel sets flow through assembly, the sorted MMSE QR and into the two-bank channel store. Each
// accepted vector reads its tone's record once, is rotated, walks the N_ANT tree layers from the root down
// and leaves as one LLR beat through the output buffer, whose free entries are the credits that pace the
// input. The vector path never stalls, so order is kept by construction.
`include "dh_assert.svh"

module dh_mimo_top
  import dh_pkg::*;
  import dh_reg_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // Received vectors
  input  logic                      s_y_tvalid_i,
  output logic                      s_y_tready_o,
  input  logic [N_ANT*2*IQ_W-1:0]   s_y_tdata_i,
  input  logic [TAG_W+TONE_W-1:0]   s_y_tuser_i,
  input  logic                      s_y_tlast_i,

  // Channel sets
  input  logic                      s_chan_tvalid_i,
  output logic                      s_chan_tready_o,
  input  logic [N_ANT*2*IQ_W-1:0]   s_chan_tdata_i,
  input  logic [NVAR_W+COL_W+TONE_W-1:0] s_chan_tuser_i,
  input  logic                      s_chan_tlast_i,

  // LLRs
  output logic                      m_llr_tvalid_o,
  input  logic                      m_llr_tready_i,
  output logic [LLR_DATA_W-1:0]     m_llr_tdata_o,
  output logic [LLR_KEEP_W-1:0]     m_llr_tkeep_o,
  output logic [$bits(dh_llr_user_t)-1:0] m_llr_tuser_o,
  output logic                      m_llr_tlast_o,

  // Registers
  input  logic [ADDR_W-1:0]         paddr_i,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [DATA_W-1:0]         pwdata_i,
  input  logic [DATA_W/8-1:0]       pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [DATA_W-1:0]         prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  output logic                      irq_o,
  output logic                      chan_commit_o
);

  // Reset
  logic rst_n;

  dh_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Registers
  dh_cfg_t        cfg;
  dh_events_t     events;
  dh_bank_state_t bank_state;
  logic           vec_in;
  logic           vec_out;
  logic           vec_err;
  logic           tone_drop;

  dh_regs u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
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
    .vec_out_i   (vec_out),
    .vec_err_i   (vec_err),
    .set_commit_i(chan_commit_o),
    .tone_drop_i (tone_drop),
    .bank_state_i(bank_state),
    .irq_o       (irq_o)
  );

  // Channel assembly
  logic                               start_allowed;
  logic                               set_start;
  logic                               set_end;
  logic                               tone_valid;
  logic [TONE_AW-1:0]                 tone_index;
  dh_iq_t [N_ANT-1:0][N_ANT-1:0]      tone_h;
  logic [NVAR_W-1:0]                  tone_nvar;
  logic                               ev_align;
  logic                               ev_order;
  logic                               ev_chan_tone;
  logic                               ev_tlast;

  dh_chan_ingress u_chan_ingress (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .s_chan_tvalid_i(s_chan_tvalid_i),
    .s_chan_tready_o(s_chan_tready_o),
    .s_chan_tdata_i (s_chan_tdata_i),
    .s_chan_tuser_i (s_chan_tuser_i),
    .s_chan_tlast_i (s_chan_tlast_i),
    .start_allowed_i(start_allowed),
    .set_start_o    (set_start),
    .set_end_o      (set_end),
    .tone_valid_o   (tone_valid),
    .tone_index_o   (tone_index),
    .tone_h_o       (tone_h),
    .tone_nvar_o    (tone_nvar),
    .ev_align_o     (ev_align),
    .ev_order_o     (ev_order),
    .ev_tone_o      (ev_chan_tone),
    .ev_tlast_o     (ev_tlast),
    .tone_drop_o    (tone_drop)
  );

  // Sorted MMSE QR
  logic               rec_wr_valid;
  logic [TONE_AW-1:0] rec_wr_tone;
  dh_chan_rec_t       rec_wr;
  logic               preproc_busy;

  dh_chan_preproc u_chan_preproc (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .tone_valid_i(tone_valid),
    .tone_index_i(tone_index),
    .tone_h_i    (tone_h),
    .tone_nvar_i (tone_nvar),
    .rec_valid_o (rec_wr_valid),
    .rec_tone_o  (rec_wr_tone),
    .rec_o       (rec_wr),
    .busy_o      (preproc_busy)
  );

  // Vector acceptance
  logic               credit_ok;
  logic [SLOT_W-1:0]  alloc_slot;
  logic               alloc;
  logic               active_bank;
  logic               active_valid;
  logic               vec_valid;
  logic [SLOT_W-1:0]  vec_slot;
  logic [TONE_AW-1:0] vec_tone;
  logic               vec_bank;
  dh_err_e            vec_err_code;
  dh_iq_t [N_ANT-1:0] vec_y;
  dh_cfg_t            vec_cfg;
  dh_ctx_t            vec_ctx;

  dh_vec_ingress u_vec_ingress (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .s_y_tvalid_i  (s_y_tvalid_i),
    .s_y_tready_o  (s_y_tready_o),
    .s_y_tdata_i   (s_y_tdata_i),
    .s_y_tuser_i   (s_y_tuser_i),
    .s_y_tlast_i   (s_y_tlast_i),
    .cfg_i         (cfg),
    .credit_ok_i   (credit_ok),
    .alloc_slot_i  (alloc_slot),
    .alloc_o       (alloc),
    .active_bank_i (active_bank),
    .active_valid_i(active_valid),
    .vec_valid_o   (vec_valid),
    .vec_slot_o    (vec_slot),
    .vec_tone_o    (vec_tone),
    .vec_bank_o    (vec_bank),
    .vec_err_o     (vec_err_code),
    .vec_y_o       (vec_y),
    .vec_cfg_o     (vec_cfg),
    .ctx_o         (vec_ctx),
    .vec_in_o      (vec_in)
  );

  // Channel store
  logic              rsp_valid;
  logic [SLOT_W-1:0] rsp_slot;
  dh_chan_rec_t      rsp_rec;
  dh_err_e           rsp_err;
  logic              ev_no_set;
  logic              ev_vec_tone;
  logic              ev_unwritten;

  dh_chan_store u_chan_store (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .set_start_i    (set_start),
    .set_end_i      (set_end),
    .start_allowed_o(start_allowed),
    .rec_valid_i    (rec_wr_valid),
    .rec_tone_i     (rec_wr_tone),
    .rec_i          (rec_wr),
    .busy_i         (preproc_busy),
    .req_valid_i    (vec_valid),
    .req_slot_i     (vec_slot),
    .req_tone_i     (vec_tone),
    .req_bank_i     (vec_bank),
    .req_err_i      (vec_err_code),
    .rsp_valid_o    (rsp_valid),
    .rsp_slot_o     (rsp_slot),
    .rsp_rec_o      (rsp_rec),
    .rsp_err_o      (rsp_err),
    .active_bank_o  (active_bank),
    .active_valid_o (active_valid),
    .commit_o       (chan_commit_o),
    .bank_state_o   (bank_state),
    .ev_no_set_o    (ev_no_set),
    .ev_tone_o      (ev_vec_tone),
    .ev_unwritten_o (ev_unwritten),
    .vec_err_o      (vec_err)
  );

  always_comb begin
    events               = '0;
    events.vec_no_set    = ev_no_set;
    events.vec_tone      = ev_vec_tone;
    events.vec_unwritten = ev_unwritten;
    events.chan_align    = ev_align;
    events.chan_order    = ev_order;
    events.chan_tone     = ev_chan_tone;
    events.chan_tlast    = ev_tlast;
    events.set_commit    = chan_commit_o;
  end

  // Rotation and layer parameters
  logic                              param_valid;
  logic [SLOT_W-1:0]                 param_slot;
  dh_layer_param_t [N_ANT-1:0]       layer_param;
  dh_so_param_t                      so_param;

  dh_rotate_preest u_rotate_preest (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .vec_valid_i  (vec_valid),
    .vec_slot_i   (vec_slot),
    .vec_y_i      (vec_y),
    .vec_cfg_i    (vec_cfg),
    .rec_valid_i  (rsp_valid),
    .rec_slot_i   (rsp_slot),
    .rec_i        (rsp_rec),
    .rec_err_i    (rsp_err),
    .param_valid_o(param_valid),
    .param_slot_o (param_slot),
    .layer_param_o(layer_param),
    .so_param_o   (so_param)
  );

  // Root list: one path with no symbols, one cycle after its parameters are written
  logic              root_valid_q;
  logic [SLOT_W-1:0] root_slot_q;
  dh_list_t          root_list;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q <= 1'b0;
    end else begin
      root_valid_q <= param_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    root_slot_q <= param_slot;
  end

  always_comb begin
    root_list           = '0;
    root_list[0].valid  = 1'b1;
  end

  // Tree layers, root first
  logic [N_ANT:0]                 list_valid;
  logic [N_ANT:0][SLOT_W-1:0]     list_slot;
  dh_list_t [N_ANT:0]             list;

  assign list_valid[N_ANT] = root_valid_q;
  assign list_slot[N_ANT]  = root_slot_q;
  assign list[N_ANT]       = root_list;

  for (genvar layer = 0; layer < N_ANT; layer++) begin : g_layer
    dh_tree_layer #(
      .LAYER(layer)
    ) u_tree_layer (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .param_valid_i(param_valid),
      .param_slot_i (param_slot),
      .param_i      (layer_param[layer]),
      .list_valid_i (list_valid[layer+1]),
      .list_slot_i  (list_slot[layer+1]),
      .list_i       (list[layer+1]),
      .list_valid_o (list_valid[layer]),
      .list_slot_o  (list_slot[layer]),
      .list_o       (list[layer])
    );
  end

  // Soft output
  logic                  llr_valid;
  logic [SLOT_W-1:0]     llr_slot;
  logic [LLR_DATA_W-1:0] llr_data;
  logic [LLR_KEEP_W-1:0] llr_keep;
  dh_err_e               llr_err;

  dh_soft_out u_soft_out (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .param_valid_i(param_valid),
    .param_slot_i (param_slot),
    .param_i      (so_param),
    .list_valid_i (list_valid[0]),
    .list_slot_i  (list_slot[0]),
    .list_i       (list[0]),
    .llr_valid_o  (llr_valid),
    .llr_slot_o   (llr_slot),
    .llr_data_o   (llr_data),
    .llr_keep_o   (llr_keep),
    .llr_err_o    (llr_err)
  );

  // Output buffer and stream master
  dh_out_fifo u_out_fifo (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .credit_ok_o   (credit_ok),
    .alloc_slot_o  (alloc_slot),
    .alloc_i       (alloc),
    .ctx_valid_i   (vec_valid),
    .ctx_slot_i    (vec_slot),
    .ctx_i         (vec_ctx),
    .llr_valid_i   (llr_valid),
    .llr_slot_i    (llr_slot),
    .llr_data_i    (llr_data),
    .llr_keep_i    (llr_keep),
    .llr_err_i     (llr_err),
    .m_llr_tvalid_o(m_llr_tvalid_o),
    .m_llr_tready_i(m_llr_tready_i),
    .m_llr_tdata_o (m_llr_tdata_o),
    .m_llr_tkeep_o (m_llr_tkeep_o),
    .m_llr_tuser_o (m_llr_tuser_o),
    .m_llr_tlast_o (m_llr_tlast_o),
    .vec_out_o     (vec_out)
  );

  // Port protocol
  `DH_ASSERT_STABLE(llr_stable, m_llr_tvalid_o, m_llr_tready_i,
                    {m_llr_tdata_o, m_llr_tkeep_o, m_llr_tuser_o, m_llr_tlast_o}, clk_i, rst_n)
  `DH_ASSERT(no_ready_in_reset, !rst_n |-> !(s_y_tready_o || s_chan_tready_o || pready_o), clk_i, 1'b1)
  `DH_ASSERT(one_vector_per_interval, vec_valid |=> !vec_valid [* (VEC_II - 1)], clk_i, rst_n)
  `DH_ASSERT_KNOWN(llr_valid_known, m_llr_tvalid_o, clk_i, rst_n)

endmodule
