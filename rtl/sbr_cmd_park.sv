// ============================================================================
// sbr_cmd_park.sv : ordered parking buffer for busy-group commands
// ============================================================================

module sbr_cmd_park
  import sbr_pkg::*;
#(
    parameter int  DEPTH   = CMD_PARK_DEPTH,
    parameter int  OWNERS  = CMD_CONTEXTS,
    parameter type entry_t = logic
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ins_valid,
    input  logic   [        GROUP_W-1:0] ins_group,
    input  logic   [         OWNERS-1:0] ins_owner,
    input  entry_t                       ins_entry,
    output logic                         full,
    output logic   [$clog2(DEPTH+1)-1:0] count,
    input  logic                         doom_valid,
    input  logic   [        GROUP_W-1:0] doom_group,
    output logic   [$clog2(DEPTH+1)-1:0] doom_count,
    input  logic   [         OWNERS-1:0] look_owner,
    input  logic   [        GROUP_W-1:0] look_group,
    output logic                         look_hit,
    output logic   [         OWNERS-1:0] owner_hit,
    output logic                         look_doomed,
    output entry_t                       look_entry,
    input  logic   [        GROUP_W-1:0] probe_group,
    input  logic                         probe_load,
    output logic                         probe_hit,
    input  logic                         take
);

  localparam int CountW = $clog2(DEPTH + 1);

  // Entries stay packed from index 0 in arrival order, so the lowest match is
  // the oldest command of a group.
  logic   [  DEPTH-1:0] valid_q;
  logic   [  DEPTH-1:0] doomed_q;
  logic   [GROUP_W-1:0] group_q     [ DEPTH];
  logic   [ OWNERS-1:0] owner_q     [ DEPTH];
  entry_t               entry_q     [ DEPTH];

  logic   [  DEPTH-1:0] valid_d;
  logic   [  DEPTH-1:0] doomed_d;
  logic   [GROUP_W-1:0] group_d     [ DEPTH];
  logic   [ OWNERS-1:0] owner_d     [ DEPTH];
  entry_t               entry_d     [ DEPTH];

  logic   [  DEPTH-1:0] owned       [OWNERS];
  logic   [  DEPTH-1:0] owned_first [OWNERS];
  logic   [  DEPTH-1:0] look_match;
  logic   [  DEPTH-1:0] look_first;
  logic   [  DEPTH-1:0] doom_match;
  logic   [  DEPTH-1:0] probe_match;
  logic   [  DEPTH-1:0] held_match;
  logic   [  DEPTH-1:0] staying;
  logic   [GROUP_W-1:0] held_group;
  logic                 probe_hit_d;
  logic   [  DEPTH-1:0] shift;
  logic   [  DEPTH-1:0] ins_slot;

  // ==========================================================================
  // Lookup
  // ==========================================================================

  // An entry is looked up by its owner, the context that runs its group and
  // keeps running while the group has entries parked. Every owner's oldest
  // entry is found before the caller's arbiter picks the owner, which keeps a
  // group compare off that path. look_group is only checked against the owner.
  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      for (int k = 0; k < DEPTH; k++) begin
        owned[o][k] = valid_q[k] && owner_q[k][o];
      end
      owned_first[o] = owned[o] & (~owned[o] + 1'b1);
    end
  end

  always_comb begin
    look_match = '0;
    look_first = '0;
    for (int o = 0; o < OWNERS; o++) begin
      look_match = look_match | (owned[o] & {DEPTH{look_owner[o]}});
      look_first = look_first | (owned_first[o] & {DEPTH{look_owner[o]}});
    end
  end

  // Each owner's own hit comes from registers only, so an owner that is
  // granted can act on it without waiting for the lookup above.
  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      owner_hit[o] = (owned[o] != '0);
    end
  end

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      doom_match[k] = valid_q[k] && (group_q[k] == doom_group);
    end
  end

  assign doom_count = CountW'($countones(doom_match));
  assign look_hit   = (look_match != '0);

  // look_first has at most one bit set, so the pick is an AND-OR
  always_comb begin
    look_doomed = 1'b0;
    look_entry  = '0;
    for (int k = 0; k < DEPTH; k++) begin
      look_doomed = look_doomed | (doomed_q[k] & look_first[k]);
      look_entry  = look_entry | (entry_q[k] & {$bits(entry_t){look_first[k]}});
    end
  end

  // ==========================================================================
  // Probe
  // ==========================================================================

  // The probed group is loaded a cycle ahead, and probe_hit is registered and
  // kept exact as entries leave and arrive. It feeds the caller's completion
  // arbiter, on which the lookup above depends.
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      staying[k]     = valid_q[k] && !(take && look_first[k]);
      probe_match[k] = staying[k] && (group_q[k] == probe_group);
      held_match[k]  = staying[k] && (group_q[k] == held_group);
    end
  end

  always_comb begin
    if (probe_load) begin
      probe_hit_d = (probe_match != '0) || (ins_valid && (ins_group == probe_group));
    end else begin
      probe_hit_d = (held_match != '0) || (ins_valid && (ins_group == held_group));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_group <= '0;
      probe_hit  <= 1'b0;
    end else begin
      if (probe_load) begin
        held_group <= probe_group;
      end
      probe_hit <= probe_hit_d;
    end
  end

  // ==========================================================================
  // Remove, close the gap, append
  // ==========================================================================

  // Entries at and above the taken one move down by one
  always_comb begin
    logic [DEPTH-1:0] below_or_at;
    for (int k = 0; k < DEPTH; k++) begin
      below_or_at = ((DEPTH)'(2) << k) - 1'b1;
      shift[k]    = take && ((look_first & below_or_at) != '0);
    end
  end

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      if (shift[k]) begin
        if (k + 1 < DEPTH) begin
          valid_d[k]  = valid_q[(k+1)%DEPTH];
          doomed_d[k] = doomed_q[(k+1)%DEPTH] | (doom_valid && doom_match[(k+1)%DEPTH]);
          group_d[k]  = group_q[(k+1)%DEPTH];
          owner_d[k]  = owner_q[(k+1)%DEPTH];
          entry_d[k]  = entry_q[(k+1)%DEPTH];
        end else begin
          valid_d[k]  = 1'b0;
          doomed_d[k] = 1'b0;
          group_d[k]  = group_q[k];
          owner_d[k]  = owner_q[k];
          entry_d[k]  = entry_q[k];
        end
      end else begin
        valid_d[k]  = valid_q[k];
        doomed_d[k] = doomed_q[k] | (doom_valid && doom_match[k]);
        group_d[k]  = group_q[k];
        owner_d[k]  = owner_q[k];
        entry_d[k]  = entry_q[k];
      end
    end

    // New entry goes to the first free place after the shift, which is the
    // last valid place when an entry leaves
    ins_slot = take ? (valid_q & ~(valid_q >> 1)) : (~valid_q & (valid_q + 1'b1));
    for (int k = 0; k < DEPTH; k++) begin
      if (ins_valid && ins_slot[k]) begin
        valid_d[k]  = 1'b1;
        doomed_d[k] = 1'b0;
        group_d[k]  = ins_group;
        owner_d[k]  = ins_owner;
        entry_d[k]  = ins_entry;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      doomed_q <= '0;
      for (int k = 0; k < DEPTH; k++) begin
        group_q[k] <= '0;
        owner_q[k] <= '0;
        entry_q[k] <= '0;
      end
    end else begin
      valid_q  <= valid_d;
      doomed_q <= doomed_d;
      for (int k = 0; k < DEPTH; k++) begin
        group_q[k] <= group_d[k];
        owner_q[k] <= owner_d[k];
        entry_q[k] <= entry_d[k];
      end
    end
  end

  assign full  = valid_q[DEPTH-1];
  assign count = CountW'($countones(valid_q));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_q & (valid_q + 1'b1)) == '0);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> !full);

  a_take_hit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> look_hit);

  a_doomed_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (doomed_q & ~valid_q) == '0);

  // The owner lookup and the registered probe equal direct group compares
  logic [DEPTH-1:0] look_direct;
  logic [DEPTH-1:0] probe_direct;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      look_direct[k]  = valid_q[k] && (group_q[k] == look_group);
      probe_direct[k] = valid_q[k] && (group_q[k] == held_group);
    end
  end

  a_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> $onehot(ins_owner));

  a_look_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(look_owner));

  a_look_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (look_owner != '0) |-> (look_match == look_direct));

  a_probe_exact :
  assert property (@(posedge clk) disable iff (!rst_n) probe_hit == (probe_direct != '0));

  // Doomed entries of a group are always older than its other entries
  a_doomed_first :
  assert property (@(posedge clk) disable iff (!rst_n) look_hit && !look_doomed |->
      ((look_match & doomed_q) == '0));
`endif

endmodule
