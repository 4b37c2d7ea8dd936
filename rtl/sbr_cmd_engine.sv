// ============================================================================
// sbr_cmd_engine.sv : command engine, its queue, contexts and completions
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

  localparam int Contexts = CMD_CONTEXTS;
  localparam int Dispatch = Contexts;
  localparam int ComplCountW = $clog2(COMPL_QUEUE_DEPTH + 1);

  // Queue head and dispatch
  cmd_queue_entry_t                        head;
  logic             [        Contexts-1:0] head_match;
  logic                                    head_load;
  logic             [         GROUP_W-1:0] next_group;
  logic                                    head_compl_req;
  status_e                                 head_status;
  logic                                    dispatch_mark;
  logic                                    dispatch_park;
  logic                                    dispatch_start;
  logic                                    take;
  logic             [     ComplCountW-1:0] owed_q;

  // Context state
  cmd_ctx_t                                ctx_q            [Contexts];
  logic             [        Contexts-1:0] ctx_busy;
  logic             [        Contexts-1:0] ctx_done;
  logic             [        Contexts-1:0] ctx_abortish;
  logic             [        Contexts-1:0] first_op_running;
  logic             [        Contexts-1:0] free_pick;
  logic             [        Contexts-1:0] own_ready_q;
  logic             [        Contexts-1:0] doomed_ready_q;

  // Parking buffer
  logic             [         GROUP_W-1:0] park_look_group;
  logic                                    park_full;
  logic                                    park_hit;
  logic             [        Contexts-1:0] park_owned;
  logic                                    park_doomed;
  cmd_entry_t                              park_entry;
  logic                                    park_take;
  logic                                    head_parked;
  logic             [CMD_PARK_COUNT_W-1:0] park_count;
  logic             [CMD_PARK_COUNT_W-1:0] park_doom_count;

  // Completion grants
  logic             [          Contexts:0] compl_grant;
  logic             [        Contexts-1:0] grant_victim;
  logic             [        Contexts-1:0] grant_own;
  logic             [        Contexts-1:0] grant_doomed;

  // ==========================================================================
  // Command queue
  // ==========================================================================

  sbr_cmd_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .push_valid        (push_valid),
      .push_ready        (push_ready),
      .push_words        (push_words),
      .cmd_free          (cmd_free),
      .hdr_accepted_count(hdr_accepted_count),
      .ctx_q             (ctx_q),
      .ctx_busy          (ctx_busy),
      .ctx_done          (ctx_done),
      .ctx_abortish      (ctx_abortish),
      .first_op_running  (first_op_running),
      .free_pick         (free_pick),
      .park_full         (park_full),
      .head_parked       (head_parked),
      .head_load         (head_load),
      .next_group        (next_group),
      .compl_valid       (compl_valid),
      .compl_pop         (compl_pop),
      .owed_q            (owed_q),
      .head_compl_req    (head_compl_req),
      .head_compl_grant  (compl_grant[Dispatch]),
      .head_status       (head_status),
      .head              (head),
      .head_match        (head_match),
      .dispatch_mark     (dispatch_mark),
      .dispatch_park     (dispatch_park),
      .dispatch_start    (dispatch_start),
      .take              (take)
  );

  // ==========================================================================
  // Contexts
  // ==========================================================================

  sbr_cmd_contexts #(
      .CFG      (CFG),
      .op_t     (op_t),
      .cmd_rsp_t(cmd_rsp_t)
  ) u_contexts (
      .clk             (clk),
      .rst_n           (rst_n),
      .hdr_taken_count (hdr_taken_count),
      .head_cmd        (head.cmd),
      .head_match      (head_match),
      .dispatch_start  (dispatch_start),
      .dispatch_mark   (dispatch_mark),
      .park_owned      (park_owned),
      .park_entry      (park_entry),
      .park_doom_count (park_doom_count),
      .grant_victim    (grant_victim),
      .grant_own       (grant_own),
      .grant_doomed    (grant_doomed),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op              (op),
      .cmd_rsp_valid   (cmd_rsp_valid),
      .cmd_rsp         (cmd_rsp),
      .idle_valid      (idle_valid),
      .idle_group      (idle_group),
      .ctx_q           (ctx_q),
      .ctx_busy        (ctx_busy),
      .ctx_done        (ctx_done),
      .ctx_abortish    (ctx_abortish),
      .first_op_running(first_op_running),
      .free_pick       (free_pick),
      .own_ready_q     (own_ready_q),
      .doomed_ready_q  (doomed_ready_q)
  );

  // ==========================================================================
  // Parking buffer
  // ==========================================================================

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
      .owner_hit  (park_owned),
      .look_doomed(park_doomed),
      .look_entry (park_entry),
      .probe_group(next_group),
      .probe_load (head_load),
      .probe_hit  (head_parked),
      .take       (park_take)
  );

  // ==========================================================================
  // Completions
  // ==========================================================================

  sbr_cmd_compl #(
      .compl_t(compl_t)
  ) u_compl (
      .clk            (clk),
      .rst_n          (rst_n),
      .head           (head),
      .head_compl_req (head_compl_req),
      .head_status    (head_status),
      .take           (take),
      .ctx_q          (ctx_q),
      .own_ready_q    (own_ready_q),
      .doomed_ready_q (doomed_ready_q),
      .compl_grant    (compl_grant),
      .grant_victim   (grant_victim),
      .grant_own      (grant_own),
      .grant_doomed   (grant_doomed),
      .park_look_group(park_look_group),
      .park_owned     (park_owned),
      .park_entry     (park_entry),
      .park_take      (park_take),
      .compl_valid    (compl_valid),
      .compl_pop      (compl_pop),
      .compl_head     (compl_head),
      .compl_count    (compl_count),
      .compl_pushed   (compl_pushed)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // State before the first reset is meaningless, so the checks wait for one.
  // The flag needs an initial value because no reset can clear it first.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  int held_commands;

  always_ff @(negedge rst_n) begin
    reset_seen <= 1'b1;
  end

  // Every command taken is in exactly one place until software pops it
  always_comb begin
    held_commands = 32'(compl_count) + 32'(park_count);
    for (int i = 0; i < Contexts; i++) begin
      held_commands += 32'(ctx_busy[i]) + 32'(ctx_q[i].abort_pending) + 32'(ctx_q[i].victim_valid);
    end
  end

  a_exactly_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(owed_q) == held_commands);

  // A context hands over on its own hit flag, which must agree with the lookup
  a_owned_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (grant_own != '0) |-> (park_hit == ((grant_own & park_owned) != '0)));

  a_doomed_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      park_take |-> (park_doomed == (grant_doomed != '0)));
`endif

endmodule
