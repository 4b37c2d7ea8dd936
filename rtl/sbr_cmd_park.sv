// ============================================================================
// sbr_cmd_park.sv : ordered parking buffer for busy-group commands
// ============================================================================

module sbr_cmd_park
  import sbr_pkg::*;
#(
    parameter int  DEPTH   = CMD_PARK_DEPTH,
    parameter type entry_t = logic
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ins_valid,
    input  logic   [        GROUP_W-1:0] ins_group,
    input  entry_t                       ins_entry,
    output logic                         full,
    output logic   [$clog2(DEPTH+1)-1:0] count,
    input  logic                         doom_valid,
    input  logic   [        GROUP_W-1:0] doom_group,
    output logic   [$clog2(DEPTH+1)-1:0] doom_count,
    input  logic   [        GROUP_W-1:0] look_group,
    output logic                         look_hit,
    output logic                         look_doomed,
    output entry_t                       look_entry,
    input  logic   [        GROUP_W-1:0] probe_group,
    output logic                         probe_hit,
    input  logic                         take
);

  localparam int CountW = $clog2(DEPTH + 1);

  // Entries stay packed from index 0 in arrival order, so the lowest match is
  // the oldest command of a group.
  logic   [  DEPTH-1:0] valid_q;
  logic   [  DEPTH-1:0] doomed_q;
  logic   [GROUP_W-1:0] group_q     [DEPTH];
  entry_t               entry_q     [DEPTH];

  logic   [  DEPTH-1:0] valid_d;
  logic   [  DEPTH-1:0] doomed_d;
  logic   [GROUP_W-1:0] group_d     [DEPTH];
  entry_t               entry_d     [DEPTH];

  logic   [  DEPTH-1:0] look_match;
  logic   [  DEPTH-1:0] look_first;
  logic   [  DEPTH-1:0] doom_match;
  logic   [  DEPTH-1:0] probe_match;
  logic   [  DEPTH-1:0] shift;
  logic   [  DEPTH-1:0] ins_slot;
  logic   [  DEPTH-1:0] kept_valid;

  // ==========================================================================
  // Lookup
  // ==========================================================================

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      look_match[k] = valid_q[k] && (group_q[k] == look_group);
      doom_match[k] = valid_q[k] && (group_q[k] == doom_group);
    end
  end

  // Kept apart from the lookup above, which depends on this result through
  // the completion arbiter
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      probe_match[k] = valid_q[k] && (group_q[k] == probe_group);
    end
  end

  assign look_first = look_match & (~look_match + 1'b1);
  assign doom_count = CountW'($countones(doom_match));
  assign look_hit   = (look_match != '0);
  assign probe_hit  = (probe_match != '0);

  always_comb begin
    look_doomed = 1'b0;
    look_entry  = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (look_first[k]) begin
        look_doomed = doomed_q[k];
        look_entry  = entry_q[k];
      end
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
          entry_d[k]  = entry_q[(k+1)%DEPTH];
        end else begin
          valid_d[k]  = 1'b0;
          doomed_d[k] = 1'b0;
          group_d[k]  = group_q[k];
          entry_d[k]  = entry_q[k];
        end
      end else begin
        valid_d[k]  = valid_q[k];
        doomed_d[k] = doomed_q[k] | (doom_valid && doom_match[k]);
        group_d[k]  = group_q[k];
        entry_d[k]  = entry_q[k];
      end
    end

    // New entry goes to the first free place after the shift
    kept_valid = valid_d;
    ins_slot   = ~kept_valid & (kept_valid + 1'b1);
    for (int k = 0; k < DEPTH; k++) begin
      if (ins_valid && ins_slot[k]) begin
        valid_d[k]  = 1'b1;
        doomed_d[k] = 1'b0;
        group_d[k]  = ins_group;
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
        entry_q[k] <= '0;
      end
    end else begin
      valid_q  <= valid_d;
      doomed_q <= doomed_d;
      for (int k = 0; k < DEPTH; k++) begin
        group_q[k] <= group_d[k];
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

  // Doomed entries of a group are always older than its other entries
  a_doomed_first :
  assert property (@(posedge clk) disable iff (!rst_n) look_hit && !look_doomed |->
      ((look_match & doomed_q) == '0));
`endif

endmodule
