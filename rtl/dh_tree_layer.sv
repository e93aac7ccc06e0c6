// One layer of the K-best tree search: children of every survivor, partial sort and survivor gather
//
// A vector's survivor list arrives in one cycle. We read the layer parameters written earlier for its
// slot, then issue the survivors two a cycle to two child generators (the root's single survivor on one
// lane), each with the metric of position 0, which the generators subtract so that metrics stay bounded
// however many layers lie above. Their children enter the partial sorter as {metric, index} keys with index = 16 rank + slot, and
// the winning keys are turned back into paths: the parent's symbols come from the stored input list and
// the child's symbol from its survivor's box corner plus the slot offset.
`include "dh_assert.svh"

module dh_tree_layer
  import dh_pkg::*;
#(
    parameter int unsigned LAYER = N_ANT - 1
) (
    input  logic                         clk_i,
    // Only the assertions' disable condition samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         param_valid_i,
    input  logic            [SLOT_W-1:0] param_slot_i,
    // Entries of rhog past the decided layers are zero and not stored, the root reads only the first
    // path of its list, and no layer reads the symbols still to be decided
    /* verilator lint_off UNUSEDSIGNAL */
    input  dh_layer_param_t              param_i,
    input  logic                         list_valid_i,
    input  logic            [SLOT_W-1:0] list_slot_i,
    input  dh_list_t                     list_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         list_valid_o,
    output logic            [SLOT_W-1:0] list_slot_o,
    output dh_list_t                     list_o
);

  localparam bit Root = (LAYER == N_ANT - 1);
  localparam int unsigned Lanes = Root ? 1 : 2;
  localparam int unsigned Survivors = Root ? 1 : K_MAX;
  localparam int unsigned IssueCycles = (Survivors + Lanes - 1) / Lanes;
  localparam int unsigned ChildLatency = 14;
  localparam int unsigned SorterLatency = Root ? 4 : 7;
  // Parameter read, issue, children, key register, sorter and gather register
  localparam int unsigned LATENCY = 2 + (IssueCycles - 1) + ChildLatency + 1 + SorterLatency + 1;

  // Layers above this one, whose symbols are already decided
  localparam int unsigned Decided = N_ANT - 1 - LAYER;
  localparam int unsigned RhogW = $bits(dh_rhog_t);
  localparam int unsigned ParamW = $bits(dh_layer_param_t);
  localparam int unsigned ParamHeadW = ParamW - (N_ANT - 1) * RhogW;
  localparam int unsigned StoreW = SLOT_W + ParamHeadW + Decided * RhogW;
  localparam int unsigned CountW = (IssueCycles > 1) ? $clog2(IssueCycles) : 1;
  // Vectors whose parents or children are still needed, rounded up to a power of two
  localparam int unsigned ParentDepth = 2 ** $clog2((LATENCY + VEC_II - 1) / VEC_II);
  localparam int unsigned ParentW = $clog2(ParentDepth);
  localparam int unsigned CornerDepth = 2 ** $clog2(
      (IssueCycles + SorterLatency + 2 + VEC_II - 1) / VEC_II
  );
  localparam int unsigned CornerW = (CornerDepth > 1) ? $clog2(CornerDepth) : 1;
  localparam int unsigned DescDepth = 2 ** $clog2((IssueCycles + ChildLatency) / VEC_II + 2);
  localparam int unsigned DescW = $clog2(DescDepth);
  localparam int unsigned LastRank = Lanes * (IssueCycles - 1);

  // ---------------------------------------------------------------------------------------------
  // Parameter store, by slot

  // Unused rhog entries are zero by definition, so only the decided layers' entries are kept
  logic [StoreW-1:0] store_wdata;
  logic [StoreW-1:0] store_rdata;

  if (Decided > 0) begin : g_store_rhog
    assign store_wdata = {param_slot_i, param_i[ParamW-1-:ParamHeadW], param_i[Decided*RhogW-1:0]};
  end else begin : g_store_head
    assign store_wdata = {param_slot_i, param_i[ParamW-1-:ParamHeadW]};
  end

  dh_ram_1r1w #(
      .DEPTH(LOCAL_SLOTS),
      .WIDTH(StoreW)
  ) u_param_store (
      .clk_i  (clk_i),
      .we_i   (param_valid_i),
      .waddr_i(param_slot_i[LSLOT_W-1:0]),
      .wdata_i(store_wdata),
      .re_i   (list_valid_i),
      .raddr_i(list_slot_i[LSLOT_W-1:0]),
      .rdata_o(store_rdata)
  );

  logic [SLOT_W-1:0] store_slot;
  dh_layer_param_t read_param;

  if (Decided == N_ANT - 1) begin : g_read_all
    assign read_param = store_rdata[StoreW-SLOT_W-1:0];
  end else if (Decided > 0) begin : g_read_rhog
    assign read_param = {
      store_rdata[StoreW-SLOT_W-1-:ParamHeadW],
      ((N_ANT - 1 - Decided) * RhogW)'(0),
      store_rdata[Decided*RhogW-1:0]
    };
  end else begin : g_read_head
    assign read_param = {store_rdata[StoreW-SLOT_W-1-:ParamHeadW], ((N_ANT - 1) * RhogW)'(0)};
  end

  assign store_slot = store_rdata[StoreW-1-:SLOT_W];

  // ---------------------------------------------------------------------------------------------
  // Survivor issue

  logic                                        read_q;
  logic                                        fetch_q;
  logic            [   CountW-1:0]             fetch_count_q;
  logic            [   SLOT_W-1:0]             vector_slot_q;
  dh_surv_t        [Survivors-1:0]             issue_list_q;
  dh_layer_param_t                             param_q;
  logic            [    Lanes-1:0]             lane_valid_q;
  logic            [    Lanes-1:0][RANK_W-1:0] lane_rank_q;
  dh_surv_t        [    Lanes-1:0]             lane_surv_q;
  logic            [    MET_W-1:0]             lane_base_q;
  logic                                        fetch_done;

  assign fetch_done = fetch_q && (fetch_count_q == CountW'(IssueCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      fetch_q       <= 1'b0;
      fetch_count_q <= '0;
      lane_valid_q  <= '0;
    end else begin
      read_q <= list_valid_i;
      if (list_valid_i) begin
        fetch_q       <= 1'b1;
        fetch_count_q <= '0;
      end else if (fetch_done) begin
        fetch_q <= 1'b0;
      end else if (fetch_q) begin
        fetch_count_q <= fetch_count_q + 1'b1;
      end
      for (int l = 0; l < Lanes; l++) begin
        lane_valid_q[l] <= fetch_q && (Lanes * int'(fetch_count_q) + l < Survivors);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_valid_i) begin
      vector_slot_q <= list_slot_i;
      issue_list_q  <= list_i[Survivors-1:0];
    end
    if (read_q) begin
      param_q <= read_param;
    end
    if (fetch_q) begin
      lane_base_q <= issue_list_q[0].metric;
      for (int l = 0; l < Lanes; l++) begin
        lane_rank_q[l] <= RANK_W'(Lanes * int'(fetch_count_q) + l);
        lane_surv_q[l] <= '0;
        for (int r = 0; r < Survivors; r++) begin
          if (Lanes * int'(fetch_count_q) + l == r) begin
            lane_surv_q[l] <= issue_list_q[r];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Child generators

  logic         [Lanes-1:0] child_valid;
  dh_children_t [Lanes-1:0] children;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    dh_child_gen #(
        .LAYER  (LAYER),
        .LATENCY(ChildLatency)
    ) u_child_gen (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .in_valid_i    (lane_valid_q[l]),
        .in_rank_i     (lane_rank_q[l]),
        .in_surv_i     (lane_surv_q[l]),
        .in_base_i     (lane_base_q),
        .param_i       (param_q),
        .out_valid_o   (child_valid[l]),
        .out_children_o(children[l])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Vector descriptors, from issue until the last children leave the generators

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [KREG_W-1:0]    k;
    logic [Survivors-1:0] survivors;
  } desc_t;

  desc_t [DescDepth-1:0] desc_q;
  logic  [      DescW:0] desc_wr_q;
  logic  [      DescW:0] desc_rd_q;
  logic                  desc_push;
  logic                  desc_pop;
  logic                  desc_empty;
  logic                  desc_full;
  desc_t                 head;
  logic                  children_first;
  logic                  children_last;

  assign desc_push = read_q;
  assign desc_empty = (desc_wr_q == desc_rd_q);
  assign desc_full = (desc_wr_q == {~desc_rd_q[DescW], desc_rd_q[DescW-1:0]});
  assign head = desc_q[desc_rd_q[DescW-1:0]];
  assign children_first = child_valid[0] && (children[0].rank == '0);
  assign children_last = child_valid[0] && (children[0].rank == RANK_W'(LastRank));
  assign desc_pop = children_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q <= '0;
      desc_rd_q <= '0;
    end else begin
      if (desc_push) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (desc_pop) begin
        desc_rd_q <= desc_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_push) begin
      desc_q[desc_wr_q[DescW-1:0]].slot <= vector_slot_q;
      desc_q[desc_wr_q[DescW-1:0]].k    <= read_param.k;
      for (int r = 0; r < Survivors; r++) begin
        desc_q[desc_wr_q[DescW-1:0]].survivors[r] <= issue_list_q[r].valid;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sorter keys

  logic                              key_valid_q;
  logic                              key_first_q;
  logic                              key_last_q;
  logic    [SLOT_W-1:0]              key_slot_q;
  logic    [KREG_W-1:0]              key_k_q;
  dh_key_t [ Lanes-1:0][N_CHILD-1:0] keys_d;
  dh_key_t [ Lanes-1:0][N_CHILD-1:0] keys_q;
  logic    [ Lanes-1:0]              lane_survivor;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_survivor[l] = 1'b0;
      for (int r = 0; r < Survivors; r++) begin
        if (int'(children[l].rank) == r) begin
          lane_survivor[l] = child_valid[l] && head.survivors[r];
        end
      end
      for (int s = 0; s < N_CHILD; s++) begin
        keys_d[l][s].valid  = lane_survivor[l] && children[l].valid[s];
        keys_d[l][s].metric = children[l].metric[s];
        keys_d[l][s].index  = {children[l].rank, SLOT16_W'(s)};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= child_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (child_valid[0]) begin
      key_first_q <= children_first;
      key_last_q  <= children_last;
      key_slot_q  <= head.slot;
      key_k_q     <= head.k;
      keys_q      <= keys_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Partial sorter

  // The sorter gives a copy of the slot to each survivor rank, whose stored corner and parents it selects.
  // Past rank 0 a copy feeds only the read selects, which take its low bits.
  logic                                sorted_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [Survivors-1:0][SLOT_W-1:0] sorted_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  dh_key_t [    K_MAX-1:0]             sorted_keys;

  dh_kbest_sorter #(
      .ROOT       (Root),
      .SLOT_COPIES(Survivors)
  ) u_sorter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (key_valid_q),
      .in_first_i (key_first_q),
      .in_last_i  (key_last_q),
      .in_slot_i  (key_slot_q),
      .in_k_i     (key_k_q),
      .in_keys_i  (keys_q),
      .out_valid_o(sorted_valid),
      .out_slot_o (sorted_slot),
      .out_keys_o (sorted_keys)
  );

  // ---------------------------------------------------------------------------------------------
  // Survivor gather

  // Box corner of every survivor's children, by vector and rank
  dh_sym_t [CornerDepth-1:0][Survivors-1:0] corner_q;
  logic    [CornerDepth-1:0][   SLOT_W-1:0] corner_slot_q;
  logic    [    CornerW-1:0]                corner_wr;
  logic    [  Survivors-1:0][  CornerW-1:0] corner_rd;
  dh_sym_t [  Survivors-1:0]                corner_read;

  if (CornerDepth > 1) begin : g_corner_index
    assign corner_wr = head.slot[CornerW-1:0];
    for (genvar r = 0; r < Survivors; r++) begin : g_corner_rd
      assign corner_rd[r] = sorted_slot[r][CornerW-1:0];
    end
  end else begin : g_corner_single
    assign corner_wr = '0;
    assign corner_rd = '0;
  end

  always_comb begin
    for (int r = 0; r < Survivors; r++) begin
      corner_read[r] = corner_q[corner_rd[r]][r];
    end
  end

  // A shrunk box may drop slot 0, whose symbol is then zero; slot 1 is valid in that case
  function automatic dh_sym_t box_corner(input logic first_valid, input dh_sym_t first,
                                         input dh_sym_t second);
    dh_sym_t corner;
    corner = first;
    if (!first_valid) begin
      corner.re = second.re - SYM_W'(2);
      corner.im = second.im;
    end
    return corner;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int r = 0; r < Survivors; r++) begin
        if (child_valid[l] && int'(children[l].rank) == r) begin
          corner_q[corner_wr][r] <=
              box_corner(children[l].valid[0], children[l].sym[0], children[l].sym[1]);
        end
      end
    end
    if (children_first) begin
      corner_slot_q[corner_wr] <= head.slot;
    end
  end

  dh_list_t list_d;

  if (Decided > 0) begin : g_parents
    // Decided symbols of every input path, by vector and rank
    dh_sym_t [ParentDepth-1:0][Survivors-1:0][Decided-1:0] parent_q;
    logic    [ParentDepth-1:0][   SLOT_W-1:0]              parent_slot_q;
    logic    [    ParentW-1:0]                             parent_wr;
    logic    [  Survivors-1:0][  ParentW-1:0]              parent_rd;

    assign parent_wr = list_slot_i[ParentW-1:0];
    for (genvar r = 0; r < Survivors; r++) begin : g_parent_rd
      assign parent_rd[r] = sorted_slot[r][ParentW-1:0];
    end

    always_ff @(posedge clk_i) begin
      if (list_valid_i) begin
        parent_slot_q[parent_wr] <= list_slot_i;
        for (int r = 0; r < Survivors; r++) begin
          parent_q[parent_wr][r] <= list_i[r].sym[N_ANT-1:LAYER+1];
        end
      end
    end

    always_comb begin
      list_d = gather(sorted_keys, corner_read);
      for (int m = 0; m < K_MAX; m++) begin
        for (int r = 0; r < Survivors; r++) begin
          if (sorted_keys[m].valid && int'(sorted_keys[m].index[INDEX_W-1-:RANK_W]) == r) begin
            list_d[m].sym[N_ANT-1:LAYER+1] = parent_q[parent_rd[r]][r];
          end
        end
      end
    end

    `DH_ASSERT(ParentsStillStored, sorted_valid |-> parent_slot_q[parent_rd[0]] == sorted_slot[0])
  end else begin : g_root_paths
    assign list_d = gather(sorted_keys, corner_read);
  end

  // Path of each key: metric and this layer's symbol, other symbols zero
  function automatic dh_list_t gather(input dh_key_t [K_MAX-1:0] keys,
                                      input dh_sym_t [Survivors-1:0] corners);
    dh_list_t paths;
    dh_sym_t corner;
    logic [RANK_W-1:0] rank;
    logic [SLOT16_W-1:0] slot;
    paths = '0;
    for (int m = 0; m < K_MAX; m++) begin
      rank   = keys[m].index[INDEX_W-1-:RANK_W];
      slot   = keys[m].index[SLOT16_W-1:0];
      corner = '0;
      for (int r = 0; r < Survivors; r++) begin
        if (int'(rank) == r) begin
          corner = corners[r];
        end
      end
      if (keys[m].valid) begin
        paths[m].valid = 1'b1;
        paths[m].metric = keys[m].metric;
        paths[m].sym[LAYER].re = corner.re + SYM_W'({slot[1:0], 1'b0});
        paths[m].sym[LAYER].im = corner.im + SYM_W'({slot[3:2], 1'b0});
      end
    end
    return paths;
  endfunction

  // Output register
  logic                  list_valid_q;
  logic     [SLOT_W-1:0] list_slot_q;
  dh_list_t              list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= 1'b0;
    end else begin
      list_valid_q <= sorted_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sorted_valid) begin
      list_slot_q <= sorted_slot[0];
      list_q      <= list_d;
    end
  end

  assign list_valid_o = list_valid_q;
  assign list_slot_o  = list_slot_q;
  assign list_o       = list_q;

  // ---------------------------------------------------------------------------------------------
  // Checks

  // Child symbols follow from the box corner, as the slot numbering defines
  function automatic logic corner_consistent(input logic [N_CHILD-1:0] valid,
                                             input dh_sym_t [N_CHILD-1:0] sym);
    logic ok;
    dh_sym_t corner;
    ok = 1'b1;
    corner = box_corner(valid[0], sym[0], sym[1]);
    for (int s = 0; s < N_CHILD; s++) begin
      if (valid[s]) begin
        if (sym[s].re != corner.re + SYM_W'(2 * (s % 4))) ok = 1'b0;
        if (sym[s].im != corner.im + SYM_W'(2 * (s / 4))) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic list_ok(input dh_list_t list);
    logic ok;
    ok = 1'b1;
    for (int m = 0; m + 1 < K_MAX; m++) begin
      if (list[m+1].valid && !(list[m].valid && list[m].metric <= list[m+1].metric)) ok = 1'b0;
    end
    return ok;
  endfunction

  `DH_ASSERT(InputListInOrder, list_valid_i |-> list_i[0].valid && list_ok(list_i))
  `DH_ASSERT_KNOWN(ListValidKnown, list_valid_i)
  `DH_ASSERT_KNOWN(ParamValidKnown, param_valid_i)
  `DH_ASSERT(IssueDoneBeforeNextList, list_valid_i |-> !fetch_q || fetch_done)
  `DH_ASSERT(ParamWrittenForSlot, read_q |-> store_slot == vector_slot_q)
  `DH_ASSERT(DescriptorNoOverflow, desc_push |-> !desc_full || desc_pop)
  `DH_ASSERT(DescriptorNoUnderflow, child_valid[0] |-> !desc_empty)
  `DH_ASSERT(
      LaneOneFollowsLaneZero,
      child_valid[Lanes-1] |-> child_valid[0] && children[Lanes-1].rank == children[0].rank + RANK_W'(Lanes - 1))
  `DH_ASSERT(ChildrenFromBoxCorner, child_valid[0] && lane_survivor[0] |-> corner_consistent(
                                    children[0].valid, children[0].sym))
  `DH_ASSERT(ChildrenFromBoxCornerLast, lane_survivor[Lanes-1] |-> corner_consistent(
                                        children[Lanes-1].valid, children[Lanes-1].sym))
  `DH_ASSERT(ChildrenStillStored, sorted_valid |-> corner_slot_q[corner_rd[0]] == sorted_slot[0])
  `DH_ASSERT(OutputListInOrder, list_valid_o |-> list_ok(list_o))
  `DH_COVER(ShortOutputList, list_valid_o && !list_o[K_MAX-1].valid)

endmodule
