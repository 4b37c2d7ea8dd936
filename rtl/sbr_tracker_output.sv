// ============================================================================
// sbr_tracker_output.sv : tracker decisions, requests and their registers
// ============================================================================

module sbr_tracker_output
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG           = SBR_CFG,
    parameter type      a2t_t         = sbr_pkg::a2t_t,
    parameter type      op_t          = sbr_pkg::op_t,
    parameter type      decision_t    = sbr_pkg::decision_t,
    parameter type      deadline_wr_t = sbr_pkg::deadline_wr_t,
    parameter type      copy_req_t    = sbr_pkg::copy_req_t,
    parameter type      pkt_meta_t    = sbr_pkg::pkt_meta_t,
    parameter type      cnt_evt_t     = sbr_pkg::cnt_evt_t,
    parameter type      replay_req_t  = sbr_pkg::replay_req_t
) (
    input logic clk,
    input logic rst_n,

    // Op in cycle 2
    input logic              stage_valid,
    input logic              stage_touch,
    /* verilator lint_off UNUSEDSIGNAL */
    // Command fields and the slot's own verdict terms are read by the slot update
    input a2t_t              stage_a2t,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SLOT_W-1:0] stage_slot,
    input logic [ SEQ_W-1:0] stage_ack_seq,

    // Slot update
    input drop_e         drop,
    input logic          accept,
    input logic          overwrite,
    input logic          complete,
    input logic          park,
    input logic          release_now,
    input release_mark_e release_mark,
    input notify_e       release_reason,
    input logic          abort_notify,
    input event_code_e   fault,
    input logic          dl_change,
    input logic          stale_notify,
    input logic          copy_valid,
    input copy_req_t     copy,

    // Slot entry before and after the update
    input pkt_meta_t                entry_meta,
    input logic        [ GEN_W-1:0] entry_gen,
    input logic        [ MCG_W-1:0] entry_mcast_group,
    input pkt_meta_t                next_meta,
    input logic        [ GEN_W-1:0] next_gen,
    input logic        [ MCG_W-1:0] next_mcast_group,
    input logic                     next_down,
    input slot_state_e              next_state,
    input logic                     next_deadline_armed,
    input logic        [TICK_W-1:0] next_deadline,

    // Decisions and spawned ops
    output logic         dec_valid,
    output decision_t    dec,
    output logic         spawn_valid,
    output op_t          spawn,
    output logic         dl_wr_valid,
    output deadline_wr_t dl_wr,
    output logic         copy_req_valid,
    output copy_req_t    copy_req,
    output logic         notify_req_valid,
    output pkt_meta_t    notify_req,
    output logic         evt_valid,
    output cnt_evt_t     evt,

    // Replay pick updates and counter pulses
    output logic                     replay_set,
    output replay_req_t              replay_set_req,
    output logic                     replay_clear,
    output logic        [SLOT_W-1:0] replay_clear_slot,
    output logic                     park_event,
    output logic                     replay_event
);

  // ==========================================================================
  // Op fields
  // ==========================================================================

  hdr_req_t    hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the parent port and the upward child number are used here
  group_cfg_t  cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  op_kind_e    kind;
  co_verdict_e verdict;

  assign hdr     = stage_a2t.op.hdr;
  assign cfg     = stage_a2t.cfg;
  assign kind    = stage_a2t.op.kind;
  assign verdict = stage_a2t.co_verdict;

  // ==========================================================================
  // Cycle 2: outputs
  // ==========================================================================

  logic         next_dec_valid;
  decision_t    next_dec;
  logic         next_spawn_valid;
  op_t          next_spawn;
  logic         next_dl_valid;
  deadline_wr_t next_dl;
  logic         next_notify_valid;
  pkt_meta_t    next_notify;
  logic         next_evt_valid;
  cnt_evt_t     next_evt;

  always_comb begin
    // Header or replay decision
    next_dec_valid     = stage_valid && ((kind == OK_HDR) || (kind == OK_REPLAY));
    next_dec           = '0;
    next_dec.stream    = hdr.stream;
    next_dec.accept    = accept;
    next_dec.overwrite = overwrite;
    next_dec.complete  = complete;
    next_dec.slot      = stage_a2t.slot;
    next_dec.gen       = stage_a2t.gen;
    next_dec.opcode    = hdr.opcode;
    next_dec.dtype     = hdr.dtype;
    next_dec.last_row  = hdr.last_row;
    if (park) begin
      next_dec.slot      = stage_a2t.park_slot;
      next_dec.gen       = stage_a2t.park_gen;
      next_dec.park      = 1'b1;
      next_dec.park_slot = stage_a2t.slot;
      next_dec.park_gen  = stage_a2t.gen;
    end
    if (kind == OK_REPLAY) begin
      next_dec.park       = 1'b0;
      next_dec.stream     = '0;
      next_dec.slot       = stage_a2t.op.target.slot;
      next_dec.gen        = stage_a2t.op.target.gen;
      next_dec.opcode     = RED_SUM;
      next_dec.dtype      = entry_meta.dtype;
      next_dec.last_row   = last_row_of(CFG, entry_meta.dtype, entry_meta.length);
      next_dec.replay     = 1'b1;
      next_dec.park_valid = stage_a2t.park_valid;
      next_dec.park_slot  = stage_a2t.park_slot;
      next_dec.park_gen   = stage_a2t.park_gen;
    end
    if (next_down) begin
      next_dec.meta       = next_meta;
      next_dec.meta.kind  = PK_DOWN_RESULT;
      next_dec.meta.mcast = 1'b1;
      next_dec.meta.dest  = next_mcast_group;
      next_dec.meta.child = '0;
    end else begin
      next_dec.meta       = next_meta;
      next_dec.meta.kind  = PK_UP_PARTIAL;
      next_dec.meta.mcast = 1'b0;
      next_dec.meta.dest  = DEST_W'(cfg.parent_port);
      next_dec.meta.child = HDR_CHILD_W'(cfg.up_child);
    end

    // Receipt ack for chunk S - W, or the release of this slot
    next_spawn_valid = 1'b0;
    next_spawn       = '0;
    if ((kind == OK_HDR) && stage_a2t.ack_valid) begin
      next_spawn_valid         = stage_valid;
      next_spawn.kind          = OK_ACK;
      next_spawn.group         = stage_a2t.op.group;
      next_spawn.hdr           = hdr;
      next_spawn.hdr.seq       = stage_ack_seq;
      next_spawn.target.slot   = stage_a2t.ack_slot;
      next_spawn.target.gen    = stage_a2t.ack_gen;
      next_spawn.target.child  = hdr.child[CHILD_W-1:0];
      next_spawn.target.mark   = MARK_NONE;
      next_spawn.target.reason = NT_NONE;
    end else if (release_now) begin
      next_spawn_valid         = stage_valid;
      next_spawn.kind          = OK_RELEASE;
      next_spawn.group         = entry_meta.group;
      next_spawn.hdr.group     = entry_meta.group;
      next_spawn.hdr.epoch     = entry_meta.epoch;
      next_spawn.hdr.seq       = entry_meta.seq;
      next_spawn.target.slot   = stage_slot;
      next_spawn.target.gen    = entry_gen;
      next_spawn.target.mark   = release_mark;
      next_spawn.target.reason = release_reason;
    end

    // Deadline shadow, armed only in the states that can expire
    next_dl_valid = stage_valid && stage_touch && dl_change;
    next_dl.slot = stage_slot;
    next_dl.gen = next_gen;
    next_dl.armed    = next_deadline_armed && ((next_state == SS_ACCUM) ||
        (next_state == SS_WAIT_PARENT) || (next_state == SS_HOLD));
    next_dl.deadline = next_deadline;

    // Abort notification to the group, or late notification to the requester
    next_notify_valid = 1'b0;
    next_notify = '0;
    if (abort_notify) begin
      next_notify_valid  = stage_valid;
      next_notify        = entry_meta;
      next_notify.kind   = PK_NOTIFY;
      next_notify.length = '0;
      next_notify.mcast  = 1'b1;
      next_notify.dest   = entry_mcast_group;
      next_notify.child  = '0;
      next_notify.status = release_reason;
    end else if ((kind == OK_HDR) && ((stage_a2t.late_mark != MARK_NONE) || stale_notify)) begin
      next_notify_valid  = stage_valid;
      next_notify.kind   = PK_NOTIFY;
      next_notify.group  = stage_a2t.op.group;
      next_notify.epoch  = hdr.epoch;
      next_notify.seq    = hdr.seq;
      next_notify.opcode = hdr.opcode;
      next_notify.dtype  = hdr.dtype;
      next_notify.mcast  = 1'b0;
      next_notify.dest   = DEST_W'(hdr.src_port);
      next_notify.child  = hdr.child;
      next_notify.status = stale_notify ? NT_STALE : notify_e'(8'(stage_a2t.late_mark));
    end

    // Counter events
    next_evt_valid       = 1'b0;
    next_evt             = '0;
    next_evt.group_valid = 1'b1;
    next_evt.slot        = stage_slot;
    if (kind == OK_HDR) begin
      next_evt_valid  = stage_valid;
      next_evt.kind   = accept ? CE_ACCEPTED : CE_DROP;
      next_evt.group  = stage_a2t.op.group;
      next_evt.reason = drop;
      next_evt.slot   = stage_a2t.slot;
      next_evt.seq    = hdr.seq;
      // An answered retransmission already counts through its drop reason
      next_evt.retransmit = hdr.retransmit && (drop != DROP_RETRANSMIT);
    end else if (fault != EV_NONE) begin
      next_evt_valid = stage_valid;
      next_evt.kind  = CE_ERROR;
      next_evt.group = entry_meta.group;
      next_evt.fault = fault;
      next_evt.seq   = entry_meta.seq;
    end
  end

  // Copy and re-send requests name the slot they read
  copy_req_t next_copy;

  always_comb begin
    next_copy      = copy;
    next_copy.slot = stage_slot;
    next_copy.gen  = entry_gen;
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid        <= 1'b0;
      dec              <= '0;
      spawn_valid      <= 1'b0;
      spawn            <= '0;
      dl_wr_valid      <= 1'b0;
      dl_wr            <= '0;
      copy_req_valid   <= 1'b0;
      copy_req         <= '0;
      notify_req_valid <= 1'b0;
      notify_req       <= '0;
      evt_valid        <= 1'b0;
      evt              <= '0;
    end else begin
      dec_valid        <= next_dec_valid;
      spawn_valid      <= next_spawn_valid;
      dl_wr_valid      <= next_dl_valid;
      copy_req_valid   <= stage_valid && copy_valid;
      notify_req_valid <= next_notify_valid;
      evt_valid        <= next_evt_valid;
      if (next_dec_valid) begin
        dec <= next_dec;
      end
      if (next_spawn_valid) begin
        spawn <= next_spawn;
      end
      if (next_dl_valid) begin
        dl_wr <= next_dl;
      end
      if (stage_valid && copy_valid) begin
        copy_req <= next_copy;
      end
      if (next_notify_valid) begin
        notify_req <= next_notify;
      end
      if (next_evt_valid) begin
        evt <= next_evt;
      end
    end
  end

  // ==========================================================================
  // Replay pick updates and counter pulses
  // ==========================================================================

  // A fold or replay whose next child is parked leaves a pending replay,
  // and the release of the chunk withdraws it
  logic        next_replay_set;
  replay_req_t next_replay_set_req;

  assign next_replay_set = stage_valid && accept && stage_a2t.co_replay_next &&
      (((kind == OK_HDR) && (verdict == CV_FOLD)) || (kind == OK_REPLAY));

  always_comb begin
    next_replay_set_req       = '0;
    next_replay_set_req.group = next_meta.group;
    next_replay_set_req.slot  = stage_slot;
    next_replay_set_req.gen   = next_gen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_set        <= 1'b0;
      replay_set_req    <= '0;
      replay_clear      <= 1'b0;
      replay_clear_slot <= '0;
      park_event        <= 1'b0;
      replay_event      <= 1'b0;
    end else begin
      replay_set   <= next_replay_set;
      replay_clear <= stage_valid && release_now;
      park_event   <= stage_valid && (kind == OK_HDR) && park;
      replay_event <= stage_valid && (kind == OK_REPLAY) && (verdict == CV_REPLAY);
      if (next_replay_set) begin
        replay_set_req <= next_replay_set_req;
      end
      if (stage_valid && release_now) begin
        replay_clear_slot <= stage_slot;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS


  a_one_spawn_per_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> !((kind == OK_HDR) && stage_a2t.ack_valid && release_now));

  a_one_queue_request_per_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> !(copy_valid && next_notify_valid));

  // Child-order ops
  a_co_replay_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (kind == OK_REPLAY) |-> !next_spawn_valid && !copy_valid &&
      !next_notify_valid && !next_evt_valid && !release_now);

  a_co_prel_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (kind == OK_PREL) |-> !stage_touch && !next_dec_valid && !next_spawn_valid &&
      !next_dl_valid && !copy_valid && !next_notify_valid && !next_evt_valid);

  a_replay_gen_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_set |-> !replay_clear || (replay_clear_slot != replay_set_req.slot));

`endif

endmodule
