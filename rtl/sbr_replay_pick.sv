// ============================================================================
// sbr_replay_pick.sv : replay-pending bits and rotating pick
// ============================================================================

module sbr_replay_pick
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG          = SBR_CFG,
    parameter type      replay_req_t = sbr_pkg::replay_req_t
) (
    input logic clk,
    input logic rst_n,

    // Chunk whose next child is parked, and chunk releases
    input logic                     set_valid,
    input replay_req_t              set_req,
    input logic                     clear_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Slot numbers are SLOT_W wide; a smaller build uses the low bits
    input logic        [SLOT_W-1:0] clear_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // Request to op issue
    output logic        replay_valid,
    input  logic        replay_ready,
    output replay_req_t replay_req
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int LeafW = (CFG.SLOTS < 32) ? CFG.SLOTS : 32;
  localparam int LeafBits = $clog2(LeafW);
  localparam int Leaves = CFG.SLOTS / LeafW;
  localparam int InfoW = GROUP_W + GEN_W;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [GEN_W-1:0]   gen;
  } info_t;

  function automatic logic [LeafBits-1:0] lowest_set(logic [LeafW-1:0] bits);
    lowest_set = '0;
    for (int i = LeafW - 1; i >= 0; i--) begin
      if (bits[i]) begin
        lowest_set = LeafBits'(i);
      end
    end
  endfunction

  // ==========================================================================
  // Pending bits
  // ==========================================================================

  logic  [CFG.SLOTS-1:0] pending;
  logic                  pending_any;
  logic  [ SlotBits-1:0] set_index;
  logic  [ SlotBits-1:0] clear_index;

  logic                  hold_valid;
  logic  [ SlotBits-1:0] hold_slot;
  info_t                 hold_info;
  logic                  hold_live;
  logic                  take;

  assign pending_any = |pending;
  assign set_index   = set_req.slot[SlotBits-1:0];
  assign clear_index = clear_slot[SlotBits-1:0];

  // Later assignments win, so a release clears over a set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (take) begin
        pending[hold_slot] <= 1'b0;
      end
      if (set_valid) begin
        pending[set_index] <= 1'b1;
      end
      if (clear_valid) begin
        pending[clear_index] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Group and generation per slot
  // ==========================================================================

  logic fetch_valid;
  logic [SlotBits-1:0] fetch_slot;
  logic loaded_valid;
  logic [SlotBits-1:0] loaded_slot;
  info_t set_info;
  info_t read_info;

  assign set_info.group = set_req.group;
  assign set_info.gen   = set_req.gen;

  sbr_ram_1r1w #(
      .WIDTH(InfoW),
      .DEPTH(CFG.SLOTS)
  ) u_info_ram (
      .clk    (clk),
      .rd_en  (fetch_valid),
      .rd_addr(fetch_slot),
      .rd_data(read_info),
      .wr_en  (set_valid),
      .wr_addr(set_index),
      .wr_data(set_info)
  );

  // ==========================================================================
  // Pick tree
  // ==========================================================================

  // Stage one finds the lowest set bit of every leaf, above the pointer and
  // overall, stage two picks the leaf, and the slot's group and generation
  // are then read. One pick runs at a time.
  logic                launch;
  logic                busy;
  logic                direct;
  logic [SlotBits-1:0] pointer;
  logic [  Leaves-1:0] upper_any;
  logic [LeafBits-1:0] upper_index     [Leaves];
  logic [  Leaves-1:0] whole_any;
  logic [LeafBits-1:0] whole_index     [Leaves];
  logic                tree_valid;
  logic [  Leaves-1:0] tree_upper_any;
  logic [LeafBits-1:0] tree_upper_index[Leaves];
  logic [  Leaves-1:0] tree_whole_any;
  logic [LeafBits-1:0] tree_whole_index[Leaves];

  assign busy   = hold_valid || tree_valid || fetch_valid || loaded_valid;
  assign launch = !busy && pending_any;

  // An idle picker offers a new bit without the tree
  assign direct = set_valid && !busy && !pending_any;

  always_comb begin
    for (int leaf = 0; leaf < Leaves; leaf++) begin
      logic        [LeafW-1:0] bits;
      logic        [LeafW-1:0] upper_mask;
      int unsigned             pointer_leaf;
      bits         = pending[leaf*LeafW+:LeafW];
      pointer_leaf = 32'(pointer) >> LeafBits;
      if (leaf > pointer_leaf) begin
        upper_mask = '1;
      end else if (leaf == pointer_leaf) begin
        upper_mask = ~((LeafW'(1) << pointer[LeafBits-1:0]) - 1'b1);
      end else begin
        upper_mask = '0;
      end
      upper_any[leaf]   = |(bits & upper_mask);
      upper_index[leaf] = lowest_set(bits & upper_mask);
      whole_any[leaf]   = |bits;
      whole_index[leaf] = lowest_set(bits);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid <= 1'b0;
    end else begin
      tree_valid <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      tree_upper_any   <= upper_any;
      tree_upper_index <= upper_index;
      tree_whole_any   <= whole_any;
      tree_whole_index <= whole_index;
    end
  end

  logic                found;
  logic [SlotBits-1:0] picked;

  always_comb begin
    found  = 1'b0;
    picked = '0;
    for (int leaf = Leaves - 1; leaf >= 0; leaf--) begin
      if (tree_whole_any[leaf]) begin
        found  = 1'b1;
        picked = SlotBits'((leaf << LeafBits) | 32'(tree_whole_index[leaf]));
      end
    end
    for (int leaf = Leaves - 1; leaf >= 0; leaf--) begin
      if (tree_upper_any[leaf]) begin
        picked = SlotBits'((leaf << LeafBits) | 32'(tree_upper_index[leaf]));
      end
    end
  end

  // A bit offered directly moves the pointer as a pick would
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (tree_valid && found) begin
      pointer <= picked + 1'b1;
    end else if (direct) begin
      pointer <= set_index + 1'b1;
    end
  end

  // ==========================================================================
  // Fetch and offer
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      fetch_slot   <= '0;
      loaded_valid <= 1'b0;
      loaded_slot  <= '0;
    end else begin
      fetch_valid  <= tree_valid && found;
      loaded_valid <= fetch_valid;
      if (tree_valid && found) begin
        fetch_slot <= picked;
      end
      if (fetch_valid) begin
        loaded_slot <= fetch_slot;
      end
    end
  end

  // An offer is withdrawn in the cycle after its chunk's release clears the
  // bit, so a replay never follows the release op of its chunk.
  assign hold_live = hold_valid && pending[hold_slot];
  assign take      = hold_live && replay_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_slot  <= '0;
      hold_info  <= '0;
    end else begin
      if (take || (hold_valid && !hold_live)) begin
        hold_valid <= 1'b0;
      end
      if (direct) begin
        hold_valid <= 1'b1;
        hold_slot  <= set_index;
        hold_info  <= set_info;
      end
      if (loaded_valid) begin
        hold_valid <= 1'b1;
        hold_slot  <= loaded_slot;
        hold_info  <= read_info;
      end
    end
  end

  assign replay_valid     = hold_live;
  assign replay_req.group = hold_info.group;
  assign replay_req.slot  = SLOT_W'(hold_slot);
  assign replay_req.gen   = hold_info.gen;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Group and generation each bit was set under
  info_t                set_shadow    [CFG.SLOTS];
  logic                 taken_alone;
  logic  [SlotBits-1:0] taken_slot;
  logic                 cleared_alone;
  logic  [SlotBits-1:0] cleared_slot;

  always_ff @(posedge clk) begin
    if (set_valid) begin
      set_shadow[set_index] <= set_info;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_alone   <= 1'b0;
      taken_slot    <= '0;
      cleared_alone <= 1'b0;
      cleared_slot  <= '0;
    end else begin
      taken_alone   <= take && !(set_valid && (set_index == hold_slot));
      taken_slot    <= hold_slot;
      cleared_alone <= clear_valid;
      cleared_slot  <= clear_index;
    end
  end

  // A chunk has one replay at a time, so a bit is never set twice
  a_set_once :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> !pending[set_index]);

  a_set_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_valid && take |-> (set_index != hold_slot));

  a_set_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_valid && clear_valid |-> (set_index != clear_index));

  a_taken_bit_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) taken_alone |-> !pending[taken_slot]);

  a_release_clears :
  assert property (@(posedge clk) disable iff (!rst_n) cleared_alone |-> !pending[cleared_slot]);

  a_offer_as_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> (hold_info == set_shadow[hold_slot]));

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && !replay_ready |=> !replay_valid || $stable(
      replay_req
  ));

  // Only a release withdraws an offer that op issue has not taken
  a_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_live && !replay_ready |=> hold_valid && $stable(
      hold_slot
  ));

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {launch, tree_valid, fetch_valid, loaded_valid, hold_valid}
  ));

  a_direct_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> !launch && !busy);

  a_pick_found :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid |-> found);

  a_direct_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct && !clear_valid |=> replay_valid && (replay_req.slot == SLOT_W'($past(
      set_index
  ))));

  // Rotation bound, as for the pending results. A slot that a launch sees
  // pending is never nearer the pointer than the slot it picks.
  logic [CFG.SLOTS-1:0] launch_pending;
  logic                 passed_waiting;

  always_ff @(posedge clk) begin
    if (launch) begin
      launch_pending <= pending;
    end
  end

  always_comb begin
    passed_waiting = 1'b0;
    for (int slot = 0; slot < CFG.SLOTS; slot++) begin
      if (launch_pending[slot] &&
          (SlotBits'(SlotBits'(slot) - pointer) < SlotBits'(picked - pointer))) begin
        passed_waiting = 1'b1;
      end
    end
  end

  a_pick_never_passes_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid && found |-> !passed_waiting);

  a_pointer_moves_on_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tree_valid && found) && !direct |=> $stable(
      pointer
  ));
`endif

endmodule
