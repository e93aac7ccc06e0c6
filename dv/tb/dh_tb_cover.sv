// Cover points of the verification plan, bound into the design
//
// Each module below watches one unit and samples covergroups whose bins are the plan's cases. The bind
// statements at the end of the file are the only place that names signals inside the design, so a
// renamed internal signal needs one change here.

// A signal that a bind names and the design no longer has must not become an implicit net
`default_nettype none

// Top level: modulations, K, errors, banks, credits and reset
module dh_tb_cover_top
  import dh_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  s_y_tvalid_i,
  input logic                  s_y_tready_o,
  input logic                  m_llr_tvalid_o,
  input logic                  m_llr_tready_i,
  input logic [LLR_KEEP_W-1:0] m_llr_tkeep_o,
  input logic [30:0]           m_llr_tuser_o,
  input logic                  chan_commit_o,
  input logic                  credit_ok,
  input logic                  vec_valid,
  input dh_cfg_t               vec_cfg,
  input logic                  chan_align,
  input logic                  chan_order,
  input logic                  chan_tone,
  input logic                  chan_tlast,
  input logic                  set_loading
);

  logic y_accept;
  logic llr_accept;
  logic armed;
  int unsigned in_flight;

  assign y_accept   = s_y_tvalid_i && s_y_tready_o;
  assign llr_accept = m_llr_tvalid_o && m_llr_tready_i;

  // Nothing counts before the first reset, which clears a random start state
  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed <= 1'b1;
  end

  // Vectors accepted and not yet sent; reset loses them all
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + (y_accept ? 1 : 0) - (llr_accept ? 1 : 0);
    end
  end

  // Modulation of every stream, read from the lanes kept on each output beat
  covergroup modulation_cg with function sample (int unsigned stream, int unsigned lanes);
    option.per_instance = 0;
    stream_cp: coverpoint stream {bins stream[] = {[0 : N_ANT - 1]};}
    modulation_cp: coverpoint lanes {
      bins qpsk = {2}; bins qam16 = {4}; bins qam64 = {6}; bins qam256 = {8};
    }
    stream_x_modulation: cross stream_cp, modulation_cp;
  endgroup

  covergroup beat_cg with function sample (logic mixed, logic [1:0] code);
    option.per_instance = 0;
    mixed_cp: coverpoint mixed {bins mixed = {1'b1};}
    vector_error_cp: coverpoint code {
      bins no_set = {DH_ERR_NO_SET}; bins tone = {DH_ERR_TONE}; bins unwritten = {DH_ERR_UNWRITTEN};
    }
  endgroup

  // K of every accepted vector
  covergroup k_cg with function sample (int unsigned k);
    option.per_instance = 0;
    k_cp: coverpoint k {bins k4 = {4}; bins k12 = {12}; bins k_max = {K_MAX};}
  endgroup

  // Channel beat errors, a bank swap with vectors in flight, input held by credits
  covergroup event_cg with function sample (int unsigned kind);
    option.per_instance = 0;
    event_cp: coverpoint kind {
      bins chan_align = {0}; bins chan_order = {1}; bins chan_tone = {2}; bins chan_tlast = {3};
      bins swap_in_flight = {4}; bins held_by_credits = {5};
    }
  endgroup

  // What was under way when reset came
  covergroup reset_cg with function sample (int unsigned kind);
    option.per_instance = 0;
    reset_cp: coverpoint kind {bins vectors_in_flight = {0}; bins set_loading = {1}; bins output_stalled = {2};}
  endgroup

  modulation_cg modulation_cover = new();
  beat_cg beat_cover = new();
  k_cg k_cover = new();
  event_cg event_cover = new();
  reset_cg reset_cover = new();

  always @(posedge clk_i) begin
    if (armed && rst_ni) begin
      if (llr_accept) begin
        int unsigned first_lanes;
        logic mixed;
        mixed = 1'b0;
        first_lanes = $countones(m_llr_tkeep_o[LLR_LANES-1:0]);
        for (int s = 0; s < N_ANT; s++) begin
          int unsigned lanes;
          lanes = $countones(m_llr_tkeep_o[s*LLR_LANES+:LLR_LANES]);
          modulation_cover.sample(s, lanes);
          mixed |= lanes != first_lanes;
        end
        beat_cover.sample(mixed, m_llr_tuser_o[30:29]);
      end
      if (vec_valid) k_cover.sample(int'(vec_cfg.k));
      if (chan_align) event_cover.sample(0);
      if (chan_order) event_cover.sample(1);
      if (chan_tone) event_cover.sample(2);
      if (chan_tlast) event_cover.sample(3);
      if (chan_commit_o && in_flight > 0) event_cover.sample(4);
      if (s_y_tvalid_i && !s_y_tready_o && !credit_ok) event_cover.sample(5);
    end
  end

  always @(negedge rst_ni) begin
    if (armed) begin
      if (in_flight > 0) reset_cover.sample(0);
      if (set_loading) reset_cover.sample(1);
      if (m_llr_tvalid_o && !m_llr_tready_i) reset_cover.sample(2);
    end
  end

endmodule

// Cluster selector: box shapes, sizing directions, removed clusters and the fallback
module dh_tb_cover_cluster
  import dh_pkg::*;
#(
  parameter int unsigned LEVEL_W = 4,
  parameter int unsigned WIDTH_W = 3
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         valid,
  input logic [1:0][1:0]              removed,
  input logic [1:0]                   prefer_upper,
  input logic [1:0][1:0][LEVEL_W-1:0] start_early,
  input dh_mod_e                      modulation_early,
  input logic                         grow_early,
  input logic                         shrink_early,
  input logic [1:0][LEVEL_W-1:0]      box_lo,
  input logic [1:0][WIDTH_W-1:0]      box_width,
  input logic                         box_drop,
  input logic [1:0][WIDTH_W-2:0]      box_drop_offset
);

  typedef enum int unsigned {
    SIZE_KEPT,
    GROW_UP,
    GROW_DOWN,
    GROW_UP_AT_LOW_EDGE,
    GROW_DOWN_AT_HIGH_EDGE,
    GROW_BLOCKED,
    DROP_AT_LOW,
    DROP_AT_HIGH
  } sizing_e;

  // The selector never stalls, so its window starts (two stages before the removal) and its sizing
  // inputs (one stage before) are delayed here to line up with the removal stage
  logic [1:0][1:0][LEVEL_W-1:0] start_delay;
  logic [1:0][1:0][LEVEL_W-1:0] start;
  dh_mod_e modulation;
  logic grow;
  logic shrink;

  always @(posedge clk_i) begin
    start_delay <= start_early;
    start       <= start_delay;
    modulation  <= modulation_early;
    grow        <= grow_early;
    shrink      <= shrink_early;
  end

  covergroup box_cg with function sample (int unsigned axis, int unsigned width, sizing_e sizing);
    option.per_instance = 0;
    axis_cp: coverpoint axis {bins i = {0}; bins q = {1};}
    width_cp: coverpoint width {bins levels2 = {2}; bins levels3 = {3}; bins levels4 = {4};}
    sizing_cp: coverpoint sizing {
      bins grow_up = {GROW_UP};
      bins grow_down = {GROW_DOWN};
      bins grow_up_at_low_edge = {GROW_UP_AT_LOW_EDGE};
      bins grow_down_at_high_edge = {GROW_DOWN_AT_HIGH_EDGE};
      bins grow_blocked = {GROW_BLOCKED};
      bins drop_at_low = {DROP_AT_LOW};
      bins drop_at_high = {DROP_AT_HIGH};
    }
    axis_x_width: cross axis_cp, width_cp;
    axis_x_sizing: cross axis_cp, sizing_cp;
  endgroup

  covergroup removal_cg with function sample (int unsigned cluster);
    option.per_instance = 0;
    removed_cp: coverpoint cluster {
      bins lower_lower = {0}; bins lower_upper = {1}; bins upper_lower = {2}; bins upper_upper = {3};
      bins all_removed = {4};
    }
  endgroup

  box_cg box_cover = new();
  removal_cg removal_cover = new();

  // The box of the kept clusters before sizing, by the rule of the algorithm specification. Nothing is
  // sampled in reset, as the stages hold random start values until the reset reaches them.
  always @(posedge clk_i) begin
    if (rst_ni && valid) begin
      for (int x = 0; x < 2; x++) begin
        for (int y = 0; y < 2; y++) begin
          if (removed[x][y]) removal_cover.sample(2 * x + y);
        end
      end
      if (&removed) removal_cover.sample(4);
      for (int axis = 0; axis < 2; axis++) begin
        logic [1:0] kept;
        int lo;
        int hi;
        int new_lo;
        int new_hi;
        int top;
        sizing_e sizing;
        if (&removed) begin
          kept = prefer_upper[axis] ? 2'b10 : 2'b01;
        end else if (axis == 0) begin
          kept = {!removed[1][0] || !removed[1][1], !removed[0][0] || !removed[0][1]};
        end else begin
          kept = {!removed[0][1] || !removed[1][1], !removed[0][0] || !removed[1][0]};
        end
        lo = kept[0] ? int'(start[axis][0]) : int'(start[axis][1]);
        hi = (kept[1] ? int'(start[axis][1]) : int'(start[axis][0])) + 1;
        new_lo = int'(box_lo[axis]);
        new_hi = new_lo + int'(box_width[axis]) - 1;
        top = int'(axis_levels(modulation)) - 1;
        // A box that is neither grown nor shrunk is the kept box itself. Anything else means the delays
        // above no longer match the selector's stages, and the bins would count the wrong vectors.
        if (!grow && !shrink && (new_lo != lo || new_hi != hi)) begin
          $error("cover of the cluster box out of step: axis %0d box %0d..%0d, kept box %0d..%0d", axis,
                 new_lo, new_hi, lo, hi);
        end
        sizing = SIZE_KEPT;
        if (grow && new_hi > hi) sizing = (lo == 0) ? GROW_UP_AT_LOW_EDGE : GROW_UP;
        if (grow && new_lo < lo) sizing = (hi == top) ? GROW_DOWN_AT_HIGH_EDGE : GROW_DOWN;
        if (grow && new_lo == lo && new_hi == hi && hi - lo == top) sizing = GROW_BLOCKED;
        // A shrunk box keeps its bounds and drops one corner, on each axis at its low or its high side
        if (shrink && box_drop) sizing = (box_drop_offset[axis] == '0) ? DROP_AT_LOW : DROP_AT_HIGH;
        box_cover.sample(axis, int'(box_width[axis]), sizing);
      end
    end
  end

endmodule

// Child generator: a saturated path metric
module dh_tb_cover_children
  import dh_pkg::*;
(
  input logic         clk_i,
  input logic         out_valid_o,
  input dh_children_t out_children_o
);

  covergroup metric_cg with function sample (logic saturated);
    option.per_instance = 0;
    saturated_cp: coverpoint saturated {bins saturated = {1'b1};}
  endgroup

  metric_cg metric_cover = new();

  always @(posedge clk_i) begin
    if (out_valid_o) begin
      logic saturated;
      saturated = 1'b0;
      for (int c = 0; c < N_CHILD; c++) begin
        saturated |= out_children_o.valid[c] && out_children_o.metric[c] == MET_MAX;
      end
      metric_cover.sample(saturated);
    end
  end

endmodule

// Soft output: an LLR clipped because no path has the other bit value
module dh_tb_cover_soft_out
  import dh_pkg::*;
(
  input logic                          clk_i,
  input logic                          valid,
  input dh_err_e                       err,
  input logic                          any_path,
  input logic [N_ANT-1:0][1:0]         modulation,
  input logic [N_ANT-1:0][ANT_W-1:0]   perm,
  input logic [N_ANT*LLR_LANES-1:0]    has_counter
);

  covergroup clip_cg with function sample (logic clipped);
    option.per_instance = 0;
    clipped_cp: coverpoint clipped {bins clipped = {1'b1};}
  endgroup

  clip_cg clip_cover = new();

  // Lanes run in layer order here, and a layer's stream gives its used lanes
  always @(posedge clk_i) begin
    if (valid && err == DH_ERR_NONE && any_path) begin
      logic clipped;
      clipped = 1'b0;
      for (int i = 0; i < N_ANT; i++) begin
        for (int j = 0; j < LLR_LANES; j++) begin
          if (j < 2 * (int'(modulation[perm[i]]) + 1)) clipped |= !has_counter[i*LLR_LANES+j];
        end
      end
      clip_cover.sample(clipped);
    end
  end

endmodule

// Tree layer: K of every vector
module dh_tb_cover_layer
  import dh_pkg::*;
(
  input logic              clk_i,
  input logic              param_valid_i,
  input logic [KREG_W-1:0] k
);

  // K_MAX is 12 in the default build, so the K = 12 and K_MAX bins count the same vectors there
  covergroup layer_k_cg with function sample (int unsigned k_value);
    option.per_instance = 0;
    layer_k_cp: coverpoint k_value {bins k4 = {4}; bins k12 = {12}; bins k_max = {K_MAX};}
  endgroup

  layer_k_cg layer_k_cover = new();

  always @(posedge clk_i) begin
    if (param_valid_i) layer_k_cover.sample(int'(k));
  end

endmodule

// Design signals sampled by the cover points
bind dh_mimo_top dh_tb_cover_top u_plan_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .s_y_tvalid_i  (s_y_tvalid_i),
  .s_y_tready_o  (s_y_tready_o),
  .m_llr_tvalid_o(m_llr_tvalid_o),
  .m_llr_tready_i(m_llr_tready_i),
  .m_llr_tkeep_o (m_llr_tkeep_o),
  .m_llr_tuser_o (m_llr_tuser_o),
  .chan_commit_o (chan_commit_o),
  .credit_ok     (credit_ok),
  .vec_valid     (vec_valid),
  .vec_cfg       (vec_cfg),
  .chan_align    (ev_align),
  .chan_order    (ev_order),
  .chan_tone     (ev_chan_tone),
  .chan_tlast    (ev_tlast),
  .set_loading   (bank_state.loading || bank_state.commit_pending)
);

bind dh_cluster_select dh_tb_cover_cluster #(
  .LEVEL_W(LEVEL_W),
  .WIDTH_W(WIDTH_W)
) u_plan_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .valid           (valid_q[Latency-2]),
  .removed         (removed_q),
  .prefer_upper    (prefer_upper_q6),
  .start_early     (start_q4),
  .modulation_early(mod_q5),
  .grow_early      (grow_q5),
  .shrink_early    (shrink_q5),
  .box_lo          (box_d.lo),
  .box_width       (box_d.width),
  .box_drop        (box_d.drop),
  .box_drop_offset (box_d.drop_offset)
);

bind dh_child_gen dh_tb_cover_children u_plan_cover (
  .clk_i         (clk_i),
  .out_valid_o   (out_valid_o),
  .out_children_o(out_children_o)
);

bind dh_soft_out dh_tb_cover_soft_out u_plan_cover (
  .clk_i      (clk_i),
  .valid      (valid_q[Latency-2]),
  .err        (ctl_q[Latency-1].err),
  .any_path   (any_path_q[Latency-1]),
  .modulation (ctl_q[Latency-1].modulation),
  .perm       (ctl_q[Latency-1].perm),
  .has_counter(has_counter_q[Latency-1])
);

bind dh_tree_layer dh_tb_cover_layer u_plan_cover (
  .clk_i        (clk_i),
  .param_valid_i(param_valid_i),
  .k            (param_i.k)
);

`default_nettype wire
