// ============================================================================
// sbr_cover.sv : test plan cover points of the engine
// ============================================================================

module sbr_cover
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic clk,
    input logic rst_n
);

  localparam int GroupBits = $clog2(CFG.GROUPS);

  // ==========================================================================
  // Drop reasons
  // ==========================================================================

  logic [DROP_REASONS-1:0] dropped;

  always_comb begin
    dropped = '0;
    for (int i = 0; i < evt_sources(CFG); i++) begin
      if (sbr_top.evt_valid[i] && (sbr_top.evt[i].kind == CE_DROP)) begin
        dropped[sbr_top.evt[i].reason] = 1'b1;
      end
    end
  end

  c_drop_bad_version       : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_BAD_VERSION]);
  c_drop_bad_opcode        : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_BAD_OPCODE]);
  c_drop_bad_dtype         : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_BAD_DTYPE]);
  c_drop_bad_length        : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_BAD_LENGTH]);
  c_drop_bad_flags         : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_BAD_FLAGS]);
  c_drop_group_range       : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_GROUP_RANGE]);
  c_drop_group_free        : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_GROUP_FREE]);
  c_drop_bad_child         : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_BAD_CHILD]);
  c_drop_stale_epoch       : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_STALE_EPOCH]);
  c_drop_no_slot           : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_NO_SLOT]);
  c_drop_draining          : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_DRAINING]);
  c_drop_group_aborting    : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_GROUP_ABORTING]);
  c_drop_duplicate         : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_DUPLICATE]);
  c_drop_stale_chunk       : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_STALE_CHUNK]);
  c_drop_result_at_root    : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_RESULT_AT_ROOT]);
  c_drop_result_unexpected : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_RESULT_UNEXPECTED]);
  c_drop_mismatch          : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_MISMATCH]);
  c_drop_retransmit        : cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_RETRANSMIT]);

  // ==========================================================================
  // Commands pushed in each group state
  // ==========================================================================

  logic         push;
  cmd_e         push_opcode;
  logic [15:0]  push_group;
  group_state_e push_state;
  logic [5:0][3:0] pushed;

  assign push        = sbr_top.cmd_push_valid && sbr_top.cmd_push_ready;
  assign push_opcode = cmd_e'(sbr_top.cmd_push_words[3:0]);
  assign push_group  = sbr_top.cmd_push_words[31:16];
  assign push_state  = sbr_top.u_group_table.state_q[push_group[GroupBits-1:0]];

  always_comb begin
    pushed = '0;
    if (push && (32'(push_group) < CFG.GROUPS) && (push_opcode inside {[CMD_CREATE : CMD_SET_QUOTA]})) begin
      pushed[push_opcode][push_state] = 1'b1;
    end
  end

  c_create_free       : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_CREATE][GS_FREE]);
  c_create_active     : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_CREATE][GS_ACTIVE]);
  c_create_draining   : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_CREATE][GS_DRAINING]);
  c_create_aborting   : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_CREATE][GS_ABORTING]);
  c_modify_free       : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_MODIFY][GS_FREE]);
  c_modify_active     : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_MODIFY][GS_ACTIVE]);
  c_modify_draining   : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_MODIFY][GS_DRAINING]);
  c_modify_aborting   : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_MODIFY][GS_ABORTING]);
  c_retire_free       : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_RETIRE][GS_FREE]);
  c_retire_active     : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_RETIRE][GS_ACTIVE]);
  c_retire_draining   : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_RETIRE][GS_DRAINING]);
  c_retire_aborting   : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_RETIRE][GS_ABORTING]);
  c_abort_free        : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_ABORT][GS_FREE]);
  c_abort_active      : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_ABORT][GS_ACTIVE]);
  c_abort_draining    : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_ABORT][GS_DRAINING]);
  c_abort_aborting    : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_ABORT][GS_ABORTING]);
  c_set_quota_free    : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_SET_QUOTA][GS_FREE]);
  c_set_quota_active  : cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_SET_QUOTA][GS_ACTIVE]);
  c_set_quota_draining: cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_SET_QUOTA][GS_DRAINING]);
  c_set_quota_aborting: cover property (@(posedge clk) disable iff (!rst_n) pushed[CMD_SET_QUOTA][GS_ABORTING]);

  // ==========================================================================
  // Slot-state transitions and their causes
  // ==========================================================================

  // Poison never meets a slot in WAIT_PARENT or HOLD. A chunk with an
  // uncorrectable word never sends, and copy and re-send reads do not poison.

  logic        touch;
  op_kind_e    kind;
  slot_state_e from;
  slot_state_e to;

  assign touch = sbr_top.u_tracker.stage_touch;
  assign kind  = sbr_top.u_tracker.kind;
  assign from  = sbr_top.u_tracker.entry.state;
  assign to    = sbr_top.u_tracker.next_entry.state;

  function automatic logic moved(slot_state_e old_state, slot_state_e new_state, op_kind_e cause);
    return touch && (from == old_state) && (to == new_state) && (kind == cause);
  endfunction

  c_free_accum_alloc          : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_FREE, SS_ACCUM, OK_HDR));
  c_accum_completing          : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_ACCUM, SS_COMPLETING, OK_HDR));
  c_accum_releasing_timeout   : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_ACCUM, SS_RELEASING, OK_EXPIRE));
  c_accum_releasing_poison    : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_ACCUM, SS_RELEASING, OK_POISON));
  c_accum_releasing_abort     : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_ACCUM, SS_RELEASING, OK_WALK));
  c_completing_hold_sent      : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_COMPLETING, SS_HOLD, OK_SENT));
  c_completing_wait_sent      : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_COMPLETING, SS_WAIT_PARENT, OK_SENT));
  c_completing_releasing_sent : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_COMPLETING, SS_RELEASING, OK_SENT));
  c_completing_releasing_poison: cover property (@(posedge clk) disable iff (!rst_n) moved(SS_COMPLETING, SS_RELEASING, OK_POISON));
  c_completing_releasing_abort: cover property (@(posedge clk) disable iff (!rst_n) moved(SS_COMPLETING, SS_RELEASING, OK_WALK));
  c_wait_completing_result    : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_WAIT_PARENT, SS_COMPLETING, OK_HDR));
  c_wait_releasing_timeout    : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_WAIT_PARENT, SS_RELEASING, OK_EXPIRE));
  c_wait_releasing_abort      : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_WAIT_PARENT, SS_RELEASING, OK_WALK));
  c_hold_releasing_receipt    : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_HOLD, SS_RELEASING, OK_ACK));
  c_hold_releasing_expiry     : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_HOLD, SS_RELEASING, OK_EXPIRE));
  c_hold_releasing_abort      : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_HOLD, SS_RELEASING, OK_WALK));
  c_releasing_free            : cover property (@(posedge clk) disable iff (!rst_n) moved(SS_RELEASING, SS_FREE, OK_RELEASE));

  // ==========================================================================
  // Egress class granted while the other two wait
  // ==========================================================================

  logic       egress_start;
  logic [1:0] egress_pick;
  logic       egress_all_wait;

  assign egress_start    = sbr_top.u_egress_sched.decide;
  assign egress_pick     = sbr_top.u_egress_sched.pick;
  assign egress_all_wait = &sbr_top.u_egress_sched.eligible;

  c_egress_result_over_both : cover property (@(posedge clk) disable iff (!rst_n) egress_start && egress_all_wait && (egress_pick == 2'd0));
  c_egress_copy_over_both   : cover property (@(posedge clk) disable iff (!rst_n) egress_start && egress_all_wait && (egress_pick == 2'd1));
  c_egress_notify_over_both : cover property (@(posedge clk) disable iff (!rst_n) egress_start && egress_all_wait && (egress_pick == 2'd2));

  // ==========================================================================
  // Corner cases
  // ==========================================================================

  // Retransmission after completion, before the slot is reused
  logic retransmit_hold;
  logic retransmit_wait;

  assign retransmit_hold = touch && (kind == OK_HDR) && !sbr_top.u_tracker.hdr.result &&
      sbr_top.u_tracker.gen_match && (from == SS_HOLD) && sbr_top.u_tracker.bit_set;
  assign retransmit_wait = touch && (kind == OK_HDR) && !sbr_top.u_tracker.hdr.result &&
      sbr_top.u_tracker.gen_match && (from == SS_WAIT_PARENT);

  c_retransmit_in_hold : cover property (@(posedge clk) disable iff (!rst_n) retransmit_hold);
  c_retransmit_in_wait : cover property (@(posedge clk) disable iff (!rst_n) retransmit_wait);

  // Retire accepted while a slot of the group waits for its parent
  logic [15:0] waiting[CFG.GROUPS];
  logic [GroupBits-1:0] touch_group;
  logic retire_start;

  assign touch_group = sbr_top.u_tracker.entry.group[GroupBits-1:0];
  assign retire_start = sbr_top.cmd_rsp_valid && !sbr_top.cmd_rsp.is_walk &&
      (sbr_top.cmd_rsp.cmd == CO_RETIRE) && (sbr_top.cmd_rsp.status == ST_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.GROUPS; i++) begin
        waiting[i] <= '0;
      end
    end else if (touch && (from != to)) begin
      if (to == SS_WAIT_PARENT) begin
        waiting[touch_group] <= waiting[touch_group] + 1'b1;
      end else if (from == SS_WAIT_PARENT) begin
        waiting[touch_group] <= waiting[touch_group] - 1'b1;
      end
    end
  end

  c_retire_while_wait_parent : cover property (@(posedge clk) disable iff (!rst_n)
      retire_start && (waiting[sbr_top.cmd_rsp.group[GroupBits-1:0]] != '0));

  // Two rows of one slot four cycles apart take the forwarding path
  c_same_slot_forward : cover property (@(posedge clk) disable iff (!rst_n) sbr_top.u_accum.u_ctrl.forward_i);

  // Quota set below the used count
  c_quota_cut_below_use : cover property (@(posedge clk) disable iff (!rst_n)
      sbr_top.u_slot_alloc.u_decide.quota_write &&
      (sbr_top.u_slot_alloc.op_q.cmd.cmd == CO_QUOTA) &&
      (sbr_top.u_slot_alloc.op_q.cmd.quota < sbr_top.u_slot_alloc.usage.used));

  // Uncorrectable word in an accumulation read
  c_accum_double_bit : cover property (@(posedge clk) disable iff (!rst_n) |sbr_top.u_accum.u_ctrl.u_outcome.ded_used);

  // ==========================================================================
  // Pipeline outputs in consecutive cycles
  // ==========================================================================

  // Each pair needs the slot-op pipeline to issue in consecutive cycles
  logic tracker_header_event;
  logic queue_request;
  logic counter_command;

  assign tracker_header_event = sbr_top.evt_valid[1];
  assign queue_request = sbr_top.copy_req_valid || sbr_top.notify_req_valid;
  assign counter_command = sbr_top.cnt_clear_valid || sbr_top.cnt_free_valid;

  c_decisions_back_to_back      : cover property (@(posedge clk) disable iff (!rst_n) sbr_top.dec_valid && $past(sbr_top.dec_valid));
  c_deadlines_back_to_back      : cover property (@(posedge clk) disable iff (!rst_n) sbr_top.dl_wr_valid && $past(sbr_top.dl_wr_valid));
  c_queue_requests_back_to_back : cover property (@(posedge clk) disable iff (!rst_n) queue_request && $past(queue_request));
  c_tracker_events_back_to_back : cover property (@(posedge clk) disable iff (!rst_n) tracker_header_event && $past(tracker_header_event));
  c_releases_back_to_back       : cover property (@(posedge clk) disable iff (!rst_n) sbr_top.release_valid && $past(sbr_top.release_valid));
  c_counter_commands_back_to_back : cover property (@(posedge clk) disable iff (!rst_n) counter_command && $past(counter_command));

  // An expiry taken while the tracker writes deadlines in consecutive cycles
  c_expiry_among_deadline_writes : cover property (@(posedge clk) disable iff (!rst_n)
      sbr_top.expire_valid && sbr_top.expire_ready && sbr_top.dl_wr_valid &&
      $past(sbr_top.dl_wr_valid));

  // ==========================================================================
  // Forwards from the op one cycle ahead
  // ==========================================================================

  // Each forward taken by an op, one per table of stages G, A and T
  logic table_row_forward;
  logic table_state_forward;
  logic map_far_forward;
  logic map_near_forward;
  logic newest_forward;
  logic usage_forward;
  logic slot_forward;

  assign table_row_forward = sbr_top.u_group_table.busy_q && sbr_top.u_group_table.last_write &&
      (sbr_top.u_group_table.last_group == sbr_top.u_group_table.own_group);
  assign table_state_forward = sbr_top.u_group_table.busy_q && sbr_top.u_group_table.grp_wr_valid &&
      (sbr_top.u_group_table.grp_wr_group[GroupBits-1:0] == sbr_top.u_group_table.own_group);
  assign map_far_forward = sbr_top.u_slot_alloc.u_lookup.dir_op &&
      sbr_top.u_slot_alloc.u_lookup.map_last_valid &&
      (sbr_top.u_slot_alloc.u_lookup.map_last_addr == sbr_top.u_slot_alloc.u_lookup.dir_map_addr);
  assign map_near_forward = sbr_top.u_slot_alloc.u_lookup.dec_op &&
      sbr_top.u_slot_alloc.u_lookup.map_last_valid && sbr_top.u_slot_alloc.u_lookup.map_near_q;
  assign newest_forward = sbr_top.u_slot_alloc.u_lookup.dec_op &&
      sbr_top.u_slot_alloc.u_lookup.near_newest;
  assign usage_forward = sbr_top.u_slot_alloc.u_pool.usage_fwd_valid &&
      (sbr_top.u_slot_alloc.u_pool.usage_fwd_group == sbr_top.u_slot_alloc.u_pool.group_q) &&
      (sbr_top.u_slot_alloc.dec_op || sbr_top.u_slot_alloc.dec_drain);
  assign slot_forward = sbr_top.u_tracker.forward_hit;

  c_forward_table_row   : cover property (@(posedge clk) disable iff (!rst_n) table_row_forward);
  c_forward_table_state : cover property (@(posedge clk) disable iff (!rst_n) table_state_forward);
  c_forward_map_far     : cover property (@(posedge clk) disable iff (!rst_n) map_far_forward);
  c_forward_map_near    : cover property (@(posedge clk) disable iff (!rst_n) map_near_forward);
  c_forward_newest      : cover property (@(posedge clk) disable iff (!rst_n) newest_forward);
  c_forward_usage       : cover property (@(posedge clk) disable iff (!rst_n) usage_forward);
  c_forward_directory   : cover property (@(posedge clk) disable iff (!rst_n) sbr_top.u_slot_alloc.u_park_dir.forward);
  c_forward_slot        : cover property (@(posedge clk) disable iff (!rst_n) slot_forward);

endmodule

bind sbr_top sbr_cover #(.CFG(CFG)) u_cover (
    .clk  (clk),
    .rst_n(rst_sync_n)
);
