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
    input g2a_t g2a_candidate,
    input logic gap_grant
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
  localparam int Children = CFG.MAX_CHILDREN;
  localparam int CursorW = $clog2(Children + 1);
  localparam int Stages = QUARANTINE_CYCLES - 2;
  localparam int HeadDepth = 6;
  localparam int DirPlaces = CFG.SLOTS * Children;
  localparam int Places = CFG.SLOTS + 4 + HeadDepth + 2 * Stages + 1 + DirPlaces + Children + 1 +
      4 + CFG.SLOTS + 1 + 2;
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

  // Same layout as the directory row and drain request inside sbr_park_dir
  typedef struct packed {
    logic [Children-1:0][SlotBits-1:0] park_slot;
    logic [Children-1:0]               parked;
    logic [SEQ_W-1:0]                  seq;
    logic [LEN_W-1:0]                  length;
    dtype_e                            dtype;
    red_op_e                           opcode;
    logic [CursorW-1:0]                count;
    logic [CursorW-1:0]                cursor;
    logic                              ordered;
  } dir_row_t;

  typedef struct packed {
    logic [SlotBits-1:0]  slot;
    logic [GroupBits-1:0] group;
  } drain_req_t;

  function automatic logic exactly_one(logic [Places-1:0] bits);
    return (bits != '0) && ((bits & (bits - 1'b1)) == '0);
  endfunction

  // ==========================================================================
  // Units under test
  // ==========================================================================

  logic                          g2a_valid;
  g2a_t                          g2a;
  g2a_t                          unused_g2a;
  logic                          unused_g2a_valid;
  logic         [   GROUP_W-1:0] grp_rd_group;
  group_state_e                  grp_rd_state;
  logic                          grp_rd_ptr;
  logic                          grp_wr_valid;
  logic         [   GROUP_W-1:0] grp_wr_group;
  group_state_e                  grp_wr_state;
  logic                          grp_wr_ptr;
  logic                          newest_wr_valid;
  logic         [   GROUP_W-1:0] newest_wr_group;
  logic                          newest_wr_all;
  logic         [     POS_W-1:0] newest_wr_pos;
  logic                          newest_wr_set;
  logic         [     SEQ_W-1:0] newest_wr_seq;
  logic                          init_done;
  logic         [     GEN_W-1:0] slot_gen           [ CFG.SLOTS];
  logic         [GEN_WRITES-1:0] gen_write_valid;
  logic         [    SLOT_W-1:0] gen_write_slot     [GEN_WRITES];
  logic                          release_valid;
  logic         [      SLOT_W:0] free_slots;
  logic                          gap_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Outputs for the tracker, the command engine and software, not looked at here
  logic                          a2t_valid;
  a2t_t                          a2t;
  logic         [    SLOT_W-1:0] release_slot;
  logic                          cmd_rsp_valid;
  cmd_rsp_t                      cmd_rsp;
  logic                          idle_valid;
  logic         [   GROUP_W-1:0] idle_group;
  group_state_e                  status_state;
  logic                          status_child_order;
  logic                          gap_valid;
  logic         [   QUOTA_W-1:0] status_rd_used;
  logic         [   QUOTA_W-1:0] status_rd_quota;
  /* verilator lint_on UNUSEDSIGNAL */

  // Group state flops only, as both configuration copies and the newest
  // chunk come with each op
  sbr_group_table #(
      .CFG(CFG)
  ) u_group_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .op_valid          (1'b0),
      .op                ('0),
      .g2a_valid         (unused_g2a_valid),
      .g2a               (unused_g2a),
      .grp_rd_group      (grp_rd_group),
      .grp_rd_state      (grp_rd_state),
      .grp_rd_ptr        (grp_rd_ptr),
      .grp_wr_valid      (grp_wr_valid),
      .grp_wr_group      (grp_wr_group),
      .grp_wr_state      (grp_wr_state),
      .grp_wr_ptr        (grp_wr_ptr),
      .newest_wr_valid   (newest_wr_valid),
      .newest_wr_group   (newest_wr_group),
      .newest_wr_all     (newest_wr_all),
      .newest_wr_pos     (newest_wr_pos),
      .newest_wr_set     (newest_wr_set),
      .newest_wr_seq     (newest_wr_seq),
      .status_group      ('0),
      .status_state      (status_state),
      .status_child_order(status_child_order)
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
      .gen_write_valid(gen_write_valid),
      .gen_write_slot (gen_write_slot),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .cmd_rsp_valid  (cmd_rsp_valid),
      .cmd_rsp        (cmd_rsp),
      .idle_valid     (idle_valid),
      .idle_group     (idle_group),
      .free_slots     (free_slots),
      .gap_valid      (gap_valid),
      .gap_ready      (gap_ready),
      .status_rd_valid(1'b0),
      .status_rd_group('0),
      .status_rd_used (status_rd_used),
      .status_rd_quota(status_rd_quota)
  );

  // ==========================================================================
  // Ownership records
  // ==========================================================================

  // Map owners and replay holders, written at the decide cycle of stage A on
  // the same edge as the map, the directory and the used count
  logic                 alloc;
  logic                 open_park;
  logic                 release_exec;
  logic                 replay_take;
  logic                 prel_exec;
  logic [ SlotBits-1:0] head_slot;
  logic [ SlotBits-1:0] ref_slot;
  logic [ SlotBits-1:0] replay_slot;
  logic [GroupBits-1:0] decide_group;
  logic [CFG.SLOTS-1:0] owner_valid;
  logic [CopyAddrW-1:0] owner_addr   [CFG.SLOTS];
  logic [CFG.SLOTS-1:0] held_valid;
  logic [CFG.SLOTS-1:0] held_open;
  logic [GroupBits-1:0] held_group   [CFG.SLOTS];
  logic                 prel_issue;

  assign alloc        = u_alloc.alloc;
  assign open_park    = u_alloc.open_park;
  assign release_exec = u_alloc.release_exec;
  assign replay_take  = u_alloc.is_replay && (u_alloc.u_decide.verdict == CV_REPLAY);
  assign prel_exec    = u_alloc.prel_exec;
  assign head_slot    = u_alloc.head_slot;
  assign ref_slot     = u_alloc.ref_slot;
  assign replay_slot  = u_alloc.replay_slot;
  assign decide_group = u_alloc.group_q[GroupBits-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= '0;
      held_valid  <= '0;
      held_open   <= '0;
    end else begin
      if (release_exec) begin
        owner_valid[ref_slot] <= 1'b0;
      end
      if (alloc) begin
        owner_valid[head_slot] <= 1'b1;
      end
      if (prel_issue) begin
        held_open[g2a.op.target.slot[SlotBits-1:0]] <= 1'b0;
      end
      if (prel_exec) begin
        held_valid[ref_slot] <= 1'b0;
      end
      if (replay_take) begin
        held_valid[replay_slot] <= 1'b1;
        held_open[replay_slot]  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      owner_addr[head_slot] <= {u_alloc.u_lookup.map_addr_q, u_alloc.copy_q};
    end
    if (replay_take) begin
      held_group[replay_slot] <= decide_group;
    end
  end

  function automatic logic [GroupBits-1:0] owner_group(logic [SlotBits-1:0] slot);
    return owner_addr[slot][CopyAddrW-1-:GroupBits];
  endfunction

  // ==========================================================================
  // Views of the map, the usage rows, the directory, the drainer and the
  // free list
  // ==========================================================================

  map_copy_t                  map_copy      [    Copies];
  logic                       copy_swept    [    Copies];
  usage_t                     usage_row     [CFG.GROUPS];
  logic                       usage_swept   [CFG.GROUPS];
  logic       [CFG.SLOTS-1:0] list_live;
  logic       [ SlotBits-1:0] list_entry    [ CFG.SLOTS];
  logic       [   CountW-1:0] hold_count;
  dir_row_t                   dir_mem       [ CFG.SLOTS];
  logic       [CFG.SLOTS-1:0] fifo_live;
  drain_req_t                 fifo_entry    [ CFG.SLOTS];
  drain_req_t                 current;
  logic                       current_valid;
  logic                       row_loaded;
  logic       [ Children-1:0] left;
  logic       [ SlotBits-1:0] left_slot     [  Children];
  // A chunk whose directory row still names its parked slots
  logic       [CFG.SLOTS-1:0] row_in_force;
  logic       [GroupBits-1:0] chunk_group   [ CFG.SLOTS];

  always_comb begin
    map_row_t row;
    for (int r = 0; r < MapRows; r++) begin
      row               = map_row_t'(u_alloc.u_lookup.u_map_ram.mem[r]);
      map_copy[2*r]     = row.copy0;
      map_copy[2*r+1]   = row.copy1;
      copy_swept[2*r]   = init_done || (32'(u_alloc.sweep_index) > r);
      copy_swept[2*r+1] = copy_swept[2*r];
    end
    for (int g = 0; g < CFG.GROUPS; g++) begin
      usage_row[g]   = usage_t'(u_alloc.u_pool.u_usage_ram.mem[g]);
      usage_swept[g] = init_done || (32'(u_alloc.sweep_index) > g);
    end
    for (int i = 0; i < CFG.SLOTS; i++) begin
      list_entry[i] = i[0] ? u_alloc.u_pool.u_free_list.g_bank[1].u_ram.mem[i/2] :
          u_alloc.u_pool.u_free_list.g_bank[0].u_ram.mem[i/2];
      list_live[i]  = 32'(SlotBits'(SlotBits'(i) - u_alloc.u_pool.u_free_list.rd_ptr)) <
          32'(u_alloc.u_pool.u_free_list.stored);
    end
    hold_count = '0;
    for (int j = 0; j < Stages; j++) begin
      hold_count = hold_count + CountW'(u_alloc.u_pool.u_free_list.hold_valid[j]) +
          CountW'(u_alloc.u_pool.u_free_list.hold_second_valid[j]);
    end
    for (int c = 0; c < CFG.SLOTS; c++) begin
      dir_mem[c] = dir_row_t'(u_alloc.u_park_dir.u_dir_ram.mem[c]);
      fifo_entry[c] = drain_req_t'(u_alloc.u_park_dir.u_drain_fifo.u_ram.mem[c]);
      fifo_live[c]  = 32'(SlotBits'(SlotBits'(c) - u_alloc.u_park_dir.u_drain_fifo.rd_ptr)) <
          32'(u_alloc.u_park_dir.u_drain_fifo.count);
    end
    current       = drain_req_t'(u_alloc.u_park_dir.current);
    current_valid = u_alloc.u_park_dir.current_valid;
    row_loaded    = u_alloc.u_park_dir.row_loaded;
    left          = u_alloc.u_park_dir.left;
    for (int k = 0; k < Children; k++) begin
      left_slot[k] = u_alloc.u_park_dir.left_slot[k];
    end
    for (int c = 0; c < CFG.SLOTS; c++) begin
      row_in_force[c] = owner_valid[c] ||
          (current_valid && !row_loaded && (32'(current.slot) == c));
      chunk_group[c] = owner_valid[c] ? owner_group(SlotBits'(c)) : current.group;
      for (int i = 0; i < CFG.SLOTS; i++) begin
        if (fifo_live[i] && (32'(fifo_entry[i].slot) == c)) begin
          row_in_force[c] = 1'b1;
          chunk_group[c]  = fifo_entry[i].group;
        end
      end
    end
  end

  // Drainer releases between the read cycle and the decide cycle
  logic flight_entry_dir;
  logic flight_entry_dec;
  logic flight_chunk_dir;
  logic flight_chunk_dec;

  assign flight_entry_dir = u_alloc.u_lookup.dir_drain && u_alloc.u_lookup.dir_drain_entry;
  assign flight_entry_dec = u_alloc.dec_drain && u_alloc.dec_drain_entry;

  // Second entry of a drainer step
  logic flight_second_dir;
  logic flight_second_dec;

  assign flight_second_dir = flight_entry_dir && u_alloc.u_lookup.dir_drain_second;
  assign flight_second_dec = flight_entry_dec && u_alloc.dec_drain_second;
  assign flight_chunk_dir  = u_alloc.u_lookup.dir_drain && !u_alloc.u_lookup.dir_drain_entry;
  assign flight_chunk_dec  = u_alloc.dec_drain && !u_alloc.dec_drain_entry;

  // Slots held per group: owned, parked, held by a replay, or in a drainer
  // release that has not reached the used count
  logic [CountW-1:0] group_used[CFG.GROUPS];
  logic [CountW-1:0] owned_total;
  logic [CountW-1:0] parked_total;
  logic [CountW-1:0] held_total;
  logic [CountW-1:0] drain_total;

  always_comb begin
    owned_total  = '0;
    parked_total = '0;
    held_total   = '0;
    drain_total  = '0;
    for (int g = 0; g < CFG.GROUPS; g++) begin
      group_used[g] = '0;
    end
    for (int s = 0; s < CFG.SLOTS; s++) begin
      if (owner_valid[s]) begin
        owned_total = owned_total + 1'b1;
        group_used[owner_group(SlotBits'(s))] = group_used[owner_group(SlotBits'(s))] + 1'b1;
      end
      if (held_valid[s]) begin
        held_total = held_total + 1'b1;
        group_used[held_group[s]] = group_used[held_group[s]] + 1'b1;
      end
    end
    for (int c = 0; c < CFG.SLOTS; c++) begin
      for (int k = 0; k < Children; k++) begin
        if (row_in_force[c] && dir_mem[c].parked[k]) begin
          parked_total = parked_total + 1'b1;
          group_used[chunk_group[c]] = group_used[chunk_group[c]] + 1'b1;
        end
      end
    end
    for (int k = 0; k < Children; k++) begin
      if (current_valid && row_loaded && left[k]) begin
        parked_total = parked_total + 1'b1;
        group_used[current.group] = group_used[current.group] + 1'b1;
      end
    end
    if (flight_entry_dir) begin
      parked_total = parked_total + 1'b1 + CountW'(flight_second_dir);
      group_used[u_alloc.u_lookup.dir_group[GroupBits-1:0]] =
          group_used[u_alloc.u_lookup.dir_group[GroupBits-1:0]] + 1'b1 +
          CountW'(flight_second_dir);
    end
    if (flight_entry_dec) begin
      parked_total = parked_total + 1'b1 + CountW'(flight_second_dec);
      group_used[decide_group] = group_used[decide_group] + 1'b1 + CountW'(flight_second_dec);
    end
    for (int i = 0; i < CFG.SLOTS; i++) begin
      drain_total = drain_total + CountW'(fifo_live[i]);
    end
    drain_total = drain_total + CountW'(current_valid) + CountW'(flight_chunk_dir) +
        CountW'(flight_chunk_dec);
  end

  // ==========================================================================
  // Neighbour protocol
  // ==========================================================================

  // An op can reach stage A in every cycle once it is initialized. The
  // command engine issues a flip, a free or a clear walk only for a draining
  // or aborting group that holds no slot, and an abort walk only while the
  // group is aborting. A release carries the current generation only of an
  // owned slot, and never the next one. A replay names a chunk slot owned by its group or carries an
  // old generation (neither the slot's nor the next), and a parking release
  // names a slot held by an accepted replay of its group, once. An op that
  // breaks this becomes an idle cycle. The configuration copies are free
  // apart from the child count, which commands check.
  op_t                          candidate;
  logic         [GroupBits-1:0] candidate_group;
  logic         [ SlotBits-1:0] candidate_slot;
  group_state_e                 candidate_state;
  logic                         group_in_range;
  logic                         slot_in_range;
  logic                         children_legal;
  logic                         group_quiet;
  logic                         op_legal;

  assign candidate = g2a_candidate.op;
  assign candidate_group = candidate.group[GroupBits-1:0];
  assign candidate_slot = candidate.target.slot[SlotBits-1:0];
  assign candidate_state = u_group_table.state_q[candidate_group];
  assign group_in_range = 32'(candidate.group) < CFG.GROUPS;
  assign slot_in_range = 32'(candidate.target.slot) < CFG.SLOTS;
  assign children_legal = (g2a_candidate.cfg0.children != '0) &&
      (32'(g2a_candidate.cfg0.children) <= Children) && (g2a_candidate.cfg1.children != '0) &&
      (32'(g2a_candidate.cfg1.children) <= Children);
  // The command engine issues a flip, free or clear walk only after the
  // used-zero report of an op that follows every header able to allocate, so
  // no header of the group that read it ACTIVE is still in flight
  logic                 active_hdr_valid [2];
  logic [GroupBits-1:0] active_hdr_group [2];
  logic                 active_hdr_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_hdr_valid <= '{default: 1'b0};
    end else begin
      active_hdr_valid[0] <= g2a_valid && (candidate.kind == OK_HDR) &&
          (candidate_state == GS_ACTIVE);
      active_hdr_valid[1] <= active_hdr_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    active_hdr_group[0] <= candidate_group;
    active_hdr_group[1] <= active_hdr_group[0];
  end

  assign active_hdr_ahead = (active_hdr_valid[0] && (active_hdr_group[0] == candidate_group)) ||
      (active_hdr_valid[1] && (active_hdr_group[1] == candidate_group));
  assign group_quiet = (candidate_state inside {GS_DRAINING, GS_ABORTING}) &&
      (group_used[candidate_group] == '0) && !active_hdr_ahead;

  // The tracker's RELEASING state and replay-pending bit keep a release or a
  // replay of a slot out of the cycle right behind a release of that slot,
  // and a replay out of the cycle right behind a replay of it, so no
  // generation compare meets a write of the op one cycle ahead.
  logic                  op_ahead_valid;
  op_kind_e              op_ahead_kind;
  logic     [SLOT_W-1:0] op_ahead_slot;
  logic                  release_ahead;
  logic                  replay_ahead;
  logic                  gen_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ahead_valid <= 1'b0;
    end else begin
      op_ahead_valid <= g2a_valid;
    end
  end

  always_ff @(posedge clk) begin
    op_ahead_kind <= g2a.op.kind;
    op_ahead_slot <= g2a.op.target.slot;
  end

  assign release_ahead = op_ahead_valid && (op_ahead_kind == OK_RELEASE) &&
      (op_ahead_slot == candidate.target.slot);
  assign replay_ahead = op_ahead_valid && (op_ahead_kind == OK_REPLAY) &&
      (op_ahead_slot == candidate.target.slot);
  assign gen_current = slot_gen[candidate_slot] == candidate.target.gen;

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
            {MARK_NONE, MARK_TIMEOUT, MARK_POISON, MARK_FRAMING, MARK_EXPIRED}) &&
            (slot_gen[candidate_slot] + 1'b1 != candidate.target.gen) &&
            (owner_valid[candidate_slot] || !gen_current) && !release_ahead;
      end
      OK_REPLAY: begin
        op_legal = slot_in_range && (slot_gen[candidate_slot] + 1'b1 != candidate.target.gen) &&
            ((owner_valid[candidate_slot] && (owner_group(candidate_slot) == candidate_group)) ||
            !gen_current) && !release_ahead && !replay_ahead;
      end
      OK_PREL: begin
        op_legal = slot_in_range && held_open[candidate_slot] &&
            (held_group[candidate_slot] == candidate_group);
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

  // A gap granted to the drainer is an issue cycle without an op, which
  // reaches the read cycle of stage A three cycles later. Op issue grants
  // only a gap that is asked for.
  logic       g2a_valid_q;
  logic       g2a_valid_q2;
  logic [2:0] gap_taken;

  // Normal-mode proof: neither configuration copy has the child-order bit,
  // and op issue sends no replay or parking release
  logic       mode_legal;

`ifdef SBR_FORMAL_NORMAL
  assign mode_legal = !g2a_candidate.cfg0.child_order && !g2a_candidate.cfg1.child_order &&
      !(candidate.kind inside {OK_REPLAY, OK_PREL});
`else
  assign mode_legal = 1'b1;
`endif

  assign g2a_valid = g2a_request && op_legal && mode_legal && group_in_range && children_legal &&
      init_done && !gap_taken[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_taken <= '0;
    end else begin
      gap_taken <= {gap_taken[1:0], gap_ready};
    end
  end
  assign g2a = g2a_candidate;
  assign gap_ready = gap_grant && gap_valid;
  assign prel_issue = g2a_valid && (g2a.op.kind == OK_PREL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2a_valid_q  <= 1'b0;
      g2a_valid_q2 <= 1'b0;
    end else begin
      g2a_valid_q  <= g2a_valid;
      g2a_valid_q2 <= g2a_valid_q;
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

  // Each slot sits in exactly one place: the free list (a live RAM entry,
  // the RAM output, a head register or a quarantine stage), a map owner, a
  // set entry of a directory row in force, an entry the drainer has loaded,
  // an accepted replay, a drainer release in flight, or the drain FIFO, the
  // drainer's current chunk or its release in flight
  logic slot_partition;

  always_comb begin
    logic [Places-1:0] places;
    int                base;
    slot_partition = 1'b1;
    for (int s = 0; s < CFG.SLOTS; s++) begin
      places = '0;
      for (int i = 0; i < CFG.SLOTS; i++) begin
        places[i] = list_live[i] && (32'(list_entry[i]) == s);
      end
      base = CFG.SLOTS;
      places[base] = (u_alloc.u_pool.u_free_list.fetch_q != '0) &&
          (32'(u_alloc.u_pool.u_free_list.fetched[0]) == s);
      places[base+1] = (u_alloc.u_pool.u_free_list.fetch_q == 2'd2) &&
          (32'(u_alloc.u_pool.u_free_list.fetched[1]) == s);
      for (int k = 0; k < 2; k++) begin
        places[base+2+k] = (32'(u_alloc.u_pool.u_free_list.bypass_q) > k) &&
            (32'(u_alloc.u_pool.u_free_list.bypass_slot_q[k]) == s);
      end
      base = base + 4;
      for (int h = 0; h < HeadDepth; h++) begin
        places[base+h] = (h < 32'(u_alloc.u_pool.u_free_list.head_count)) &&
            (32'(u_alloc.u_pool.u_free_list.heads[h]) == s);
      end
      base = base + HeadDepth;
      for (int j = 0; j < Stages; j++) begin
        places[base+j] = u_alloc.u_pool.u_free_list.hold_valid[j] &&
            (32'(u_alloc.u_pool.u_free_list.hold_slot[j]) == s);
        places[base+Stages+j] = u_alloc.u_pool.u_free_list.hold_second_valid[j] &&
            (32'(u_alloc.u_pool.u_free_list.hold_second_slot[j]) == s);
      end
      base = base + 2 * Stages;
      places[base] = owner_valid[s];
      base = base + 1;
      for (int c = 0; c < CFG.SLOTS; c++) begin
        for (int k = 0; k < Children; k++) begin
          places[base+c*Children+k] = row_in_force[c] && dir_mem[c].parked[k] &&
              (32'(dir_mem[c].park_slot[k]) == s);
        end
      end
      base = base + DirPlaces;
      for (int k = 0; k < Children; k++) begin
        places[base+k] = current_valid && row_loaded && left[k] && (32'(left_slot[k]) == s);
      end
      base = base + Children;
      places[base] = held_valid[s];
      base = base + 1;
      places[base] = flight_entry_dir && (32'(u_alloc.u_lookup.dir_drain_slot) == s);
      places[base+1] = flight_entry_dec && (32'(u_alloc.dec_drain_slot) == s);
      places[base+2] = flight_second_dir && (32'(u_alloc.u_lookup.dir_drain_second_slot) == s);
      places[base+3] = flight_second_dec && (32'(u_alloc.dec_drain_second_slot) == s);
      base = base + 4;
      for (int i = 0; i < CFG.SLOTS; i++) begin
        places[base+i] = fifo_live[i] && (32'(fifo_entry[i].slot) == s);
      end
      base = base + CFG.SLOTS;
      places[base] = current_valid && (32'(current.slot) == s);
      base = base + 1;
      places[base] = flight_chunk_dir && (32'(u_alloc.u_lookup.dir_drain_slot) == s);
      places[base+1] = flight_chunk_dec && (32'(u_alloc.dec_drain_slot) == s);
      if (init_done || (32'(u_alloc.sweep_index) > s)) begin
        slot_partition = slot_partition && exactly_one(places);
      end else begin
        slot_partition = slot_partition && (places == '0);
      end
    end
  end

  // Free list and drain FIFO bookkeeping
  logic list_counts;
  logic fifo_counts;
  int   head_places;
  int   all_places;

  assign head_places = 32'(u_alloc.u_pool.u_free_list.head_count) +
      32'(u_alloc.u_pool.u_free_list.fetch_q);
  assign all_places = head_places + 32'(u_alloc.u_pool.u_free_list.bypass_q);

  assign list_counts =
      (32'(u_alloc.u_pool.u_free_list.stored) <= CFG.SLOTS) &&
      (SlotBits'(u_alloc.u_pool.u_free_list.wr_ptr - u_alloc.u_pool.u_free_list.rd_ptr) ==
       SlotBits'(u_alloc.u_pool.u_free_list.stored)) &&
      (32'(u_alloc.u_pool.u_free_list.free_count) == 32'(u_alloc.u_pool.u_free_list.stored) +
       head_places) &&
      (all_places <= HeadDepth) &&
      (32'(u_alloc.u_pool.u_free_list.available) ==
       32'(u_alloc.u_pool.u_free_list.free_count) + 32'(u_alloc.u_pool.u_free_list.bypass_q) +
       32'(hold_count)) &&
      ((u_alloc.u_pool.u_free_list.hold_second_valid &
        ~u_alloc.u_pool.u_free_list.hold_valid) == '0);

  // Heads of the free list. A slot stored in the RAM keeps all four head
  // places filled, fetching or bypassing, so a double pop in any cycle
  // leaves two heads.
  logic list_heads;
  logic heads_ready;

  assign list_heads =
      (!u_alloc.u_pool.u_free_list.pop || u_alloc.u_pool.u_free_list.head_valid) &&
      (!u_alloc.u_pool.u_free_list.pop_second ||
       (u_alloc.u_pool.u_free_list.pop && u_alloc.u_pool.u_free_list.second_valid)) &&
      ((u_alloc.u_pool.u_free_list.fetch_q == '0) ||
       (32'(u_alloc.u_pool.u_free_list.head_count) >= 2)) &&
      ((u_alloc.u_pool.u_free_list.stored == '0) || (all_places >= HeadDepth - 2));

  assign heads_ready = 32'(u_alloc.u_pool.u_free_list.head_count) >=
      ((32'(u_alloc.u_pool.u_free_list.free_count) < 2) ? 32'(u_alloc.u_pool.u_free_list.free_count) : 2);

  assign fifo_counts =
      (32'(u_alloc.u_park_dir.u_drain_fifo.count) <= CFG.SLOTS) &&
      (SlotBits'(u_alloc.u_park_dir.u_drain_fifo.wr_ptr -
                 u_alloc.u_park_dir.u_drain_fifo.rd_ptr) ==
       SlotBits'(u_alloc.u_park_dir.u_drain_fifo.count)) &&
      (!u_alloc.u_park_dir.u_drain_fifo.bypass_valid ||
       (u_alloc.u_park_dir.u_drain_fifo.count != '0)) &&
      ((u_alloc.u_park_dir.u_drain_fifo.count == '0) ||
       (u_alloc.u_park_dir.u_drain_fifo.rdata ==
        u_alloc.u_park_dir.u_drain_fifo.u_ram.mem[u_alloc.u_park_dir.u_drain_fifo.rd_ptr]));

  // Free, quarantined, owned, parked, held and draining slots
  logic conservation;

  assign conservation = !init_done || (32'(free_slots) + 32'(owned_total) + 32'(parked_total) +
      32'(held_total) + 32'(drain_total) == CFG.SLOTS);

  // Used count of every group equals the slots it holds, and a free group
  // holds none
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

  // A row with set entries belongs to an ordered chunk, so its release
  // goes through the drainer
  logic parked_ordered;

  always_comb begin
    parked_ordered = 1'b1;
    for (int c = 0; c < CFG.SLOTS; c++) begin
      if (owner_valid[c] && (dir_mem[c].parked != '0) && !dir_mem[c].ordered) begin
        parked_ordered = 1'b0;
      end
    end
  end

  // Used count at the decide cycle, and allocation only into an active group
  logic used_no_underflow;
  logic used_within_quota;
  logic alloc_active;

  assign used_no_underflow = !u_alloc.u_decide.count_down || (u_alloc.usage.used != '0);
  assign used_within_quota = !u_alloc.count_up ||
      (32'(u_alloc.usage.used) + ((alloc && open_park) ? 2 : 1) <= 32'(u_alloc.usage.quota));
  assign alloc_active = !alloc || (u_alloc.state_q == GS_ACTIVE);

  // Every parking slot leaves once: an accepted replay takes the entry at the
  // cursor of an owned chunk, a parking release finds its slot held by a
  // replay, and the drainer releases what it loaded
  logic replay_parked;
  logic prel_held;

  assign replay_parked = !replay_take || (owner_valid[ref_slot] && (owner_group(
      ref_slot
  ) == decide_group) && dir_mem[ref_slot].parked[dir_mem[ref_slot].cursor[$clog2(
      Children
  )-1:0]] && (dir_mem[ref_slot].park_slot[dir_mem[ref_slot].cursor[$clog2(
      Children
  )-1:0]] == replay_slot));
  assign prel_held = !prel_exec || (held_valid[ref_slot] && !held_open[ref_slot] &&
                                    (held_group[ref_slot] == decide_group));

  // A release whose generation differs from the slot's in the directory
  // cycle changes nothing in its decide cycle and names no slot
  logic stale_release_read;
  logic stale_release_decide;
  logic stale_release_quiet;

  assign stale_release_read = u_alloc.u_lookup.dir_op &&
      (u_alloc.u_lookup.dir_op_q.kind == OK_RELEASE) &&
      (slot_gen[u_alloc.u_lookup.dir_op_q.target.slot[SlotBits-1:0]] !=
       u_alloc.u_lookup.dir_op_q.target.gen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_release_decide <= 1'b0;
    end else begin
      stale_release_decide <= stale_release_read;
    end
  end

  assign stale_release_quiet = !release_exec && !u_alloc.u_pool.gen_bump && !u_alloc.map_write &&
      !u_alloc.usage_write && !u_alloc.u_pool.to_free && !u_alloc.release_drains;

  // Stage registers against what they were read from. Ops stay two cycles
  // apart and never share a cycle with a drainer release, and nothing runs
  // or is held during the sweep.
  logic                pipeline_state;
  logic                stage_rows;
  int                  filled_slots;
  logic [SlotBits-1:0] decide_dir_slot;
  logic [SlotBits-1:0] dir_ref;

  assign filled_slots = (32'(u_alloc.sweep_index) < CFG.SLOTS) ? 32'(u_alloc.sweep_index) :
      CFG.SLOTS;

  assign pipeline_state = (g2a_valid_q == u_alloc.u_lookup.dir_op) &&
      (g2a_valid_q2 == u_alloc.dec_op) && (op_ahead_valid == u_alloc.u_lookup.dir_op) &&
      (!op_ahead_valid || ((op_ahead_kind == u_alloc.u_lookup.dir_op_q.kind) &&
                           (op_ahead_slot == u_alloc.u_lookup.dir_op_q.target.slot))) &&
      (active_hdr_valid[0] == (u_alloc.u_lookup.dir_op &&
                               (u_alloc.u_lookup.dir_op_q.kind == OK_HDR) &&
                               (u_alloc.u_lookup.dir_state == GS_ACTIVE))) &&
      (!active_hdr_valid[0] ||
       (active_hdr_group[0] == u_alloc.u_lookup.dir_group[GroupBits-1:0])) &&
      (active_hdr_valid[1] == (u_alloc.dec_op && (u_alloc.op_q.kind == OK_HDR) &&
                               (u_alloc.state_q == GS_ACTIVE))) &&
      (!active_hdr_valid[1] || (active_hdr_group[1] == decide_group)) &&
      !(u_alloc.u_lookup.dir_op && u_alloc.u_lookup.dir_drain) &&
      !(u_alloc.dec_op && u_alloc.dec_drain) &&
      !(u_alloc.u_park_dir.row_reading && ((u_alloc.dec_op &&
        (u_alloc.op_q.kind inside {OK_HDR, OK_RELEASE, OK_REPLAY})) || !current_valid ||
        row_loaded)) &&
      (32'(u_alloc.sweep_index) <= SweepLen) &&
      (init_done == (32'(u_alloc.sweep_index) == SweepLen)) &&
      (init_done || ((owner_valid == '0) && (held_valid == '0) &&
                     (u_alloc.u_pool.u_free_list.hold_valid == '0) &&
                     (u_alloc.u_pool.u_free_list.hold_second_valid == '0) &&
                     !u_alloc.u_lookup.dir_op &&
                     !u_alloc.dec_op && !u_alloc.u_lookup.dir_drain && !u_alloc.dec_drain &&
                     !current_valid && (u_alloc.u_park_dir.u_drain_fifo.count == '0) &&
                     !u_alloc.u_lookup.map_last_valid && (32'(free_slots) == filled_slots)));

  assign decide_dir_slot = (u_alloc.op_q.kind == OK_HDR) ? u_alloc.u_decide.own.slot : ref_slot;
  assign dir_ref = u_alloc.u_lookup.dir_op_q.target.slot[SlotBits-1:0];

  logic [29:0] stage_terms;
  dir_row_t    dir_row_used;

  // Directory row that the decide cycle takes, from the RAM or the forward
  assign dir_row_used = u_alloc.u_park_dir.forward ? u_alloc.u_park_dir.written_row_q :
      u_alloc.u_park_dir.ram_row;

  // Map row, directory row and used count of the op in its decide cycle
  assign stage_terms[0] =
      !(u_alloc.dec_op && (u_alloc.op_q.kind inside {OK_HDR, OK_RELEASE, OK_WALK})) ||
      ((u_alloc.row.copy0 == map_copy[2*u_alloc.u_lookup.map_addr_q]) &&
       (u_alloc.row.copy1 == map_copy[2*u_alloc.u_lookup.map_addr_q+1]));
  assign stage_terms[1] =
      !(u_alloc.existing || release_exec || (u_alloc.is_replay && u_alloc.ref_gen_match_q)) ||
      (dir_row_used == dir_mem[decide_dir_slot]);
  assign stage_terms[2] =
      !((u_alloc.dec_op &&
         (u_alloc.op_q.kind inside {OK_HDR, OK_RELEASE, OK_CMD, OK_WALK, OK_PREL})) ||
        flight_entry_dec) || (u_alloc.usage == usage_row[decide_group]);

  // The drainer's row as it is read
  assign stage_terms[3] = !u_alloc.u_park_dir.row_reading ||
      (u_alloc.u_park_dir.ram_row == dir_mem[current.slot]);

  // Replays and parking releases in flight
  assign stage_terms[4] = !(u_alloc.u_lookup.dir_op &&
                            (u_alloc.u_lookup.dir_op_q.kind == OK_REPLAY)) ||
      (owner_valid[dir_ref] && (owner_group(
      dir_ref
  ) == u_alloc.u_lookup.dir_op_q.group[GroupBits-1:0])) ||
      (slot_gen[dir_ref] != u_alloc.u_lookup.dir_op_q.target.gen);
  assign stage_terms[5] = !(u_alloc.is_replay && u_alloc.ref_gen_match_q) ||
      (owner_valid[ref_slot] && (owner_group(
      ref_slot
  ) == decide_group));
  assign stage_terms[6] = !(u_alloc.u_lookup.dir_op &&
                            (u_alloc.u_lookup.dir_op_q.kind == OK_PREL)) ||
      (held_valid[dir_ref] && !held_open[dir_ref] &&
       (held_group[dir_ref] == u_alloc.u_lookup.dir_op_q.group[GroupBits-1:0]));
  assign stage_terms[7] = !u_alloc.is_prel || (held_valid[ref_slot] && !held_open[ref_slot] &&
      (held_group[ref_slot] == decide_group));
  assign stage_terms[8] = ((held_valid | ~held_open) == '1);

  // Ops in flight are of the kinds and commands the filter lets through
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic kind_legal(op_t stage_op);
    return (stage_op.kind inside {OK_HDR, OK_ACK, OK_SENT, OK_POISON, OK_EXPIRE, OK_RELEASE,
                                  OK_REPLAY, OK_PREL, OK_WALK}) ||
        ((stage_op.kind == OK_CMD) && (stage_op.cmd.cmd != 3'd7));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign stage_terms[29] = (!u_alloc.u_lookup.dir_op || kind_legal(
      u_alloc.u_lookup.dir_op_q
  )) && (!u_alloc.dec_op || kind_legal(
      u_alloc.op_q
  ));

  // One parking release per held slot is in flight
  assign stage_terms[28] = !(u_alloc.u_lookup.dir_op && (u_alloc.u_lookup.dir_op_q.kind == OK_PREL) &&
                             u_alloc.is_prel && (ref_slot == dir_ref));

  // A release or replay in its directory cycle that carries the slot's
  // generation names an owned slot, and the op one cycle ahead does not
  // release that slot, nor replay it ahead of a replay
  logic dir_ref_current;

  assign dir_ref_current = u_alloc.u_lookup.dir_op &&
      (u_alloc.u_lookup.dir_op_q.kind inside {OK_RELEASE, OK_REPLAY}) &&
      (slot_gen[dir_ref] == u_alloc.u_lookup.dir_op_q.target.gen);
  assign stage_terms[26] = !dir_ref_current || (owner_valid[dir_ref] &&
      !(u_alloc.dec_op && (u_alloc.op_q.kind == OK_RELEASE) && (ref_slot == dir_ref)) &&
      !(u_alloc.dec_op && (u_alloc.op_q.kind == OK_REPLAY) && (ref_slot == dir_ref) &&
        (u_alloc.u_lookup.dir_op_q.kind == OK_REPLAY)));

  // Group of a drainer release in its directory cycle
  assign stage_terms[9] = !flight_entry_dir || (current_valid && row_loaded &&
      (u_alloc.u_lookup.dir_group[GroupBits-1:0] == current.group));

  // Group state read by an op, still current in its directory cycle but for
  // a command's own write, and in its decide cycle but for that write and
  // one by a command one cycle behind
  logic dir_state_write;
  logic dec_state_write;

  function automatic group_state_e written_state(cmd_op_e cmd);
    unique case (cmd)
      CO_CREATE, CO_FLIP:   return GS_ACTIVE;
      CO_MODIFY, CO_RETIRE: return GS_DRAINING;
      CO_ABORT:             return GS_ABORTING;
      default:              return GS_FREE;
    endcase
  endfunction

  assign dir_state_write = u_alloc.u_lookup.dir_op && (u_alloc.u_lookup.dir_op_q.kind == OK_CMD) &&
      (u_alloc.u_lookup.dir_cmd_status == ST_OK) && (u_alloc.u_lookup.dir_op_q.cmd.cmd != CO_QUOTA);
  assign dec_state_write = u_alloc.dec_op && (u_alloc.op_q.kind == OK_CMD) &&
      (u_alloc.cmd_status == ST_OK) && (u_alloc.op_q.cmd.cmd != CO_QUOTA);
  assign stage_terms[10] = (!((u_alloc.u_lookup.dir_op && !dir_state_write) ||
                              u_alloc.u_lookup.dir_drain) ||
                            (u_alloc.u_lookup.dir_state ==
                             u_group_table.state_q[u_alloc.u_lookup.dir_group[GroupBits-1:0]])) &&
      (!dir_state_write ||
       (u_group_table.state_q[u_alloc.u_lookup.dir_group[GroupBits-1:0]] ==
        written_state(
      u_alloc.u_lookup.dir_op_q.cmd.cmd
  ))) && (!((u_alloc.dec_op && !dec_state_write) || u_alloc.dec_drain) ||
          (u_alloc.state_q == u_group_table.state_q[decide_group]) ||
          (dir_state_write && (u_alloc.u_lookup.dir_group == u_alloc.group_q))) &&
      (!dec_state_write || (dir_state_write && (u_alloc.u_lookup.dir_group == u_alloc.group_q)) ||
       (u_group_table.state_q[decide_group] == written_state(
      u_alloc.op_q.cmd.cmd
  )));

  // Group of an op as registered with it in each stage
  assign stage_terms[11] = (!u_alloc.u_lookup.dir_op ||
      ((u_alloc.u_lookup.dir_group == u_alloc.u_lookup.dir_op_q.group) &&
       (u_alloc.u_lookup.dir_map_addr[MapAddrW-1-:GroupBits] ==
        u_alloc.u_lookup.dir_group[GroupBits-1:0]))) &&
      (!u_alloc.dec_op ||
       ((u_alloc.group_q == u_alloc.op_q.group) &&
        (u_alloc.u_lookup.map_addr_q[MapAddrW-1-:GroupBits] == decide_group)));

  // A flip, free or clear walk in flight still finds its group holding no
  // slot, as no op ahead of it can allocate in a draining or aborting group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic needs_quiet(op_t stage_op);
    return ((stage_op.kind == OK_WALK) && (stage_op.cmd.walk != WALK_ABORT)) ||
        ((stage_op.kind == OK_CMD) && (stage_op.cmd.cmd inside {CO_FLIP, CO_FREE}));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign stage_terms[12] = (!(u_alloc.u_lookup.dir_op && needs_quiet(
      u_alloc.u_lookup.dir_op_q
  )) || (group_used[u_alloc.u_lookup.dir_group[GroupBits-1:0]] == '0)) &&
      (!(u_alloc.dec_op && needs_quiet(
      u_alloc.op_q
  )) || (group_used[decide_group] == '0));

  // and found it DRAINING or ABORTING
  assign stage_terms[27] = (!(u_alloc.u_lookup.dir_op && needs_quiet(
      u_alloc.u_lookup.dir_op_q
  )) || (u_alloc.u_lookup.dir_state inside {GS_DRAINING, GS_ABORTING})) &&
      (!(u_alloc.dec_op && needs_quiet(
      u_alloc.op_q
  )) || (u_alloc.state_q inside {GS_DRAINING, GS_ABORTING}));

  // Group registers stay below GROUPS, and the forwarded used count is the
  // one just written
  assign stage_terms[13] = (!(u_alloc.u_lookup.dir_op &&
        (u_alloc.u_lookup.dir_op_q.kind inside {OK_RELEASE, OK_REPLAY, OK_PREL})) ||
       (32'(u_alloc.u_lookup.dir_op_q.target.slot) < CFG.SLOTS)) &&
      (!(u_alloc.dec_op && (u_alloc.op_q.kind inside {OK_RELEASE, OK_REPLAY, OK_PREL})) ||
       (32'(u_alloc.op_q.target.slot) < CFG.SLOTS)) &&
      (32'(u_alloc.u_lookup.dir_group) < CFG.GROUPS) &&
      (32'(u_alloc.group_q) < CFG.GROUPS) && (32'(u_alloc.u_pool.usage_fwd_group) < CFG.GROUPS) &&
      (!u_alloc.u_pool.usage_fwd_valid ||
       (u_alloc.u_pool.usage_fwd == usage_row[u_alloc.u_pool.usage_fwd_group[GroupBits-1:0]]));

  // A stale release reaches its decide cycle with the generation check failed
  assign stage_terms[14] = !stale_release_decide ||
      (u_alloc.dec_op && (u_alloc.op_q.kind == OK_RELEASE) && !u_alloc.ref_gen_match_q);

  // An op that read its group FREE finds it empty in its directory and
  // decide cycles, although a write since may have changed the state
  assign stage_terms[15] = (!(u_alloc.dec_op && (u_alloc.state_q == GS_FREE)) ||
                            (group_used[decide_group] == '0)) &&
      (!(u_alloc.u_lookup.dir_op && (u_alloc.u_lookup.dir_state == GS_FREE)) ||
       (group_used[u_alloc.u_lookup.dir_group[GroupBits-1:0]] == '0));

  // Two ops of one group one cycle apart read the same state unless the op
  // ahead is a command, which writes it in its read cycle
  assign stage_terms[25] = !((u_alloc.dec_op || u_alloc.dec_drain) &&
                             (u_alloc.u_lookup.dir_op || u_alloc.u_lookup.dir_drain) &&
                             (u_alloc.group_q == u_alloc.u_lookup.dir_group) &&
                             !dec_state_write) ||
      (u_alloc.u_lookup.dir_state == u_alloc.state_q);

  // A create passed in its read cycle found its group FREE
  assign stage_terms[16] = !u_alloc.u_decide.usage_clear || (u_alloc.state_q == GS_FREE);
  assign stage_terms[24] = !(u_alloc.u_lookup.dir_op && (u_alloc.u_lookup.dir_op_q.kind == OK_CMD) &&
                             (u_alloc.u_lookup.dir_op_q.cmd.cmd == CO_CREATE) &&
                             (u_alloc.u_lookup.dir_cmd_status == ST_OK)) ||
      (u_alloc.u_lookup.dir_state == GS_FREE);

  // A generation check passed in the directory cycle still holds
  assign stage_terms[17] = !(u_alloc.dec_op &&
      (u_alloc.op_q.kind inside {OK_RELEASE, OK_REPLAY, OK_PREL}) && u_alloc.ref_gen_match_q) ||
      (slot_gen[ref_slot] == u_alloc.op_q.target.gen);

  // Map RAM output of the op in its directory cycle, which misses only the
  // write of the op two cycles ahead, and the forwarded row
  assign stage_terms[18] =
      !(u_alloc.u_lookup.dir_op && (u_alloc.u_lookup.dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_WALK})) ||
      ((u_alloc.u_lookup.dir_row ==
        u_alloc.u_lookup.u_map_ram.mem[u_alloc.u_lookup.dir_map_addr]) &&
       ((u_alloc.u_lookup.map_last_valid &&
         (u_alloc.u_lookup.map_last_addr == u_alloc.u_lookup.dir_map_addr)) ||
        (u_alloc.u_lookup.map_rdata ==
         u_alloc.u_lookup.u_map_ram.mem[u_alloc.u_lookup.dir_map_addr])));

  // A header that passed its group checks found the group ACTIVE or DRAINING
  assign stage_terms[19] = (!(u_alloc.u_lookup.dir_op && (u_alloc.u_lookup.dir_op_q.kind == OK_HDR) &&
      (u_alloc.u_lookup.dir_hdr_drop == DROP_NONE)) ||
      (u_alloc.u_lookup.dir_state inside {GS_ACTIVE, GS_DRAINING})) &&
      (!(u_alloc.dec_op && (u_alloc.op_q.kind == OK_HDR) && (u_alloc.hdr_drop_q == DROP_NONE)) ||
       (u_alloc.state_q inside {GS_ACTIVE, GS_DRAINING}));

  // The last map write is in the RAM, and it is the write of the op one
  // cycle ahead that the decide cycle lays over its row
  assign stage_terms[20] = !u_alloc.u_lookup.map_last_valid ||
      ((u_alloc.u_lookup.map_last_row ==
        u_alloc.u_lookup.u_map_ram.mem[u_alloc.u_lookup.map_last_addr]) &&
       (32'(u_alloc.u_lookup.map_last_addr) < MapRows));
  assign stage_terms[21] = !(u_alloc.dec_op && u_alloc.u_lookup.map_last_valid) ||
      (u_alloc.u_lookup.map_near_q ==
       (u_alloc.u_lookup.map_last_addr == u_alloc.u_lookup.map_addr_q));

  // The last directory write is in the RAM, and a row read misses only a
  // write made in its own cycle
  assign stage_terms[22] = !u_alloc.u_park_dir.written_q ||
      (u_alloc.u_park_dir.written_row_q == dir_mem[u_alloc.u_park_dir.written_slot_q]);
  assign stage_terms[23] = !u_alloc.u_park_dir.read_q ||
      (u_alloc.u_park_dir.written_q &&
       (u_alloc.u_park_dir.written_slot_q == u_alloc.u_park_dir.read_slot_q)) ||
      (u_alloc.u_park_dir.ram_row == dir_mem[u_alloc.u_park_dir.read_slot_q]);

  assign stage_rows = &stage_terms;

  // A slot's generation changes exactly in the cycles whose generation
  // writes name it, so a consumer can watch the writes instead of the array
  logic [    GEN_W-1:0] gen_q         [CFG.SLOTS];
  logic [CFG.SLOTS-1:0] gen_written_q;
  logic                 gen_reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_written_q <= '0;
      for (int i = 0; i < CFG.SLOTS; i++) begin
        gen_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < CFG.SLOTS; i++) begin
        gen_q[i]         <= slot_gen[i];
        gen_written_q[i] <= 1'b0;
        for (int w = 0; w < GEN_WRITES; w++) begin
          if (gen_write_valid[w] && (32'(gen_write_slot[w]) == i)) begin
            gen_written_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    gen_reported = 1'b1;
    for (int i = 0; i < CFG.SLOTS; i++) begin
      if ((gen_q[i] != slot_gen[i]) != gen_written_q[i]) begin
        gen_reported = 1'b0;
      end
    end
  end

  // Decisions of the op one cycle ahead
  logic                alloc_q;
  logic [ GROUP_W-1:0] alloc_group_q;
  logic [   SEQ_W-1:0] alloc_seq_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the covers only
  logic                open_park_q;
  logic                replay_take_q;
  logic [SlotBits-1:0] replay_chunk_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q       <= 1'b0;
      open_park_q   <= 1'b0;
      replay_take_q <= 1'b0;
    end else begin
      alloc_q       <= alloc;
      open_park_q   <= alloc && open_park;
      replay_take_q <= replay_take;
    end
  end

  always_ff @(posedge clk) begin
    replay_chunk_q <= ref_slot;
    alloc_group_q  <= u_alloc.op_q.group;
    alloc_seq_q    <= u_alloc.op_q.hdr.seq;
  end

`ifdef SBR_FORMAL_NORMAL
  // Without the child-order bit no chunk is ordered, so nothing is parked,
  // held by a replay or drained
  logic normal_quiet;

  always_comb begin
    normal_quiet = (held_valid == '0) && (held_open == '0) && !current_valid &&
        !u_alloc.u_park_dir.row_reading && (u_alloc.u_park_dir.u_drain_fifo.count == '0) &&
        !u_alloc.u_lookup.dir_drain && !u_alloc.dec_drain &&
        !(u_alloc.u_lookup.dir_op && u_alloc.u_lookup.dir_cfg.child_order) &&
        !(u_alloc.dec_op && u_alloc.cfg_q.child_order) &&
        !(u_alloc.u_lookup.dir_op &&
          (u_alloc.u_lookup.dir_op_q.kind inside {OK_REPLAY, OK_PREL})) &&
        !(u_alloc.dec_op && (u_alloc.op_q.kind inside {OK_REPLAY, OK_PREL}));
    for (int c = 0; c < CFG.SLOTS; c++) begin
      if (owner_valid[c] && (dir_mem[c].ordered || (dir_mem[c].parked != '0))) begin
        normal_quiet = 1'b0;
      end
    end
  end
`endif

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
      p_list_heads : assert (list_heads);
      p_heads_ready : assert (heads_ready);
      p_fifo_counts : assert (fifo_counts);
      p_conservation : assert (conservation);
      p_stale_release : assert (!stale_release_decide || stale_release_quiet);
      p_stale_release_output :
      assert (!stale_release_output || (!release_valid && !(a2t_valid && a2t.slot_valid)));
      p_used_matches : assert (used_matches);
      p_free_groups_empty : assert (free_groups_empty);
      p_parked_ordered : assert (parked_ordered);
      p_used_no_underflow : assert (used_no_underflow);
      p_used_within_quota : assert (used_within_quota);
      p_alloc_active : assert (alloc_active);
      p_replay_parked : assert (replay_parked);
      p_prel_held : assert (prel_held);
      p_pipeline_state : assert (pipeline_state);
      p_stage_rows : assert (stage_rows);
      p_gen_reported : assert (gen_reported);
`ifdef SBR_FORMAL_NORMAL
      p_normal_quiet : assert (normal_quiet);
`endif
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
      c_stale_release : cover (stale_release_decide && (u_alloc.u_decide.own.state == CP_OWNED));
      c_quota_full :
      cover (u_alloc.u_decide.is_hdr && u_alloc.u_decide.want_slot && u_alloc.head_valid &&
             (u_alloc.u_decide.drop == DROP_NO_SLOT));
      c_abort_walk_owned : cover (u_alloc.u_decide.walk_owned);
      c_flip_after_use :
      cover (grp_wr_valid && (g2a.op.cmd.cmd == CO_FLIP) && (released_once != '0));
      c_park : cover (u_alloc.park_take);
      c_replay : cover (replay_take);
      c_prel : cover (prel_exec);
      c_drain_entry : cover (flight_entry_dec);
      c_drain_chunk : cover (flight_chunk_dec);
      c_alloc_pair : cover (alloc && alloc_q);
      c_open_park_pair : cover (alloc && open_park && open_park_q);
      c_first_again :
      cover (alloc_q && u_alloc.u_decide.is_hdr && (u_alloc.op_q.group == alloc_group_q) &&
             (u_alloc.op_q.hdr.seq == alloc_seq_q));
      c_header_behind_replay :
      cover (replay_take_q && u_alloc.existing && (u_alloc.chunk_slot == replay_chunk_q));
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

  a_list_heads :
  assert property (@(posedge clk) disable iff (!rst_n) list_heads);

  a_heads_ready :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ready);

  a_fifo_counts :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_counts);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) conservation);

  a_stale_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_release_read |=> stale_release_quiet ##1 (!release_valid && !a2t.slot_valid));

  a_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n) used_matches);

  a_free_groups_empty :
  assert property (@(posedge clk) disable iff (!rst_n) free_groups_empty);

  a_parked_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) parked_ordered);

  a_used_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) used_no_underflow);

  a_used_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) used_within_quota);

  a_alloc_active :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_active);

  a_replay_parked :
  assert property (@(posedge clk) disable iff (!rst_n) replay_parked);

  a_prel_held :
  assert property (@(posedge clk) disable iff (!rst_n) prel_held);

  a_pipeline_state :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_state);

  a_stage_rows :
  assert property (@(posedge clk) disable iff (!rst_n) stage_rows);

  a_gen_reported :
  assert property (@(posedge clk) disable iff (!rst_n) gen_reported);

`endif

endmodule
