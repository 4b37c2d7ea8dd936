// ============================================================================
// sbr_op_issue.sv : slot-op issue with spawn queue and priorities
// ============================================================================

module sbr_op_issue
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type op_t = sbr_pkg::op_t,
    parameter type hdr_req_t = sbr_pkg::hdr_req_t,
    parameter type slot_ref_t = sbr_pkg::slot_ref_t,
    parameter type replay_req_t = sbr_pkg::replay_req_t,
    parameter type replay_end_t = sbr_pkg::replay_end_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        hdr_valid,
    output logic        hdr_ready,
    input  hdr_req_t    hdr,
    input  logic        trk_spawn_valid,
    // Spawned ops carry only kind, group, sequence and target; the other
    // fields of the tracker's op are left unread on purpose.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t         trk_spawn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        sent_valid,
    output logic        sent_ready,
    input  slot_ref_t   sent_ref,
    input  logic        dp_poison_valid,
    output logic        dp_poison_ready,
    input  slot_ref_t   dp_poison_ref,
    input  logic        bld_poison_valid,
    output logic        bld_poison_ready,
    input  slot_ref_t   bld_poison_ref,
    input  logic        expire_valid,
    output logic        expire_ready,
    input  slot_ref_t   expire_ref,
    input  logic        cmd_op_valid,
    output logic        cmd_op_ready,
    input  op_t         cmd_op,
    input  logic        replay_valid,
    output logic        replay_ready,
    input  replay_req_t replay_req,
    input  logic        rend_valid,
    output logic        rend_ready,
    input  replay_end_t rend,
    input  logic        gap_valid,
    output logic        gap_ready,
    output logic        op_valid,
    output op_t         op
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // Cycles between issue slots. Stages that still take one op every two
  // cycles need 2, and the one-cycle pipeline runs at 1.
  localparam int IssueSpacing = 2;

  // The side sources stop at the high-water mark. Past it the tracker can
  // still add one entry for every op picked and not yet spawned (eight at one
  // op per cycle, issue to spawn being seven cycles) and one for each forced
  // background op picked while they return (two), which gives 6 + 8 + 2 = 16.
  // The depth stays 16, the queued-spawn term of the header lag.
  localparam int SpawnDepth = 16;
  localparam int HighWater = 6;
  localparam int BgShare = 4;
  localparam int SpawnCountW = $clog2(SpawnDepth + 1);
  localparam int SkipW = $clog2(BgShare);
  localparam int CreditW = $clog2(REPLAY_CREDITS + 1);

  localparam int SideSent = 0;
  localparam int SideDpPoison = 1;
  localparam int SideBldPoison = 2;

  // Spawned ops keep only the fields that stages A and T read
  typedef struct packed {
    op_kind_e           kind;
    logic [GROUP_W-1:0] group;
    logic [SEQ_W-1:0]   seq;
    slot_ref_t          target;
  } spawn_t;

  // ==========================================================================
  // Spawn queue
  // ==========================================================================

  logic                        spawn_push;
  spawn_t                      spawn_in;
  logic                        spawn_pop;
  spawn_t                      spawn_head;
  logic                        spawn_full;
  logic                        spawn_empty;
  logic      [SpawnCountW-1:0] spawn_count;

  // Sent and poison requests
  logic      [            2:0] side_req;
  logic      [            2:0] side_grant;
  logic                        side_any;
  logic                        side_open;
  slot_ref_t                   side_ref;
  op_kind_e                    side_kind;

  assign side_req  = {bld_poison_valid, dp_poison_valid, sent_valid};
  assign side_open = !trk_spawn_valid && (32'(spawn_count) < HighWater);

  sbr_rr_arbiter #(
      .N(3)
  ) u_side_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (side_req),
      .advance    (side_open),
      .grant      (side_grant),
      .grant_valid(side_any)
  );

  assign sent_ready       = side_open && side_grant[SideSent];
  assign dp_poison_ready  = side_open && side_grant[SideDpPoison];
  assign bld_poison_ready = side_open && side_grant[SideBldPoison];

  always_comb begin
    side_ref  = sent_ref;
    side_kind = OK_SENT;
    if (side_grant[SideDpPoison]) begin
      side_ref  = dp_poison_ref;
      side_kind = OK_POISON;
    end else if (side_grant[SideBldPoison]) begin
      side_ref  = bld_poison_ref;
      side_kind = OK_POISON;
    end
  end

  // Tracker spawns are never held back
  always_comb begin
    spawn_in = '0;
    if (trk_spawn_valid) begin
      spawn_in.kind   = trk_spawn.kind;
      spawn_in.group  = trk_spawn.group;
      spawn_in.seq    = trk_spawn.hdr.seq;
      spawn_in.target = trk_spawn.target;
    end else begin
      spawn_in.kind   = side_kind;
      spawn_in.target = side_ref;
    end
  end

  assign spawn_push = trk_spawn_valid || (side_open && side_any);

  sbr_fifo #(
      .WIDTH($bits(spawn_t)),
      .DEPTH(SpawnDepth)
  ) u_spawn_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (spawn_push),
      .wdata(spawn_in),
      .full (spawn_full),
      .pop  (spawn_pop),
      .rdata(spawn_head),
      .empty(spawn_empty),
      .count(spawn_count)
  );

  // ==========================================================================
  // Background selection
  // ==========================================================================

  // Walks and command ops go ahead of expiries. A gap for the drainer in
  // stage A is an issue slot left empty, and it takes turns with them, so
  // neither waits more than two background turns.
  logic other_bg;
  logic bg_waiting;
  logic pick_bg;
  logic gap_turn;
  logic gap_first;
  logic pick_gap;

  assign other_bg     = cmd_op_valid || expire_valid;
  assign bg_waiting   = other_bg || gap_valid;
  assign gap_first    = gap_valid && (gap_turn || !other_bg);
  assign pick_gap     = pick_bg && gap_first;
  assign gap_ready    = pick_gap;
  assign cmd_op_ready = pick_bg && !gap_first && cmd_op_valid;
  assign expire_ready = pick_bg && !gap_first && !cmd_op_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_turn <= 1'b0;
    end else if (pick_bg) begin
      gap_turn <= !pick_gap;
    end
  end

  // ==========================================================================
  // Replays and parking releases
  // ==========================================================================

  // A replay holds one of the decision-queue entries reserved for replays
  // from its issue until the accumulator returns its end. An end that owns a
  // parking slot leaves as a release op, and one that does not only returns
  // the credit.
  logic [CreditW-1:0] replay_credits;
  logic               credit_free;
  logic               rend_pop;
  logic               prel_waiting;
  logic               pick_prel;
  logic               pick_replay;

  assign credit_free  = (32'(replay_credits) < REPLAY_CREDITS);
  assign prel_waiting = rend_valid && rend.park_valid;
  assign rend_ready   = rend_valid && (!rend.park_valid || pick_prel);
  assign rend_pop     = rend_valid && rend_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_credits <= '0;
    end else if (pick_replay && !rend_pop) begin
      replay_credits <= replay_credits + 1'b1;
    end else if (rend_pop && !pick_replay) begin
      replay_credits <= replay_credits - 1'b1;
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic             issue_slot;
  logic [SkipW-1:0] bg_skipped;
  logic             force_bg;
  logic             replay_waiting;
  logic             class_last;
  logic             class_yield;
  logic             first_waiting;
  logic             pick_spawn;
  logic             pick_hdr;
  logic             pick_any;
  logic             pick_op;
  op_t              next_op;

  // A waiting background op takes every fourth slot even over spawned ops,
  // which still drain at three slots in four. Parking releases and replays go
  // ahead of the spawn queue, because the credits bound them. They yield the
  // slot after one of theirs to a waiting header, so short replays can never
  // hold headers back for long.
  assign issue_slot = (IssueSpacing == 1) || !op_valid;
  assign force_bg = bg_waiting && (32'(bg_skipped) == BgShare - 1);
  assign class_yield = class_last && hdr_valid;
  assign replay_waiting = replay_valid && credit_free && !class_yield;
  assign first_waiting = (prel_waiting && !class_yield) || replay_waiting || !spawn_empty;
  assign pick_bg = issue_slot && bg_waiting && (force_bg || (!first_waiting && !hdr_valid));
  assign pick_prel = issue_slot && prel_waiting && !class_yield && !force_bg;
  assign pick_replay = issue_slot && replay_waiting && !prel_waiting && !force_bg;
  assign pick_spawn = issue_slot && !spawn_empty && !pick_prel && !replay_waiting && !force_bg;
  assign pick_hdr = issue_slot && !first_waiting && hdr_valid && !force_bg;
  assign pick_any = pick_bg || pick_prel || pick_replay || pick_spawn || pick_hdr;
  assign pick_op = pick_any && !pick_gap;

  assign spawn_pop = pick_spawn;
  assign hdr_ready = pick_hdr;
  assign replay_ready = pick_replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_last <= 1'b0;
    end else if (issue_slot && pick_any) begin
      class_last <= pick_prel || pick_replay;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_skipped <= '0;
    end else if (issue_slot) begin
      if (pick_bg || !bg_waiting) begin
        bg_skipped <= '0;
      end else if (pick_any) begin
        bg_skipped <= bg_skipped + 1'b1;
      end
    end
  end

  // Op assembly
  always_comb begin
    next_op = '0;
    if (pick_prel) begin
      next_op.kind          = OK_PREL;
      next_op.group         = rend.group;
      next_op.target.slot   = rend.slot;
      next_op.target.gen    = rend.gen;
      next_op.target.mark   = MARK_NONE;
      next_op.target.reason = NT_NONE;
    end else if (pick_replay) begin
      next_op.kind          = OK_REPLAY;
      next_op.group         = replay_req.group;
      next_op.target.slot   = replay_req.slot;
      next_op.target.gen    = replay_req.gen;
      next_op.target.mark   = MARK_NONE;
      next_op.target.reason = NT_NONE;
    end else if (pick_spawn) begin
      next_op.kind    = spawn_head.kind;
      next_op.group   = spawn_head.group;
      next_op.hdr.seq = spawn_head.seq;
      next_op.target  = spawn_head.target;
    end else if (pick_hdr) begin
      next_op.kind  = OK_HDR;
      next_op.group = hdr.group;
      next_op.hdr   = hdr;
    end else if (cmd_op_valid) begin
      next_op = cmd_op;
    end else begin
      next_op.kind   = OK_EXPIRE;
      next_op.target = expire_ref;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op       <= '0;
    end else begin
      op_valid <= pick_op;
      if (pick_op) begin
        op <= next_op;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Wait bounds. A background op or a gap waits at most two background turns
  // of four slots, and a parking release at most two slots, one yielded to a
  // header and one forced to the background. A command op that no gap passes
  // waits at most one turn, the walk-op term of the abort bound.
  localparam int BgWait = 2 * BgShare * IssueSpacing;
  localparam int TurnWait = BgShare * IssueSpacing;
  localparam int PrelWait = 3 * IssueSpacing;

  int unsigned gap_wait;
  int unsigned cmd_op_wait;
  logic        cmd_op_passed;
  int unsigned prel_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_wait      <= 0;
      cmd_op_wait   <= 0;
      cmd_op_passed <= 1'b0;
      prel_wait     <= 0;
    end else begin
      gap_wait      <= (gap_valid && !gap_ready) ? gap_wait + 1 : 0;
      cmd_op_wait   <= (cmd_op_valid && !cmd_op_ready) ? cmd_op_wait + 1 : 0;
      cmd_op_passed <= cmd_op_valid && !cmd_op_ready && (cmd_op_passed || gap_ready);
      prel_wait     <= (prel_waiting && !pick_prel) ? prel_wait + 1 : 0;
    end
  end

  a_gap_wait :
  assert property (@(posedge clk) disable iff (!rst_n) gap_wait < BgWait);

  a_cmd_op_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_op_wait < (cmd_op_passed ? BgWait : TurnWait));

  a_prel_wait :
  assert property (@(posedge clk) disable iff (!rst_n) prel_wait < PrelWait);

  // A gap granted in a cycle leaves the op output empty in the next
  a_gap_empty :
  assert property (@(posedge clk) disable iff (!rst_n) gap_ready |=> !op_valid);

  // A spawn that finds the queue empty takes the next slot unless a higher
  // class does
  a_spawn_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_spawn_valid && spawn_empty |=>
      !issue_slot || pick_spawn || pick_prel || pick_replay || pick_bg);

  if (IssueSpacing == 2) begin : g_two_cycle_checks
    a_gap_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) gap_ready |-> !op_valid);

    a_issue_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) op_valid |=> !op_valid);

    a_spawn_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) trk_spawn_valid |=> !trk_spawn_valid);
  end

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pick_bg, pick_prel, pick_replay, pick_spawn, pick_hdr}
  ));

  a_spawn_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) spawn_push |-> !spawn_full);

  a_spawn_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_spawn_valid |-> trk_spawn.kind inside {OK_ACK, OK_RELEASE});

  a_bg_share :
  assert property (@(posedge clk) disable iff (!rst_n) issue_slot && force_bg |-> pick_bg);

  a_hdr_group :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |-> 32'(hdr.group) < CFG.GROUPS);

  a_cmd_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_op_valid |-> cmd_op.kind inside {OK_CMD, OK_WALK});

  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !$isunknown(op));

  // Senders hold a request until it is taken
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid && !hdr_ready |=> hdr_valid && $stable(
      hdr
  ));

  a_sent_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && !sent_ready |=> sent_valid && $stable(
      sent_ref
  ));

  a_dp_poison_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_poison_valid && !dp_poison_ready |=> dp_poison_valid && $stable(
      dp_poison_ref
  ));

  a_bld_poison_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_poison_valid && !bld_poison_ready |=> bld_poison_valid && $stable(
      bld_poison_ref
  ));

  a_expire_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire_valid && !expire_ready |=> expire_valid && $stable(
      expire_ref
  ));

  a_cmd_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_op_valid && !cmd_op_ready |=> cmd_op_valid && $stable(
      cmd_op
  ));

  a_rend_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rend_valid && !rend_ready |=> rend_valid && $stable(
      rend
  ));

  // A replay request may be withdrawn when its chunk is released, but it
  // never changes while offered
  a_replay_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && !replay_ready |=> !replay_valid || $stable(
      replay_req
  ));

  a_replay_known :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> !$isunknown(replay_req));

  a_rend_known :
  assert property (@(posedge clk) disable iff (!rst_n) rend_valid |-> !$isunknown(rend));

  a_replay_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> (32'(replay_req.group) < CFG.GROUPS) && (32'(replay_req.slot) < CFG.SLOTS));

  // Replay credits
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(replay_credits) <= REPLAY_CREDITS);

  a_replay_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_slot && class_last && hdr_valid |-> !pick_prel && !pick_replay);

  a_replay_takes_credit :
  assert property (@(posedge clk) disable iff (!rst_n) pick_replay |-> credit_free);

  a_end_of_issued_replay :
  assert property (@(posedge clk) disable iff (!rst_n) rend_pop |-> (replay_credits != '0));

  a_prel_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_slot && prel_waiting && !class_yield && !force_bg |-> pick_prel);

  a_replay_before_spawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_slot && replay_waiting && !prel_waiting && !force_bg |-> pick_replay);
`endif

endmodule
