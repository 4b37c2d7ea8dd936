// ============================================================================
// sbr_result_pick.sv : pending result bits and rotating pick
// ============================================================================

module sbr_result_pick
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG        = SBR_CFG,
    parameter type      pending_t  = sbr_pkg::pending_t,
    parameter type      pkt_meta_t = sbr_pkg::pkt_meta_t
) (
    input logic             clk,
    input logic             rst_n,
    input logic [GEN_W-1:0] slot_gen[CFG.SLOTS],

    // Releases and completed results
    input logic                  release_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Slot numbers are SLOT_W wide; a smaller build uses the low bits
    input logic     [SLOT_W-1:0] release_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  pend_valid,
    input pending_t              pend,

    // Candidate for the next result read
    output logic                   any_pending,
    output logic                   cand_valid,
    input  logic                   cand_take,
    output logic      [SLOT_W-1:0] cand_slot,
    output logic                   cand_meta_known,
    output logic      [ GEN_W-1:0] cand_gen,
    output pkt_meta_t              cand_meta,

    // Identity lookup for a copy read
    input logic              lookup_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SLOT_W-1:0] lookup_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stored meta, the cycle after a lookup or a take with cand_meta_known low
    output logic      [    GEN_W-1:0] stored_gen,
    output pkt_meta_t                 stored_meta,
    output logic      [CFG.SLOTS-1:0] result_held
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int LeafW = (CFG.SLOTS < 32) ? CFG.SLOTS : 32;
  localparam int LeafBits = $clog2(LeafW);
  localparam int Leaves = CFG.SLOTS / LeafW;
  localparam int MetaW = GEN_W + $bits(pkt_meta_t);

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    pkt_meta_t        meta;
  } stored_t;

  function automatic logic [LeafBits-1:0] lowest_set(logic [LeafW-1:0] bits);
    lowest_set = '0;
    for (int i = LeafW - 1; i >= 0; i--) begin
      if (bits[i]) begin
        lowest_set = LeafBits'(i);
      end
    end
  endfunction

  // ==========================================================================
  // Pend check
  // ==========================================================================

  logic [SlotBits-1:0] pend_index;
  logic [SlotBits-1:0] release_index;
  logic                pend_gen_ok;
  logic                pend_released;
  logic                pend_accept;

  assign pend_index    = pend.slot[SlotBits-1:0];
  assign release_index = release_slot[SlotBits-1:0];
  assign pend_gen_ok   = (pend.gen == slot_gen[pend_index]);

  // A release in the same cycle wins over the pend
  assign pend_released = release_valid && (release_index == pend_index);
  assign pend_accept   = pend_valid && pend_gen_ok && !pend_released;

  // ==========================================================================
  // Held candidate
  // ==========================================================================

  logic      [CFG.SLOTS-1:0] pending;
  logic                      pending_any;
  logic                      pick_busy;

  logic                      hold_valid;
  logic      [ SlotBits-1:0] hold_slot;
  logic                      hold_known;
  logic      [    GEN_W-1:0] hold_gen;
  pkt_meta_t                 hold_meta;
  logic                      hold_live;
  logic                      direct;
  logic                      hold_take;

  assign pending_any = |pending;
  assign any_pending = pending_any;

  // The candidate comes from registers only, so no input reaches the read
  // start in its own cycle. A release in the take cycle therefore does not
  // stop the read, and the generation check after the last row discards it.
  assign hold_live = hold_valid && pending[hold_slot];

  // An idle picker loads a pend into the candidate without the tree
  assign direct = pend_accept && !hold_valid && !pick_busy && !pending_any;

  assign cand_valid = hold_live;
  assign cand_slot = SLOT_W'(hold_slot);
  assign cand_meta_known = hold_known;
  assign cand_gen = hold_gen;
  assign cand_meta = hold_meta;

  assign hold_take = cand_take;

  // ==========================================================================
  // Pick tree
  // ==========================================================================

  // Stage one finds the lowest set bit of every leaf, above the pointer and
  // overall, and stage two picks the leaf. One pick runs at a time, and the
  // pointer moves past each picked slot.
  logic                launch;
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

  assign pick_busy = tree_valid;
  assign launch    = !hold_valid && !tree_valid && pending_any;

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

  // A pend loaded directly moves the pointer as a pick would, so every
  // candidate lies in the rotation and no waiting slot is passed twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (tree_valid && found) begin
      pointer <= picked + 1'b1;
    end else if (direct) begin
      pointer <= pend_index + 1'b1;
    end
  end

  // ==========================================================================
  // Candidate register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_slot  <= '0;
      hold_known <= 1'b0;
      hold_gen   <= '0;
      hold_meta  <= '0;
    end else begin
      if (hold_take || (hold_valid && !hold_live)) begin
        hold_valid <= 1'b0;
      end
      if (direct) begin
        hold_valid <= 1'b1;
        hold_slot  <= pend_index;
        hold_known <= 1'b1;
        hold_gen   <= pend.gen;
        hold_meta  <= pend.meta;
      end
      if (tree_valid && found) begin
        hold_valid <= 1'b1;
        hold_slot  <= picked;
        hold_known <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Pending bits
  // ==========================================================================

  // Later assignments win. A release clears over a pend, and a pend sets
  // over the clear of a starting read to avoid losing a result.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (hold_take) begin
        pending[hold_slot] <= 1'b0;
      end
      if (pend_accept) begin
        pending[pend_index] <= 1'b1;
      end
      if (release_valid) begin
        pending[release_index] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Held results
  // ==========================================================================

  // Set when a completed result is stored under the slot's generation and
  // cleared by its release, so a stored identity is never taken for the
  // identity of a later chunk in the same slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_held <= '0;
    end else begin
      if (pend_accept) begin
        result_held[pend_index] <= 1'b1;
      end
      if (release_valid) begin
        result_held[release_index] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Meta RAM
  // ==========================================================================

  stored_t pend_stored;
  stored_t read_stored;

  assign pend_stored.gen  = pend.gen;
  assign pend_stored.meta = pend.meta;

  sbr_ram_1r1w #(
      .WIDTH(MetaW),
      .DEPTH(CFG.SLOTS)
  ) u_meta_ram (
      .clk    (clk),
      .rd_en  ((hold_take && !hold_known) || lookup_valid),
      .rd_addr(lookup_valid ? lookup_slot[SlotBits-1:0] : hold_slot),
      .rd_data(read_stored),
      .wr_en  (pend_accept),
      .wr_addr(pend_index),
      .wr_data(pend_stored)
  );

  assign stored_gen  = read_stored.gen;
  assign stored_meta = read_stored.meta;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Generation each pending bit was set under
  logic [   GEN_W-1:0] set_gen       [CFG.SLOTS];
  logic                stale_pending;
  logic                taken_alone;
  logic [SlotBits-1:0] taken_slot;

  // A taken slot's bit is clear next cycle unless a new pend set it again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_alone <= 1'b0;
      taken_slot  <= '0;
    end else begin
      taken_alone <= hold_take && !(pend_accept && (pend_index == hold_slot));
      taken_slot  <= hold_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_accept) begin
      set_gen[pend_index] <= pend.gen;
    end
  end

  // A bit may outlive its generation only in the cycle its release arrives
  always_comb begin
    stale_pending = 1'b0;
    for (int slot = 0; slot < CFG.SLOTS; slot++) begin
      if (pending[slot] && (slot_gen[slot] != set_gen[slot]) &&
          !(release_valid && (32'(release_index) == slot))) begin
        stale_pending = 1'b1;
      end
    end
  end

  a_set_with_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_accept |-> (pend.gen == slot_gen[pend_index]));

  a_pending_gen :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_pending);

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) cand_take |-> cand_valid);

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> !tree_valid && !hold_valid);

  a_hold_free_for_pick :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid |-> !hold_valid);

  a_direct_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> !launch && !tree_valid);

  // A pend loaded directly is offered from the next cycle on
  a_direct_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct |=> cand_valid && (cand_slot == SLOT_W'($past(
      pend_index
  ))));

  a_taken_bit_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) taken_alone |=> !pending[taken_slot]);

  a_one_meta_read :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> !hold_take);

  // Rotation bound. A slot that a launch sees pending is never nearer the
  // pointer than the slot it picks, so the pointer never passes it, and each
  // pick moves the pointer on by at least one place. A slot that turns
  // pending therefore waits for at most the pick already running and one pick
  // per place between the pointer and itself, SLOTS - 1 picks in all.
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
