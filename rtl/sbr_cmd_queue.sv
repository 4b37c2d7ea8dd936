// ============================================================================
// sbr_cmd_queue.sv : command queue and dispatch of its head
// ============================================================================

module sbr_cmd_queue
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG           = SBR_CFG,
    parameter type      queue_entry_t = sbr_pkg::cmd_queue_entry_t,
    parameter type      ctx_t         = sbr_pkg::cmd_ctx_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Software push
    input  logic                                       push_valid,
    output logic                                       push_ready,
    input  cmd_words_t                                 push_words,
    output logic       [$clog2(CMD_QUEUE_DEPTH+1)-1:0] cmd_free,
    input  logic       [                BARRIER_W-1:0] hdr_accepted_count,

    // Contexts
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the context groups are compared here
    input ctx_t                    ctx_q           [CMD_CONTEXTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CMD_CONTEXTS-1:0] ctx_busy,
    input logic [CMD_CONTEXTS-1:0] ctx_done,
    input logic [CMD_CONTEXTS-1:0] ctx_abortish,
    input logic [CMD_CONTEXTS-1:0] first_op_running,
    input logic [CMD_CONTEXTS-1:0] free_pick,

    // Parking buffer
    input  logic               park_full,
    input  logic               head_parked,
    output logic               head_load,
    output logic [GROUP_W-1:0] next_group,

    // Completions
    input  logic                                      compl_valid,
    input  logic                                      compl_pop,
    output logic    [$clog2(COMPL_QUEUE_DEPTH+1)-1:0] owed_q,
    output logic                                      head_compl_req,
    input  logic                                      head_compl_grant,
    output status_e                                   head_status,

    // Head and its dispatch
    output queue_entry_t                    head,
    output logic         [CMD_CONTEXTS-1:0] head_match,
    output logic                            dispatch_mark,
    output logic                            dispatch_park,
    output logic                            dispatch_start,
    output logic                            take
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int Contexts = CMD_CONTEXTS;
  localparam int QueueCountW = $clog2(CMD_QUEUE_DEPTH + 1);
  localparam int RestCountW = $clog2(CMD_QUEUE_DEPTH);
  localparam int ComplCountW = $clog2(COMPL_QUEUE_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Command words
  // --------------------------------------------------------------------------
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

  // ==========================================================================
  // Command queue
  // ==========================================================================

  queue_entry_t                            push_entry;
  logic                                    push_fire;
  logic                                    queue_full;
  logic         [         QueueCountW-1:0] queue_count;
  logic                                    head_valid;
  queue_entry_t                            next_entry;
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
  assign next_group = next_entry.cmd.group;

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
  // Dispatch of the queue head
  // ==========================================================================

  // Completions still owed to software: one per command taken from the queue
  // until it is popped, so the completion queue can never overflow.
  logic owed_room;
  logic head_live;
  logic head_has_ctx;
  logic head_hold;
  logic head_wait;
  logic head_is_abort;
  logic head_busy;
  logic head_aborting;
  logic head_imm;
  logic dispatch_imm;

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

  assign head_compl_req = head_live && head_imm;

  assign dispatch_imm = head_compl_req && head_compl_grant;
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
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // State before the first reset is meaningless, so the checks wait for one.
  // The flag needs an initial value because no reset can clear it first.
  /* verilator lint_off PROCASSINIT */
  bit                  reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [Contexts-1:0] head_match_direct;

  always_ff @(negedge rst_n) begin
    reset_seen <= 1'b1;
  end

  always_comb begin
    for (int i = 0; i < Contexts; i++) begin
      head_match_direct[i] = ctx_busy[i] && (ctx_q[i].cmd.group == head.cmd.group);
    end
  end

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(owed_q) <= COMPL_QUEUE_DEPTH);

  a_one_context_per_group :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(head_match) <= 1);

  a_known_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push_fire |->
      (push_words[3:0] inside {CMD_CREATE, CMD_MODIFY, CMD_RETIRE, CMD_ABORT, CMD_SET_QUOTA}));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(queue_count) <= CMD_QUEUE_DEPTH);

  a_push_ready_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !init_done |-> !push_ready);

  // Registered head state
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !rest_empty |-> head_valid);

  a_head_match :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_match == head_match_direct);
`endif

endmodule
