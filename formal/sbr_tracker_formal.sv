// ============================================================================
// sbr_tracker_formal.sv : completion harness around the contribution tracker
// ============================================================================

module sbr_tracker_formal
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG       = SBR_CFG,
    parameter int       ISSUE_GAP = 2
) (
    input logic clk,
    input logic rst_n,
    input logic a2t_request,
    input a2t_t a2t_candidate,
    input logic tick_step
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int Children = CFG.MAX_CHILDREN;
  localparam int ChildBits = $clog2(CFG.MAX_CHILDREN + 1);

  // Same layout as the slot entry inside the tracker
  typedef struct packed {
    slot_state_e         state;
    logic [GEN_W-1:0]    gen;
    logic [GROUP_W-1:0]  group;
    logic [EPOCH_W-1:0]  epoch;
    logic [SEQ_W-1:0]    seq;
    red_op_e             opcode;
    dtype_e              dtype;
    logic [LEN_W-1:0]    length;
    logic [BITMAP_W-1:0] bitmap;
    logic                is_root;
    logic                parent_done;
    logic [MCG_W-1:0]    mcast_group;
    logic [TICK_W-1:0]   sent_timeout;
    logic [TICK_W-1:0]   resend_tick;
    logic                deadline_armed;
    logic [TICK_W-1:0]   deadline;
    logic                ordered;
  } slot_entry_t;

  // What stage A and the protocol have done to one slot
  typedef struct packed {
    logic                 owned;
    logic [GEN_W-1:0]     gen;
    logic                 release_spawned;
    logic [ChildBits-1:0] children;
    logic                 is_root;
    logic [Children-1:0]  seen;
    logic                 up_done;
    logic                 down_done;
    logic                 completing;
  } slot_model_t;

  function automatic logic [Children-1:0] child_mask(logic [ChildBits-1:0] children);
    logic [Children-1:0] mask;
    for (int i = 0; i < Children; i++) begin
      mask[i] = (i < 32'(children));
    end
    return mask;
  endfunction

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                      init_done;
  logic         [TICK_W-1:0] now_tick;
  logic                      a2t_valid;
  a2t_t                      a2t;
  logic                      dec_valid;
  logic                      spawn_valid;
  logic                      dl_wr_valid;
  logic                      copy_req_valid;
  logic                      notify_req_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Payloads for the accumulator, the queues and the counters, mostly not looked at here
  decision_t                 dec;
  op_t                       spawn;
  deadline_wr_t              dl_wr;
  copy_req_t                 copy_req;
  pkt_meta_t                 notify_req;
  logic                      evt_valid;
  cnt_evt_t                  evt;
  a2t_t                      output_op;
  replay_req_t               replay_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      replay_valid;
  logic                      park_event;
  logic                      replay_event;

  sbr_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .now_tick        (now_tick),
      .a2t_valid       (a2t_valid),
      .a2t             (a2t),
      .dec_valid       (dec_valid),
      .dec             (dec),
      .spawn_valid     (spawn_valid),
      .spawn           (spawn),
      .dl_wr_valid     (dl_wr_valid),
      .dl_wr           (dl_wr),
      .copy_req_valid  (copy_req_valid),
      .copy_req        (copy_req),
      .notify_req_valid(notify_req_valid),
      .notify_req      (notify_req),
      .evt_valid       (evt_valid),
      .evt             (evt),
      .replay_valid    (replay_valid),
      .replay_ready    (1'b1),
      .replay_req      (replay_req),
      .park_event      (park_event),
      .replay_event    (replay_event)
  );

  // Tick counter of the reliability unit, here allowed to step every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_tick <= '0;
    end else if (tick_step) begin
      now_tick <= now_tick + 1'b1;
    end
  end

  // ==========================================================================
  // Op pipeline as seen by the harness
  // ==========================================================================

  // An op presented in cycle t is decided in t + 1 and its outputs are
  // registered in t + 2, where the slot model takes it in
  a2t_t                       decide_op;
  logic                       decide_valid;
  logic                       output_valid;
  logic                       output_stale;
  logic                       output_completing;

  // ==========================================================================
  // Slot model
  // ==========================================================================

  slot_model_t                model             [CFG.SLOTS];
  slot_model_t                model_next        [CFG.SLOTS];

  // Outputs of the op leaving the tracker this cycle
  logic        [SlotBits-1:0] out_slot;
  logic        [SlotBits-1:0] out_target;
  logic        [SlotBits-1:0] spawn_slot;
  logic        [Children-1:0] out_onehot;
  logic                       out_is_hdr;
  logic                       out_contribution;

  assign out_slot = output_op.slot[SlotBits-1:0];
  assign out_target = output_op.op.target.slot[SlotBits-1:0];
  assign spawn_slot = spawn.target.slot[SlotBits-1:0];
  assign out_onehot = Children'(1) << output_op.op.hdr.child[ChildBits-1:0];
  assign out_is_hdr = output_valid && (output_op.op.kind == OK_HDR);
  assign out_contribution = out_is_hdr && !output_op.op.hdr.result;

  always_comb begin
    for (int s = 0; s < CFG.SLOTS; s++) begin
      model_next[s] = model[s];
    end

    // Allocation and execution of a release by stage A
    if (out_is_hdr && output_op.alloc_new && (output_op.drop == DROP_NONE)) begin
      model_next[out_slot].owned           = 1'b1;
      model_next[out_slot].gen             = output_op.gen;
      model_next[out_slot].release_spawned = 1'b0;
      model_next[out_slot].children        = ChildBits'(output_op.cfg.children);
      model_next[out_slot].is_root         = output_op.cfg.is_root;
      model_next[out_slot].seen            = '0;
      model_next[out_slot].up_done         = 1'b0;
      model_next[out_slot].down_done       = 1'b0;
      model_next[out_slot].completing      = 1'b0;
    end
    if (output_valid && (output_op.op.kind == OK_RELEASE) && output_op.slot_valid) begin
      model_next[out_target].owned           = 1'b0;
      model_next[out_target].gen             = model[out_target].gen + 1'b1;
      model_next[out_target].release_spawned = 1'b0;
      model_next[out_target].completing      = 1'b0;
    end

    // Decisions
    if (dec_valid && dec.accept) begin
      if (!output_op.op.hdr.result) begin
        model_next[out_slot].seen = model_next[out_slot].seen | out_onehot;
        if (dec.complete) begin
          model_next[out_slot].up_done    = 1'b1;
          model_next[out_slot].completing = 1'b1;
        end
      end else if (dec.complete) begin
        model_next[out_slot].down_done  = 1'b1;
        model_next[out_slot].completing = 1'b1;
      end
    end

    // A "sent" op of the current chunk ends COMPLETING
    if (output_valid && (output_op.op.kind == OK_SENT) && !output_stale) begin
      model_next[out_target].completing = 1'b0;
    end

    // A release leaves the slot to stage A
    if (spawn_valid && (spawn.kind == OK_RELEASE)) begin
      model_next[spawn_slot].release_spawned = 1'b1;
      model_next[spawn_slot].completing      = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < CFG.SLOTS; s++) begin
        model[s] <= '0;
      end
    end else begin
      for (int s = 0; s < CFG.SLOTS; s++) begin
        model[s] <= model_next[s];
      end
    end
  end

  // Stage A's view when an op is presented: the slot model with the allocation
  // or release execution of the op one cycle ahead, which the tracker has not
  // yet decided
  slot_model_t                ahead         [CFG.SLOTS];
  logic        [SlotBits-1:0] decide_slot;
  logic        [SlotBits-1:0] decide_target;

  assign decide_slot   = decide_op.slot[SlotBits-1:0];
  assign decide_target = decide_op.op.target.slot[SlotBits-1:0];

  always_comb begin
    for (int s = 0; s < CFG.SLOTS; s++) begin
      ahead[s] = model_next[s];
    end
    if (decide_valid && (decide_op.op.kind == OK_HDR) && decide_op.alloc_new &&
        (decide_op.drop == DROP_NONE)) begin
      ahead[decide_slot].owned           = 1'b1;
      ahead[decide_slot].gen             = decide_op.gen;
      ahead[decide_slot].release_spawned = 1'b0;
      ahead[decide_slot].children        = ChildBits'(decide_op.cfg.children);
      ahead[decide_slot].is_root         = decide_op.cfg.is_root;
      ahead[decide_slot].seen            = '0;
      ahead[decide_slot].up_done         = 1'b0;
      ahead[decide_slot].down_done       = 1'b0;
      ahead[decide_slot].completing      = 1'b0;
    end
    if (decide_valid && (decide_op.op.kind == OK_RELEASE) && decide_op.slot_valid) begin
      ahead[decide_target].owned           = 1'b0;
      ahead[decide_target].gen             = model_next[decide_target].gen + 1'b1;
      ahead[decide_target].release_spawned = 1'b0;
      ahead[decide_target].completing      = 1'b0;
    end
  end

  // ==========================================================================
  // Neighbour protocol
  // ==========================================================================

  // Stage A presents ops ISSUE_GAP cycles apart once the tracker is initialized.
  // A header names a slot only when it passed every earlier check. A new
  // slot is one that stage A no longer owns, and it comes with the next
  // generation. A header for an owned slot under its generation carries the
  // chunk's group configuration. A release executes only after the tracker
  // spawned it, and an abort walk names an owned slot under its generation.
  // Acks, "sent" ops, poisons and expiries may name any slot and generation.
  // Groups are in normal mode, so stage A gives no child-order verdict.
  // An op that breaks these rules becomes an idle cycle.
  a2t_t                       candidate;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the ownership and generation of the named slot are needed
  slot_model_t                candidate_model;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       candidate_current;
  logic                       candidate_legal;
  logic        [SlotBits-1:0] candidate_slot;
  logic        [SlotBits-1:0] candidate_target;
  logic                       children_ok;
  logic                       child_ok;

  assign candidate = a2t_candidate;
  assign candidate_slot = candidate.slot[SlotBits-1:0];
  assign candidate_target = candidate.op.target.slot[SlotBits-1:0];
  assign candidate_model = ahead[candidate_slot];
  assign candidate_current = candidate_model.owned && (candidate.gen == candidate_model.gen);
  assign children_ok = (candidate.cfg.children != '0) && (32'(candidate.cfg.children) <= Children);
  assign child_ok = 32'(candidate.op.hdr.child) < 32'(candidate.cfg.children);

  always_comb begin
    candidate_legal = 1'b0;
    unique case (candidate.op.kind)
      OK_HDR: begin
        if (candidate.drop != DROP_NONE) begin
          candidate_legal = (32'(candidate.drop) < DROP_REASONS) && !candidate.slot_valid &&
              !candidate.alloc_new &&
              ((candidate.late_mark == MARK_NONE) ||
               ((candidate.drop == DROP_STALE_CHUNK) && (candidate.late_mark inside
                   {MARK_TIMEOUT, MARK_POISON, MARK_FRAMING, MARK_EXPIRED, MARK_STALE})));
        end else if (candidate.alloc_new) begin
          candidate_legal = candidate.slot_valid && !candidate_model.owned &&
              (candidate.gen == candidate_model.gen + 1'b1) && !candidate.op.hdr.result &&
              child_ok && (candidate.late_mark == MARK_NONE);
        end else begin
          candidate_legal = candidate.slot_valid && (candidate.late_mark == MARK_NONE) &&
              (candidate.op.hdr.result ? !candidate.cfg.is_root : child_ok) &&
              (!candidate_current ||
               ((32'(candidate.cfg.children) == 32'(candidate_model.children)) &&
                (candidate.cfg.is_root == candidate_model.is_root)));
        end
        candidate_legal = candidate_legal && children_ok &&
            (candidate.op.hdr.opcode inside {RED_SUM, RED_MIN, RED_MAX}) &&
            (32'(candidate.slot) < CFG.SLOTS) && (32'(candidate.ack_slot) < CFG.SLOTS);
      end
      OK_ACK, OK_SENT, OK_EXPIRE: begin
        candidate_legal = (32'(candidate.op.target.child) < Children);
      end
      OK_POISON: begin
        candidate_legal = candidate.op.target.reason inside {NT_POISON, NT_FRAMING};
      end
      OK_RELEASE: begin
        candidate_legal = !candidate.slot_valid ||
            ((candidate.slot == candidate.op.target.slot) &&
             ahead[candidate_target].owned &&
             ahead[candidate_target].release_spawned &&
             (candidate.op.target.gen == ahead[candidate_target].gen));
      end
      OK_WALK: begin
        candidate_legal = !candidate.slot_valid ||
            ((candidate.op.cmd.walk == WALK_ABORT) && candidate_current);
        candidate_legal = candidate_legal && (32'(candidate.slot) < CFG.SLOTS);
      end
      OK_CMD: begin
        candidate_legal = !candidate.slot_valid;
      end
      default: begin
        candidate_legal = 1'b0;
      end
    endcase
    candidate_legal = candidate_legal && (32'(candidate.op.target.slot) < CFG.SLOTS) &&
        !candidate.cfg.child_order && (candidate.co_verdict == CV_NONE) &&
        !candidate.co_overwrite && !candidate.co_complete && !candidate.co_replay_next &&
        !candidate.park_valid;
  end

  assign a2t_valid = a2t_request && candidate_legal && init_done &&
      ((ISSUE_GAP == 1) || !decide_valid);
  assign a2t = candidate;

  // Staleness of the op being decided against the slot it names, with the
  // decision of the op one cycle ahead already in the model
  logic                decide_stale;
  logic                decide_completing;
  logic [SlotBits-1:0] decide_ref_slot;
  logic [   GEN_W-1:0] decide_ref_gen;

  always_comb begin
    decide_ref_slot = decide_target;
    decide_ref_gen  = decide_op.op.target.gen;
    if (decide_op.op.kind inside {OK_HDR, OK_WALK}) begin
      decide_ref_slot = decide_slot;
      decide_ref_gen  = decide_op.gen;
    end
    decide_stale = decide_op.slot_valid || !(decide_op.op.kind inside {OK_HDR, OK_WALK});
    decide_stale = decide_valid && decide_stale &&
        !(decide_op.op.kind inside {OK_RELEASE, OK_CMD}) &&
        !((decide_op.op.kind == OK_HDR) && decide_op.alloc_new) &&
        (decide_ref_gen != model_next[decide_ref_slot].gen);
    decide_completing = decide_valid && model_next[decide_ref_slot].completing &&
        (decide_op.op.kind == OK_EXPIRE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid      <= 1'b0;
      output_valid      <= 1'b0;
      output_stale      <= 1'b0;
      output_completing <= 1'b0;
    end else begin
      decide_valid      <= a2t_valid;
      output_valid      <= decide_valid;
      output_stale      <= decide_stale;
      output_completing <= decide_completing;
    end
  end

  always_ff @(posedge clk) begin
    decide_op <= a2t;
    output_op <= decide_op;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A new slot starts from an empty chunk
  slot_model_t                slot_now;
  /* verilator lint_off UNUSEDSIGNAL */
  // Generation and ownership of the slot are checked elsewhere
  slot_model_t                out_model;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [Children-1:0] out_mask;
  logic                       out_fresh;

  assign slot_now  = model[out_slot];
  assign out_fresh = out_is_hdr && output_op.alloc_new && (output_op.drop == DROP_NONE);

  always_comb begin
    out_model = slot_now;
    if (out_fresh) begin
      out_model.children   = ChildBits'(output_op.cfg.children);
      out_model.is_root    = output_op.cfg.is_root;
      out_model.seen       = '0;
      out_model.up_done    = 1'b0;
      out_model.down_done  = 1'b0;
      out_model.completing = 1'b0;
    end
  end

  assign out_mask = child_mask(out_model.children);

  // A contribution completes its chunk exactly when the children seen
  // become the whole mask, a parent's result completes a partial once, and
  // no child is accepted twice
  logic completion_exact;
  logic completion_once;
  logic no_duplicate_accept;

  assign completion_exact = !out_contribution || !dec.accept ||
      (dec.complete == ((out_model.seen | out_onehot) == out_mask));
  assign completion_once = !dec_valid || !dec.complete ||
      (dec.accept && (output_op.op.hdr.result ?
                      (out_model.up_done && !out_model.down_done && !out_model.is_root) :
                      !out_model.up_done));
  assign no_duplicate_accept = !out_contribution || !dec.accept ||
      (((out_model.seen & out_onehot) == '0) && !out_model.up_done);

  // An op under a stale generation takes no action on its slot. A header
  // may still carry the receipt of its other copy.
  logic no_slot_action;

  assign no_slot_action = !(dec_valid && (dec.accept || dec.complete)) &&
      !(spawn_valid && (spawn.kind == OK_RELEASE)) && !copy_req_valid && !notify_req_valid &&
      !dl_wr_valid;

  // An expiry of a COMPLETING slot does nothing
  logic no_expiry_action;

  assign no_expiry_action = !spawn_valid && !notify_req_valid && !dl_wr_valid;

  // A release is spawned once per allocation, under its generation
  logic release_once;

  assign release_once = !(spawn_valid && (spawn.kind == OK_RELEASE)) ||
      (model[spawn_slot].owned && !model[spawn_slot].release_spawned &&
       (spawn.target.gen == model[spawn_slot].gen));

  // Slot entries agree with the model
  logic                 entries_match;
  logic [CFG.SLOTS-1:0] entry_ok;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Packet and timer fields play no part in the agreement
    slot_entry_t                entry;
    /* verilator lint_on UNUSEDSIGNAL */
    slot_model_t                view;
    logic        [Children-1:0] mask;
    logic                       swept;
    logic                       held;
    for (int s = 0; s < CFG.SLOTS; s++) begin
      entry = slot_entry_t'(u_tracker.u_state_ram.mem[s]);
      view = model_next[s];
      mask = child_mask(view.children);
      swept = init_done || (32'(u_tracker.init_ptr) > s);
      held = entry.state inside {SS_ACCUM, SS_COMPLETING, SS_WAIT_PARENT, SS_HOLD, SS_RELEASING};
      entry_ok[s] = 1'b1;
      if (swept) begin
        if (view.owned != held) begin
          entry_ok[s] = 1'b0;
        end
        if (!held && (entry.state != SS_FREE)) begin
          entry_ok[s] = 1'b0;
        end
        if (held && !((entry.gen == view.gen) && (entry.is_root == view.is_root) &&
                      ((entry.state == SS_RELEASING) == view.release_spawned) &&
                      (entry.parent_done == view.down_done) &&
                      ((entry.bitmap & ~BITMAP_W'(mask)) == '0) &&
                      (view.completing == (entry.state == SS_COMPLETING)) &&
                      (view.children != '0) && (32'(view.children) <= Children))) begin
          entry_ok[s] = 1'b0;
        end
        unique case (entry.state)
          SS_ACCUM: begin
            if (!((entry.bitmap == BITMAP_W'(view.seen)) && !view.up_done && !view.down_done)) begin
              entry_ok[s] = 1'b0;
            end
          end
          SS_COMPLETING, SS_HOLD: begin
            if (!view.up_done) begin
              entry_ok[s] = 1'b0;
            end
            if ((entry.state == SS_HOLD) && !(view.is_root || view.down_done)) begin
              entry_ok[s] = 1'b0;
            end
          end
          SS_WAIT_PARENT: begin
            if (!(view.up_done && !view.down_done && !view.is_root)) begin
              entry_ok[s] = 1'b0;
            end
          end
          default: begin
          end
        endcase
        if (view.owned && view.down_done && !view.up_done) begin
          entry_ok[s] = 1'b0;
        end
        if (!view.owned && (view.release_spawned || view.completing)) begin
          entry_ok[s] = 1'b0;
        end
      end
      if (!init_done && (view.owned || view.release_spawned || view.completing)) begin
        entry_ok[s] = 1'b0;
      end
    end
  end

  assign entries_match = &entry_ok;

  // Normal mode parks and replays nothing. The replay pick is idle and the op
  // being decided carries no verdict, which keeps the property inductive.
  logic no_child_order;
  logic decide_normal;
  logic pick_idle;

  assign decide_normal = !decide_valid || ((decide_op.co_verdict == CV_NONE) &&
      !decide_op.co_replay_next && !decide_op.co_complete && (decide_op.op.kind != OK_REPLAY));
  assign pick_idle = (u_tracker.u_replay_pick.pending == '0) &&
      !u_tracker.u_replay_pick.hold_valid && !u_tracker.u_replay_pick.tree_valid &&
      !u_tracker.u_replay_pick.fetch_valid && !u_tracker.u_replay_pick.loaded_valid;
  assign no_child_order = !replay_valid && !park_event && !replay_event && pick_idle &&
      !u_tracker.replay_set && decide_normal;

  // Initialization, op spacing and the harness pipeline
  logic pipeline_state;

  assign pipeline_state = (init_done == !u_tracker.init_busy) &&
      (decide_valid == u_tracker.stage_valid) &&
      (!decide_valid || (u_tracker.stage_a2t == decide_op)) &&
      (dec_valid == (output_valid && (output_op.op.kind == OK_HDR))) &&
      ((ISSUE_GAP == 1) || (!(decide_valid && output_valid) && !u_tracker.forward_hit)) &&
      (init_done || (!decide_valid && !output_valid));

  // The row a decision reads, forwarded or from the RAM, is the RAM content
  // left by every op ahead of it
  logic forward_direct;

  assign forward_direct = (!u_tracker.forward_hit || u_tracker.stage_touch) &&
      (!u_tracker.stage_touch ||
       (u_tracker.entry == u_tracker.u_state_ram.mem[u_tracker.stage_addr]));

`ifdef FORMAL

  // --------------------------------------------------------------------------
  // Immediate form for the formal flow
  // --------------------------------------------------------------------------
  // Reset held in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      p_completion_exact : assert (completion_exact);
      p_completion_once : assert (completion_once);
      p_no_duplicate_accept : assert (no_duplicate_accept);
      p_stale_quiet : assert (!output_stale || no_slot_action);
      p_completing_no_expiry : assert (!output_completing || no_expiry_action);
      p_release_once : assert (release_once);
      p_entries_match : assert (entries_match);
      p_pipeline_state : assert (pipeline_state);
      p_forward_direct : assert (forward_direct);
      p_no_child_order : assert (no_child_order);
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      c_complete : cover (out_contribution && dec.complete && (out_model.children == 3'd4));
      c_parent_result : cover (out_is_hdr && output_op.op.hdr.result && dec.complete);
      c_expiry_on_completing : cover (output_completing);
      c_stale_ack :
      cover (output_stale && (output_op.op.kind == OK_ACK) && model[out_target].owned);
      c_reuse : cover (out_is_hdr && output_op.alloc_new && (output_op.gen == 8'd3));
      c_hold_release :
      cover (spawn_valid && (spawn.kind == OK_RELEASE) && (spawn.target.mark == MARK_NONE));
    end
  end

  // Meetings that only one op per cycle can make
  if (ISSUE_GAP == 1) begin : g_cycle_covers
    always_comb begin
      if (rst_n) begin
        c_forwarded_row : cover (u_tracker.forward_hit);
        c_expiry_behind_completion :
        cover (decide_completing && out_contribution && dec.complete && u_tracker.forward_hit);
        c_contributions_back_to_back :
        cover (out_contribution && dec.accept && decide_valid && (decide_op.op.kind == OK_HDR) &&
               (decide_slot == out_slot) && u_tracker.forward_hit);
      end
    end
  end

`else

  // --------------------------------------------------------------------------
  // Concurrent form for simulation
  // --------------------------------------------------------------------------
  a_completion_exact :
  assert property (@(posedge clk) disable iff (!rst_n) completion_exact);

  a_completion_once :
  assert property (@(posedge clk) disable iff (!rst_n) completion_once);

  a_no_duplicate_accept :
  assert property (@(posedge clk) disable iff (!rst_n) no_duplicate_accept);

  a_stale_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) decide_stale |=> no_slot_action);

  a_completing_no_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) decide_completing |=> no_expiry_action);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_once);

  a_entries_match :
  assert property (@(posedge clk) disable iff (!rst_n) entries_match);

  a_pipeline_state :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_state);

  a_forward_direct :
  assert property (@(posedge clk) disable iff (!rst_n) forward_direct);

  a_no_child_order :
  assert property (@(posedge clk) disable iff (!rst_n) no_child_order);

`endif

endmodule
