// ============================================================================
// sbr_slot_alloc.sv : stage A, window map, quotas and slot ownership
// ============================================================================

module sbr_slot_alloc
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type g2a_t = sbr_pkg::g2a_t,
    parameter type a2t_t = sbr_pkg::a2t_t,
    parameter type cmd_rsp_t = sbr_pkg::cmd_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       init_done,
    input  logic                       g2a_valid,
    input  g2a_t                       g2a,
    output logic         [GROUP_W-1:0] grp_rd_group,
    input  group_state_e               grp_rd_state,
    input  logic                       grp_rd_ptr,
    output logic                       grp_wr_valid,
    output logic         [GROUP_W-1:0] grp_wr_group,
    output group_state_e               grp_wr_state,
    output logic                       grp_wr_ptr,
    output logic                       newest_wr_valid,
    output logic         [GROUP_W-1:0] newest_wr_group,
    output logic                       newest_wr_all,
    output logic         [  POS_W-1:0] newest_wr_pos,
    output logic                       newest_wr_set,
    output logic         [  SEQ_W-1:0] newest_wr_seq,
    output logic                       a2t_valid,
    output a2t_t                       a2t,
    output logic         [  GEN_W-1:0] slot_gen       [CFG.SLOTS],
    output logic                       release_valid,
    output logic         [ SLOT_W-1:0] release_slot,
    output logic                       cmd_rsp_valid,
    output cmd_rsp_t                   cmd_rsp,
    output logic                       idle_valid,
    output logic         [GROUP_W-1:0] idle_group,
    output logic         [   SLOT_W:0] free_slots,
    output logic                       gap_valid,
    input  logic                       gap_ready,
    input  logic                       status_rd_valid,
    // Builds with fewer groups read only the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [GROUP_W-1:0] status_rd_group,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [QUOTA_W-1:0] status_rd_used,
    output logic         [QUOTA_W-1:0] status_rd_quota
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int GroupBits = $clog2(CFG.GROUPS);
  localparam int PosBits = $clog2(CFG.MAX_WINDOW);
  localparam int MapRows = CFG.GROUPS * CFG.MAX_WINDOW;
  localparam int MapAddrW = GroupBits + PosBits;
  localparam int SweepLen = (MapRows > CFG.SLOTS) ? MapRows : CFG.SLOTS;
  localparam int SweepW = $clog2(SweepLen + 1);
  localparam int FreeCountW = $clog2(CFG.SLOTS + 1);
  localparam int ChildBits = (CFG.MAX_CHILDREN > 1) ? $clog2(CFG.MAX_CHILDREN) : 1;

  // One map copy and one map row (both copies of a window position)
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

  // Used count and quota of one group
  typedef struct packed {
    logic [QUOTA_W-1:0] used;
    logic [QUOTA_W-1:0] quota;
  } usage_t;

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic [SweepW-1:0] sweep_index;
  logic              sweeping;

  assign sweeping = !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= '0;
      init_done   <= 1'b0;
    end else if (sweeping) begin
      sweep_index <= sweep_index + 1'b1;
      init_done   <= (32'(sweep_index) == SweepLen - 1);
    end
  end

  // ==========================================================================
  // Read cycle
  // ==========================================================================

  // The drainer takes the read cycle when no op enters
  logic                 drain_valid;
  logic                 drain_entry;
  logic [ SlotBits-1:0] drain_slot;
  logic [GroupBits-1:0] drain_group;
  logic                 drain_issue;

  assign drain_issue = drain_valid && !g2a_valid && init_done;

  sbr_pkg::op_t                op;
  logic         [ GROUP_W-1:0] read_group;
  logic                        state_fwd;
  group_state_e                state_now;
  logic                        ptr_now;
  group_cfg_t                  cfg_active;
  logic         [         2:0] window_log2;
  logic         [ PosBits-1:0] pos_mask;
  logic         [ PosBits-1:0] map_pos;
  logic                        copy_sel;
  logic         [   LAP_W-1:0] lap;
  logic         [MapAddrW-1:0] map_addr;
  logic                        map_read;
  drop_e                       hdr_drop;

  assign op = g2a.op;
  assign read_group = g2a_valid ? op.group : GROUP_W'(drain_group);
  assign grp_rd_group = read_group;

  // A drainer release can follow an op by one cycle, so it takes the group
  // state that the op writes in this cycle. Ops are two cycles apart and
  // read the table after the write.
  assign state_fwd = drain_issue && grp_wr_valid && (grp_wr_group == read_group);
  assign state_now = state_fwd ? grp_wr_state : grp_rd_state;
  assign ptr_now = grp_rd_ptr;

  assign cfg_active = ptr_now ? g2a.cfg1 : g2a.cfg0;
  assign window_log2 = cfg_active.window_log2;

  // Window position, copy and lap of the chunk, or the walked row
  always_comb begin
    pos_mask = '0;
    for (int i = 0; i < PosBits; i++) begin
      pos_mask[i] = (i < 32'(window_log2));
    end
  end

  assign map_pos = (op.kind == OK_WALK) ? op.cmd.pos[PosBits-1:0] :
      (op.hdr.seq[PosBits-1:0] & pos_mask);
  assign copy_sel = (op.kind == OK_WALK) ? op.cmd.copy : op.hdr.seq[{2'b00, window_log2}];
  assign lap = LAP_W'(op.hdr.seq >> ({1'b0, window_log2} + 4'd1));
  assign map_addr = {op.group[GroupBits-1:0], map_pos};

  assign map_read = g2a_valid && (op.kind inside {OK_HDR, OK_RELEASE, OK_WALK});

  // Header checks that need no map or count
  always_comb begin
    hdr_drop = DROP_NONE;
    if (state_now == GS_FREE) begin
      hdr_drop = DROP_GROUP_FREE;
    end else if (state_now == GS_ABORTING) begin
      hdr_drop = DROP_GROUP_ABORTING;
    end else if (op.hdr.epoch != cfg_active.epoch) begin
      hdr_drop = DROP_STALE_EPOCH;
    end else if (!op.hdr.result && (op.hdr.child >= HDR_CHILD_W'(cfg_active.children))) begin
      hdr_drop = DROP_BAD_CHILD;
    end else if (op.hdr.result && cfg_active.is_root) begin
      hdr_drop = DROP_RESULT_AT_ROOT;
    end
  end

  // Age behind the newest chunk that the group table saw
  logic [SEQ_W-1:0] table_age;

  assign table_age = g2a.newest_seq - op.hdr.seq;

  // Registered for the directory cycle
  logic                        dir_op;
  logic                        dir_drain;
  logic                        dir_drain_entry;
  logic         [SlotBits-1:0] dir_drain_slot;
  sbr_pkg::op_t                dir_op_q;
  logic         [ GROUP_W-1:0] dir_group;
  group_cfg_t                  dir_cfg;
  group_state_e                dir_state;
  logic                        dir_ptr;
  logic                        dir_copy;
  logic         [   LAP_W-1:0] dir_lap;
  logic         [MapAddrW-1:0] dir_map_addr;
  drop_e                       dir_hdr_drop;
  logic                        dir_table_valid;
  logic         [   SEQ_W-1:0] dir_table_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_op          <= 1'b0;
      dir_drain       <= 1'b0;
      dir_drain_entry <= 1'b0;
      dir_drain_slot  <= '0;
      dir_op_q        <= '0;
      dir_group       <= '0;
      dir_cfg         <= '0;
      dir_state       <= GS_FREE;
      dir_ptr         <= 1'b0;
      dir_copy        <= 1'b0;
      dir_lap         <= '0;
      dir_map_addr    <= '0;
      dir_hdr_drop    <= DROP_NONE;
      dir_table_valid <= 1'b0;
      dir_table_age   <= '0;
    end else begin
      dir_op    <= g2a_valid;
      dir_drain <= drain_issue;
      if (g2a_valid || drain_issue) begin
        dir_group <= read_group;
        dir_state <= state_now;
        dir_ptr   <= ptr_now;
      end
      if (drain_issue) begin
        dir_drain_entry <= drain_entry;
        dir_drain_slot  <= drain_slot;
      end
      if (g2a_valid) begin
        dir_op_q        <= op;
        dir_cfg         <= cfg_active;
        dir_copy        <= copy_sel;
        dir_lap         <= lap;
        dir_map_addr    <= map_addr;
        dir_hdr_drop    <= hdr_drop;
        dir_table_valid <= g2a.newest_valid;
        dir_table_age   <= table_age;
      end
    end
  end

  // ==========================================================================
  // Directory cycle
  // ==========================================================================

  // Map row, taking the write of the op ahead that has not reached the RAM
  map_row_t                map_rdata;
  logic                    map_wb_valid;
  logic     [MapAddrW-1:0] map_wb_addr;
  map_row_t                map_wb_data;
  map_row_t                dir_row;
  logic     [SlotBits-1:0] dir_own_slot;

  assign dir_row = (map_wb_valid && (map_wb_addr == dir_map_addr)) ? map_wb_data : map_rdata;
  assign dir_own_slot = dir_copy ? dir_row.copy1.slot : dir_row.copy0.slot;

  // Directory row of the chunk: the owned copy for a header, the reference
  // for a release or replay
  logic                op_dir_read;
  logic [SlotBits-1:0] op_dir_slot;
  logic                ops_near;
  logic                usage_read;
  logic                dec_op;

  assign op_dir_read = dir_op && (dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_REPLAY});
  assign op_dir_slot = (dir_op_q.kind == OK_HDR) ? dir_own_slot :
      dir_op_q.target.slot[SlotBits-1:0];
  assign ops_near = dir_op || dec_op;

  assign usage_read = (dir_op && (dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_CMD, OK_WALK,
                                                         OK_PREL})) ||
      (dir_drain && dir_drain_entry);

  // Generation of the referenced slot. The only write that can meet it here
  // is the drainer's in the decide cycle, on a parked slot.
  logic                dec_drain;
  logic                dec_drain_entry;
  logic [SlotBits-1:0] dec_drain_slot;
  logic [SlotBits-1:0] dir_ref_slot;
  logic                dir_gen_match;

  assign dir_ref_slot = dir_op_q.target.slot[SlotBits-1:0];
  assign dir_gen_match = (slot_gen[dir_ref_slot] == dir_op_q.target.gen) &&
      !(dec_drain && dec_drain_entry && (dec_drain_slot == dir_ref_slot));

  // Command checks
  logic    args_ok;
  status_e dir_cmd_status;

  assign args_ok = (dir_op_q.cmd.cfg.children != '0) &&
      (32'(dir_op_q.cmd.cfg.children) <= CFG.MAX_CHILDREN) &&
      (32'(dir_op_q.cmd.cfg.window_log2) <= PosBits);

  always_comb begin
    dir_cmd_status = ST_OK;
    unique case (dir_op_q.cmd.cmd)
      CO_CREATE: begin
        if (dir_state != GS_FREE) begin
          dir_cmd_status = ST_BAD_STATE;
        end else if (!args_ok) begin
          dir_cmd_status = ST_BAD_ARG;
        end
      end
      CO_MODIFY: begin
        if (dir_state != GS_ACTIVE) begin
          dir_cmd_status = ST_BAD_STATE;
        end else if (!args_ok || (dir_op_q.cmd.cfg.epoch == dir_cfg.epoch)) begin
          dir_cmd_status = ST_BAD_ARG;
        end
      end
      CO_RETIRE: begin
        if (dir_state != GS_ACTIVE) begin
          dir_cmd_status = ST_BAD_STATE;
        end
      end
      CO_ABORT: begin
        if (dir_state inside {GS_FREE, GS_ABORTING}) begin
          dir_cmd_status = ST_BAD_STATE;
        end
      end
      CO_QUOTA: begin
        if (dir_state == GS_FREE) begin
          dir_cmd_status = ST_BAD_STATE;
        end
      end
      default: begin
        dir_cmd_status = ST_OK;
      end
    endcase
  end

  // Newest chunk at the window position. The group table read it three
  // cycles ago, so the last two writes of stage A are laid over it. Ages are
  // taken for each and chosen in the decide cycle, so the match logic does
  // not sit in front of the carry chain.
  logic               fwd_valid        [2];
  logic [GROUP_W-1:0] fwd_group        [2];
  logic               fwd_all          [2];
  logic [  POS_W-1:0] fwd_pos          [2];
  logic               fwd_set          [2];
  logic [  SEQ_W-1:0] fwd_seq          [2];
  logic               dir_fwd_hit      [2];
  logic [  SEQ_W-1:0] dir_fwd_age      [2];
  logic               dir_newest_valid;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      dir_fwd_hit[i] = fwd_valid[i] && (fwd_group[i] == dir_op_q.group) &&
          (fwd_all[i] || (fwd_pos[i] == POS_W'(dir_map_addr[PosBits-1:0])));
      dir_fwd_age[i] = fwd_seq[i] - dir_op_q.hdr.seq;
    end
  end

  assign dir_newest_valid = dir_fwd_hit[0] ? fwd_set[0] :
      dir_fwd_hit[1] ? fwd_set[1] : dir_table_valid;

  // Registered for the decide cycle
  sbr_pkg::op_t                op_q;
  logic         [ GROUP_W-1:0] group_q;
  group_cfg_t                  cfg_q;
  group_state_e                state_q;
  logic                        copy_q;
  logic         [   LAP_W-1:0] lap_q;
  logic         [MapAddrW-1:0] map_addr_q;
  map_row_t                    row;
  drop_e                       hdr_drop_q;
  logic                        ref_gen_match_q;
  status_e                     cmd_status;
  logic                        newest_valid_q;
  logic                        fwd_hit_q       [2];
  logic         [   SEQ_W-1:0] fwd_age_q       [2];
  logic         [   SEQ_W-1:0] table_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_op          <= 1'b0;
      dec_drain       <= 1'b0;
      dec_drain_entry <= 1'b0;
      dec_drain_slot  <= '0;
      op_q            <= '0;
      group_q         <= '0;
      cfg_q           <= '0;
      state_q         <= GS_FREE;
      copy_q          <= 1'b0;
      lap_q           <= '0;
      map_addr_q      <= '0;
      row             <= '0;
      hdr_drop_q      <= DROP_NONE;
      ref_gen_match_q <= 1'b0;
      cmd_status      <= ST_OK;
      newest_valid_q  <= 1'b0;
      fwd_hit_q       <= '{default: 1'b0};
      fwd_age_q       <= '{default: '0};
      table_age_q     <= '0;
    end else begin
      dec_op    <= dir_op;
      dec_drain <= dir_drain;
      if (dir_op || dir_drain) begin
        group_q <= dir_group;
        state_q <= dir_state;
      end
      if (dir_drain) begin
        dec_drain_entry <= dir_drain_entry;
        dec_drain_slot  <= dir_drain_slot;
      end
      if (dir_op) begin
        op_q            <= dir_op_q;
        cfg_q           <= dir_cfg;
        copy_q          <= dir_copy;
        lap_q           <= dir_lap;
        map_addr_q      <= dir_map_addr;
        row             <= dir_row;
        hdr_drop_q      <= dir_hdr_drop;
        ref_gen_match_q <= dir_gen_match;
        cmd_status      <= dir_cmd_status;
        newest_valid_q  <= dir_newest_valid;
        fwd_hit_q       <= dir_fwd_hit;
        fwd_age_q       <= dir_fwd_age;
        table_age_q     <= dir_table_age;
      end
    end
  end

  // ==========================================================================
  // Decide cycle: window map
  // ==========================================================================

  map_copy_t                  own;
  copy_state_e                other_state;
  logic        [SlotBits-1:0] other_slot;
  logic        [   LAP_W-1:0] other_lap;
  usage_t                     usage;
  usage_t                     usage_rdata;
  logic                       usage_fwd_valid;
  logic        [ GROUP_W-1:0] usage_fwd_group;
  usage_t                     usage_fwd;
  logic        [   LAP_W-1:0] lap_step;
  logic        [   LAP_W-1:0] ack_lap;
  logic                       head_valid;
  logic        [SlotBits-1:0] head_slot;
  logic                       second_valid;
  logic        [SlotBits-1:0] second_slot;
  logic                       is_hdr;
  logic                       is_release;
  logic                       is_walk;
  logic                       is_cmd;
  logic                       is_replay;
  logic                       is_prel;

  // The count written in the cycle of the read is taken from its register
  assign usage = (usage_fwd_valid && (usage_fwd_group == group_q)) ? usage_fwd : usage_rdata;

  assign own = copy_q ? row.copy1 : row.copy0;
  assign other_state = copy_q ? row.copy0.state : row.copy1.state;
  assign other_slot = copy_q ? row.copy0.slot : row.copy1.slot;
  assign other_lap = copy_q ? row.copy0.lap : row.copy1.lap;
  assign lap_step = lap_q - own.lap;

  // Chunk S - W sits in the other copy, one lap back when S is in copy 0
  assign ack_lap = copy_q ? lap_q : lap_q - 1'b1;

  // Stale at 2W or more behind the newest chunk of its position, in
  // serial-number order
  logic [SEQ_W-1:0] age;
  logic [SEQ_W-2:0] age_limit_mask;
  logic             age_stale;
  logic             age_newer;

  always_comb begin
    for (int i = 0; i < SEQ_W - 1; i++) begin
      age_limit_mask[i] = (i > 32'(cfg_q.window_log2));
    end
  end

  assign age = fwd_hit_q[0] ? fwd_age_q[0] : fwd_hit_q[1] ? fwd_age_q[1] : table_age_q;
  assign age_stale = newest_valid_q && !age[SEQ_W-1] && |(age[SEQ_W-2:0] & age_limit_mask);
  assign age_newer = !newest_valid_q || (age[SEQ_W-1] && |age[SEQ_W-2:0]);

  assign is_hdr = dec_op && (op_q.kind == OK_HDR);
  assign is_release = dec_op && (op_q.kind == OK_RELEASE);
  assign is_walk = dec_op && (op_q.kind == OK_WALK);
  assign is_cmd = dec_op && (op_q.kind == OK_CMD);
  assign is_replay = dec_op && (op_q.kind == OK_REPLAY);
  assign is_prel = dec_op && (op_q.kind == OK_PREL);

  // A first arrival of a child-order sum opens an ordered chunk, and one from
  // a child above 0 also parks, so it needs two slots
  logic ordered_open;
  logic open_park;
  logic room_one;
  logic room_two;

  assign ordered_open = cfg_q.child_order && !op_q.hdr.result && is_ordered_sum(
      op_q.hdr.opcode, op_q.hdr.dtype
  );
  assign open_park = ordered_open && (op_q.hdr.child != '0);
  assign room_one = (usage.used < usage.quota) && head_valid;
  assign room_two = (32'(usage.used) + 2 <= 32'(usage.quota)) && second_valid;

  // Header decision
  logic          want_slot;
  logic          use_owned;
  logic          alloc;
  drop_e         drop;
  release_mark_e late_mark;
  logic          ack_valid;

  always_comb begin
    want_slot = 1'b0;
    use_owned = 1'b0;
    drop      = hdr_drop_q;
    late_mark = MARK_NONE;
    if ((hdr_drop_q == DROP_NONE) && age_stale) begin
      if (op_q.hdr.result) begin
        drop = DROP_RESULT_UNEXPECTED;
      end else begin
        drop      = DROP_STALE_CHUNK;
        late_mark = MARK_STALE;
      end
    end else if (hdr_drop_q == DROP_NONE) begin
      unique case (own.state)
        CP_OWNED: begin
          if (lap_step == '0) begin
            use_owned = 1'b1;
          end else if (op_q.hdr.result) begin
            drop = DROP_RESULT_UNEXPECTED;
          end else if (!lap_step[LAP_W-1]) begin
            drop = DROP_NO_SLOT;
          end else begin
            drop      = DROP_STALE_CHUNK;
            late_mark = MARK_STALE;
          end
        end
        // A released copy opens for any newer lap, because an engine below
        // may never send a chunk that it aborted. An older lap is told that
        // its chunk is gone, so its worker does not retry forever.
        CP_RELEASED: begin
          if (op_q.hdr.result) begin
            drop = DROP_RESULT_UNEXPECTED;
          end else if ((lap_step != '0) && !lap_step[LAP_W-1]) begin
            want_slot = 1'b1;
          end else begin
            drop      = DROP_STALE_CHUNK;
            late_mark = (lap_step == '0) ? own.mark : MARK_STALE;
          end
        end
        default: begin
          if (op_q.hdr.result) begin
            drop = DROP_RESULT_UNEXPECTED;
          end else begin
            want_slot = 1'b1;
          end
        end
      endcase
      if (want_slot) begin
        if (state_q == GS_DRAINING) begin
          drop = DROP_DRAINING;
        end else if (open_park ? !room_two : !room_one) begin
          drop = DROP_NO_SLOT;
        end
      end
    end
  end

  assign alloc = is_hdr && want_slot && (drop == DROP_NONE);
  assign ack_valid = (hdr_drop_q == DROP_NONE) && !op_q.hdr.result &&
      (other_state == CP_OWNED) && (other_lap == ack_lap);

  // Release, parking release, walk
  logic [SlotBits-1:0] ref_slot;
  logic                release_exec;
  logic                prel_exec;
  logic                drain_release;
  logic                walk_owned;
  logic                walk_clear;
  logic                count_down;
  logic                became_idle;

  assign ref_slot = op_q.target.slot[SlotBits-1:0];
  assign release_exec = is_release && ref_gen_match_q && (own.state == CP_OWNED) &&
      (own.slot == ref_slot);
  assign prel_exec = is_prel && ref_gen_match_q;
  assign drain_release = dec_drain && dec_drain_entry;
  assign walk_owned = is_walk && (op_q.cmd.walk == WALK_ABORT) && (own.state == CP_OWNED);
  assign walk_clear = is_walk && (op_q.cmd.walk == WALK_CLEAR);
  assign count_down = release_exec || prel_exec || drain_release;
  assign became_idle = count_down && (usage.used == QUOTA_W'(1)) &&
      (state_q inside {GS_DRAINING, GS_ABORTING});

  // ==========================================================================
  // Decide cycle: parking directory
  // ==========================================================================

  co_verdict_e                dir_verdict;
  drop_e                      verdict_drop;
  logic                       fold_overwrite;
  logic                       fold_complete;
  logic                       fold_replay_next;
  logic                       park_take;
  logic        [SlotBits-1:0] replay_slot;
  logic                       release_drains;
  logic                       existing;
  logic        [SlotBits-1:0] chunk_slot;
  logic        [SlotBits-1:0] park_head;

  assign existing   = is_hdr && use_owned && !op_q.hdr.result;
  assign chunk_slot = alloc ? head_slot : (is_hdr ? own.slot : ref_slot);
  assign park_head  = alloc ? second_slot : head_slot;

  sbr_park_dir #(
      .CFG(CFG)
  ) u_park_dir (
      .clk             (clk),
      .rst_n           (rst_n),
      .op_read         (op_dir_read),
      .op_read_slot    (op_dir_slot),
      .ops_near        (ops_near),
      .dec_existing    (existing),
      .dec_alloc       (alloc),
      .dec_ordered     (ordered_open),
      .dec_open_park   (open_park),
      .dec_replay      (is_replay && ref_gen_match_q),
      .dec_release     (release_exec),
      .dec_slot        (chunk_slot),
      .dec_group       (group_q[GroupBits-1:0]),
      .dec_child       (op_q.hdr.child[ChildBits-1:0]),
      .dec_opcode      (op_q.hdr.opcode),
      .dec_dtype       (op_q.hdr.dtype),
      .dec_length      (op_q.hdr.length),
      .dec_seq         (op_q.hdr.seq),
      .dec_children    (cfg_q.children),
      .park_room       (room_one),
      .park_head       (park_head),
      .verdict         (dir_verdict),
      .verdict_drop    (verdict_drop),
      .fold_overwrite  (fold_overwrite),
      .fold_complete   (fold_complete),
      .fold_replay_next(fold_replay_next),
      .park_take       (park_take),
      .replay_slot     (replay_slot),
      .release_drains  (release_drains),
      .gap_valid       (gap_valid),
      .gap_ready       (gap_ready),
      .drain_valid     (drain_valid),
      .drain_entry     (drain_entry),
      .drain_slot      (drain_slot),
      .drain_group     (drain_group),
      .drain_issue     (drain_issue)
  );

  // Verdict and the drop it stands for
  co_verdict_e verdict;
  drop_e       hdr_result;

  always_comb begin
    verdict    = CV_NONE;
    hdr_result = drop;
    if (is_hdr && want_slot && ordered_open) begin
      if (alloc) begin
        verdict = open_park ? CV_OPEN_PARK : CV_FOLD;
      end else if (open_park && (drop == DROP_NO_SLOT)) begin
        verdict = CV_DROP;
      end
    end else if (existing || is_replay) begin
      verdict = dir_verdict;
      if (existing) begin
        hdr_result = verdict_drop;
      end
    end
  end

  // Map write-back, held until a cycle without a map read
  logic      map_write;
  map_row_t  row_next;
  map_copy_t own_next;
  logic      map_wb_write;

  always_comb begin
    own_next = own;
    if (alloc) begin
      own_next.state = CP_OWNED;
      own_next.slot  = head_slot;
      own_next.lap   = lap_q;
      own_next.mark  = MARK_NONE;
    end else begin
      own_next.state = CP_RELEASED;
      own_next.mark  = op_q.target.mark;
    end
    row_next = row;
    if (walk_clear) begin
      row_next = '0;
    end else if (copy_q) begin
      row_next.copy1 = own_next;
    end else begin
      row_next.copy0 = own_next;
    end
  end

  assign map_write = alloc || release_exec || walk_clear;
  assign map_wb_write = map_wb_valid && !map_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_wb_valid <= 1'b0;
      map_wb_addr  <= '0;
      map_wb_data  <= '0;
    end else if (map_write) begin
      map_wb_valid <= 1'b1;
      map_wb_addr  <= map_addr_q;
      map_wb_data  <= row_next;
    end else if (map_wb_write) begin
      map_wb_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Decide cycle: commands
  // ==========================================================================

  logic cmd_ok;
  logic quota_write;
  logic usage_clear;

  assign cmd_ok = is_cmd && (cmd_status == ST_OK);
  assign usage_clear = cmd_ok && (op_q.cmd.cmd == CO_CREATE);
  assign quota_write = cmd_ok && (op_q.cmd.cmd inside {CO_CREATE, CO_QUOTA});

  // Newest chunk write-back, cleared for every position by the sweep, a
  // create or a flip
  logic newest_clear;

  assign newest_clear = cmd_ok && (op_q.cmd.cmd inside {CO_CREATE, CO_FLIP});

  always_comb begin
    newest_wr_valid = (alloc && age_newer) || newest_clear;
    newest_wr_group = op_q.group;
    newest_wr_all   = newest_clear;
    newest_wr_pos   = POS_W'(map_addr_q[PosBits-1:0]);
    newest_wr_set   = alloc;
    newest_wr_seq   = op_q.hdr.seq;
    if (sweeping) begin
      newest_wr_valid = (32'(sweep_index) < CFG.GROUPS);
      newest_wr_group = GROUP_W'(sweep_index);
      newest_wr_all   = 1'b1;
      newest_wr_set   = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= '{default: 1'b0};
      fwd_group <= '{default: '0};
      fwd_all   <= '{default: 1'b0};
      fwd_pos   <= '{default: '0};
      fwd_set   <= '{default: 1'b0};
      fwd_seq   <= '{default: '0};
    end else if (newest_wr_valid && !sweeping) begin
      fwd_valid[0] <= 1'b1;
      fwd_group[0] <= newest_wr_group;
      fwd_all[0]   <= newest_wr_all;
      fwd_pos[0]   <= newest_wr_pos;
      fwd_set[0]   <= newest_wr_set;
      fwd_seq[0]   <= newest_wr_seq;
      fwd_valid[1] <= fwd_valid[0];
      fwd_group[1] <= fwd_group[0];
      fwd_all[1]   <= fwd_all[0];
      fwd_pos[1]   <= fwd_pos[0];
      fwd_set[1]   <= fwd_set[0];
      fwd_seq[1]   <= fwd_seq[0];
    end
  end

  // Group state write, in the directory cycle so that the group table sees
  // it before it decides on the next command
  always_comb begin
    grp_wr_valid = dir_op && (dir_op_q.kind == OK_CMD) && (dir_cmd_status == ST_OK) &&
        (dir_op_q.cmd.cmd != CO_QUOTA);
    grp_wr_group = dir_op_q.group;
    grp_wr_state = dir_state;
    grp_wr_ptr = dir_ptr;
    unique case (dir_op_q.cmd.cmd)
      CO_CREATE: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = 1'b0;
      end
      CO_MODIFY, CO_RETIRE: grp_wr_state = GS_DRAINING;
      CO_ABORT: grp_wr_state = GS_ABORTING;
      CO_FLIP: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = !dir_ptr;
      end
      CO_FREE: begin
        grp_wr_state = GS_FREE;
        grp_wr_ptr   = 1'b0;
      end
      default: grp_wr_state = dir_state;
    endcase
  end

  // Used count and quota write-back
  logic   count_up;
  logic   usage_write;
  usage_t usage_next;

  assign count_up = alloc || park_take;

  always_comb begin
    usage_next = usage;
    if (usage_clear) begin
      usage_next.used = '0;
    end else if (count_up) begin
      usage_next.used = usage.used + ((open_park && alloc) ? QUOTA_W'(2) : QUOTA_W'(1));
    end else if (count_down) begin
      usage_next.used = usage.used - 1'b1;
    end
    if (quota_write) begin
      usage_next.quota = op_q.cmd.quota;
    end
  end

  assign usage_write = count_up || count_down || quota_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usage_fwd_valid <= 1'b0;
      usage_fwd_group <= '0;
      usage_fwd       <= '0;
    end else begin
      usage_fwd_valid <= usage_write;
      usage_fwd_group <= group_q;
      usage_fwd       <= usage_next;
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  logic                    map_en;
  logic                    map_we;
  logic     [MapAddrW-1:0] map_ram_addr;
  map_row_t                map_wdata;

  always_comb begin
    map_en       = map_read || map_wb_write || sweeping;
    map_we       = map_wb_write || sweeping;
    map_ram_addr = map_read ? map_addr : map_wb_addr;
    map_wdata    = map_wb_data;
    if (sweeping) begin
      map_ram_addr = MapAddrW'(sweep_index);
      map_wdata    = '0;
    end
  end

  sbr_ram_1p #(
      .WIDTH($bits(map_row_t)),
      .DEPTH(MapRows)
  ) u_map_ram (
      .clk  (clk),
      .en   (map_en && (!sweeping || (32'(sweep_index) < MapRows))),
      .we   (map_we),
      .addr (map_ram_addr),
      .wdata(map_wdata),
      .rdata(map_rdata)
  );

  // Read in the directory cycle, written in the decide cycle
  logic                   usage_we;
  logic   [GroupBits-1:0] usage_wr_addr;
  usage_t                 usage_wdata;

  always_comb begin
    usage_we      = usage_write;
    usage_wr_addr = group_q[GroupBits-1:0];
    usage_wdata   = usage_next;
    if (sweeping) begin
      usage_we      = (32'(sweep_index) < CFG.GROUPS);
      usage_wr_addr = GroupBits'(sweep_index);
      usage_wdata   = '0;
    end
  end

  sbr_ram_1r1w #(
      .WIDTH($bits(usage_t)),
      .DEPTH(CFG.GROUPS)
  ) u_usage_ram (
      .clk    (clk),
      .rd_en  (usage_read),
      .rd_addr(dir_group[GroupBits-1:0]),
      .rd_data(usage_rdata),
      .wr_en  (usage_we),
      .wr_addr(usage_wr_addr),
      .wr_data(usage_wdata)
  );

  // Shadow copy for software reads, so the op port is never borrowed
  usage_t status_usage;

  sbr_ram_1r1w #(
      .WIDTH($bits(usage_t)),
      .DEPTH(CFG.GROUPS)
  ) u_status_ram (
      .clk    (clk),
      .rd_en  (status_rd_valid),
      .rd_addr(status_rd_group[GroupBits-1:0]),
      .rd_data(status_usage),
      .wr_en  (usage_we),
      .wr_addr(usage_wr_addr),
      .wr_data(usage_wdata)
  );

  assign status_rd_used  = status_usage.used;
  assign status_rd_quota = status_usage.quota;

  // ==========================================================================
  // Free list, quarantine and generations
  // ==========================================================================

  logic [FreeCountW-1:0] available;
  logic                  to_free;
  logic [  SlotBits-1:0] to_free_slot;

  // A chunk with parked entries goes to the drainer instead
  assign to_free = (release_exec && !release_drains) || prel_exec || dec_drain;
  assign to_free_slot = dec_drain ? dec_drain_slot : ref_slot;

  sbr_free_list #(
      .CFG(CFG)
  ) u_free_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_valid   (sweeping && (32'(sweep_index) < CFG.SLOTS)),
      .fill_slot    (SlotBits'(sweep_index)),
      .release_valid(to_free),
      .release_slot (to_free_slot),
      .pop          (count_up),
      .pop_second   (alloc && open_park),
      .head_valid   (head_valid),
      .head_slot    (head_slot),
      .second_valid (second_valid),
      .second_slot  (second_slot),
      .available    (available)
  );

  assign free_slots = (SLOT_W + 1)'(available);

  // New generations come from registered values only: the free-list heads
  // for an allocation or park, the reference for a release, whose
  // generation matched the slot's in the directory cycle, and the drainer's
  // parked slot.
  logic                gen_bump;
  logic [SlotBits-1:0] gen_slot;
  logic [   GEN_W-1:0] gen_head_next;
  logic [   GEN_W-1:0] gen_second_next;
  logic [   GEN_W-1:0] gen_next;
  logic                gen_second_bump;

  assign gen_bump = count_up || release_exec || prel_exec || drain_release;
  assign gen_head_next = slot_gen[head_slot] + 1'b1;
  assign gen_second_next = slot_gen[second_slot] + 1'b1;
  assign gen_second_bump = alloc && open_park;

  always_comb begin
    gen_slot = ref_slot;
    gen_next = op_q.target.gen + 1'b1;
    if (count_up) begin
      gen_slot = head_slot;
      gen_next = gen_head_next;
    end else if (drain_release) begin
      gen_slot = dec_drain_slot;
      gen_next = slot_gen[dec_drain_slot] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.SLOTS; i++) begin
        slot_gen[i] <= '0;
      end
    end else begin
      if (gen_bump) begin
        slot_gen[gen_slot] <= gen_next;
      end
      if (gen_second_bump) begin
        slot_gen[second_slot] <= gen_second_next;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  a2t_t     a2t_next;
  cmd_rsp_t rsp_next;

  always_comb begin
    a2t_next            = '0;
    a2t_next.op         = op_q;
    a2t_next.cfg        = cfg_q;
    a2t_next.co_verdict = verdict;
    if (is_hdr) begin
      a2t_next.drop       = hdr_result;
      a2t_next.late_mark  = late_mark;
      a2t_next.slot_valid = alloc || use_owned;
      a2t_next.alloc_new  = alloc;
      a2t_next.slot       = SLOT_W'(alloc ? head_slot : own.slot);
      a2t_next.gen        = alloc ? gen_head_next : slot_gen[own.slot];
      a2t_next.ack_valid  = ack_valid;
      a2t_next.ack_slot   = SLOT_W'(other_slot);
      a2t_next.ack_gen    = slot_gen[other_slot];
      if (verdict == CV_FOLD) begin
        a2t_next.co_overwrite   = alloc || fold_overwrite;
        a2t_next.co_complete    = alloc ? (cfg_q.children == CHILDREN_W'(1)) : fold_complete;
        a2t_next.co_replay_next = !alloc && fold_replay_next;
      end
      if (verdict == CV_PARK) begin
        a2t_next.park_valid = 1'b1;
        a2t_next.park_slot  = SLOT_W'(head_slot);
        a2t_next.park_gen   = gen_head_next;
      end
      if (verdict == CV_OPEN_PARK) begin
        a2t_next.park_valid = 1'b1;
        a2t_next.park_slot  = SLOT_W'(second_slot);
        a2t_next.park_gen   = gen_second_next;
      end
    end else if (is_release) begin
      a2t_next.slot_valid = release_exec;
      a2t_next.slot       = op_q.target.slot;
      a2t_next.gen        = op_q.target.gen;
    end else if (is_walk) begin
      a2t_next.slot_valid = walk_owned;
      a2t_next.slot       = SLOT_W'(own.slot);
      a2t_next.gen        = slot_gen[own.slot];
    end else if (is_replay && (verdict == CV_REPLAY)) begin
      a2t_next.slot_valid     = 1'b1;
      a2t_next.slot           = op_q.target.slot;
      a2t_next.gen            = op_q.target.gen;
      a2t_next.co_complete    = fold_complete;
      a2t_next.co_replay_next = fold_replay_next;
      a2t_next.park_valid     = 1'b1;
      a2t_next.park_slot      = SLOT_W'(replay_slot);
      a2t_next.park_gen       = slot_gen[replay_slot];
    end else if (is_replay) begin
      a2t_next.co_verdict = CV_DROP;
    end
  end

  always_comb begin
    rsp_next           = '0;
    rsp_next.group     = op_q.group;
    rsp_next.cmd       = op_q.cmd.cmd;
    rsp_next.tag       = op_q.cmd.tag;
    rsp_next.status    = is_walk ? ST_OK : cmd_status;
    rsp_next.used_zero = (usage_write ? usage_next.used : usage.used) == '0;
    rsp_next.walk      = op_q.cmd.walk;
    rsp_next.walk_last = op_q.cmd.last;
    rsp_next.is_walk   = is_walk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2t_valid     <= 1'b0;
      a2t           <= '0;
      release_valid <= 1'b0;
      release_slot  <= '0;
      cmd_rsp_valid <= 1'b0;
      cmd_rsp       <= '0;
      idle_valid    <= 1'b0;
      idle_group    <= '0;
    end else begin
      a2t_valid     <= dec_op;
      release_valid <= release_exec;
      cmd_rsp_valid <= is_cmd || is_walk;
      idle_valid    <= became_idle;
      if (dec_op) begin
        a2t          <= a2t_next;
        release_slot <= SLOT_W'(ref_slot);
        cmd_rsp      <= rsp_next;
      end
      if (dec_op || dec_drain) begin
        idle_group <= group_q;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Ownership shadow: every slot is free or quarantined, owned by a map copy,
  // parked in a directory entry, held by an accepted replay until its
  // parking release, or a chunk slot waiting for the drainer
  typedef enum logic [2:0] {
    SH_FREE,
    SH_OWNED,
    SH_PARKED,
    SH_REPLAY,
    SH_DRAIN
  } shadow_e;

  shadow_e     shadow        [CFG.SLOTS];
  int unsigned owned_count;
  int unsigned parked_count;
  int unsigned replay_count;
  int unsigned drain_count;
  int unsigned free_count;
  int          used_total;
  logic        replay_take;
  logic        chunk_drained;

  assign replay_take   = is_replay && (verdict == CV_REPLAY);
  assign chunk_drained = dec_drain && !dec_drain_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.SLOTS; i++) begin
        shadow[i] <= SH_FREE;
      end
      owned_count  <= 0;
      parked_count <= 0;
      replay_count <= 0;
      drain_count  <= 0;
      free_count   <= CFG.SLOTS;
      used_total   <= 0;
    end else begin
      if (alloc) begin
        shadow[head_slot] <= SH_OWNED;
      end
      if (alloc && open_park) begin
        shadow[second_slot] <= SH_PARKED;
      end
      if (park_take) begin
        shadow[head_slot] <= SH_PARKED;
      end
      if (release_exec) begin
        shadow[ref_slot] <= release_drains ? SH_DRAIN : SH_FREE;
      end
      if (replay_take) begin
        shadow[replay_slot] <= SH_REPLAY;
      end
      if (prel_exec) begin
        shadow[ref_slot] <= SH_FREE;
      end
      if (dec_drain) begin
        shadow[dec_drain_slot] <= SH_FREE;
      end
      owned_count <= owned_count + 32'(alloc) - 32'(release_exec);
      parked_count <= parked_count + 32'(alloc && open_park) + 32'(park_take) -
          32'(replay_take) - 32'(drain_release);
      replay_count <= replay_count + 32'(replay_take) - 32'(prel_exec);
      drain_count <= drain_count + 32'(release_exec && release_drains) - 32'(chunk_drained);
      free_count <= free_count + 32'(to_free) - 32'(count_up) - 32'(alloc && open_park);
      if (usage_write && !sweeping) begin
        used_total <= used_total + int'(usage_next.used) - int'(usage.used);
      end
    end
  end

  a_op_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) g2a_valid |=> !g2a_valid);

  // A granted gap keeps two op cycles empty, which frees the directory for
  // the drainer's row read
  a_gap_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap_valid && gap_ready |-> ##2 !g2a_valid ##1 !g2a_valid);

  a_no_op_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) g2a_valid |-> init_done);

  a_one_in_decide :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_op && dec_drain));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> shadow[head_slot] == SH_FREE);

  a_open_park_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && open_park |-> shadow[second_slot] == SH_FREE);

  a_park_free :
  assert property (@(posedge clk) disable iff (!rst_n) park_take |-> shadow[head_slot] == SH_FREE);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_exec |-> shadow[ref_slot] == SH_OWNED);

  a_replay_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_take |-> (shadow[replay_slot] == SH_PARKED) && (shadow[ref_slot] == SH_OWNED));

  // Every parking slot is released once: by its replay's release or the drainer
  a_prel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_prel |-> ref_gen_match_q && (shadow[ref_slot] == SH_REPLAY));

  a_drain_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_release |-> shadow[dec_drain_slot] == SH_PARKED);

  a_drain_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_drained |-> shadow[dec_drain_slot] == SH_DRAIN);

  a_slot_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> (32'(available) == free_count) &&
      (free_count + owned_count + parked_count + replay_count + drain_count == CFG.SLOTS));

  a_used_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> used_total == int'(owned_count + parked_count + replay_count));

  a_one_map_write :
  assert property (@(posedge clk) disable iff (!rst_n) map_write |-> !map_wb_valid);

  a_release_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_exec |-> slot_gen[ref_slot] == op_q.target.gen);

  a_used_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_down |-> usage.used != '0);

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      usage_write |-> 32'(usage_next.used) <= CFG.SLOTS);

  a_clear_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_clear |-> (row.copy0.state != CP_OWNED) && (row.copy1.state != CP_OWNED));

  a_idle_before_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_cmd && (op_q.cmd.cmd inside {CO_FLIP, CO_FREE}) |-> usage.used == '0);

  a_create_unused :
  assert property (@(posedge clk) disable iff (!rst_n) usage_clear |-> usage.used == '0);

  a_ref_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      g2a_valid && (op.kind inside {OK_RELEASE, OK_REPLAY, OK_PREL}) |->
      32'(op.target.slot) < CFG.SLOTS);

  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      g2a_valid && (op.kind inside {OK_HDR, OK_RELEASE, OK_CMD, OK_WALK, OK_REPLAY, OK_PREL}) |->
      32'(op.group) < CFG.GROUPS);

  a_no_stale_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !age_stale);

  a_newest_from_contribution :
  assert property (@(posedge clk) disable iff (!rst_n)
      (newest_wr_valid && newest_wr_set) |-> is_hdr && !op_q.hdr.result);

  a_newest_clear_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      (newest_wr_valid && !newest_wr_set) |-> newest_wr_all);

  a_a2t_known :
  assert property (@(posedge clk) disable iff (!rst_n) a2t_valid |-> !$isunknown(
      {a2t.op, a2t.drop, a2t.slot_valid, a2t.ack_valid, a2t.co_verdict, a2t.park_valid}
  ));
`endif

endmodule
