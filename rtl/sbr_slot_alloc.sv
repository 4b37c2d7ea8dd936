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

  sbr_pkg::op_t                op;
  group_cfg_t                  cfg_active;
  logic         [         2:0] window_log2;
  logic         [ PosBits-1:0] pos_mask;
  logic         [ PosBits-1:0] map_pos;
  logic                        copy_sel;
  logic         [   LAP_W-1:0] lap;
  logic         [MapAddrW-1:0] map_addr;
  logic                        map_read;
  logic                        usage_read;
  drop_e                       hdr_drop;
  logic                        ref_gen_match;

  assign op = g2a.op;
  assign grp_rd_group = GROUP_W'(op.group[GroupBits-1:0]);
  assign cfg_active = grp_rd_ptr ? g2a.cfg1 : g2a.cfg0;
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
  assign usage_read = g2a_valid && (op.kind inside {OK_HDR, OK_RELEASE, OK_CMD, OK_WALK});

  // Header checks that need no map or count
  always_comb begin
    hdr_drop = DROP_NONE;
    if (grp_rd_state == GS_FREE) begin
      hdr_drop = DROP_GROUP_FREE;
    end else if (grp_rd_state == GS_ABORTING) begin
      hdr_drop = DROP_GROUP_ABORTING;
    end else if (op.hdr.epoch != cfg_active.epoch) begin
      hdr_drop = DROP_STALE_EPOCH;
    end else if (!op.hdr.result && (op.hdr.child >= HDR_CHILD_W'(cfg_active.children))) begin
      hdr_drop = DROP_BAD_CHILD;
    end else if (op.hdr.result && cfg_active.is_root) begin
      hdr_drop = DROP_RESULT_AT_ROOT;
    end
  end

  assign ref_gen_match = (slot_gen[op.target.slot[SlotBits-1:0]] == op.target.gen);

  // Newest chunk at the window position, taking the write of the op just ahead
  // The group table read it two cycles ago, before that op decided.
  logic               fwd_valid;
  logic [GROUP_W-1:0] fwd_group;
  logic               fwd_all;
  logic [  POS_W-1:0] fwd_pos;
  logic               fwd_set;
  logic [  SEQ_W-1:0] fwd_seq;
  logic               fwd_hit;
  logic [  SEQ_W-1:0] table_age;
  logic [  SEQ_W-1:0] fwd_age;
  logic               newest_valid;

  assign fwd_hit = fwd_valid && (fwd_group == op.group) &&
      (fwd_all || (fwd_pos == POS_W'(map_pos)));

  // Both ages are registered and selected in the decide cycle, so the
  // position compare does not sit in front of the carry chain. Synthesis would
  // otherwise share one subtractor behind the select.
  assign table_age = g2a.newest_seq - op.hdr.seq;
  assign fwd_age = fwd_seq - op.hdr.seq;
  assign newest_valid = fwd_hit ? fwd_set : g2a.newest_valid;

  // Registered for the decide cycle
  logic                        decide;
  sbr_pkg::op_t                op_q;
  group_cfg_t                  cfg_q;
  group_state_e                state_q;
  logic                        ptr_q;
  logic                        copy_q;
  logic         [   LAP_W-1:0] lap_q;
  logic         [MapAddrW-1:0] map_addr_q;
  drop_e                       hdr_drop_q;
  logic                        ref_gen_match_q;
  logic                        newest_valid_q;
  logic                        fwd_hit_q;
  logic         [   SEQ_W-1:0] table_age_q;
  logic         [   SEQ_W-1:0] fwd_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide          <= 1'b0;
      op_q            <= '0;
      cfg_q           <= '0;
      state_q         <= GS_FREE;
      ptr_q           <= 1'b0;
      copy_q          <= 1'b0;
      lap_q           <= '0;
      map_addr_q      <= '0;
      hdr_drop_q      <= DROP_NONE;
      ref_gen_match_q <= 1'b0;
      newest_valid_q  <= 1'b0;
      fwd_hit_q       <= 1'b0;
      table_age_q     <= '0;
      fwd_age_q       <= '0;
    end else begin
      decide <= g2a_valid;
      if (g2a_valid) begin
        op_q            <= op;
        cfg_q           <= cfg_active;
        state_q         <= grp_rd_state;
        ptr_q           <= grp_rd_ptr;
        copy_q          <= copy_sel;
        lap_q           <= lap;
        map_addr_q      <= map_addr;
        hdr_drop_q      <= hdr_drop;
        ref_gen_match_q <= ref_gen_match;
        newest_valid_q  <= newest_valid;
        fwd_hit_q       <= fwd_hit;
        table_age_q     <= table_age;
        fwd_age_q       <= fwd_age;
      end
    end
  end

  // ==========================================================================
  // Decide cycle: window map
  // ==========================================================================

  map_row_t                   row;
  map_copy_t                  own;
  copy_state_e                other_state;
  logic        [SlotBits-1:0] other_slot;
  logic        [   LAP_W-1:0] other_lap;
  usage_t                     usage;
  logic        [   LAP_W-1:0] lap_step;
  logic        [   LAP_W-1:0] ack_lap;
  logic                       head_valid;
  logic        [SlotBits-1:0] head_slot;
  logic                       is_hdr;
  logic                       is_release;
  logic                       is_walk;
  logic                       is_cmd;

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

  assign age = fwd_hit_q ? fwd_age_q : table_age_q;
  assign age_stale = newest_valid_q && !age[SEQ_W-1] && |(age[SEQ_W-2:0] & age_limit_mask);
  assign age_newer = !newest_valid_q || (age[SEQ_W-1] && |age[SEQ_W-2:0]);

  assign is_hdr = decide && (op_q.kind == OK_HDR);
  assign is_release = decide && (op_q.kind == OK_RELEASE);
  assign is_walk = decide && (op_q.kind == OK_WALK);
  assign is_cmd = decide && (op_q.kind == OK_CMD);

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
        end else if ((usage.used >= usage.quota) || !head_valid) begin
          drop = DROP_NO_SLOT;
        end
      end
    end
  end

  assign alloc = is_hdr && want_slot && (drop == DROP_NONE);
  assign ack_valid = (hdr_drop_q == DROP_NONE) && !op_q.hdr.result &&
      (other_state == CP_OWNED) && (other_lap == ack_lap);

  // Release, walk
  logic [SlotBits-1:0] ref_slot;
  logic release_exec;
  logic walk_owned;
  logic walk_clear;
  logic became_idle;

  assign ref_slot = op_q.target.slot[SlotBits-1:0];
  assign release_exec = is_release && ref_gen_match_q && (own.state == CP_OWNED) &&
      (own.slot == ref_slot);
  assign walk_owned = is_walk && (op_q.cmd.walk == WALK_ABORT) && (own.state == CP_OWNED);
  assign walk_clear = is_walk && (op_q.cmd.walk == WALK_CLEAR);
  assign became_idle = release_exec && (usage.used == QUOTA_W'(1)) &&
      (state_q inside {GS_DRAINING, GS_ABORTING});

  // Map write-back
  logic      map_write;
  map_row_t  row_next;
  map_copy_t own_next;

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

  // ==========================================================================
  // Decide cycle: commands
  // ==========================================================================

  logic    args_ok;
  status_e cmd_status;
  logic    cmd_ok;
  logic    quota_write;
  logic    usage_clear;

  assign args_ok = (op_q.cmd.cfg.children != '0) &&
      (32'(op_q.cmd.cfg.children) <= CFG.MAX_CHILDREN) &&
      (32'(op_q.cmd.cfg.window_log2) <= PosBits);

  always_comb begin
    cmd_status = ST_OK;
    unique case (op_q.cmd.cmd)
      CO_CREATE: begin
        if (state_q != GS_FREE) begin
          cmd_status = ST_BAD_STATE;
        end else if (!args_ok) begin
          cmd_status = ST_BAD_ARG;
        end
      end
      CO_MODIFY: begin
        if (state_q != GS_ACTIVE) begin
          cmd_status = ST_BAD_STATE;
        end else if (!args_ok || (op_q.cmd.cfg.epoch == cfg_q.epoch)) begin
          cmd_status = ST_BAD_ARG;
        end
      end
      CO_RETIRE: begin
        if (state_q != GS_ACTIVE) begin
          cmd_status = ST_BAD_STATE;
        end
      end
      CO_ABORT: begin
        if (state_q inside {GS_FREE, GS_ABORTING}) begin
          cmd_status = ST_BAD_STATE;
        end
      end
      CO_QUOTA: begin
        if (state_q == GS_FREE) begin
          cmd_status = ST_BAD_STATE;
        end
      end
      default: begin
        cmd_status = ST_OK;
      end
    endcase
  end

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
      fwd_valid <= 1'b0;
      fwd_group <= '0;
      fwd_all   <= 1'b0;
      fwd_pos   <= '0;
      fwd_set   <= 1'b0;
      fwd_seq   <= '0;
    end else if (newest_wr_valid && !sweeping) begin
      fwd_valid <= 1'b1;
      fwd_group <= newest_wr_group;
      fwd_all   <= newest_wr_all;
      fwd_pos   <= newest_wr_pos;
      fwd_set   <= newest_wr_set;
      fwd_seq   <= newest_wr_seq;
    end
  end

  // Group state write
  always_comb begin
    grp_wr_valid = cmd_ok && (op_q.cmd.cmd != CO_QUOTA);
    grp_wr_group = op_q.group;
    grp_wr_state = state_q;
    grp_wr_ptr   = ptr_q;
    unique case (op_q.cmd.cmd)
      CO_CREATE: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = 1'b0;
      end
      CO_MODIFY, CO_RETIRE: grp_wr_state = GS_DRAINING;
      CO_ABORT: grp_wr_state = GS_ABORTING;
      CO_FLIP: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = !ptr_q;
      end
      CO_FREE: begin
        grp_wr_state = GS_FREE;
        grp_wr_ptr   = 1'b0;
      end
      default: grp_wr_state = state_q;
    endcase
  end

  // Used count and quota write-back
  logic   usage_write;
  usage_t usage_next;

  always_comb begin
    usage_next = usage;
    if (usage_clear) begin
      usage_next.used = '0;
    end else if (alloc) begin
      usage_next.used = usage.used + 1'b1;
    end else if (release_exec) begin
      usage_next.used = usage.used - 1'b1;
    end
    if (quota_write) begin
      usage_next.quota = op_q.cmd.quota;
    end
  end

  assign usage_write = alloc || release_exec || quota_write;

  // ==========================================================================
  // RAMs
  // ==========================================================================

  logic                    map_en;
  logic                    map_we;
  logic     [MapAddrW-1:0] map_ram_addr;
  map_row_t                map_wdata;

  always_comb begin
    map_en       = map_read || map_write || sweeping;
    map_we       = map_write || sweeping;
    map_ram_addr = map_read ? map_addr : map_addr_q;
    map_wdata    = row_next;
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
      .rdata(row)
  );

  logic                   usage_en;
  logic                   usage_we;
  logic   [GroupBits-1:0] usage_addr;
  usage_t                 usage_wdata;

  always_comb begin
    usage_en    = usage_read || usage_write;
    usage_we    = usage_write;
    usage_addr  = usage_read ? op.group[GroupBits-1:0] : op_q.group[GroupBits-1:0];
    usage_wdata = usage_next;
    if (sweeping) begin
      usage_en    = (32'(sweep_index) < CFG.GROUPS);
      usage_we    = 1'b1;
      usage_addr  = GroupBits'(sweep_index);
      usage_wdata = '0;
    end
  end

  sbr_ram_1p #(
      .WIDTH($bits(usage_t)),
      .DEPTH(CFG.GROUPS)
  ) u_usage_ram (
      .clk  (clk),
      .en   (usage_en),
      .we   (usage_we),
      .addr (usage_addr),
      .wdata(usage_wdata),
      .rdata(usage)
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
      .wr_en  (usage_en && usage_we),
      .wr_addr(usage_addr),
      .wr_data(usage_wdata)
  );

  assign status_rd_used  = status_usage.used;
  assign status_rd_quota = status_usage.quota;

  // ==========================================================================
  // Free list, quarantine and generations
  // ==========================================================================

  logic [FreeCountW-1:0] available;

  sbr_free_list #(
      .CFG(CFG)
  ) u_free_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_valid   (sweeping && (32'(sweep_index) < CFG.SLOTS)),
      .fill_slot    (SlotBits'(sweep_index)),
      .release_valid(release_exec),
      .release_slot (ref_slot),
      .pop          (alloc),
      .head_valid   (head_valid),
      .head_slot    (head_slot),
      .available    (available)
  );

  assign free_slots = (SLOT_W + 1)'(available);

  // The new generation comes from registered values only: the free-list head
  // for an allocation, and the reference for a release, whose generation
  // matched the slot's in the read cycle.
  logic                gen_bump;
  logic [SlotBits-1:0] gen_slot;
  logic [   GEN_W-1:0] gen_head_next;
  logic [   GEN_W-1:0] gen_next;

  assign gen_bump = alloc || release_exec;
  assign gen_slot = alloc ? head_slot : ref_slot;
  assign gen_head_next = slot_gen[head_slot] + 1'b1;
  assign gen_next = alloc ? gen_head_next : op_q.target.gen + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.SLOTS; i++) begin
        slot_gen[i] <= '0;
      end
    end else if (gen_bump) begin
      slot_gen[gen_slot] <= gen_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  a2t_t     a2t_next;
  cmd_rsp_t rsp_next;

  always_comb begin
    a2t_next     = '0;
    a2t_next.op  = op_q;
    a2t_next.cfg = cfg_q;
    if (is_hdr) begin
      a2t_next.drop       = drop;
      a2t_next.late_mark  = late_mark;
      a2t_next.slot_valid = alloc || use_owned;
      a2t_next.alloc_new  = alloc;
      a2t_next.slot       = SLOT_W'(alloc ? head_slot : own.slot);
      a2t_next.gen        = alloc ? gen_head_next : slot_gen[own.slot];
      a2t_next.ack_valid  = ack_valid;
      a2t_next.ack_slot   = SLOT_W'(other_slot);
      a2t_next.ack_gen    = slot_gen[other_slot];
    end else if (is_release) begin
      a2t_next.slot_valid = release_exec;
      a2t_next.slot       = op_q.target.slot;
      a2t_next.gen        = op_q.target.gen;
    end else if (is_walk) begin
      a2t_next.slot_valid = walk_owned;
      a2t_next.slot       = SLOT_W'(own.slot);
      a2t_next.gen        = slot_gen[own.slot];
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
      a2t_valid     <= decide;
      release_valid <= release_exec;
      cmd_rsp_valid <= is_cmd || is_walk;
      idle_valid    <= became_idle;
      if (decide) begin
        a2t          <= a2t_next;
        release_slot <= SLOT_W'(ref_slot);
        cmd_rsp      <= rsp_next;
        idle_group   <= op_q.group;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Ownership shadow
  logic        [CFG.SLOTS-1:0] owned;
  int unsigned                 owned_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned       <= '0;
      owned_count <= 0;
    end else begin
      if (alloc) begin
        owned[head_slot] <= 1'b1;
      end
      if (release_exec) begin
        owned[ref_slot] <= 1'b0;
      end
      owned_count <= owned_count + 32'(alloc) - 32'(release_exec);
    end
  end

  a_op_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) g2a_valid |=> !g2a_valid);

  a_no_op_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) g2a_valid |-> init_done);

  a_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !owned[head_slot]);

  a_no_double_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_exec |-> owned[own.slot]);

  a_release_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_exec |-> slot_gen[ref_slot] == op_q.target.gen);

  a_used_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) release_exec |-> usage.used != '0);

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      usage_write |-> 32'(usage_next.used) <= CFG.SLOTS);

  a_slot_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> 32'(available) + owned_count == CFG.SLOTS);

  a_clear_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_clear |-> (row.copy0.state != CP_OWNED) && (row.copy1.state != CP_OWNED));

  a_idle_before_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_cmd && (op_q.cmd.cmd inside {CO_FLIP, CO_FREE}) |-> usage.used == '0);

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
      {a2t.op, a2t.drop, a2t.slot_valid, a2t.ack_valid}
  ));
`endif

endmodule
