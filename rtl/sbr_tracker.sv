// ============================================================================
// sbr_tracker.sv : contribution tracker, slot state and decisions
// ============================================================================

module sbr_tracker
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
    input  logic              clk,
    input  logic              rst_n,
    output logic              init_done,
    input  logic [TICK_W-1:0] now_tick,

    // Ops from stage A
    input logic a2t_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The op carries command and target fields that belong to other stages
    input a2t_t a2t,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Child-order replays and their counter pulses
    output logic        replay_valid,
    input  logic        replay_ready,
    output replay_req_t replay_req,
    output logic        park_event,
    output logic        replay_event
);

  // ==========================================================================
  // Slot entry
  // ==========================================================================

  localparam int SlotW = $clog2(CFG.SLOTS);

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

  localparam int EntryW = $bits(slot_entry_t);

  function automatic logic is_owned(slot_state_e state);
    return (state == SS_ACCUM) || (state == SS_COMPLETING) || (state == SS_WAIT_PARENT) ||
        (state == SS_HOLD);
  endfunction

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic             init_busy;
  logic [SlotW-1:0] init_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_ptr  <= '0;
      init_done <= 1'b0;
    end else if (init_busy) begin
      init_ptr <= init_ptr + 1'b1;
      if (32'(init_ptr) == CFG.SLOTS - 1) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cycle 1: slot read and precomputed values
  // ==========================================================================

  logic                read_in;
  logic [   SlotW-1:0] addr_in;
  logic [ CHILD_W-1:0] child_in;
  logic [BITMAP_W-1:0] mask_in;

  // Stage A's duplicate and mismatch drops of an ordered chunk read the slot,
  // so the tracker's own checks can be held against them
  logic                drop_checked;

  assign drop_checked = (a2t.co_verdict == CV_DROP) &&
      ((a2t.drop == DROP_DUPLICATE) || (a2t.drop == DROP_MISMATCH));

  always_comb begin
    read_in  = 1'b0;
    addr_in  = SlotW'(a2t.op.target.slot);
    child_in = a2t.op.target.child;
    unique case (a2t.op.kind)
      OK_HDR: begin
        read_in  = a2t.slot_valid && ((a2t.drop == DROP_NONE) || drop_checked);
        addr_in  = SlotW'(a2t.slot);
        child_in = a2t.op.hdr.child[CHILD_W-1:0];
      end
      OK_WALK: begin
        read_in = a2t.slot_valid && (a2t.op.cmd.walk == WALK_ABORT);
        addr_in = SlotW'(a2t.slot);
      end
      OK_RELEASE: begin
        read_in = a2t.slot_valid;
      end
      OK_ACK, OK_SENT, OK_POISON, OK_EXPIRE, OK_REPLAY: begin
        read_in = 1'b1;
      end
      default: begin
        read_in = 1'b0;
      end
    endcase
  end

  // A first arrival of a child-order floating-point sum opens an ordered chunk
  logic ordered_in;

  assign ordered_in = a2t.cfg.child_order && is_ordered_sum(a2t.op.hdr.opcode, a2t.op.hdr.dtype);

  // Children of the group as a bitmap
  always_comb begin
    for (int i = 0; i < BITMAP_W; i++) begin
      mask_in[i] = (i < 32'(a2t.cfg.children));
    end
  end

  logic                stage_valid;
  logic                stage_touch;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fields used only in cycle 1 ride along and are trimmed by synthesis
  a2t_t                stage_a2t;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   SlotW-1:0] stage_addr;
  logic [  TICK_W-1:0] stage_now;
  logic [  TICK_W-1:0] stage_alloc_deadline;
  logic [    TICK_W:0] stage_resend_base;
  logic [   SEQ_W-1:0] stage_ack_seq;
  logic [BITMAP_W-1:0] stage_mask;
  logic [BITMAP_W-1:0] stage_onehot;
  logic                stage_ordered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_touch <= 1'b0;
    end else begin
      stage_valid <= a2t_valid;
      stage_touch <= a2t_valid && read_in;
    end
  end

  always_ff @(posedge clk) begin
    if (a2t_valid) begin
      stage_a2t            <= a2t;
      stage_addr           <= addr_in;
      stage_now            <= now_tick;
      stage_alloc_deadline <= now_tick + TICK_W'(a2t.cfg.acc_timeout);
      stage_resend_base    <= {1'b0, now_tick} - (TICK_W + 1)'(a2t.cfg.resend_interval);
      stage_ack_seq        <= a2t.op.hdr.seq - (SEQ_W'(1) << a2t.cfg.window_log2);
      stage_mask           <= mask_in;
      stage_onehot         <= BITMAP_W'(1) << child_in;
      stage_ordered        <= ordered_in;
    end
  end

  // ==========================================================================
  // Slot-state RAM
  // ==========================================================================

  logic                     ram_rd_en;
  logic                     ram_wr_en;
  logic        [ SlotW-1:0] ram_wr_addr;
  logic        [EntryW-1:0] ram_wdata;
  logic        [EntryW-1:0] ram_rdata;
  slot_entry_t              entry;
  slot_entry_t              next_entry;
  slot_entry_t              free_entry;

  always_comb begin
    free_entry       = '0;
    free_entry.state = SS_FREE;
  end

  assign ram_rd_en   = a2t_valid && read_in;
  assign ram_wr_en   = init_busy || stage_touch;
  assign ram_wr_addr = init_busy ? init_ptr : stage_addr;
  assign ram_wdata   = init_busy ? free_entry : next_entry;

  sbr_ram_1r1w #(
      .WIDTH(EntryW),
      .DEPTH(CFG.SLOTS)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(addr_in),
      .rd_data(ram_rdata),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wdata)
  );

  // --------------------------------------------------------------------------
  // Forward from the op one cycle ahead
  // --------------------------------------------------------------------------

  // The op in cycle 2 writes its row in the cycle in which the op behind it
  // reads, and the RAM returns the old row then. The written row and the
  // address match are registered, so the decision sees one 2:1 select.
  logic        forward_hit;
  slot_entry_t forward_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit <= 1'b0;
    end else begin
      forward_hit <= ram_rd_en && stage_touch && (addr_in == stage_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_touch) begin
      forward_entry <= next_entry;
    end
  end

  assign entry = forward_hit ? forward_entry : slot_entry_t'(ram_rdata);

  // ==========================================================================
  // Cycle 2: decision
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Fields copied only into the outputs are read by sbr_tracker_output
  hdr_req_t      hdr;
  // Children and the re-send interval are used in cycle 1
  group_cfg_t    cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  op_kind_e      kind;
  logic          gen_match;
  logic          seq_match;
  logic          bit_set;
  logic          mismatch;
  logic          deadline_reached;
  logic          tick_wrapped;
  logic          base_negative;
  logic          base_reached;
  logic          resend_allowed;
  logic          stale_notify;

  drop_e         drop;
  logic          accept;
  logic          overwrite;
  logic          complete;
  logic          park;
  co_verdict_e   verdict;
  logic          release_now;
  release_mark_e release_mark;
  notify_e       release_reason;
  logic          abort_notify;
  event_code_e   fault;
  logic          dl_change;

  logic          next_copy_valid;
  copy_req_t     next_copy;

  // Packet fields copied from the chunk, before and after the update
  pkt_meta_t     entry_meta;
  pkt_meta_t     next_meta;

  always_comb begin
    entry_meta        = '0;
    entry_meta.group  = entry.group;
    entry_meta.epoch  = entry.epoch;
    entry_meta.seq    = entry.seq;
    entry_meta.opcode = entry.opcode;
    entry_meta.dtype  = entry.dtype;
    entry_meta.length = entry.length;
    entry_meta.status = NT_NONE;
  end

  always_comb begin
    next_meta        = '0;
    next_meta.group  = next_entry.group;
    next_meta.epoch  = next_entry.epoch;
    next_meta.seq    = next_entry.seq;
    next_meta.opcode = next_entry.opcode;
    next_meta.dtype  = next_entry.dtype;
    next_meta.length = next_entry.length;
    next_meta.status = NT_NONE;
  end

  assign hdr     = stage_a2t.op.hdr;
  assign cfg     = stage_a2t.cfg;
  assign kind    = stage_a2t.op.kind;
  assign verdict = stage_a2t.co_verdict;

  always_comb begin
    if ((kind == OK_HDR) || (kind == OK_WALK)) begin
      gen_match = (entry.gen == stage_a2t.gen);
    end else begin
      gen_match = (entry.gen == stage_a2t.op.target.gen);
    end
    seq_match = (entry.seq == hdr.seq);
    bit_set = |(entry.bitmap & stage_onehot);
    mismatch         = (hdr.opcode != entry.opcode) || (hdr.dtype != entry.dtype) ||
        (hdr.length != entry.length);
    deadline_reached = tick_reached(stage_now, entry.deadline);
  end

  // Re-send interval check
  // The elapsed ticks are never formed, so only one carry chain follows the
  // slot read. Cycle 1 takes now minus the interval, and two compares in
  // parallel against the stored tick give the same result modulo the counter.
  assign tick_wrapped = (stage_now < entry.resend_tick);
  assign base_negative = stage_resend_base[TICK_W];
  assign base_reached = (stage_resend_base[TICK_W-1:0] >= entry.resend_tick);
  assign resend_allowed = tick_wrapped ? (!base_negative || base_reached) :
      (!base_negative && base_reached);

  // Slot update
  always_comb begin
    next_entry      = entry;
    drop            = stage_a2t.drop;
    accept          = 1'b0;
    overwrite       = 1'b0;
    complete        = 1'b0;
    park            = 1'b0;
    release_now     = 1'b0;
    release_mark    = MARK_NONE;
    release_reason  = NT_NONE;
    abort_notify    = 1'b0;
    fault           = EV_NONE;
    dl_change       = 1'b0;
    next_copy_valid = 1'b0;
    next_copy       = '0;
    stale_notify    = 1'b0;

    unique case (kind)

      // Ingress header
      OK_HDR: begin
        if (drop == DROP_NONE) begin
          if (stage_a2t.alloc_new) begin
            next_entry                = '0;
            next_entry.gen            = stage_a2t.gen;
            next_entry.group          = stage_a2t.op.group;
            next_entry.epoch          = cfg.epoch;
            next_entry.seq            = hdr.seq;
            next_entry.opcode         = hdr.opcode;
            next_entry.dtype          = hdr.dtype;
            next_entry.length         = hdr.length;
            next_entry.bitmap         = stage_onehot;
            next_entry.is_root        = cfg.is_root;
            next_entry.mcast_group    = cfg.mcast_group;
            next_entry.sent_timeout   = TICK_W'(cfg.is_root ? cfg.acc_timeout : cfg.wait_timeout);
            next_entry.deadline       = stage_alloc_deadline;
            next_entry.deadline_armed = (cfg.acc_timeout != '0);
            next_entry.ordered        = stage_ordered;
            accept                    = 1'b1;
            overwrite                 = 1'b1;
            complete                  = (stage_onehot == stage_mask);
            // Child 0 opens an ordered chunk by its fold, any other child by its park
            if (verdict == CV_FOLD) begin
              complete = stage_a2t.co_complete;
            end else if (verdict == CV_OPEN_PARK) begin
              park     = 1'b1;
              complete = 1'b0;
            end
            next_entry.state = complete ? SS_COMPLETING : SS_ACCUM;
            dl_change        = 1'b1;
          end else if (!gen_match) begin
            drop = hdr.result ? DROP_RESULT_UNEXPECTED : DROP_STALE_CHUNK;
          end else if (!seq_match && (entry.state != SS_FREE)) begin
            // Same lap number, but another chunk
            drop         = hdr.result ? DROP_RESULT_UNEXPECTED : DROP_STALE_CHUNK;
            stale_notify = !hdr.result;
          end else if (mismatch) begin
            drop = DROP_MISMATCH;
          end else if (!is_owned(entry.state)) begin
            drop = hdr.result ? DROP_RESULT_UNEXPECTED : DROP_STALE_CHUNK;
          end else if (hdr.result) begin
            if (entry.state == SS_WAIT_PARENT) begin
              accept                  = 1'b1;
              overwrite               = 1'b1;
              complete                = 1'b1;
              next_entry.state        = SS_COMPLETING;
              next_entry.bitmap       = stage_mask;
              next_entry.parent_done  = 1'b1;
              next_entry.sent_timeout = TICK_W'(cfg.acc_timeout);
              dl_change               = 1'b1;
            end else begin
              drop = DROP_RESULT_UNEXPECTED;
            end
          end else begin
            unique case (entry.state)
              SS_ACCUM: begin
                // Stage A decides every contribution to an ordered chunk before completion
                if (entry.ordered) begin
                  if (verdict == CV_FOLD) begin
                    accept            = 1'b1;
                    overwrite         = stage_a2t.co_overwrite;
                    complete          = stage_a2t.co_complete;
                    next_entry.bitmap = entry.bitmap | stage_onehot;
                    if (complete) begin
                      next_entry.state = SS_COMPLETING;
                      dl_change        = 1'b1;
                    end
                  end else if (verdict == CV_PARK) begin
                    accept            = 1'b1;
                    overwrite         = 1'b1;
                    park              = 1'b1;
                    next_entry.bitmap = entry.bitmap | stage_onehot;
                  end else begin
                    drop = DROP_DUPLICATE;
                  end
                end else if (bit_set) begin
                  drop = DROP_DUPLICATE;
                end else begin
                  accept            = 1'b1;
                  next_entry.bitmap = entry.bitmap | stage_onehot;
                  complete          = (next_entry.bitmap == stage_mask);
                  if (complete) begin
                    next_entry.state = SS_COMPLETING;
                    dl_change        = 1'b1;
                  end
                end
              end
              SS_HOLD: begin
                if (bit_set) begin
                  drop                 = DROP_RETRANSMIT;
                  next_copy_valid      = 1'b1;
                  next_copy.meta       = entry_meta;
                  next_copy.meta.kind  = PK_COPY;
                  next_copy.meta.mcast = 1'b0;
                  next_copy.meta.dest  = DEST_W'(hdr.src_port);
                  next_copy.meta.child = hdr.child;
                end else begin
                  drop = DROP_DUPLICATE;
                end
              end
              SS_WAIT_PARENT: begin
                drop = DROP_RETRANSMIT;
                if (resend_allowed) begin
                  next_entry.resend_tick = stage_now;
                  next_copy_valid        = 1'b1;
                  next_copy.meta         = entry_meta;
                  next_copy.meta.kind    = PK_UP_RESEND;
                  next_copy.meta.mcast   = 1'b0;
                  next_copy.meta.dest    = DEST_W'(cfg.parent_port);
                  next_copy.meta.child   = HDR_CHILD_W'(cfg.up_child);
                end
              end
              SS_COMPLETING: begin
                drop = DROP_DUPLICATE;
              end
              default: begin
                drop = DROP_STALE_CHUNK;
              end
            endcase
          end
        end
      end

      // Replay of a parked child, decided whether stage A took it or not
      OK_REPLAY: begin
        if ((verdict == CV_REPLAY) && gen_match && entry.ordered && (entry.state == SS_ACCUM)) begin
          accept    = 1'b1;
          overwrite = stage_a2t.co_overwrite;
          complete  = stage_a2t.co_complete;
          if (complete) begin
            next_entry.state = SS_COMPLETING;
            dl_change        = 1'b1;
          end
        end
      end

      // Receipt of the chunk by one child
      OK_ACK: begin
        if (gen_match && seq_match &&
            ((entry.state == SS_COMPLETING) || (entry.state == SS_HOLD))) begin
          next_entry.bitmap = entry.bitmap & ~stage_onehot;
          if ((entry.state == SS_HOLD) && (next_entry.bitmap == '0)) begin
            release_now = 1'b1;
          end
        end
      end

      // Result packet left egress
      OK_SENT: begin
        if (gen_match && (entry.state == SS_COMPLETING)) begin
          next_entry.deadline       = stage_now + entry.sent_timeout;
          next_entry.deadline_armed = (entry.sent_timeout != '0);
          dl_change                 = 1'b1;
          if (entry.is_root || entry.parent_done) begin
            next_entry.state = SS_HOLD;
            release_now      = (entry.bitmap == '0);
          end else begin
            next_entry.state       = SS_WAIT_PARENT;
            next_entry.resend_tick = stage_now;
          end
        end
      end

      // Uncorrectable data or framing error
      OK_POISON: begin
        if (gen_match && is_owned(entry.state)) begin
          release_now    = 1'b1;
          release_reason = stage_a2t.op.target.reason;
          abort_notify   = 1'b1;
          if (stage_a2t.op.target.reason == NT_FRAMING) begin
            release_mark = MARK_FRAMING;
          end else begin
            release_mark = MARK_POISON;
            fault        = EV_POISON_ABORT;
          end
        end
      end

      // Deadline from the sweep, checked again against the slot
      OK_EXPIRE: begin
        if (gen_match && entry.deadline_armed && deadline_reached) begin
          if ((entry.state == SS_ACCUM) || (entry.state == SS_WAIT_PARENT)) begin
            release_now    = 1'b1;
            release_mark   = MARK_TIMEOUT;
            release_reason = NT_TIMEOUT;
            abort_notify   = 1'b1;
            fault          = EV_TIMEOUT;
          end else if (entry.state == SS_HOLD) begin
            release_now    = 1'b1;
            release_mark   = MARK_EXPIRED;
            release_reason = NT_EXPIRED;
            fault          = EV_EXPIRED;
          end
        end
      end

      // Abort walk over an owned map copy
      OK_WALK: begin
        if (stage_touch && gen_match && is_owned(entry.state)) begin
          release_now = 1'b1;
        end
      end

      // Release executed by stage A
      OK_RELEASE: begin
        if (stage_touch && gen_match && (entry.state == SS_RELEASING)) begin
          next_entry.state = SS_FREE;
        end
      end

      default: begin
        next_entry = entry;
      end
    endcase

    if (release_now) begin
      next_entry.state = SS_RELEASING;
      dl_change        = 1'b1;
    end
  end

  // ==========================================================================
  // Cycle 2: outputs
  // ==========================================================================

  logic                     next_down;
  logic                     replay_set;
  replay_req_t              replay_set_req;
  logic                     replay_clear;
  logic        [SLOT_W-1:0] replay_clear_slot;

  assign next_down = next_entry.is_root || next_entry.parent_done;

  sbr_tracker_output #(
      .CFG          (CFG),
      .a2t_t        (a2t_t),
      .op_t         (op_t),
      .decision_t   (decision_t),
      .deadline_wr_t(deadline_wr_t),
      .copy_req_t   (copy_req_t),
      .pkt_meta_t   (pkt_meta_t),
      .cnt_evt_t    (cnt_evt_t),
      .replay_req_t (replay_req_t)
  ) u_output (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_valid        (stage_valid),
      .stage_touch        (stage_touch),
      .stage_a2t          (stage_a2t),
      .stage_slot         (SLOT_W'(stage_addr)),
      .stage_ack_seq      (stage_ack_seq),
      .drop               (drop),
      .accept             (accept),
      .overwrite          (overwrite),
      .complete           (complete),
      .park               (park),
      .release_now        (release_now),
      .release_mark       (release_mark),
      .release_reason     (release_reason),
      .abort_notify       (abort_notify),
      .fault              (fault),
      .dl_change          (dl_change),
      .stale_notify       (stale_notify),
      .copy_valid         (next_copy_valid),
      .copy               (next_copy),
      .entry_meta         (entry_meta),
      .entry_gen          (entry.gen),
      .entry_mcast_group  (entry.mcast_group),
      .next_meta          (next_meta),
      .next_gen           (next_entry.gen),
      .next_mcast_group   (next_entry.mcast_group),
      .next_down          (next_down),
      .next_state         (next_entry.state),
      .next_deadline_armed(next_entry.deadline_armed),
      .next_deadline      (next_entry.deadline),
      .dec_valid          (dec_valid),
      .dec                (dec),
      .spawn_valid        (spawn_valid),
      .spawn              (spawn),
      .dl_wr_valid        (dl_wr_valid),
      .dl_wr              (dl_wr),
      .copy_req_valid     (copy_req_valid),
      .copy_req           (copy_req),
      .notify_req_valid   (notify_req_valid),
      .notify_req         (notify_req),
      .evt_valid          (evt_valid),
      .evt                (evt),
      .replay_set         (replay_set),
      .replay_set_req     (replay_set_req),
      .replay_clear       (replay_clear),
      .replay_clear_slot  (replay_clear_slot),
      .park_event         (park_event),
      .replay_event       (replay_event)
  );

  // ==========================================================================
  // Replay pick
  // ==========================================================================

  sbr_replay_pick #(
      .CFG         (CFG),
      .replay_req_t(replay_req_t)
  ) u_replay_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .set_valid   (replay_set),
      .set_req     (replay_set_req),
      .clear_valid (replay_clear),
      .clear_slot  (replay_clear_slot),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay_req  (replay_req)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  function automatic logic legal_move(slot_state_e from, slot_state_e to);
    if (from == to) begin
      return 1'b1;
    end
    unique case (from)
      SS_FREE:        return (to == SS_ACCUM) || (to == SS_COMPLETING);
      SS_ACCUM:       return (to == SS_COMPLETING) || (to == SS_RELEASING);
      SS_COMPLETING:  return (to == SS_HOLD) || (to == SS_WAIT_PARENT) || (to == SS_RELEASING);
      SS_WAIT_PARENT: return (to == SS_COMPLETING) || (to == SS_RELEASING);
      SS_HOLD:        return (to == SS_RELEASING);
      SS_RELEASING:   return (to == SS_FREE);
      default:        return 1'b0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Forwarded row against the RAM content
  // --------------------------------------------------------------------------
  slot_entry_t shadow[CFG.SLOTS];

  always_ff @(posedge clk) begin
    if (ram_wr_en) begin
      shadow[ram_wr_addr] <= slot_entry_t'(ram_wdata);
    end
  end

  a_forward_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_hit |-> stage_touch && (forward_entry == shadow[stage_addr]));

  a_entry_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_touch |-> (entry == shadow[stage_addr]));

  a_no_op_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) a2t_valid |-> init_done);

  // Edges since reset, so that no $past reaches back across a short reset
  logic [2-1:0] past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[2-2:0], 1'b1};
    end
  end

  a_decision_per_header :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid[1] && $past(
      a2t_valid && ((a2t.op.kind == OK_HDR) || (a2t.op.kind == OK_REPLAY)), 2
  ) |-> dec_valid);

  a_decision_from_header :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid[1] && dec_valid |-> $past(
      a2t_valid && ((a2t.op.kind == OK_HDR) || (a2t.op.kind == OK_REPLAY)), 2
  ));

  a_header_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (a2t_valid && (a2t.op.kind == OK_HDR) && (a2t.drop == DROP_NONE)) |-> a2t.slot_valid);

  a_alloc_only_upward :
  assert property (@(posedge clk) disable iff (!rst_n)
      (a2t_valid && (a2t.op.kind == OK_HDR) && (a2t.drop == DROP_NONE) && a2t.alloc_new)
      |-> !a2t.op.hdr.result);

  a_alloc_from_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_touch && (kind == OK_HDR) && stage_a2t.alloc_new) |-> (entry.state == SS_FREE));

  a_legal_transition :
  assert property (@(posedge clk) disable iff (!rst_n) stage_touch |-> legal_move(
      entry.state, next_entry.state
  ));

  a_completing_never_expires :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_touch && (kind == OK_EXPIRE) && (entry.state == SS_COMPLETING))
      |-> (!release_now && (next_entry == entry)));

  a_stale_chunk_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_valid && stale_notify) |-> (stage_touch && (stage_a2t.late_mark == MARK_NONE)));

  a_ack_same_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_touch && (kind == OK_ACK) && (next_entry.bitmap != entry.bitmap)) |->
      (entry.seq == stage_a2t.op.hdr.seq));

  // --------------------------------------------------------------------------
  // Child-order verdicts against the tracker's own view
  // --------------------------------------------------------------------------
  logic co_opened;
  logic co_same_chunk;

  assign co_opened = stage_touch && (kind == OK_HDR) && (drop == DROP_NONE) && stage_a2t.alloc_new;
  assign co_same_chunk = stage_touch && (kind == OK_HDR) && !stage_a2t.alloc_new && gen_match &&
      seq_match && !hdr.result;

  a_co_open_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_opened |-> (verdict inside {CV_NONE, CV_FOLD, CV_OPEN_PARK}) &&
      ((verdict != CV_NONE) == stage_ordered));

  a_co_open_child :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_opened && (verdict != CV_NONE) |-> ((verdict == CV_FOLD) == stage_onehot[0]));

  a_co_fold_park_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_same_chunk && (drop == DROP_NONE) && (verdict inside {CV_FOLD, CV_PARK}) |->
      (entry.state == SS_RELEASING) ||
      ((entry.state == SS_ACCUM) && entry.ordered && !bit_set && !mismatch));

  a_co_duplicate_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_same_chunk && (verdict == CV_DROP) && (drop == DROP_DUPLICATE) &&
      (entry.state == SS_ACCUM) |-> bit_set && entry.ordered);

  a_co_mismatch_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_same_chunk && (verdict == CV_DROP) && (drop == DROP_MISMATCH) &&
      (entry.state == SS_ACCUM) |-> mismatch && entry.ordered);

  a_co_ordered_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_same_chunk && (drop == DROP_NONE) && (entry.state == SS_ACCUM) && entry.ordered |->
      (verdict inside {CV_FOLD, CV_PARK}));

  a_co_normal_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) co_same_chunk && is_owned(
      entry.state
  ) && !entry.ordered |-> (verdict == CV_NONE));

  a_co_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_same_chunk && entry.ordered && (entry.state inside {SS_COMPLETING, SS_WAIT_PARENT, SS_HOLD})
      |-> (verdict == CV_NONE));

  a_co_result_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (kind == OK_HDR) && hdr.result |-> (verdict == CV_NONE));

  a_co_verdict_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && !((kind == OK_HDR) || (kind == OK_REPLAY)) |-> (verdict == CV_NONE));

  a_co_fold_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (kind == OK_HDR) && (verdict == CV_FOLD) |->
      (stage_a2t.co_overwrite == stage_onehot[0]));

  a_co_flags_with_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_a2t.co_complete || stage_a2t.co_replay_next) |->
      (verdict inside {CV_FOLD, CV_REPLAY}));

  // An ordered chunk completes when its last child is folded, never before
  a_co_complete_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_touch && complete && next_entry.ordered && !hdr.result |->
      (next_entry.bitmap == stage_mask) && !stage_a2t.co_replay_next);

  a_co_park_not_complete :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && park |-> accept && !complete);

  // Replays
  a_co_replay_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (kind == OK_REPLAY) |-> (verdict inside {CV_REPLAY, CV_DROP}) &&
      (stage_a2t.park_valid == (verdict == CV_REPLAY)) && !stage_a2t.co_overwrite);

  a_co_replay_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_touch && (kind == OK_REPLAY) && (verdict == CV_REPLAY) && gen_match |->
      entry.ordered && (entry.state inside {SS_ACCUM, SS_RELEASING}));

  // One replay of a chunk at a time, from its hand-off to op issue until
  // the replay op reaches the tracker
  logic [CFG.SLOTS-1:0] replay_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_outstanding <= '0;
    end else begin
      if (a2t_valid && (a2t.op.kind == OK_REPLAY)) begin
        replay_outstanding[SlotW'(a2t.op.target.slot)] <= 1'b0;
      end
      if (replay_valid && replay_ready) begin
        replay_outstanding[SlotW'(replay_req.slot)] <= 1'b1;
      end
    end
  end

  a_one_replay_per_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && replay_ready |-> !replay_outstanding[SlotW'(replay_req.slot)]);

  a_no_pending_while_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_set |-> !replay_outstanding[SlotW'(replay_set_req.slot)]);

  a_pending_cleared_on_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_touch && (kind == OK_RELEASE) && (next_entry.state == SS_FREE) |->
      !u_replay_pick.pending[stage_addr]);

`endif

endmodule
