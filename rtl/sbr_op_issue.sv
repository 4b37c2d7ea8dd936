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
    output logic        op_valid,
    output op_t         op
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The tracker adds at most one entry per op in flight (four) on top of the
  // high-water mark, and the side sources stop at the mark.
  localparam int SpawnDepth = 16;
  localparam int HighWater = 8;
  localparam int BgShare = 4;
  localparam int SpawnCountW = $clog2(SpawnDepth + 1);
  localparam int SkipW = $clog2(BgShare);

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

  // Walks and command ops go ahead of expiries
  logic bg_waiting;
  logic pick_bg;

  assign bg_waiting   = cmd_op_valid || expire_valid;
  assign cmd_op_ready = pick_bg && cmd_op_valid;
  assign expire_ready = pick_bg && !cmd_op_valid;

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic             issue_slot;
  logic [SkipW-1:0] bg_skipped;
  logic             force_bg;
  logic             pick_spawn;
  logic             pick_hdr;
  logic             pick_any;
  op_t              next_op;

  // One op every two cycles; a waiting background op takes every fourth slot
  // even over spawned ops, which still drain at three slots in four.
  assign issue_slot = !op_valid;
  assign force_bg = bg_waiting && (32'(bg_skipped) == BgShare - 1);
  assign pick_bg = issue_slot && bg_waiting && (force_bg || (spawn_empty && !hdr_valid));
  assign pick_spawn = issue_slot && !spawn_empty && !force_bg;
  assign pick_hdr = issue_slot && spawn_empty && hdr_valid && !force_bg;
  assign pick_any = pick_bg || pick_spawn || pick_hdr;

  assign spawn_pop = pick_spawn;
  assign hdr_ready = pick_hdr;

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
    if (pick_spawn) begin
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
      op_valid <= pick_any;
      if (pick_any) begin
        op <= next_op;
      end
    end
  end

  // Replays are not issued yet
  assign replay_ready = 1'b0;
  assign rend_ready   = 1'b0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |=> !op_valid);

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({pick_bg, pick_spawn, pick_hdr}));

  a_spawn_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) trk_spawn_valid |=> !trk_spawn_valid);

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
`endif

endmodule
