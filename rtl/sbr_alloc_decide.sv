// ============================================================================
// sbr_alloc_decide.sv : stage A decide cycle, verdicts and outputs
// ============================================================================

module sbr_alloc_decide
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type a2t_t = sbr_pkg::a2t_t,
    parameter type cmd_rsp_t = sbr_pkg::cmd_rsp_t,
    parameter type map_copy_t = logic,
    parameter type map_row_t = logic,
    parameter type usage_t = logic,
    localparam int SlotBits = $clog2(CFG.SLOTS),
    localparam int PosBits = $clog2(CFG.MAX_WINDOW),
    localparam int MapRows = CFG.GROUPS * CFG.MAX_WINDOW,
    localparam int SweepW = $clog2(((MapRows > CFG.SLOTS) ? MapRows : CFG.SLOTS) + 1)
) (
    input logic clk,
    input logic rst_n,

    // Initialization sweep
    input logic              sweeping,
    input logic [SweepW-1:0] sweep_index,

    // Registered in the directory cycle
    input logic                       dec_op,
    input logic                       dec_drain,
    input logic                       dec_drain_entry,
    input logic                       dec_drain_second,
    input sbr_pkg::op_t               op_q,
    input logic         [GROUP_W-1:0] group_q,
    input group_cfg_t                 cfg_q,
    input group_state_e               state_q,
    input logic                       copy_q,
    input logic         [  LAP_W-1:0] lap_q,
    input logic         [PosBits-1:0] map_pos_q,
    input map_row_t                   row,
    input drop_e                      hdr_drop_q,
    input logic                       ref_gen_match_q,
    input status_e                    cmd_status,
    input logic                       newest_valid,
    input logic         [  SEQ_W-1:0] newest_age,

    // Slot pool
    input usage_t                usage,
    input logic                  head_valid,
    input logic   [SlotBits-1:0] head_slot,
    input logic                  second_valid,
    input logic   [SlotBits-1:0] second_slot,
    input logic   [   GEN_W-1:0] gen_head_next,
    input logic   [   GEN_W-1:0] gen_second_next,
    input logic   [   GEN_W-1:0] slot_gen       [CFG.SLOTS],

    // Parking directory
    input  co_verdict_e                dir_verdict,
    input  drop_e                      verdict_drop,
    input  logic                       fold_overwrite,
    input  logic                       fold_complete,
    input  logic                       fold_replay_next,
    input  logic                       park_take,
    input  logic        [SlotBits-1:0] replay_slot,
    output logic                       existing,
    output logic                       alloc,
    output logic                       ordered_open,
    output logic                       open_park,
    output logic                       is_replay,
    output logic                       room_one,
    output logic        [SlotBits-1:0] chunk_slot,
    output logic        [SlotBits-1:0] park_head,

    // Slot and count updates
    output logic                  release_exec,
    output logic                  prel_exec,
    output logic                  drain_release,
    output logic                  drain_second_release,
    output logic                  is_prel,
    output logic                  replay_take,
    output logic                  count_up,
    output logic   [SlotBits-1:0] ref_slot,
    output logic                  usage_write,
    output usage_t                usage_next,

    // Map and newest chunk writes
    output logic                   map_write,
    output map_row_t               row_next,
    output logic                   newest_wr_valid,
    output logic     [GROUP_W-1:0] newest_wr_group,
    output logic                   newest_wr_all,
    output logic     [  POS_W-1:0] newest_wr_pos,
    output logic                   newest_wr_set,
    output logic     [  SEQ_W-1:0] newest_wr_seq,

    // Results
    output logic                   a2t_valid,
    output a2t_t                   a2t,
    output logic                   release_valid,
    output logic     [ SLOT_W-1:0] release_slot,
    output logic                   cmd_rsp_valid,
    output cmd_rsp_t               cmd_rsp,
    output logic                   idle_valid,
    output logic     [GROUP_W-1:0] idle_group
);

  // ==========================================================================
  // Window map
  // ==========================================================================

  map_copy_t                  own;
  copy_state_e                other_state;
  logic        [SlotBits-1:0] other_slot;
  logic        [   LAP_W-1:0] other_lap;
  logic        [   LAP_W-1:0] lap_step;
  logic        [   LAP_W-1:0] ack_lap;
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

  assign age = newest_age;
  assign age_stale = newest_valid && !age[SEQ_W-1] && |(age[SEQ_W-2:0] & age_limit_mask);
  assign age_newer = !newest_valid || (age[SEQ_W-1] && |age[SEQ_W-2:0]);

  assign is_hdr = dec_op && (op_q.kind == OK_HDR);
  assign is_release = dec_op && (op_q.kind == OK_RELEASE);
  assign is_walk = dec_op && (op_q.kind == OK_WALK);
  assign is_cmd = dec_op && (op_q.kind == OK_CMD);
  assign is_replay = dec_op && (op_q.kind == OK_REPLAY);
  assign is_prel = dec_op && (op_q.kind == OK_PREL);

  // A first arrival of a child-order sum opens an ordered chunk, and one from
  // a child above 0 also parks, so it needs two slots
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
  logic walk_owned;
  logic walk_clear;
  logic count_down;
  logic became_idle;

  assign ref_slot = op_q.target.slot[SlotBits-1:0];
  assign release_exec = is_release && ref_gen_match_q && (own.state == CP_OWNED) &&
      (own.slot == ref_slot);
  assign prel_exec = is_prel && ref_gen_match_q;
  assign drain_release = dec_drain && dec_drain_entry;
  assign drain_second_release = drain_release && dec_drain_second;
  assign walk_owned = is_walk && (op_q.cmd.walk == WALK_ABORT) && (own.state == CP_OWNED);
  assign walk_clear = is_walk && (op_q.cmd.walk == WALK_CLEAR);
  assign count_down = release_exec || prel_exec || drain_release;
  assign became_idle = count_down && (usage.used == (drain_second_release ? QUOTA_W'(2) : QUOTA_W'(1))) &&
      (state_q inside {GS_DRAINING, GS_ABORTING});

  // ==========================================================================
  // Parking directory verdict
  // ==========================================================================

  assign existing = is_hdr && use_owned && !op_q.hdr.result;
  assign chunk_slot = alloc ? head_slot : (is_hdr ? own.slot : ref_slot);
  assign park_head = alloc ? second_slot : head_slot;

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

  assign replay_take = is_replay && (verdict == CV_REPLAY);

  // Map write-back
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
  // Commands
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
    newest_wr_pos   = POS_W'(map_pos_q);
    newest_wr_set   = alloc;
    newest_wr_seq   = op_q.hdr.seq;
    if (sweeping) begin
      newest_wr_valid = (32'(sweep_index) < CFG.GROUPS);
      newest_wr_group = GROUP_W'(sweep_index);
      newest_wr_all   = 1'b1;
      newest_wr_set   = 1'b0;
    end
  end

  // Used count and quota write-back
  assign count_up = alloc || park_take;

  always_comb begin
    usage_next = usage;
    if (usage_clear) begin
      usage_next.used = '0;
    end else if (count_up) begin
      usage_next.used = usage.used + ((open_park && alloc) ? QUOTA_W'(2) : QUOTA_W'(1));
    end else if (count_down) begin
      usage_next.used = usage.used - (drain_second_release ? QUOTA_W'(2) : QUOTA_W'(1));
    end
    if (quota_write) begin
      usage_next.quota = op_q.cmd.quota;
    end
  end

  assign usage_write = count_up || count_down || quota_write;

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
  a_release_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_exec |-> slot_gen[ref_slot] == op_q.target.gen);

  a_used_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_down |-> 32'(usage.used) >= 1 + 32'(drain_second_release));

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
