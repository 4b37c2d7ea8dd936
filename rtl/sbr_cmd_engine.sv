// ============================================================================
// sbr_cmd_engine.sv : command queue, contexts, parking and completions
// ============================================================================

module sbr_cmd_engine
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG       = SBR_CFG,
    parameter type      op_t      = sbr_pkg::op_t,
    parameter type      cmd_rsp_t = sbr_pkg::cmd_rsp_t,
    parameter type      compl_t   = sbr_pkg::compl_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         init_done,
    input  logic                                         push_valid,
    output logic                                         push_ready,
    input  cmd_words_t                                   push_words,
    output logic       [  $clog2(CMD_QUEUE_DEPTH+1)-1:0] cmd_free,
    output logic                                         op_valid,
    input  logic                                         op_ready,
    output op_t                                          op,
    input  logic                                         cmd_rsp_valid,
    input  cmd_rsp_t                                     cmd_rsp,
    input  logic                                         idle_valid,
    input  logic       [                    GROUP_W-1:0] idle_group,
    output logic                                         compl_valid,
    input  logic                                         compl_pop,
    output compl_t                                       compl_head,
    output logic       [$clog2(COMPL_QUEUE_DEPTH+1)-1:0] compl_count,
    output logic                                         compl_pushed,
    input  logic       [                  BARRIER_W-1:0] hdr_accepted_count,
    input  logic       [                  BARRIER_W-1:0] hdr_taken_count
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int Contexts = CMD_CONTEXTS;
  localparam int QueueCountW = $clog2(CMD_QUEUE_DEPTH + 1);
  localparam int RestCountW = $clog2(CMD_QUEUE_DEPTH);
  localparam int ComplCountW = $clog2(COMPL_QUEUE_DEPTH + 1);
  localparam int ParkCountW = $clog2(CMD_PARK_DEPTH + 1);
  localparam int Dispatch = Contexts;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef struct packed {
    cmd_e                 opcode;
    logic [TAG_W-1:0]     tag;
    logic [GROUP_W-1:0]   group;
    group_cfg_t           cfg;
    logic [QUOTA_W-1:0]   quota;
    logic [BARRIER_W-1:0] barrier;
  } cmd_entry_t;

  typedef struct packed {
    logic                           bad_group;
    logic [HDR_GROUP_W-GROUP_W-1:0] group_high;
    cmd_entry_t                     cmd;
  } queue_entry_t;

  typedef enum logic [2:0] {
    CX_FREE      = 3'd0,
    CX_ISSUE     = 3'd1,
    CX_WAIT_RSP  = 3'd2,
    CX_WAIT_IDLE = 3'd3,
    CX_WALK_Q    = 3'd4,
    CX_WALK      = 3'd5,
    CX_WAIT_ZERO = 3'd6,
    CX_DONE      = 3'd7
  } ctx_phase_e;

  typedef struct packed {
    ctx_phase_e            phase;
    cmd_entry_t            cmd;
    cmd_op_e               co;
    walk_e                 walk;
    status_e               status;
    logic                  idle_seen;
    logic                  abort_pending;
    logic [TAG_W-1:0]      abort_tag;
    logic [BARRIER_W-1:0]  abort_barrier;
    logic                  barrier_met;
    logic                  victim_valid;
    cmd_e                  victim_opcode;
    logic [TAG_W-1:0]      victim_tag;
    logic [ParkCountW-1:0] doomed;
  } ctx_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Command word fields
  localparam int Word1 = 32;
  localparam int Word2 = 64;
  localparam int Word3 = 96;
  localparam int Word4 = 128;

  function automatic queue_entry_t decode(cmd_words_t words);
    queue_entry_t entry;
    logic [3:0] opcode;
    opcode = words[3:0];
    entry = '0;
    entry.cmd.opcode = cmd_e'(opcode);
    entry.cmd.tag = words[15:8];
    entry.cmd.group = words[16+:GROUP_W];
    entry.cmd.cfg.epoch = words[Word1+:EPOCH_W];
    entry.cmd.cfg.children = words[Word1+16+:CHILDREN_W];
    entry.cmd.cfg.window_log2 = words[Word1+24+:WLOG_W];
    entry.cmd.cfg.is_root = words[Word1+27];
    entry.cmd.cfg.child_order = words[Word1+28];
    entry.cmd.cfg.parent_port = words[Word2+:PORT_W];
    entry.cmd.cfg.up_child = words[Word2+8+:CHILD_W];
    entry.cmd.cfg.mcast_group = words[Word2+16+:MCG_W];
    entry.cmd.cfg.acc_timeout = words[Word3+:TIMEOUT_W];
    entry.cmd.cfg.wait_timeout = words[Word3+16+:TIMEOUT_W];
    entry.cmd.cfg.resend_interval = words[Word4+:TIMEOUT_W];
    entry.cmd.quota = words[Word4+16+:QUOTA_W];
    entry.bad_group = (32'(words[31:16]) >= CFG.GROUPS);
    entry.group_high = words[16+GROUP_W+:HDR_GROUP_W-GROUP_W];
    return entry;
  endfunction

  function automatic cmd_op_e first_op(cmd_e opcode);
    case (opcode)
      CMD_MODIFY:    return CO_MODIFY;
      CMD_RETIRE:    return CO_RETIRE;
      CMD_ABORT:     return CO_ABORT;
      CMD_SET_QUOTA: return CO_QUOTA;
      default:       return CO_CREATE;
    endcase
  endfunction

  // ==========================================================================
  // Command queue
  // ==========================================================================

  queue_entry_t                            push_entry;
  logic                                    push_fire;
  logic                                    queue_full;
  logic         [         QueueCountW-1:0] queue_count;
  queue_entry_t                            head;
  logic                                    head_valid;
  logic                                    head_load;
  queue_entry_t                            next_entry;
  logic                                    take;
  logic                                    rest_full;
  logic                                    rest_empty;
  logic         [          RestCountW-1:0] rest_count;
  logic         [$bits(queue_entry_t)-1:0] rest_bits;

  always_comb begin
    push_entry = decode(push_words);
    push_entry.cmd.barrier = hdr_accepted_count;
  end

  assign push_ready = init_done && !queue_full;
  assign push_fire  = push_valid && push_ready;

  sbr_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(CMD_QUEUE_DEPTH - 1)
  ) u_cmd_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push_fire && !(head_load && rest_empty)),
      .wdata(push_entry),
      .full (rest_full),
      .pop  (head_load && !rest_empty),
      .rdata(rest_bits),
      .empty(rest_empty),
      .count(rest_count)
  );

  assign queue_full  = head_valid && rest_full;
  assign queue_count = QueueCountW'(rest_count) + QueueCountW'(head_valid);
  assign cmd_free    = QueueCountW'(CMD_QUEUE_DEPTH) - queue_count;

  // ==========================================================================
  // Context state and lookups
  // ==========================================================================

  ctx_t                ctx_q            [Contexts];
  ctx_t                ctx_d            [Contexts];

  logic [Contexts-1:0] ctx_busy;
  logic [Contexts-1:0] ctx_done;
  logic [Contexts-1:0] ctx_abortish;
  logic [Contexts-1:0] head_match;
  logic [Contexts-1:0] rsp_match;
  logic [Contexts-1:0] idle_match;
  logic [Contexts-1:0] free_pick;
  logic [Contexts-1:0] op_req;
  logic [Contexts-1:0] walk_req;
  logic [Contexts-1:0] first_op_running;
  logic [Contexts-1:0] cancel;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      ctx_busy[i] = (ctx_q[i].phase != CX_FREE);
      ctx_done[i] = (ctx_q[i].phase == CX_DONE);
      ctx_abortish[i] = (ctx_q[i].cmd.opcode == CMD_ABORT) || ctx_q[i].abort_pending;
      rsp_match[i] = ctx_busy[i] && (ctx_q[i].cmd.group == cmd_rsp.group);
      idle_match[i] = ctx_busy[i] && (ctx_q[i].cmd.group == idle_group);
      op_req[i]       = (ctx_q[i].phase == CX_ISSUE) && !cancel[i] &&
          (ctx_q[i].barrier_met || headers_passed(ctx_q[i].cmd.barrier));
      walk_req[i] = (ctx_q[i].phase == CX_WALK_Q) && !cancel[i];
      first_op_running[i] = (ctx_q[i].phase inside {CX_ISSUE, CX_WAIT_RSP}) &&
          (ctx_q[i].co inside {CO_CREATE, CO_QUOTA, CO_MODIFY, CO_RETIRE}) &&
          !ctx_q[i].abort_pending;
    end
  end

  assign free_pick = ~ctx_busy & (ctx_busy + 1'b1);

  // The context carries on as its pending abort, which waits for its own barrier
  function automatic ctx_t abort_takeover(ctx_t ctx);
    ctx.phase         = CX_ISSUE;
    ctx.co            = CO_ABORT;
    ctx.cmd.opcode    = CMD_ABORT;
    ctx.cmd.tag       = ctx.abort_tag;
    ctx.cmd.cfg       = '0;
    ctx.cmd.quota     = '0;
    ctx.cmd.barrier   = ctx.abort_barrier;
    ctx.barrier_met   = 1'b0;
    ctx.abort_pending = 1'b0;
    return ctx;
  endfunction

  // A command acts only after every header accepted before its push has been
  // issued, so no header that software sent first can see it. The compare is
  // made once per command; barrier_met keeps a long drain clear of the wrap.
  function automatic logic headers_passed(logic [BARRIER_W-1:0] barrier);
    logic [BARRIER_W-1:0] ahead;
    ahead = hdr_taken_count - barrier;
    return !ahead[BARRIER_W-1];
  endfunction

  // An abort cancels a running modify or retire only while it waits (to
  // issue, for its drain or for the walker); the cancelled command becomes the
  // victim and the context carries on as the abort.
  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      cancel[i] = ctx_q[i].abort_pending &&
          ((ctx_q[i].cmd.opcode == CMD_MODIFY) || (ctx_q[i].cmd.opcode == CMD_RETIRE)) &&
          (ctx_q[i].phase inside {CX_ISSUE, CX_WAIT_IDLE, CX_WALK_Q});
    end
  end

  // ==========================================================================
  // Dispatch of the queue head
  // ==========================================================================

  // Completions still owed to software: one per command taken from the queue
  // until it is popped, so the completion queue can never overflow.
  logic    [ComplCountW-1:0] owed_q;
  logic                      owed_room;
  logic                      head_live;
  logic                      head_has_ctx;
  logic                      head_hold;
  logic                      head_parked;
  logic                      head_wait;
  logic                      head_is_abort;
  logic                      head_busy;
  logic                      head_aborting;
  logic                      head_imm;
  status_e                   head_status;
  logic                      dispatch_imm;
  logic                      dispatch_mark;
  logic                      dispatch_park;
  logic                      dispatch_start;
  logic                      park_full;

  logic    [     Contexts:0] compl_req;
  logic    [ ParkCountW-1:0] park_doom_count;
  logic    [     Contexts:0] compl_grant;
  logic                      compl_any;

  assign owed_room = (32'(owed_q) < COMPL_QUEUE_DEPTH);
  assign head_has_ctx = (head_match != '0);

  // A group's context that is handing over to its next command holds the head
  // for that group back for a cycle, so nothing parks behind a leaving context.
  assign head_hold = ((head_match & ctx_done) != '0);

  // A command behind a group command that is still in its first op waits at
  // the head instead of parking. That op is answered within the background
  // share, and only a drain is long enough to need the parking buffer, so a
  // burst of quick commands never completes BUSY.
  assign head_wait = !head.bad_group && !head_is_abort && !head_parked &&
      ((head_match & first_op_running) != '0);

  assign head_live = head_valid && owed_room && !head_hold && !head_wait;
  assign head_is_abort = (head.cmd.opcode == CMD_ABORT);
  assign head_busy = head_has_ctx && !head_is_abort && park_full;
  assign head_aborting = head_is_abort && ((head_match & ctx_abortish) != '0);
  assign head_imm = head.bad_group || head_busy || head_aborting;

  // Argument and state checks belong to stage A when the command starts
  always_comb begin
    if (head.bad_group) begin
      head_status = ST_BAD_GROUP;
    end else if (head_aborting) begin
      head_status = ST_BAD_STATE;
    end else begin
      head_status = ST_BUSY;
    end
  end


  assign dispatch_imm = compl_req[Dispatch] && compl_grant[Dispatch];
  assign dispatch_mark = head_live && !head_imm && head_is_abort && head_has_ctx;
  assign dispatch_park = head_live && !head_imm && !head_is_abort && head_has_ctx;
  assign dispatch_start = head_live && !head_imm && !head_has_ctx && (free_pick != '0);
  assign take = dispatch_imm || dispatch_mark || dispatch_park || dispatch_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + ComplCountW'(take) - ComplCountW'(compl_pop && compl_valid);
    end
  end

  // ==========================================================================
  // Parking buffer
  // ==========================================================================

  logic       [   GROUP_W-1:0] park_look_group;
  logic                        park_hit;
  logic                        park_doomed;
  cmd_entry_t                  park_entry;
  logic                        park_take;
  logic       [ParkCountW-1:0] park_count;

  sbr_cmd_park #(
      .DEPTH  (CMD_PARK_DEPTH),
      .entry_t(cmd_entry_t)
  ) u_park (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_valid  (dispatch_park),
      .ins_group  (head.cmd.group),
      .ins_owner  (head_match),
      .ins_entry  (head.cmd),
      .full       (park_full),
      .count      (park_count),
      .doom_valid (dispatch_mark),
      .doom_group (head.cmd.group),
      .doom_count (park_doom_count),
      .look_owner (compl_grant[Contexts-1:0]),
      .look_group (park_look_group),
      .look_hit   (park_hit),
      .look_doomed(park_doomed),
      .look_entry (park_entry),
      .probe_group(next_entry.cmd.group),
      .probe_load (head_load),
      .probe_hit  (head_parked),
      .take       (park_take)
  );

  // ==========================================================================
  // Completion queue
  // ==========================================================================

  // A context answers for up to three kinds of command: the modify or retire
  // an abort cancelled (victim), the commands parked before the abort
  // (doomed), and its own. They leave in that age order.
  compl_t                push_word;
  logic                  compl_full;
  logic                  compl_empty;
  logic                  compl_pushed_q;
  logic   [Contexts-1:0] own_ready_q;
  logic   [Contexts-1:0] doomed_ready_q;
  logic   [Contexts-1:0] grant_victim;
  logic   [Contexts-1:0] grant_own;
  logic   [Contexts-1:0] grant_doomed;
  logic                  grant_handoff;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      compl_req[i] = ctx_q[i].victim_valid || own_ready_q[i] || doomed_ready_q[i];
    end
    compl_req[Dispatch] = head_live && head_imm;
  end

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      grant_victim[i] = compl_grant[i] && ctx_q[i].victim_valid;
      grant_own[i]    = compl_grant[i] && own_ready_q[i];
      grant_doomed[i] = compl_grant[i] && doomed_ready_q[i];
    end
  end

  sbr_rr_arbiter #(
      .N(Contexts + 1)
  ) u_compl_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (compl_req),
      .advance    (compl_any),
      .grant      (compl_grant),
      .grant_valid(compl_any)
  );

  // Winner's group, against which the parking buffer checks its owner lookup
  always_comb begin
    park_look_group = '0;
    for (int i = 0; i < Contexts; i++) begin
      if (compl_grant[i]) begin
        park_look_group = ctx_q[i].cmd.group;
      end
    end
  end

  // Winner's word
  always_comb begin
    push_word     = '0;
    grant_handoff = 1'b0;
    if (compl_grant[Dispatch]) begin
      push_word.group  = {head.group_high, head.cmd.group};
      push_word.tag    = head.cmd.tag;
      push_word.opcode = head.cmd.opcode;
      push_word.status = head_status;
    end
    for (int i = 0; i < Contexts; i++) begin
      if (compl_grant[i]) begin
        push_word.group = HDR_GROUP_W'(ctx_q[i].cmd.group);
        if (grant_victim[i]) begin
          push_word.tag    = ctx_q[i].victim_tag;
          push_word.opcode = ctx_q[i].victim_opcode;
          push_word.status = ST_ABORTED;
        end else if (grant_own[i]) begin
          push_word.tag    = ctx_q[i].cmd.tag;
          push_word.opcode = ctx_q[i].cmd.opcode;
          push_word.status = ctx_q[i].status;
          grant_handoff    = !ctx_q[i].abort_pending;
        end else begin
          push_word.tag    = park_entry.tag;
          push_word.opcode = park_entry.opcode;
          push_word.status = ST_ABORTED;
        end
      end
    end
  end

  // Doomed commands leave oldest first; a finished context takes its group's
  // next parked command
  assign park_take = (grant_doomed != '0) || (grant_handoff && park_hit);

  sbr_fifo #(
      .WIDTH($bits(compl_t)),
      .DEPTH(COMPL_QUEUE_DEPTH)
  ) u_compl_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (compl_any),
      .wdata(push_word),
      .full (compl_full),
      .pop  (compl_pop && compl_valid),
      .rdata(compl_head),
      .empty(compl_empty),
      .count(compl_count)
  );

  assign compl_valid = !compl_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compl_pushed_q <= 1'b0;
    end else begin
      compl_pushed_q <= compl_any;
    end
  end

  assign compl_pushed = compl_pushed_q;

  // ==========================================================================
  // Walker
  // ==========================================================================

  logic    [Contexts-1:0] walk_start;
  logic    [ GROUP_W-1:0] walk_group   [Contexts];
  walk_e                  walk_kind    [Contexts];
  cmd_op_e                walk_cmd     [Contexts];
  logic    [   TAG_W-1:0] walk_tag     [Contexts];
  logic                   walker_valid;
  logic                   walker_taken;
  op_t                    walker_op;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      walk_group[i] = ctx_q[i].cmd.group;
      walk_kind[i]  = ctx_q[i].walk;
      walk_cmd[i]   = first_op(ctx_q[i].cmd.opcode);
      walk_tag[i]   = ctx_q[i].cmd.tag;
    end
  end

  sbr_cmd_walker #(
      .CFG       (CFG),
      .op_t      (op_t),
      .REQUESTERS(Contexts)
  ) u_walker (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (walk_req),
      .req_group(walk_group),
      .req_walk (walk_kind),
      .req_cmd  (walk_cmd),
      .req_tag  (walk_tag),
      .start    (walk_start),
      .op_valid (walker_valid),
      .op_taken (walker_taken),
      .op       (walker_op)
  );

  // ==========================================================================
  // Op port
  // ==========================================================================

  // Walk ops go first, so a walk never waits behind other command ops
  logic [Contexts-1:0] op_grant;
  logic [Contexts-1:0] op_fire_ctx;
  logic                op_any;
  logic                op_slot;
  logic                op_fire;
  logic                pick_walker;
  op_t                 ctx_op;

  sbr_rr_arbiter #(
      .N(Contexts)
  ) u_op_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (op_req),
      .advance    (op_fire && !pick_walker),
      .grant      (op_grant),
      .grant_valid(op_any)
  );

  assign op_slot      = !op_valid || op_ready;
  assign pick_walker  = walker_valid;
  assign op_fire      = op_slot && (walker_valid || op_any);
  assign walker_taken = op_fire && pick_walker;
  assign op_fire_ctx  = (op_fire && !pick_walker) ? op_grant : '0;

  always_comb begin
    ctx_op = '0;
    for (int i = 0; i < Contexts; i++) begin
      if (op_grant[i]) begin
        ctx_op.kind      = OK_CMD;
        ctx_op.group     = ctx_q[i].cmd.group;
        ctx_op.cmd.cmd   = ctx_q[i].co;
        ctx_op.cmd.tag   = ctx_q[i].cmd.tag;
        ctx_op.cmd.cfg   = ctx_q[i].cmd.cfg;
        ctx_op.cmd.quota = ctx_q[i].cmd.quota;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op       <= '0;
    end else if (op_slot) begin
      op_valid <= op_fire;
      if (op_fire) begin
        op <= pick_walker ? walker_op : ctx_op;
      end
    end
  end

  // ==========================================================================
  // Context next state
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      logic rsp_hit;
      logic idle_hit;
      rsp_hit  = cmd_rsp_valid && rsp_match[i];
      idle_hit = idle_valid && idle_match[i];
      ctx_d[i] = ctx_q[i];

      if (cancel[i]) begin
        ctx_d[i].victim_valid  = 1'b1;
        ctx_d[i].victim_opcode = ctx_q[i].cmd.opcode;
        ctx_d[i].victim_tag    = ctx_q[i].cmd.tag;
        ctx_d[i] = abort_takeover(ctx_d[i]);
      end else begin
        case (ctx_q[i].phase)
          CX_FREE: begin
            if (dispatch_start && free_pick[i]) begin
              ctx_d[i]       = '0;
              ctx_d[i].phase = CX_ISSUE;
              ctx_d[i].cmd   = head.cmd;
              ctx_d[i].co    = first_op(head.cmd.opcode);
            end
          end

          CX_ISSUE: begin
            if (op_fire_ctx[i]) begin
              ctx_d[i].phase       = CX_WAIT_RSP;
              ctx_d[i].barrier_met = 1'b1;
              if (ctx_q[i].co inside {CO_MODIFY, CO_RETIRE, CO_ABORT}) begin
                ctx_d[i].idle_seen = 1'b0;
              end
            end
          end

          CX_WAIT_RSP: begin
            if (rsp_hit && !cmd_rsp.is_walk) begin
              ctx_d[i].status = cmd_rsp.status;
              if (cmd_rsp.status != ST_OK) begin
                ctx_d[i].phase = CX_DONE;
              end else begin
                case (ctx_q[i].co)
                  CO_MODIFY, CO_RETIRE: begin
                    ctx_d[i].walk = WALK_CLEAR;
                    if (cmd_rsp.used_zero || ctx_q[i].idle_seen || idle_hit) begin
                      ctx_d[i].phase = CX_WALK_Q;
                    end else begin
                      ctx_d[i].phase = CX_WAIT_IDLE;
                    end
                  end
                  CO_ABORT: begin
                    ctx_d[i].walk  = WALK_ABORT;
                    ctx_d[i].phase = CX_WALK_Q;
                  end
                  default: begin
                    ctx_d[i].phase = CX_DONE;
                  end
                endcase
              end
            end
          end

          CX_WAIT_IDLE: begin
            if (idle_hit) begin
              ctx_d[i].phase = CX_WALK_Q;
            end
          end

          CX_WALK_Q: begin
            if (walk_start[i]) begin
              ctx_d[i].phase = CX_WALK;
            end
          end

          CX_WALK: begin
            if (rsp_hit && cmd_rsp.is_walk && cmd_rsp.walk_last) begin
              if (ctx_q[i].walk == WALK_ABORT) begin
                ctx_d[i].walk = WALK_CLEAR;
                if (cmd_rsp.used_zero || ctx_q[i].idle_seen || idle_hit) begin
                  ctx_d[i].phase = CX_WALK_Q;
                end else begin
                  ctx_d[i].phase = CX_WAIT_ZERO;
                end
              end else begin
                ctx_d[i].phase = CX_ISSUE;
                ctx_d[i].co    = (ctx_q[i].cmd.opcode == CMD_MODIFY) ? CO_FLIP : CO_FREE;
              end
            end
          end

          CX_WAIT_ZERO: begin
            if (idle_hit) begin
              ctx_d[i].phase = CX_WALK_Q;
            end
          end

          default: begin
            // A finished create or quota ahead of an abort hands the context
            // to the abort
            if (grant_own[i] && ctx_q[i].abort_pending) begin
              ctx_d[i] = abort_takeover(ctx_d[i]);
            end else if (grant_own[i] && park_hit) begin
              ctx_d[i].phase       = CX_ISSUE;
              ctx_d[i].cmd         = park_entry;
              ctx_d[i].co          = first_op(park_entry.opcode);
              ctx_d[i].barrier_met = 1'b0;
            end else if (grant_own[i]) begin
              ctx_d[i] = '0;
            end
          end
        endcase
      end

      // Completions of the victim and of the doomed commands
      if (grant_victim[i]) begin
        ctx_d[i].victim_valid = 1'b0;
      end
      if (grant_doomed[i]) begin
        ctx_d[i].doomed = ctx_q[i].doomed - 1'b1;
      end

      // Idle reports are kept until the context asks for them
      if (idle_hit) begin
        ctx_d[i].idle_seen = 1'b1;
      end

      if (dispatch_mark && head_match[i]) begin
        ctx_d[i].abort_pending = 1'b1;
        ctx_d[i].abort_tag     = head.cmd.tag;
        ctx_d[i].abort_barrier = head.cmd.barrier;
        ctx_d[i].doomed        = park_doom_count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Contexts; i++) begin
        ctx_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Contexts; i++) begin
        ctx_q[i] <= ctx_d[i];
      end
    end
  end

  // Completion readiness is registered from the next context state, which
  // keeps the context decode off the completion arbiter's inputs. A context's
  // own completion waits for its victim and its doomed commands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_ready_q    <= '0;
      doomed_ready_q <= '0;
    end else begin
      for (int i = 0; i < Contexts; i++) begin
        own_ready_q[i] <= (ctx_d[i].phase == CX_DONE) && !ctx_d[i].victim_valid &&
            (ctx_d[i].abort_pending || (ctx_d[i].doomed == '0));
        doomed_ready_q[i] <= !ctx_d[i].victim_valid && !ctx_d[i].abort_pending &&
            (ctx_d[i].doomed != '0);
      end
    end
  end

  // ==========================================================================
  // Queue head
  // ==========================================================================

  // The head and its group compare with every context are registered a cycle
  // ahead, so dispatch starts from flops. The head register is one of the
  // queue's entries, and a push into an empty queue goes straight to it, as it
  // would in a show-ahead FIFO.
  logic [Contexts-1:0] head_group_q;
  logic [Contexts-1:0] next_group_match;
  logic                head_next_same;

  assign head_load  = !head_valid || take;
  assign next_entry = rest_empty ? push_entry : queue_entry_t'(rest_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head       <= '0;
    end else if (head_load) begin
      head_valid <= !rest_empty || push_fire;
      head       <= next_entry;
    end
  end

  // Compares for busy contexts only. A busy context keeps its group through
  // handover and abort takeover, so only a start or a new head changes one.
  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      next_group_match[i] = (ctx_q[i].cmd.group == next_entry.cmd.group);
    end
  end

  assign head_next_same = (head.cmd.group == next_entry.cmd.group);
  assign head_match     = ctx_busy & head_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_group_q <= '0;
    end else begin
      for (int i = 0; i < Contexts; i++) begin
        if (dispatch_start && free_pick[i]) begin
          head_group_q[i] <= head_next_same;
        end else if (head_load) begin
          head_group_q[i] <= next_group_match[i];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // State before the first reset is meaningless, so the checks wait for one.
  // The flag needs an initial value because no reset can clear it first.
  /* verilator lint_off PROCASSINIT */
  bit                  reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                order_ok;
  logic                walk_open_q;
  logic [ GROUP_W-1:0] walk_open_group_q;
  logic [     POS_W:0] walk_next_q;
  logic                walk_ok;
  int                  held_commands;
  logic [ GROUP_W-1:0] pushed_group;
  logic                rsp_kind_ok;
  logic [Contexts-1:0] abort_pending_vec;
  logic [Contexts-1:0] doomed_vec;
  logic [Contexts-1:0] victim_vec;
  logic [Contexts-1:0] head_match_direct;
  logic [Contexts-1:0] own_ready_direct;
  logic [Contexts-1:0] doomed_ready_direct;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      abort_pending_vec[i] = ctx_q[i].abort_pending;
      doomed_vec[i]        = (ctx_q[i].doomed != '0);
      victim_vec[i]        = ctx_q[i].victim_valid;
      head_match_direct[i] = ctx_busy[i] && (ctx_q[i].cmd.group == head.cmd.group);
    end
  end

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      own_ready_direct[i] = ctx_done[i] && !ctx_q[i].victim_valid &&
          (ctx_q[i].abort_pending || (ctx_q[i].doomed == '0));
      doomed_ready_direct[i] = !ctx_q[i].victim_valid && !ctx_q[i].abort_pending &&
          (ctx_q[i].doomed != '0);
    end
  end

  // Per-group completion order
  // A command that a context answers for is queued here as it leaves the
  // command queue. A context completion must match the oldest entry of its
  // group.
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [TAG_W-1:0]   tag;
    cmd_e               opcode;
  } taken_t;

  taken_t taken_q     [$];
  int     taken_index;
  logic   ctx_compl;
  logic   ctx_take;

  assign ctx_compl = compl_any && !compl_grant[Dispatch];
  assign ctx_take  = dispatch_mark || dispatch_park || dispatch_start;

  always_comb begin
    pushed_group = '0;
    for (int i = 0; i < Contexts; i++) begin
      if (compl_grant[i]) begin
        pushed_group = ctx_q[i].cmd.group;
      end
    end
    taken_index = -1;
    for (int k = taken_q.size() - 1; k >= 0; k--) begin
      if (taken_q[k].group == pushed_group) begin
        taken_index = k;
      end
    end
    order_ok = !ctx_compl || ((taken_index >= 0) &&
        (taken_q[taken_index].tag == push_word.tag) &&
        (taken_q[taken_index].opcode == push_word.opcode));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q.delete();
    end else begin
      if (ctx_compl && (taken_index >= 0)) begin
        taken_q.delete(taken_index);
      end
      if (ctx_take) begin
        taken_q.push_back('{group: head.cmd.group, tag: head.cmd.tag, opcode: head.cmd.opcode});
      end
    end
  end

  always_ff @(negedge rst_n) begin
    reset_seen <= 1'b1;
  end

  // Walk ops of one group leave back to back with no other group in between
  always_comb begin
    walk_ok = 1'b1;
    if (op_valid && op_ready && (op.kind == OK_WALK)) begin
      walk_ok = walk_open_q ? ((op.group == walk_open_group_q) &&
          ({1'b0, op.cmd.pos} <= walk_next_q)) : (op.cmd.pos == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open_q       <= 1'b0;
      walk_open_group_q <= '0;
      walk_next_q       <= '0;
    end else if (op_valid && op_ready && (op.kind == OK_WALK)) begin
      walk_open_q       <= !op.cmd.last;
      walk_open_group_q <= op.group;
      walk_next_q       <= {1'b0, op.cmd.pos} + 1'b1;
    end
  end

  // A response carries back the op, walk and tag its context issued
  always_comb begin
    rsp_kind_ok = 1'b1;
    for (int i = 0; i < Contexts; i++) begin
      if (rsp_match[i]) begin
        rsp_kind_ok = (cmd_rsp.tag == ctx_q[i].cmd.tag) && (cmd_rsp.is_walk ?
            ((cmd_rsp.walk == ctx_q[i].walk) && (cmd_rsp.cmd == first_op(ctx_q[i].cmd.opcode))) :
            (cmd_rsp.cmd == ctx_q[i].co));
      end
    end
  end

  // Every command taken is in exactly one place until software pops it
  always_comb begin
    held_commands = 32'(compl_count) + 32'(park_count);
    for (int i = 0; i < Contexts; i++) begin
      held_commands += 32'(ctx_busy[i]) + 32'(ctx_q[i].abort_pending) + 32'(ctx_q[i].victim_valid);
    end
  end

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      op_valid && !op_ready |=> op_valid && $stable(
      op
  ));

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(owed_q) <= COMPL_QUEUE_DEPTH);

  a_exactly_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(owed_q) == held_commands);

  a_compl_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) compl_any |-> !compl_full);

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_ok);

  a_walk_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_ok);

  a_one_context_per_group :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(head_match) <= 1);

  a_rsp_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cmd_rsp_valid |-> $onehot(
      rsp_match & ctx_phase_mask(cmd_rsp.is_walk)
  ));

  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cmd_rsp_valid |-> rsp_kind_ok);

  a_doomed_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      park_take |-> (park_doomed == (grant_doomed != '0)));

  a_known_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push_fire |->
      (push_words[3:0] inside {CMD_CREATE, CMD_MODIFY, CMD_RETIRE, CMD_ABORT, CMD_SET_QUOTA}));

  a_flush_before_own :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (grant_own & ~abort_pending_vec & (doomed_vec | victim_vec)) == '0);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(queue_count) <= CMD_QUEUE_DEPTH);

  a_push_ready_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !init_done |-> !push_ready);

  // Registered head state and completion readiness
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !rest_empty |-> head_valid);

  a_head_match :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_match == head_match_direct);

  a_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (own_ready_q == own_ready_direct) && (doomed_ready_q == doomed_ready_direct));

  function automatic logic [Contexts-1:0] ctx_phase_mask(logic is_walk);
    logic [Contexts-1:0] mask;
    for (int i = 0; i < Contexts; i++) begin
      mask[i] = is_walk ? (ctx_q[i].phase == CX_WALK) : (ctx_q[i].phase == CX_WAIT_RSP);
    end
    return mask;
  endfunction
`endif

endmodule
