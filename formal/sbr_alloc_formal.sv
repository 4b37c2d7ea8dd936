// ============================================================================
// sbr_alloc_formal.sv : slot ownership harness around stage A
// ============================================================================

module sbr_alloc_formal
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic g2a_request,
    input g2a_t g2a_candidate
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int GroupBits = $clog2(CFG.GROUPS);
  localparam int PosBits = $clog2(CFG.MAX_WINDOW);
  localparam int MapRows = CFG.GROUPS * CFG.MAX_WINDOW;
  localparam int MapAddrW = GroupBits + PosBits;
  localparam int Copies = 2 * MapRows;
  localparam int CopyAddrW = MapAddrW + 1;
  localparam int SweepLen = (MapRows > CFG.SLOTS) ? MapRows : CFG.SLOTS;
  localparam int Stages = QUARANTINE_CYCLES - 1;
  localparam int Places = CFG.SLOTS + Stages + 3;
  localparam int CountW = SlotBits + 2;

  // Same layout as the window map and usage rows inside stage A
  typedef struct packed {
    copy_state_e         state;
    logic [SlotBits-1:0] slot;
    logic [LAP_W-1:0]    lap;
    release_mark_e       mark;
  } map_copy_t;

  typedef struct packed {
    map_copy_t copy1;
    map_copy_t copy0;
  } map_row_t;

  typedef struct packed {
    logic [QUOTA_W-1:0] used;
    logic [QUOTA_W-1:0] quota;
  } usage_t;

  function automatic logic exactly_one(logic [Places-1:0] bits);
    return (bits != '0) && ((bits & (bits - 1'b1)) == '0);
  endfunction

  // ==========================================================================
  // Units under test
  // ==========================================================================

  logic                       g2a_valid;
  g2a_t                       g2a;
  g2a_t                       unused_g2a;
  logic                       unused_g2a_valid;
  logic         [GROUP_W-1:0] grp_rd_group;
  group_state_e               grp_rd_state;
  logic                       grp_rd_ptr;
  logic                       grp_wr_valid;
  logic         [GROUP_W-1:0] grp_wr_group;
  group_state_e               grp_wr_state;
  logic                       grp_wr_ptr;
  logic                       newest_wr_valid;
  logic         [GROUP_W-1:0] newest_wr_group;
  logic                       newest_wr_all;
  logic         [  POS_W-1:0] newest_wr_pos;
  logic                       newest_wr_set;
  logic         [  SEQ_W-1:0] newest_wr_seq;
  logic                       init_done;
  logic         [  GEN_W-1:0] slot_gen         [CFG.SLOTS];
  logic                       release_valid;
  logic         [   SLOT_W:0] free_slots;
  /* verilator lint_off UNUSEDSIGNAL */
  // Outputs for the tracker, the command engine and software, not looked at here
  logic                       a2t_valid;
  a2t_t                       a2t;
  logic         [ SLOT_W-1:0] release_slot;
  logic                       cmd_rsp_valid;
  cmd_rsp_t                   cmd_rsp;
  logic                       idle_valid;
  logic         [GROUP_W-1:0] idle_group;
  group_state_e               status_state;
  logic         [QUOTA_W-1:0] status_rd_used;
  logic         [QUOTA_W-1:0] status_rd_quota;
  /* verilator lint_on UNUSEDSIGNAL */

  // Group state flops only, as both configuration copies and the newest
  // chunk come with each op
  sbr_group_table #(
      .CFG(CFG)
  ) u_group_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (1'b0),
      .op             ('0),
      .g2a_valid      (unused_g2a_valid),
      .g2a            (unused_g2a),
      .grp_rd_group   (grp_rd_group),
      .grp_rd_state   (grp_rd_state),
      .grp_rd_ptr     (grp_rd_ptr),
      .grp_wr_valid   (grp_wr_valid),
      .grp_wr_group   (grp_wr_group),
      .grp_wr_state   (grp_wr_state),
      .grp_wr_ptr     (grp_wr_ptr),
      .newest_wr_valid(newest_wr_valid),
      .newest_wr_group(newest_wr_group),
      .newest_wr_all  (newest_wr_all),
      .newest_wr_pos  (newest_wr_pos),
      .newest_wr_set  (newest_wr_set),
      .newest_wr_seq  (newest_wr_seq),
      .status_group   ('0),
      .status_state   (status_state)
  );

  sbr_slot_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .g2a_valid      (g2a_valid),
      .g2a            (g2a),
      .grp_rd_group   (grp_rd_group),
      .grp_rd_state   (grp_rd_state),
      .grp_rd_ptr     (grp_rd_ptr),
      .grp_wr_valid   (grp_wr_valid),
      .grp_wr_group   (grp_wr_group),
      .grp_wr_state   (grp_wr_state),
      .grp_wr_ptr     (grp_wr_ptr),
      .newest_wr_valid(newest_wr_valid),
      .newest_wr_group(newest_wr_group),
      .newest_wr_all  (newest_wr_all),
      .newest_wr_pos  (newest_wr_pos),
      .newest_wr_set  (newest_wr_set),
      .newest_wr_seq  (newest_wr_seq),
      .a2t_valid      (a2t_valid),
      .a2t            (a2t),
      .slot_gen       (slot_gen),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .cmd_rsp_valid  (cmd_rsp_valid),
      .cmd_rsp        (cmd_rsp),
      .idle_valid     (idle_valid),
      .idle_group     (idle_group),
      .free_slots     (free_slots),
      .status_rd_valid(1'b0),
      .status_rd_group('0),
      .status_rd_used (status_rd_used),
      .status_rd_quota(status_rd_quota)
  );

  // ==========================================================================
  // Ownership record
  // ==========================================================================

  // Written at the decide cycle of stage A, on the same edge as the map
  logic                 alloc;
  logic                 release_exec;
  logic [ SlotBits-1:0] head_slot;
  logic [ SlotBits-1:0] ref_slot;
  logic [CFG.SLOTS-1:0] owner_valid;
  logic [CopyAddrW-1:0] owner_addr   [CFG.SLOTS];

  assign alloc        = u_alloc.alloc;
  assign release_exec = u_alloc.release_exec;
  assign head_slot    = u_alloc.head_slot;
  assign ref_slot     = u_alloc.ref_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= '0;
    end else begin
      if (release_exec) begin
        owner_valid[ref_slot] <= 1'b0;
      end
      if (alloc) begin
        owner_valid[head_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      owner_addr[head_slot] <= {u_alloc.map_addr_q, u_alloc.copy_q};
    end
  end

  // Slots owned per group and in total
  logic [CountW-1:0] group_used  [CFG.GROUPS];
  logic [CountW-1:0] owned_total;

  always_comb begin
    owned_total = '0;
    for (int g = 0; g < CFG.GROUPS; g++) begin
      group_used[g] = '0;
      for (int s = 0; s < CFG.SLOTS; s++) begin
        if (owner_valid[s] && (32'(owner_addr[s][CopyAddrW-1-:GroupBits]) == g)) begin
          group_used[g] = group_used[g] + 1'b1;
        end
      end
    end
    for (int s = 0; s < CFG.SLOTS; s++) begin
      owned_total = owned_total + CountW'(owner_valid[s]);
    end
  end

  // ==========================================================================
  // Neighbour protocol
  // ==========================================================================

  // Ops reach stage A two cycles apart once it is initialized. The command
  // engine issues a flip, a free or a clear walk only for a draining or
  // aborting group that owns no slot, and an abort walk only while the group
  // is aborting. An op that breaks this becomes an idle cycle. The group
  // configuration copies are left free, which covers every configuration
  // change the command engine can make.
  op_t                          candidate;
  logic         [GroupBits-1:0] candidate_group;
  group_state_e                 candidate_state;
  logic                         group_in_range;
  logic                         slot_in_range;
  logic                         group_quiet;
  logic                         op_legal;

  assign candidate = g2a_candidate.op;
  assign candidate_group = candidate.group[GroupBits-1:0];
  assign candidate_state = u_group_table.state_q[candidate_group];
  assign group_in_range = 32'(candidate.group) < CFG.GROUPS;
  assign slot_in_range = 32'(candidate.target.slot) < CFG.SLOTS;
  assign group_quiet     = (candidate_state inside {GS_DRAINING, GS_ABORTING}) &&
      (group_used[candidate_group] == '0);

  always_comb begin
    unique case (candidate.kind)
      OK_HDR: begin
        op_legal = candidate.hdr.opcode inside {RED_SUM, RED_MIN, RED_MAX};
      end
      OK_ACK, OK_SENT, OK_POISON, OK_EXPIRE: begin
        op_legal = slot_in_range;
      end
      OK_RELEASE: begin
        op_legal = slot_in_range && (candidate.target.mark inside
            {MARK_NONE, MARK_TIMEOUT, MARK_POISON, MARK_FRAMING, MARK_EXPIRED});
      end
      OK_CMD: begin
        unique case (candidate.cmd.cmd)
          CO_CREATE, CO_MODIFY, CO_RETIRE, CO_ABORT, CO_QUOTA: op_legal = 1'b1;
          CO_FLIP: op_legal = (candidate_state == GS_DRAINING) && group_quiet;
          CO_FREE: op_legal = group_quiet;
          default: op_legal = 1'b0;
        endcase
      end
      OK_WALK: begin
        op_legal = (32'(candidate.cmd.pos) < CFG.MAX_WINDOW) &&
            ((candidate.cmd.walk == WALK_ABORT) ? (candidate_state == GS_ABORTING) :
                                                   group_quiet);
      end
      default: begin
        op_legal = 1'b0;
      end
    endcase
  end

  logic g2a_valid_q;

  assign g2a_valid = g2a_request && op_legal && group_in_range && !g2a_valid_q && init_done;
  assign g2a       = g2a_candidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2a_valid_q <= 1'b0;
    end else begin
      g2a_valid_q <= g2a_valid;
    end
  end

  // ==========================================================================
  // Views of the map, the usage rows and the free list
  // ==========================================================================

  map_copy_t                 map_copy   [    Copies];
  logic                      copy_swept [    Copies];
  usage_t                    usage_row  [CFG.GROUPS];
  logic                      usage_swept[CFG.GROUPS];
  logic      [CFG.SLOTS-1:0] list_live;
  logic      [ SlotBits-1:0] list_entry [ CFG.SLOTS];
  logic      [   CountW-1:0] hold_count;

  always_comb begin
    map_row_t row;
    for (int r = 0; r < MapRows; r++) begin
      row               = map_row_t'(u_alloc.u_map_ram.mem[r]);
      map_copy[2*r]     = row.copy0;
      map_copy[2*r+1]   = row.copy1;
      copy_swept[2*r]   = init_done || (32'(u_alloc.sweep_index) > r);
      copy_swept[2*r+1] = copy_swept[2*r];
    end
    for (int g = 0; g < CFG.GROUPS; g++) begin
      usage_row[g]   = usage_t'(u_alloc.u_usage_ram.mem[g]);
      usage_swept[g] = init_done || (32'(u_alloc.sweep_index) > g);
    end
    for (int i = 0; i < CFG.SLOTS; i++) begin
      list_entry[i] = u_alloc.u_free_list.u_ram.mem[i];
      list_live[i]  = 32'(SlotBits'(SlotBits'(i) - u_alloc.u_free_list.rd_ptr)) <
          32'(u_alloc.u_free_list.stored);
    end
    hold_count = '0;
    for (int j = 0; j < Stages; j++) begin
      hold_count = hold_count + CountW'(u_alloc.u_free_list.hold_valid[j]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A map copy is OWNED with slot s exactly when the record names that copy
  // as the owner of s. The first half says that no two copies own a slot,
  // the second that every recorded owner is in the map.
  logic single_owner;
  logic owner_in_map;

  always_comb begin
    logic copy_owns;
    logic record_owns;
    single_owner = 1'b1;
    owner_in_map = 1'b1;
    for (int a = 0; a < Copies; a++) begin
      for (int s = 0; s < CFG.SLOTS; s++) begin
        copy_owns = copy_swept[a] && (map_copy[a].state == CP_OWNED) &&
            (32'(map_copy[a].slot) == s);
        record_owns = owner_valid[s] && (32'(owner_addr[s]) == a);
        if (copy_owns && !record_owns) begin
          single_owner = 1'b0;
        end
        if (record_owns && !copy_owns) begin
          owner_in_map = 1'b0;
        end
      end
    end
  end

  // Each slot sits in exactly one place: free list, quarantine or an owner
  logic slot_partition;

  always_comb begin
    logic [Places-1:0] places;
    slot_partition = 1'b1;
    for (int s = 0; s < CFG.SLOTS; s++) begin
      places = '0;
      for (int i = 0; i < CFG.SLOTS; i++) begin
        places[i] = list_live[i] && (32'(list_entry[i]) == s);
      end
      for (int j = 0; j < Stages; j++) begin
        places[CFG.SLOTS+j] = u_alloc.u_free_list.hold_valid[j] &&
            (32'(u_alloc.u_free_list.hold_slot[j]) == s);
      end
      places[Places-3] = u_alloc.u_free_list.fetch_q && (32'(u_alloc.u_free_list.rd_data) == s);
      places[Places-2] = u_alloc.u_free_list.head_valid &&
          (32'(u_alloc.u_free_list.head_slot) == s);
      places[Places-1] = owner_valid[s];
      if (init_done || (32'(u_alloc.sweep_index) > s)) begin
        slot_partition = slot_partition && exactly_one(places);
      end else begin
        slot_partition = slot_partition && (places == '0);
      end
    end
  end

  // Free list bookkeeping
  logic list_counts;

  assign list_counts =
      (32'(u_alloc.u_free_list.stored) <= CFG.SLOTS) &&
      (SlotBits'(u_alloc.u_free_list.wr_ptr - u_alloc.u_free_list.rd_ptr) ==
       SlotBits'(u_alloc.u_free_list.stored)) &&
      (32'(u_alloc.u_free_list.free_count) == 32'(u_alloc.u_free_list.stored) +
       32'(u_alloc.u_free_list.head_valid) + 32'(u_alloc.u_free_list.fetch_q)) &&
      (32'(u_alloc.u_free_list.available) ==
       32'(u_alloc.u_free_list.free_count) + 32'(hold_count)) &&
      !(u_alloc.u_free_list.fetch_q && u_alloc.u_free_list.head_valid) &&
      (u_alloc.u_free_list.fetch_q ||
       (u_alloc.u_free_list.head_valid == (u_alloc.u_free_list.free_count != '0)));

  // Free plus quarantined plus owned slots
  logic conservation;

  assign conservation = !init_done || (32'(free_slots) + 32'(owned_total) == CFG.SLOTS);

  // Used count of every group equals the slots it owns, and a free group
  // owns none
  logic used_matches;
  logic free_groups_empty;

  always_comb begin
    used_matches      = 1'b1;
    free_groups_empty = 1'b1;
    for (int g = 0; g < CFG.GROUPS; g++) begin
      if (usage_swept[g] && (32'(usage_row[g].used) != 32'(group_used[g]))) begin
        used_matches = 1'b0;
      end
      if ((u_group_table.state_q[g] == GS_FREE) && (group_used[g] != '0)) begin
        free_groups_empty = 1'b0;
      end
    end
  end

  // Used count at the decide cycle, and allocation only into an active group
  logic used_no_underflow;
  logic used_within_quota;
  logic alloc_active;

  assign used_no_underflow = !release_exec || (u_alloc.usage.used != '0);
  assign used_within_quota = !alloc || (u_alloc.usage.used < u_alloc.usage.quota);
  assign alloc_active      = !alloc || (u_alloc.state_q == GS_ACTIVE);

  // A release whose generation differs from the slot's when stage A reads it
  logic stale_release_read;
  logic stale_release_decide;
  logic stale_release_quiet;

  assign stale_release_read = g2a_valid && (g2a.op.kind == OK_RELEASE) &&
      (slot_gen[g2a.op.target.slot[SlotBits-1:0]] != g2a.op.target.gen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_release_decide <= 1'b0;
    end else begin
      stale_release_decide <= stale_release_read;
    end
  end

  assign stale_release_quiet = !release_exec && !u_alloc.gen_bump &&
      !(u_alloc.u_map_ram.en && u_alloc.u_map_ram.we) &&
      !(u_alloc.u_usage_ram.en && u_alloc.u_usage_ram.we);

  // Ops stay two cycles apart, the group state read by stage A is still
  // current when it decides, and nothing runs or is owned during the sweep
  logic pipeline_state;
  int   filled_slots;

  assign filled_slots = (32'(u_alloc.sweep_index) < CFG.SLOTS) ? 32'(u_alloc.sweep_index) :
      CFG.SLOTS;

  assign pipeline_state = (g2a_valid_q == u_alloc.decide) &&
      (!u_alloc.decide ||
       ((u_alloc.state_q == u_group_table.state_q[u_alloc.op_q.group[GroupBits-1:0]]) &&
        (u_alloc.ptr_q == u_group_table.ptr_q[u_alloc.op_q.group[GroupBits-1:0]]))) &&
      (32'(u_alloc.sweep_index) <= SweepLen) &&
      (init_done == (32'(u_alloc.sweep_index) == SweepLen)) &&
      (init_done || ((owner_valid == '0) && (u_alloc.u_free_list.hold_valid == '0) &&
                     !u_alloc.decide && (32'(free_slots) == filled_slots)));

`ifdef FORMAL

  // --------------------------------------------------------------------------
  // Immediate form for the formal flow
  // --------------------------------------------------------------------------
  // Reset held in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  logic stale_release_output;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_release_output <= 1'b0;
    end else begin
      stale_release_output <= stale_release_decide;
    end
  end

  always_comb begin
    if (rst_n) begin
      p_single_owner : assert (single_owner);
      p_owner_in_map : assert (owner_in_map);
      p_alloc_was_free : assert (!alloc || !owner_valid[head_slot]);
      p_slot_partition : assert (slot_partition);
      p_list_counts : assert (list_counts);
      p_conservation : assert (conservation);
      p_stale_release : assert (!stale_release_decide || stale_release_quiet);
      p_stale_release_output :
      assert (!stale_release_output || (!release_valid && !(a2t_valid && a2t.slot_valid)));
      p_used_matches : assert (used_matches);
      p_free_groups_empty : assert (free_groups_empty);
      p_used_no_underflow : assert (used_no_underflow);
      p_used_within_quota : assert (used_within_quota);
      p_alloc_active : assert (alloc_active);
      p_pipeline_state : assert (pipeline_state);
    end
  end

  // Reachability
  logic [CFG.SLOTS-1:0] released_once;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_once <= '0;
    end else if (release_exec) begin
      released_once[ref_slot] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_release : cover (release_exec);
      c_stale_release : cover (stale_release_decide && (u_alloc.own.state == CP_OWNED));
      c_quota_full :
      cover (u_alloc.is_hdr && u_alloc.want_slot && u_alloc.head_valid &&
             (u_alloc.drop == DROP_NO_SLOT));
      c_abort_walk_owned : cover (u_alloc.walk_owned);
      c_flip_after_use :
      cover (grp_wr_valid && (u_alloc.op_q.cmd.cmd == CO_FLIP) && (released_once != '0));
    end
  end

`else

  // --------------------------------------------------------------------------
  // Concurrent form for simulation
  // --------------------------------------------------------------------------
  a_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n) single_owner);

  a_owner_in_map :
  assert property (@(posedge clk) disable iff (!rst_n) owner_in_map);

  a_alloc_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !owner_valid[head_slot]);

  a_slot_partition :
  assert property (@(posedge clk) disable iff (!rst_n) slot_partition);

  a_list_counts :
  assert property (@(posedge clk) disable iff (!rst_n) list_counts);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) conservation);

  a_stale_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_release_read |=> stale_release_quiet ##1 (!release_valid && !a2t.slot_valid));

  a_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n) used_matches);

  a_free_groups_empty :
  assert property (@(posedge clk) disable iff (!rst_n) free_groups_empty);

  a_used_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) used_no_underflow);

  a_used_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) used_within_quota);

  a_alloc_active :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_active);

  a_pipeline_state :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_state);

`endif

endmodule
