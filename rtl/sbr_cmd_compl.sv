// ============================================================================
// sbr_cmd_compl.sv : completion arbiter and completion queue
// ============================================================================

module sbr_cmd_compl
  import sbr_pkg::*;
#(
    parameter type compl_t       = sbr_pkg::compl_t,
    parameter type cmd_entry_t   = sbr_pkg::cmd_entry_t,
    parameter type queue_entry_t = sbr_pkg::cmd_queue_entry_t,
    parameter type ctx_t         = sbr_pkg::cmd_ctx_t
) (
    input logic clk,
    input logic rst_n,

    // Queue head
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the identity of the head command is read here
    input queue_entry_t head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         head_compl_req,
    input status_e      head_status,
    input logic         take,

    // Contexts
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the identity, status and victim of a context are read here
    input  ctx_t                    ctx_q         [CMD_CONTEXTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [CMD_CONTEXTS-1:0] own_ready_q,
    input  logic [CMD_CONTEXTS-1:0] doomed_ready_q,
    output logic [  CMD_CONTEXTS:0] compl_grant,
    output logic [CMD_CONTEXTS-1:0] grant_victim,
    output logic [CMD_CONTEXTS-1:0] grant_own,
    output logic [CMD_CONTEXTS-1:0] grant_doomed,

    // Parking buffer
    output logic       [     GROUP_W-1:0] park_look_group,
    input  logic       [CMD_CONTEXTS-1:0] park_owned,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag and opcode of a doomed command are read here
    input  cmd_entry_t                    park_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          park_take,

    // Software pop
    output logic                                     compl_valid,
    input  logic                                     compl_pop,
    output compl_t                                   compl_head,
    output logic   [$clog2(COMPL_QUEUE_DEPTH+1)-1:0] compl_count,
    output logic                                     compl_pushed
);

  localparam int Contexts = CMD_CONTEXTS;
  localparam int Dispatch = Contexts;

  // ==========================================================================
  // Completion queue
  // ==========================================================================

  // A context answers for up to three kinds of command: the modify or retire
  // an abort cancelled (victim), the commands parked before the abort
  // (doomed), and its own. They leave in that age order.
  logic   [Contexts:0] compl_req;
  logic                compl_any;
  compl_t              push_word;
  logic                compl_full;
  logic                compl_empty;
  logic                compl_pushed_q;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      compl_req[i] = ctx_q[i].victim_valid || own_ready_q[i] || doomed_ready_q[i];
    end
    compl_req[Dispatch] = head_compl_req;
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
  // Each requester's word is built from its own state and the words are ORed
  // under the grant, which has at most one bit set. Priority muxes here were
  // on the slowest path of the unit.
  compl_t                ctx_word      [Contexts];
  logic   [Contexts-1:0] handoff_ready;

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      ctx_word[i]       = '0;
      ctx_word[i].group = HDR_GROUP_W'(ctx_q[i].cmd.group);
      if (ctx_q[i].victim_valid) begin
        ctx_word[i].tag    = ctx_q[i].victim_tag;
        ctx_word[i].opcode = ctx_q[i].victim_opcode;
        ctx_word[i].status = ST_ABORTED;
      end else if (own_ready_q[i]) begin
        ctx_word[i].tag    = ctx_q[i].cmd.tag;
        ctx_word[i].opcode = ctx_q[i].cmd.opcode;
        ctx_word[i].status = ctx_q[i].status;
      end else begin
        ctx_word[i].tag    = park_entry.tag;
        ctx_word[i].opcode = park_entry.opcode;
        ctx_word[i].status = ST_ABORTED;
      end
      handoff_ready[i] = !ctx_q[i].victim_valid && own_ready_q[i] && !ctx_q[i].abort_pending;
    end
  end

  always_comb begin
    push_word = '0;
    if (compl_grant[Dispatch]) begin
      push_word.group  = {head.group_high, head.cmd.group};
      push_word.tag    = head.cmd.tag;
      push_word.opcode = head.cmd.opcode;
      push_word.status = head_status;
    end
    for (int i = 0; i < Contexts; i++) begin
      push_word = push_word | (ctx_word[i] & {$bits(compl_t){compl_grant[i]}});
    end
  end

  // Doomed commands leave oldest first; a finished context takes its group's
  // next parked command
  assign park_take = ((grant_doomed | (compl_grant[Contexts-1:0] & handoff_ready & park_owned))
      != '0);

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
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // State before the first reset is meaningless, so the checks wait for one.
  // The flag needs an initial value because no reset can clear it first.
  /* verilator lint_off PROCASSINIT */
  bit                 reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic               order_ok;
  logic [GROUP_W-1:0] pushed_group;

  always_ff @(negedge rst_n) begin
    reset_seen <= 1'b1;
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

  // The arbiter grants requesters only, so a take in a cycle that grants the
  // dispatch entry is its own immediate completion
  assign ctx_compl = compl_any && !compl_grant[Dispatch];
  assign ctx_take  = take && !compl_grant[Dispatch];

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

  a_compl_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) compl_any |-> !compl_full);

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_ok);
`endif

endmodule
