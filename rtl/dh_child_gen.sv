// Child generation for one survivor per cycle: estimate, cluster selection and metrics
//
// A survivor enters every cycle. We form its estimate, whose first register is the input register,
// carry its layer parameters alongside, and run the cluster selector and the distance pipeline side by
// side, so the 16 children leave a fixed LATENCY cycles later. The parent metric is taken less in_base_i,
// the metric of the list's first entry, in two halves over two stages while the estimate forms. Parameter fields travel with the
// survivor, so the caller may change param_i as soon as the last survivor of a vector has entered.
// LATENCY is not a setting: the caller passes the value it relies on, and elaboration stops if it
// differs from the pipeline depth.
`include "dh_assert.svh"

module dh_child_gen
  import dh_pkg::*;
#(
    parameter int unsigned LAYER   = 0,
    parameter int unsigned LATENCY = 14
) (
    input  logic                         clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         in_valid_i,
    input  logic            [RANK_W-1:0] in_rank_i,
    input  dh_surv_t                     in_surv_i,
    input  logic            [ MET_W-1:0] in_base_i,
    // The K field is the sorter's
    /* verilator lint_off UNUSEDSIGNAL */
    input  dh_layer_param_t              param_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         out_valid_o,
    output dh_children_t                 out_children_o
);

  localparam int unsigned LevelW = 4;
  localparam int unsigned WidthW = 3;
  localparam int unsigned EstimateLatency = 4;
  localparam int unsigned ClusterLatency = 7;
  localparam int unsigned PedLatency = ClusterLatency + 3;
  localparam int unsigned PipeLatency = EstimateLatency + PedLatency;
  localparam int unsigned RankDepth = PipeLatency;
  // Cycles from the box to the distance pipeline's children
  localparam int unsigned DropDepth = PedLatency - ClusterLatency;
  localparam int unsigned SideLevels = 4;

  if (LATENCY != PipeLatency) begin : gen_latency_mismatch
    $error("dh_child_gen: LATENCY must be %0d", PipeLatency);
  end

  // Side fields in step with the estimate
  logic [EstimateLatency-1:0] side_valid_q;
  dh_mod_e [EstimateLatency-1:0] mod_q;
  logic [EstimateLatency-1:0][THR_W-1:0] tb_q;
  logic [EstimateLatency-1:0][THR_W-1:0] t1_q;
  logic [EstimateLatency-1:0][THR_W-1:0] t2_q;
  logic [EstimateLatency-1:0][GAIN_W-1:0] gain_q;
  logic [EstimateLatency-1:0][WT_W-1:0] weight_q;
  logic [EstimateLatency-2:0][MET_W-1:0] metric_q;
  logic [EstimateLatency-1:0] survivor_valid_q;
  logic [RankDepth-1:0][RANK_W-1:0] rank_pipe_q;

  // Relative parent metric: lower half with its borrow, then the upper half
  localparam int unsigned LowW = MET_W / 2;
  localparam int unsigned HighW = MET_W - LowW;
  logic [LowW:0] metric_low_q;
  logic [HighW-1:0] metric_high_q;
  logic [HighW-1:0] base_high_q;
  logic [MET_W-1:0] relative_metric;

  logic estimate_valid;
  dh_cplx_e_t estimate;
  logic box_valid;
  logic [1:0][LevelW-1:0] box_lo;
  logic [1:0][WidthW-1:0] box_width;
  logic box_drop;
  logic [1:0][WidthW-2:0] box_drop_offset;
  logic [N_CHILD-1:0] drop_slot;
  logic [DropDepth-1:0][N_CHILD-1:0] drop_slot_q;
  logic ped_valid;
  logic [N_CHILD-1:0] child_valid;
  logic [N_CHILD-1:0][MET_W-1:0] child_metric;
  dh_sym_t [N_CHILD-1:0] child_sym;

  // Side fields in step with the estimate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[EstimateLatency-2:0], in_valid_i};
    end
  end

  // Estimate
  dh_survivor_estimate #(
      .LAYER(LAYER)
  ) u_estimate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .ztg_i  (param_i.ztg),
      .rhog_i (param_i.rhog),
      .sym_i  (in_surv_i.sym),
      .valid_o(estimate_valid),
      .e_o    (estimate)
  );

  always_ff @(posedge clk_i) begin
    mod_q            <= {mod_q[EstimateLatency-2:0], param_i.modulation};
    tb_q             <= {tb_q[EstimateLatency-2:0], param_i.tb};
    t1_q             <= {t1_q[EstimateLatency-2:0], param_i.t1};
    t2_q             <= {t2_q[EstimateLatency-2:0], param_i.t2};
    gain_q           <= {gain_q[EstimateLatency-2:0], param_i.gain};
    weight_q         <= {weight_q[EstimateLatency-2:0], param_i.weight};
    metric_low_q     <= {1'b0, in_surv_i.metric[LowW-1:0]} - {1'b0, in_base_i[LowW-1:0]};
    metric_high_q    <= in_surv_i.metric[MET_W-1:LowW];
    base_high_q      <= in_base_i[MET_W-1:LowW];
    metric_q         <= {metric_q[EstimateLatency-3:0], relative_metric};
    survivor_valid_q <= {survivor_valid_q[EstimateLatency-2:0], in_surv_i.valid};
    rank_pipe_q      <= {rank_pipe_q[RankDepth-2:0], in_rank_i};
  end

  assign relative_metric = {
    metric_high_q - base_high_q - HighW'(metric_low_q[LowW]), metric_low_q[LowW-1:0]
  };

  // Cluster selection
  dh_cluster_select #(
      .LEVEL_W(LevelW),
      .WIDTH_W(WidthW)
  ) u_cluster (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (estimate_valid),
      .e_i          (estimate),
      .modulation_i (mod_q[EstimateLatency-1]),
      .tb_i         (tb_q[EstimateLatency-1]),
      .t1_i         (t1_q[EstimateLatency-1]),
      .t2_i         (t2_q[EstimateLatency-1]),
      .gain_i       (gain_q[EstimateLatency-1]),
      .valid_o      (box_valid),
      .box_lo_o     (box_lo),
      .box_width_o  (box_width),
      .drop_o       (box_drop),
      .drop_offset_o(box_drop_offset)
  );

  // Distances and metrics
  dh_ped #(
      .BOX_DELAY(ClusterLatency),
      .LEVEL_W  (LevelW),
      .WIDTH_W  (WidthW)
  ) u_ped (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (estimate_valid),
      .e_i             (estimate),
      .modulation_i    (mod_q[EstimateLatency-1]),
      .weight_i        (weight_q[EstimateLatency-1]),
      .metric_i        (metric_q[EstimateLatency-2]),
      .survivor_valid_i(survivor_valid_q[EstimateLatency-1]),
      .box_valid_i     (box_valid),
      .box_lo_i        (box_lo),
      .box_width_i     (box_width),
      .valid_o         (ped_valid),
      .child_valid_o   (child_valid),
      .metric_o        (child_metric),
      .sym_o           (child_sym)
  );

  // Dropped corner of a shrunk box, in step with the children
  always_comb begin
    for (int slot = 0; slot < N_CHILD; slot++) begin
      drop_slot[slot] = box_drop && slot % SideLevels == int'(box_drop_offset[0]) &&
          slot / SideLevels == int'(box_drop_offset[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    drop_slot_q <= {drop_slot_q[DropDepth-2:0], drop_slot};
  end

  // The distance pipeline knows only the box's rectangle, so the dropped slot is cleared here
  always_comb begin
    out_children_o.rank = rank_pipe_q[RankDepth-1];
    for (int slot = 0; slot < N_CHILD; slot++) begin
      out_children_o.valid[slot]  = child_valid[slot] && !drop_slot_q[DropDepth-1][slot];
      out_children_o.metric[slot] = drop_slot_q[DropDepth-1][slot] ? '0 : child_metric[slot];
      out_children_o.sym[slot]    = drop_slot_q[DropDepth-1][slot] ? '0 : child_sym[slot];
    end
  end

  assign out_valid_o = ped_valid;

  `DH_ASSERT(EstimateInStep_A, estimate_valid == side_valid_q[EstimateLatency-1])
  `DH_ASSERT(ChildCount_A, out_valid_o |-> $countones(out_children_o.valid) <= int'(N_CAND))
  `DH_ASSERT(DropOnlyValidChild_A,
             out_valid_o |-> (drop_slot_q[DropDepth-1] & ~child_valid) == '0 || child_valid == '0)
  `DH_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `DH_ASSERT_KNOWN(InValidKnown_A, in_valid_i)

endmodule
