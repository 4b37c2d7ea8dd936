// ============================================================================
// sbr_formal_tb.sv : random stimulus for both formal harnesses
// ============================================================================

module sbr_formal_tb
  import sbr_pkg::*;
();

  localparam int SlotBits = $clog2(SBR_CFG.SLOTS);
  localparam int GroupBits = $clog2(SBR_CFG.GROUPS);
  localparam int PosBits = $clog2(SBR_CFG.MAX_WINDOW);
  localparam int Groups = 4;

  // ==========================================================================
  // Clock, reset and run length
  // ==========================================================================

  logic        clk;
  logic        rst_n;
  int unsigned cycles;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Harnesses
  // ==========================================================================

  logic g2a_request;
  g2a_t g2a_candidate;
  logic gap_grant;
  logic a2t_request;
  a2t_t a2t_candidate;
  logic tick_step;

  sbr_alloc_formal #(
      .CFG(SBR_CFG)
  ) u_alloc_harness (
      .clk          (clk),
      .rst_n        (rst_n),
      .g2a_request  (g2a_request),
      .g2a_candidate(g2a_candidate),
      .gap_grant    (gap_grant)
  );

  // Ops may follow one another in every cycle, so every spacing is driven
  sbr_tracker_formal #(
      .CFG      (SBR_CFG),
      .ISSUE_GAP(1)
  ) u_tracker_harness (
      .clk          (clk),
      .rst_n        (rst_n),
      .a2t_request  (a2t_request),
      .a2t_candidate(a2t_candidate),
      .tick_step    (tick_step)
  );

  // ==========================================================================
  // Stage A stimulus
  // ==========================================================================

  // Per-group configuration the stimulus keeps while a group owns slots
  group_cfg_t group_cfg[SBR_CFG.GROUPS];

  // Age window as the group table keeps it. The group table reads it two
  // cycles before stage A, so an op carries the copy of two cycles back.
  typedef struct packed {
    logic             live;
    logic [SEQ_W-1:0] seq;
  } newest_t;

  newest_t newest_now[SBR_CFG.GROUPS][SBR_CFG.MAX_WINDOW];
  newest_t newest_back[2][SBR_CFG.GROUPS][SBR_CFG.MAX_WINDOW];

  always_ff @(posedge clk) begin
    newest_back[1] <= newest_back[0];
    newest_back[0] <= newest_now;
    if (u_alloc_harness.newest_wr_valid) begin
      for (int p = 0; p < SBR_CFG.MAX_WINDOW; p++) begin
        if (u_alloc_harness.newest_wr_all || (32'(u_alloc_harness.newest_wr_pos) == p)) begin
          newest_now[u_alloc_harness.newest_wr_group[GroupBits-1:0]][p] <= {
            u_alloc_harness.newest_wr_set, u_alloc_harness.newest_wr_seq
          };
        end
      end
    end
  end

  function automatic group_cfg_t random_cfg();
    group_cfg_t cfg;
    cfg             = '0;
    cfg.epoch       = EPOCH_W'($urandom_range(0, 3));
    cfg.children    = CHILDREN_W'($urandom_range(1, SBR_CFG.MAX_CHILDREN));
    cfg.window_log2 = WLOG_W'($urandom_range(0, PosBits));
    cfg.is_root     = 1'($urandom_range(0, 1));
    cfg.child_order = ($urandom_range(0, 2) != 0);
    return cfg;
  endfunction

  function automatic logic [SEQ_W-1:0] seq_for_copy(logic [PosBits:0] pos_copy,
                                                    logic [WLOG_W-1:0] window_log2);
    logic [SEQ_W-1:0] seq;
    seq = SEQ_W'($urandom_range(0, 255));
    if (window_log2 == '0) begin
      seq[0] = pos_copy[0];
    end else begin
      seq[PosBits-1:0] = pos_copy[PosBits:1];
      seq[PosBits]     = pos_copy[0];
    end
    return seq;
  endfunction

  // Mostly the chunk that a copy of the group expects next, so that
  // allocations are frequent
  function automatic logic [SEQ_W-1:0] header_seq(logic [GroupBits-1:0] group,
                                                  logic [WLOG_W-1:0] window_log2);
    logic [PosBits:0] pos_copy;
    logic [LAP_W-1:0] lap;
    logic [GroupBits+PosBits:0] index;
    logic [SEQ_W-1:0] seq;
    pos_copy = (PosBits + 1)'($urandom_range(0, 2 * SBR_CFG.MAX_WINDOW - 1));
    if (window_log2 == '0) begin
      pos_copy[PosBits:1] = '0;
    end
    index = {group, pos_copy};
    lap   = LAP_W'($urandom_range(0, 15));
    unique case (u_alloc_harness.map_copy[index].state)
      CP_RELEASED: lap = u_alloc_harness.map_copy[index].lap + LAP_W'($urandom_range(0, 1) != 0);
      CP_OWNED:    lap = u_alloc_harness.map_copy[index].lap + LAP_W'($urandom_range(0, 3) == 0);
      default:     lap = lap;
    endcase
    seq = seq_for_copy(pos_copy, window_log2);
    seq = (seq & SEQ_W'((1 << (32'(window_log2) + 1)) - 1)) |
        (SEQ_W'(lap) << (32'(window_log2) + 1));
    if ($urandom_range(0, 7) == 0) begin
      seq = SEQ_W'($urandom_range(0, 255));
    end
    return seq;
  endfunction

  // Last header offered, so that another header of its chunk can follow it
  // in the next cycle
  logic [GroupBits-1:0] last_hdr_group;
  logic [    SEQ_W-1:0] last_hdr_seq;

  function automatic g2a_t alloc_candidate();
    g2a_t                         cand;
    logic         [GroupBits-1:0] group;
    int                           pick;
    logic         [ SlotBits-1:0] slot;
    logic         [  PosBits-1:0] pos;
    group_state_e                 state;
    cand  = '0;
    group = GroupBits'($urandom_range(0, Groups - 1));
    if ($urandom_range(0, 15) == 0) begin
      group = GroupBits'($urandom_range(0, SBR_CFG.GROUPS - 1));
    end
    state = u_alloc_harness.u_group_table.state_q[group];

    // A group's configuration changes only while it owns no slot
    if ((state == GS_FREE) || (u_alloc_harness.group_used[group] == '0)) begin
      if ($urandom_range(0, 3) == 0) begin
        group_cfg[group] = random_cfg();
      end
    end
    cand.cfg0         = group_cfg[group];
    cand.cfg1         = group_cfg[group];
    cand.op.group     = GROUP_W'(group);
    cand.newest_valid = 1'b0;
    cand.newest_seq   = '0;

    pick              = $urandom_range(0, 99);

    if (pick < 65) begin
      cand.op.kind      = OK_HDR;
      cand.op.hdr.group = GROUP_W'(group);
      cand.op.hdr.epoch = group_cfg[group].epoch;
      if ($urandom_range(0, 9) == 0) begin
        cand.op.hdr.epoch = EPOCH_W'($urandom_range(0, 3));
      end
      cand.op.hdr.seq = header_seq(group, group_cfg[group].window_log2);
      if ((group == last_hdr_group) && ($urandom_range(0, 3) == 0)) begin
        cand.op.hdr.seq = last_hdr_seq;
      end
      last_hdr_group = group;
      last_hdr_seq = cand.op.hdr.seq;
      pos = PosBits'(cand.op.hdr.seq) & PosBits'((1 << 32'(group_cfg[group].window_log2)) - 1);
      cand.newest_valid = newest_back[1][group][pos].live;
      cand.newest_seq = newest_back[1][group][pos].seq;
      cand.op.hdr.child = HDR_CHILD_W'($urandom_range(0, 32'(group_cfg[group].children) - 1));
      cand.op.hdr.result = ($urandom_range(0, 9) == 0);
      cand.op.hdr.opcode = RED_SUM;
      cand.op.hdr.dtype = ($urandom_range(0, 7) == 0) ? DT_INT32 : DT_BF16;
    end else if (pick < 72) begin
      // Replay of an owned chunk, now and then with an old generation
      cand.op.kind = OK_REPLAY;
      slot = SlotBits'($urandom_range(0, SBR_CFG.SLOTS - 1));
      cand.op.target.slot = SLOT_W'(slot);
      cand.op.target.gen = u_alloc_harness.slot_gen[slot];
      if (u_alloc_harness.owner_valid[slot]) begin
        cand.op.group = GROUP_W'(u_alloc_harness.owner_addr[slot][PosBits+1+:GroupBits]);
        cand.cfg0 = group_cfg[cand.op.group[GroupBits-1:0]];
        cand.cfg1 = cand.cfg0;
      end else begin
        cand.op.target.gen = cand.op.target.gen - GEN_W'($urandom_range(1, 3));
      end
    end else if (pick < 80) begin
      // Parking release of a slot held by a replay
      cand.op.kind = OK_PREL;
      slot = SlotBits'($urandom_range(0, SBR_CFG.SLOTS - 1));
      for (int i = 0; i < SBR_CFG.SLOTS; i++) begin
        if (u_alloc_harness.held_open[SlotBits'(i)]) begin
          slot = SlotBits'(i);
        end
      end
      cand.op.target.slot = SLOT_W'(slot);
      cand.op.target.gen = u_alloc_harness.slot_gen[slot];
      cand.op.group = GROUP_W'(u_alloc_harness.held_group[slot]);
      cand.cfg0 = group_cfg[cand.op.group[GroupBits-1:0]];
      cand.cfg1 = cand.cfg0;
    end else if (pick < 88) begin
      cand.op.kind = OK_RELEASE;
      slot = SlotBits'($urandom_range(0, SBR_CFG.SLOTS - 1));
      cand.op.target.slot = SLOT_W'(slot);
      cand.op.target.gen = u_alloc_harness.slot_gen[slot];
      cand.op.target.mark = release_mark_e'($urandom_range(0, 4));
      if (u_alloc_harness.owner_valid[slot] && ($urandom_range(0, 4) != 0)) begin
        cand.op.group = GROUP_W'(u_alloc_harness.owner_addr[slot][PosBits+1+:GroupBits]);
        cand.cfg0 = group_cfg[cand.op.group[GroupBits-1:0]];
        cand.cfg1 = cand.cfg0;
        cand.op.hdr.seq =
            seq_for_copy(u_alloc_harness.owner_addr[slot][PosBits:0], cand.cfg0.window_log2);
      end
      if ($urandom_range(0, 4) == 0) begin
        cand.op.target.gen = GEN_W'($urandom());
      end
    end else if (pick < 94) begin
      cand.op.kind    = OK_CMD;
      cand.op.cmd.cmd = cmd_op_e'($urandom_range(0, 6));
      if ((state == GS_FREE) && ($urandom_range(0, 3) != 0)) begin
        cand.op.cmd.cmd = CO_CREATE;
      end
      // Parked slots keep a group busy for longer, so a quiet draining
      // group is flipped at once
      if ((state == GS_DRAINING) && (u_alloc_harness.group_used[group] == '0)) begin
        cand.op.cmd.cmd = CO_FLIP;
      end
      cand.op.cmd.cfg   = random_cfg();
      cand.op.cmd.quota = QUOTA_W'($urandom_range(1, SBR_CFG.SLOTS));
      if ((cand.op.cmd.cmd == CO_CREATE) && (state == GS_FREE)) begin
        group_cfg[group] = cand.op.cmd.cfg;
        cand.cfg0 = group_cfg[group];
        cand.cfg1 = group_cfg[group];
      end
    end else if (pick < 98) begin
      cand.op.kind     = OK_WALK;
      cand.op.cmd.walk = walk_e'(state != GS_ABORTING);
      cand.op.cmd.pos  = POS_W'($urandom_range(0, SBR_CFG.MAX_WINDOW - 1));
      cand.op.cmd.copy = 1'($urandom_range(0, 1));
    end else begin
      cand.op.kind        = op_kind_e'($urandom_range(32'(OK_ACK), 32'(OK_EXPIRE)));
      cand.op.target.slot = SLOT_W'($urandom_range(0, SBR_CFG.SLOTS - 1));
    end
    return cand;
  endfunction

  // ==========================================================================
  // Tracker stimulus
  // ==========================================================================

  function automatic a2t_t tracker_candidate();
    a2t_t                cand;
    int                  pick;
    logic [SlotBits-1:0] slot;
    logic                current;
    cand                     = '0;
    slot                     = SlotBits'($urandom_range(0, SBR_CFG.SLOTS - 1));
    current                  = u_tracker_harness.ahead[slot].owned;
    cand.slot                = SLOT_W'(slot);
    cand.gen                 = u_tracker_harness.ahead[slot].gen;
    cand.op.target.slot      = SLOT_W'(slot);
    cand.op.target.gen       = cand.gen;
    cand.op.target.child     = CHILD_W'($urandom_range(0, SBR_CFG.MAX_CHILDREN - 1));
    cand.cfg.children        = CHILDREN_W'(u_tracker_harness.ahead[slot].children);
    cand.cfg.is_root         = u_tracker_harness.ahead[slot].is_root;
    cand.cfg.acc_timeout     = TIMEOUT_W'($urandom_range(0, 3));
    cand.cfg.wait_timeout    = TIMEOUT_W'($urandom_range(0, 3));
    cand.cfg.resend_interval = TIMEOUT_W'($urandom_range(0, 2));
    cand.op.hdr.opcode       = RED_SUM;
    cand.op.hdr.dtype        = DT_BF16;
    cand.op.hdr.length       = LEN_W'(1024);
    if ($urandom_range(0, 19) == 0) begin
      cand.gen           = GEN_W'($urandom());
      cand.op.target.gen = cand.gen;
    end

    pick = $urandom_range(0, 99);
    if (pick < 50) begin
      cand.op.kind    = OK_HDR;
      cand.slot_valid = 1'b1;
      if (!current) begin
        cand.alloc_new    = 1'b1;
        cand.gen          = u_tracker_harness.ahead[slot].gen + 1'b1;
        cand.cfg.children = CHILDREN_W'($urandom_range(1, SBR_CFG.MAX_CHILDREN));
        cand.cfg.is_root  = 1'($urandom_range(0, 1));
      end else begin
        cand.op.hdr.result = !cand.cfg.is_root && ($urandom_range(0, 5) == 0);
      end
      cand.op.hdr.child = HDR_CHILD_W'($urandom_range(0, 32'(cand.cfg.children) - 1));
      cand.op.hdr.retransmit = ($urandom_range(0, 7) == 0);
      if ($urandom_range(0, 7) == 0) begin
        cand.slot_valid = 1'b0;
        cand.alloc_new  = 1'b0;
        cand.drop       = drop_e'($urandom_range(1, DROP_REASONS - 1));
      end
      cand.ack_valid = ($urandom_range(0, 3) == 0);
      cand.ack_slot  = SLOT_W'($urandom_range(0, SBR_CFG.SLOTS - 1));
      cand.ack_gen   = u_tracker_harness.ahead[cand.ack_slot[SlotBits-1:0]].gen;
    end else if (pick < 62) begin
      cand.op.kind = OK_ACK;
    end else if (pick < 72) begin
      cand.op.kind = OK_SENT;
    end else if (pick < 76) begin
      cand.op.kind          = OK_POISON;
      cand.op.target.reason = ($urandom_range(0, 1) == 0) ? NT_POISON : NT_FRAMING;
    end else if (pick < 86) begin
      cand.op.kind = OK_EXPIRE;
    end else if (pick < 96) begin
      cand.op.kind    = OK_RELEASE;
      cand.slot_valid = u_tracker_harness.ahead[slot].release_spawned;
    end else begin
      cand.op.kind     = OK_WALK;
      cand.op.cmd.walk = WALK_ABORT;
      cand.slot_valid  = current;
    end
    return cand;
  endfunction

  // ==========================================================================
  // Coverage of the scenarios the properties are about
  // ==========================================================================

  int unsigned alloc_count;
  int unsigned release_count;
  int unsigned reuse_count;
  int unsigned stale_release_count;
  int unsigned pool_empty_count;
  int unsigned flip_count;
  int unsigned clear_walk_count;
  int unsigned quota_drop_count;
  int unsigned complete_count;
  int unsigned parent_result_count;
  int unsigned expiry_completing_count;
  int unsigned stale_op_count;
  int unsigned tracker_release_count;
  int unsigned refused_count;
  int unsigned reset_count;
  int unsigned park_count;
  int unsigned replay_count;
  int unsigned prel_count;
  int unsigned drain_entry_count;
  int unsigned drain_chunk_count;
  int unsigned gap_count;
  int unsigned op_pair_count;
  int unsigned alloc_pair_count;
  int unsigned first_again_count;
  logic [SBR_CFG.SLOTS-1:0] released_once;

  logic counting;
  int unsigned gap_wait;

  // Op issue grants a waiting gap within a few issue slots
  always_ff @(posedge clk) begin
    if (!rst_n || !u_alloc_harness.gap_valid || gap_grant) begin
      gap_wait <= 0;
    end else begin
      gap_wait <= gap_wait + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!counting) begin
      alloc_count <= 0;
      release_count <= 0;
      reuse_count <= 0;
      stale_release_count <= 0;
      pool_empty_count <= 0;
      flip_count <= 0;
      clear_walk_count <= 0;
      quota_drop_count <= 0;
      complete_count <= 0;
      parent_result_count <= 0;
      expiry_completing_count <= 0;
      stale_op_count <= 0;
      tracker_release_count <= 0;
      refused_count <= 0;
      park_count <= 0;
      replay_count <= 0;
      prel_count <= 0;
      drain_entry_count <= 0;
      drain_chunk_count <= 0;
      gap_count <= 0;
      op_pair_count <= 0;
      alloc_pair_count <= 0;
      first_again_count <= 0;
    end
    if (!rst_n) begin
      released_once <= '0;
    end else begin
      if (u_alloc_harness.alloc) begin
        alloc_count <= alloc_count + 1;
        if (released_once[u_alloc_harness.head_slot]) begin
          reuse_count <= reuse_count + 1;
        end
      end
      if (u_alloc_harness.u_alloc.park_take ||
          (u_alloc_harness.alloc && u_alloc_harness.open_park)) begin
        park_count <= park_count + 1;
      end
      if (u_alloc_harness.replay_take) begin
        replay_count <= replay_count + 1;
      end
      if (u_alloc_harness.prel_exec) begin
        prel_count <= prel_count + 1;
      end
      if (u_alloc_harness.flight_entry_dec) begin
        drain_entry_count <= drain_entry_count + 1 + 32'(u_alloc_harness.flight_second_dec);
      end
      if (u_alloc_harness.flight_chunk_dec) begin
        drain_chunk_count <= drain_chunk_count + 1;
      end
      if (u_alloc_harness.gap_valid && gap_grant) begin
        gap_count <= gap_count + 1;
      end
      if (u_alloc_harness.g2a_valid && u_alloc_harness.op_ahead_valid) begin
        op_pair_count <= op_pair_count + 1;
      end
      if (u_alloc_harness.alloc && u_alloc_harness.alloc_q) begin
        alloc_pair_count <= alloc_pair_count + 1;
      end
      if (u_alloc_harness.alloc_q && u_alloc_harness.u_alloc.u_decide.is_hdr &&
          (u_alloc_harness.u_alloc.op_q.group == u_alloc_harness.alloc_group_q) &&
          (u_alloc_harness.u_alloc.op_q.hdr.seq == u_alloc_harness.alloc_seq_q)) begin
        first_again_count <= first_again_count + 1;
      end
      if (u_alloc_harness.release_exec) begin
        release_count <= release_count + 1;
        released_once[u_alloc_harness.ref_slot] <= 1'b1;
      end
      if (u_alloc_harness.stale_release_decide &&
          (u_alloc_harness.u_alloc.u_decide.own.state == CP_OWNED)) begin
        stale_release_count <= stale_release_count + 1;
      end
      if (u_alloc_harness.init_done && (u_alloc_harness.free_slots == '0)) begin
        pool_empty_count <= pool_empty_count + 1;
      end
      // The group state is written in the read cycle of the command
      if (u_alloc_harness.grp_wr_valid && (u_alloc_harness.g2a.op.cmd.cmd == CO_FLIP)) begin
        flip_count <= flip_count + 1;
      end
      if (u_alloc_harness.u_alloc.u_decide.walk_clear) begin
        clear_walk_count <= clear_walk_count + 1;
      end
      if (u_alloc_harness.u_alloc.u_decide.is_hdr && u_alloc_harness.u_alloc.u_decide.want_slot &&
          u_alloc_harness.u_alloc.head_valid &&
          (u_alloc_harness.u_alloc.u_decide.drop == DROP_NO_SLOT)) begin
        quota_drop_count <= quota_drop_count + 1;
      end
      if (u_tracker_harness.out_contribution && u_tracker_harness.dec.complete) begin
        complete_count <= complete_count + 1;
      end
      if (u_tracker_harness.out_is_hdr && u_tracker_harness.output_op.op.hdr.result &&
          u_tracker_harness.dec.complete) begin
        parent_result_count <= parent_result_count + 1;
      end
      if (u_tracker_harness.output_completing) begin
        expiry_completing_count <= expiry_completing_count + 1;
      end
      if (u_tracker_harness.output_stale) begin
        stale_op_count <= stale_op_count + 1;
      end
      if (u_tracker_harness.spawn_valid && (u_tracker_harness.spawn.kind == OK_RELEASE)) begin
        tracker_release_count <= tracker_release_count + 1;
      end
      if (u_tracker_harness.dec_valid && (u_tracker_harness.dec.accept == 1'b0) &&
          u_tracker_harness.out_contribution && u_tracker_harness.model[
          u_tracker_harness.out_slot].owned) begin
        refused_count <= refused_count + 1;
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic report(string name, int unsigned count);
    $display("  %-28s %8d", name, count);
    if (count == 0) begin
      $error("scenario never reached: %s", name);
    end
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int g = 0; g < SBR_CFG.GROUPS; g++) begin
      group_cfg[g] = random_cfg();
    end
    last_hdr_group = '0;
    last_hdr_seq = '0;
    reset_count = 0;

    counting = 1'b0;
    rst_n = 1'b0;
    g2a_request = 1'b0;
    g2a_candidate = '0;
    gap_grant = 1'b0;
    a2t_request = 1'b0;
    a2t_candidate = '0;
    tick_step = 1'b0;
    repeat (3) @(negedge clk);
    rst_n    = 1'b1;
    counting = 1'b1;

    // Stimulus changes on the falling edge, and a few resets land in mid-traffic
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if ((cycle % 7919) == 7918) begin
        rst_n = 1'b0;
        reset_count++;
      end else begin
        rst_n = 1'b1;
      end
      g2a_request   = ($urandom_range(0, 9) < 8);
      g2a_candidate = alloc_candidate();
      gap_grant     = ($urandom_range(0, 3) == 0) || (gap_wait >= 8);
      a2t_request   = ($urandom_range(0, 9) < 8);
      a2t_candidate = tracker_candidate();
      tick_step     = ($urandom_range(0, 3) == 0);
    end

    @(negedge clk);
    $display("sbr_formal_tb: %0d cycles, seed %0d, %0d resets", cycles, seed, reset_count);
    report("allocations", alloc_count);
    report("releases executed", release_count);
    report("slot reuses", reuse_count);
    report("stale releases on owned copy", stale_release_count);
    report("cycles with pool empty", pool_empty_count);
    report("epoch flips", flip_count);
    report("clear walks", clear_walk_count);
    report("NO_SLOT at quota", quota_drop_count);
    report("contribution completions", complete_count);
    report("parent result completions", parent_result_count);
    report("expiries on COMPLETING", expiry_completing_count);
    report("stale ops", stale_op_count);
    report("tracker releases", tracker_release_count);
    report("contributions refused", refused_count);
    report("parks and open-parks", park_count);
    report("replays accepted", replay_count);
    report("parking releases", prel_count);
    report("entries drained", drain_entry_count);
    report("chunks drained", drain_chunk_count);
    report("gaps granted", gap_count);
    report("ops one cycle apart", op_pair_count);
    report("allocations one cycle apart", alloc_pair_count);
    report("header behind chunk's open", first_again_count);
    $finish;
  end

endmodule
