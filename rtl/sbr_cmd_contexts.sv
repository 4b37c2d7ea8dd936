// ============================================================================
// sbr_cmd_contexts.sv : command contexts, their walks and the op port
// ============================================================================

module sbr_cmd_contexts
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG         = SBR_CFG,
    parameter type      op_t        = sbr_pkg::op_t,
    parameter type      cmd_rsp_t   = sbr_pkg::cmd_rsp_t,
    parameter type      cmd_entry_t = sbr_pkg::cmd_entry_t,
    parameter type      ctx_t       = sbr_pkg::cmd_ctx_t
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BARRIER_W-1:0] hdr_taken_count,

    // Queue head
    input cmd_entry_t                    head_cmd,
    input logic       [CMD_CONTEXTS-1:0] head_match,
    input logic                          dispatch_start,
    input logic                          dispatch_mark,

    // Parking buffer
    input logic       [    CMD_CONTEXTS-1:0] park_owned,
    input cmd_entry_t                        park_entry,
    input logic       [CMD_PARK_COUNT_W-1:0] park_doom_count,

    // Completions
    input logic [CMD_CONTEXTS-1:0] grant_victim,
    input logic [CMD_CONTEXTS-1:0] grant_own,
    input logic [CMD_CONTEXTS-1:0] grant_doomed,

    // Op port and stage A
    output logic                   op_valid,
    input  logic                   op_ready,
    output op_t                    op,
    input  logic                   cmd_rsp_valid,
    input  cmd_rsp_t               cmd_rsp,
    input  logic                   idle_valid,
    input  logic     [GROUP_W-1:0] idle_group,

    // Context state
    output ctx_t                    ctx_q           [CMD_CONTEXTS],
    output logic [CMD_CONTEXTS-1:0] ctx_busy,
    output logic [CMD_CONTEXTS-1:0] ctx_done,
    output logic [CMD_CONTEXTS-1:0] ctx_abortish,
    output logic [CMD_CONTEXTS-1:0] first_op_running,
    output logic [CMD_CONTEXTS-1:0] free_pick,
    output logic [CMD_CONTEXTS-1:0] own_ready_q,
    output logic [CMD_CONTEXTS-1:0] doomed_ready_q
);

  localparam int Contexts = CMD_CONTEXTS;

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
  // Context state and lookups
  // ==========================================================================

  ctx_t                ctx_d      [Contexts];

  logic [Contexts-1:0] rsp_match;
  logic [Contexts-1:0] idle_match;
  logic [Contexts-1:0] op_req;
  logic [Contexts-1:0] walk_req;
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
              ctx_d[i].cmd   = head_cmd;
              ctx_d[i].co    = first_op(head_cmd.opcode);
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
            end else if (grant_own[i] && park_owned[i]) begin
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
        ctx_d[i].abort_tag     = head_cmd.tag;
        ctx_d[i].abort_barrier = head_cmd.barrier;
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
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // State before the first reset is meaningless, so the checks wait for one.
  // The flag needs an initial value because no reset can clear it first.
  /* verilator lint_off PROCASSINIT */
  bit                  reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                walk_open_q;
  logic [ GROUP_W-1:0] walk_open_group_q;
  logic [     POS_W:0] walk_next_q;
  logic                walk_ok;
  logic                rsp_kind_ok;
  logic [Contexts-1:0] abort_pending_vec;
  logic [Contexts-1:0] doomed_vec;
  logic [Contexts-1:0] victim_vec;
  logic [Contexts-1:0] own_ready_direct;
  logic [Contexts-1:0] doomed_ready_direct;

  always_ff @(negedge rst_n) begin
    reset_seen <= 1'b1;
  end

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      abort_pending_vec[i] = ctx_q[i].abort_pending;
      doomed_vec[i]        = (ctx_q[i].doomed != '0);
      victim_vec[i]        = ctx_q[i].victim_valid;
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

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      op_valid && !op_ready |=> op_valid && $stable(
      op
  ));

  a_walk_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_ok);

  // The abort bound counts each walk op from the one before it, so the port
  // offers the next walk op in the cycle after one is taken
  a_walk_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      op_valid && op_ready && (op.kind == OK_WALK) && !op.cmd.last |=>
      op_valid && (op.kind == OK_WALK));

  a_rsp_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cmd_rsp_valid |-> $onehot(
      rsp_match & ctx_phase_mask(cmd_rsp.is_walk)
  ));

  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cmd_rsp_valid |-> rsp_kind_ok);

  a_flush_before_own :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (grant_own & ~abort_pending_vec & (doomed_vec | victim_vec)) == '0);

  // Registered completion readiness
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
