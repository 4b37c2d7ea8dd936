// ============================================================================
// sbr_accum_ctrl.sv : accumulator decision, issue and error control
// ============================================================================

module sbr_accum_ctrl
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG          = SBR_CFG,
    parameter type      decision_t   = sbr_pkg::decision_t,
    parameter type      pending_t    = sbr_pkg::pending_t,
    parameter type      slot_ref_t   = sbr_pkg::slot_ref_t,
    parameter type      buf_addr_t   = sbr_pkg::buf_addr_t,
    parameter type      cnt_evt_t    = sbr_pkg::cnt_evt_t,
    parameter type      replay_end_t = sbr_pkg::replay_end_t
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] phase,

    // Payload rows
    input  logic row_valid,
    output logic row_ready,
    input  logic row_last,
    input  logic row_pad,
    input  logic row_frame_err,
    input  logic row_high,
    input  logic row_entry_last,
    output logic packet_retire,

    // Header decisions
    input logic                  dec_valid,
    input decision_t             dec,
    input logic      [GEN_W-1:0] slot_gen [CFG.SLOTS],

    // Buffer read-modify-write addresses
    output logic      rmw_rd_valid,
    output buf_addr_t rmw_rd_addr,
    output logic      rmw_wr_valid,
    output buf_addr_t rmw_wr_addr,

    // Buffer parking reads and result read offsets
    output logic            rep_rd_valid,
    output buf_addr_t       rep_rd_addr,
    output logic      [1:0] rep_offset_held,
    output logic            rep_offset_want,
    input  logic      [1:0] bld_offset_held,

    // Replay ends
    output logic        rend_valid,
    input  logic        rend_ready,
    output replay_end_t rend,

    // Lane control and status
    output logic                             take_issue,
    output logic                             take_high,
    output logic                             i_valid,
    output logic                             m_valid,
    output logic                             d_valid,
    output red_op_e                          d_opcode,
    output dtype_e                           d_dtype,
    output logic                             d_overwrite,
    output logic                             d_forward,
    output logic                             d_pad,
    output logic                             d_replay,
    output logic                             d_park_late,
    input  logic    [CFG.STREAM_BITS/16-1:0] x_sbe,
    input  logic    [CFG.STREAM_BITS/16-1:0] x_ded,
    input  logic    [CFG.STREAM_BITS/16-1:0] x_park_sbe,
    input  logic    [CFG.STREAM_BITS/16-1:0] x_park_ded,
    input  logic    [CFG.STREAM_BITS/16-1:0] w_poison,

    // Completions, poison and events
    output logic      pend_valid,
    output pending_t  pend,
    output logic      poison_valid,
    input  logic      poison_ready,
    output slot_ref_t poison_ref,
    output logic      evt_valid,
    output cnt_evt_t  evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Lanes = lanes(CFG);
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int DecW = $bits(decision_t);
  localparam int DecCountW = $clog2(DEC_QUEUE_DEPTH + 1);
  localparam int Contexts = 4;
  localparam int TagW = $clog2(Contexts);
  localparam int FlagCountW = $clog2(2 * Lanes + 1);
  localparam int IdW = 2;
  localparam int RendW = $bits(replay_end_t);
  localparam int QueueDepth = 8;
  localparam int QueueCountW = $clog2(QueueDepth + 1);
  localparam int ReadStages = 3;
  localparam int LaneStages = 3;
  localparam int ReadToWrite = ReadStages + LaneStages + 1;

  // A row taken now pushes its poison op and ECC record at its X stage,
  // behind every row already between the take and X.
  localparam int TakeToX = 1 + ReadStages;
  localparam int RowsToQueues = TakeToX + 1;

  // A row that passed the generation check at its take writes the macro this
  // many cycles later, which must fall inside the slot quarantine.
  localparam int TakeToMacroWrite = 1 + ReadToWrite + 1;

  if (ReadStages != BUF_READ_LATENCY || ReadToWrite != RMW_LOOP) begin : g_loop_check
    $error("row control stages do not match the buffer read latency and RMW loop");
  end

  if (TakeToMacroWrite > QUARANTINE_CYCLES) begin : g_quarantine_check
    $error("slot quarantine is shorter than the row pipeline");
  end

  typedef struct packed {
    logic              valid;
    logic [TagW-1:0]   tag;
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
    logic              first;
    logic              last;
    logic              pad;
    logic              frame_err;
    logic              forward;
    logic              replay;
    logic              park_late;
  } row_ctl_t;

  // What the rows of an issued packet need after their read
  typedef struct packed {
    logic              overwrite;
    logic              complete;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    red_op_e           opcode;
    dtype_e            dtype;
    pkt_meta_t         meta;
    logic [SLOT_W-1:0] park_slot;
  } context_t;

  typedef struct packed {
    logic [GROUP_W-1:0]    group;
    logic [SLOT_W-1:0]     slot;
    logic [SEQ_W-1:0]      seq;
    logic [FlagCountW-1:0] corrected;
    logic [FlagCountW-1:0] uncorrectable;
    logic                  framing;
  } ecc_rec_t;

  // Balanced adder tree over the lane flags of the stored and parked words
  function automatic logic [FlagCountW-1:0] count_lanes(logic [2*Lanes-1:0] flags);
    logic [FlagCountW-1:0] node[4*Lanes-1];
    for (int i = 0; i < 2 * Lanes; i++) begin
      node[2*Lanes-1+i] = FlagCountW'(flags[i]);
    end
    for (int i = 2 * Lanes - 2; i >= 0; i--) begin
      node[i] = node[2*i+1] + node[2*i+2];
    end
    return node[0];
  endfunction

  // ==========================================================================
  // Decision queue
  // ==========================================================================

  logic                      dec_full;
  logic                      dec_empty;
  logic                      dec_push;
  logic                      dec_pop;
  logic                      dec_bypass;
  logic      [     DecW-1:0] dec_head_bits;
  decision_t                 dec_head;
  logic      [DecCountW-1:0] dec_count;

  sbr_fifo_1r1w #(
      .WIDTH(DecW),
      .DEPTH(DEC_QUEUE_DEPTH)
  ) u_dec_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (dec_push),
      .wdata(dec),
      .full (dec_full),
      .pop  (dec_pop),
      .rdata(dec_head_bits),
      .empty(dec_empty),
      .count(dec_count)
  );

  assign dec_head = decision_t'(dec_head_bits);

  // ==========================================================================
  // Row pairing and issue
  // ==========================================================================

  // Rows of the current decision are taken one cycle ahead of their read,
  // so the row is taken when the next phase matches its bank. The slot
  // generation is checked in the same cycle; the slot quarantine covers the
  // extra cycle.
  logic                        cur_valid;
  decision_t                   cur;
  logic      [        IdW-1:0] cur_id;
  logic      [      ROW_W-1:0] cur_row;
  logic                        cur_stale;
  logic      [       TagW-1:0] cur_tag;
  logic      [       TagW-1:0] free_tag;
  logic                        gen_match;
  logic                        phase_due;
  logic                        discard;
  logic                        hold;
  logic                        row_take;
  logic                        rep_take;
  logic                        take;
  logic                        take_last;
  logic                        first_issue;
  logic                        rep_finish;
  logic                        finish;
  logic                        load;
  logic      [       TagW-1:0] issue_tag;
  logic                        bound_valid;
  logic      [        IdW-1:0] bound_id;
  logic      [      ROW_W-1:0] bound_row;
  logic                        bound_late;
  logic                        bound_match;
  context_t                    ctx          [Contexts];
  logic                        poison_room;
  logic                        ecc_room;
  logic      [QueueCountW-1:0] poison_count;
  logic      [QueueCountW-1:0] ecc_count;

  assign gen_match = (slot_gen[cur.slot[SlotBits-1:0]] == cur.gen);
  assign phase_due = (cur_row[1:0] == phase + 2'd1);
  assign discard = !cur.accept || cur_stale;

  // Hold new rows while an ECC record or poison op could find no room
  assign poison_room = 32'(poison_count) <= QueueDepth - RowsToQueues;
  assign ecc_room = 32'(ecc_count) <= QueueDepth - RowsToQueues;
  assign hold = !poison_room || !ecc_room;

  // The generation compare gates only the issue, never row_ready, so the
  // 1,024-way generation mux stays off the ingress handshake. A row of a
  // packet that went stale still waits for its phase before it is dropped.
  assign row_ready = cur_valid && !cur.replay && (discard || (phase_due && !hold));
  assign row_take = row_valid && row_ready;

  // A replay takes its own rows, each only with the parking row prefetched
  // for exactly this take. It ends at once when refused or stale, and a
  // generation lost at a take drops that row as for a packet.
  assign bound_match = bound_valid && (bound_id == cur_id) && (bound_row == cur_row);
  assign rep_take = cur_valid && cur.replay && !discard && phase_due && !hold && bound_match;
  assign rep_finish = cur_valid && cur.replay && (discard || (rep_take && take_last));

  assign take = row_take || rep_take;
  assign take_last = cur.replay ? (cur_row == cur.last_row) : row_last;
  assign take_issue = take && !discard && gen_match;
  assign take_high = row_high && !cur.replay;
  assign first_issue = take_issue && (cur_row == '0);
  assign finish = (row_take && row_last) || rep_finish;
  assign issue_tag = first_issue ? free_tag : cur_tag;

  assign load = !cur_valid || finish;
  assign dec_pop = load && !dec_empty;
  assign dec_bypass = load && dec_empty && dec_valid;
  assign dec_push = dec_valid && !dec_bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur       <= '0;
      cur_id    <= '0;
      cur_row   <= '0;
      cur_stale <= 1'b0;
    end else if (load) begin
      cur_valid <= !dec_empty || dec_valid;
      cur_row   <= '0;
      cur_stale <= 1'b0;
      if (!dec_empty || dec_valid) begin
        cur_id <= cur_id + 1'b1;
      end
      if (!dec_empty) begin
        cur <= dec_head;
      end else if (dec_valid) begin
        cur <= dec;
      end
    end else begin
      if (take) begin
        cur_row <= cur_row + 1'b1;
      end

      // Watched every cycle, not only when a row is taken, so a generation
      // that wraps back while the packet pauses can never make it match again
      if (cur_valid && cur.accept && !gen_match) begin
        cur_stale <= 1'b1;
      end
    end
  end

  // Packet contexts, one per packet with rows in the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_tag  <= '0;
      free_tag <= '0;
      for (int c = 0; c < Contexts; c++) begin
        ctx[c] <= '0;
      end
    end else if (first_issue) begin
      cur_tag <= free_tag;
      free_tag <= free_tag + 1'b1;
      ctx[free_tag] <= '{
          overwrite: cur.overwrite,
          complete: cur.complete,
          slot: cur.slot,
          gen: cur.gen,
          opcode: cur.opcode,
          dtype: cur.dtype,
          meta: cur.meta,
          park_slot: cur.park_slot
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_retire <= 1'b0;
    end else begin
      packet_retire <= row_take && row_last;
    end
  end

  // ==========================================================================
  // Row control pipeline
  // ==========================================================================

  // Stages: I read request, M read at the macro, D decode in the buffer,
  // X lane input from the buffer's output flops, P lane stages, W write
  row_ctl_t ctl_i;
  row_ctl_t ctl_m;
  row_ctl_t ctl_d;
  row_ctl_t ctl_x;
  row_ctl_t ctl_p      [LaneStages];
  /* verilator lint_off UNUSEDSIGNAL */
  // The write stage keeps the whole row control; pad and forward were used at the lane input
  row_ctl_t ctl_w;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     forward_i;
  row_ctl_t ctl_i_next;

  // Two ops on one row are a multiple of four cycles apart. The op issued
  // four cycles earlier writes the macro three cycles after this read does,
  // so it is the only write the read cannot see. It is in P0 now.
  assign forward_i = ctl_i.valid && ctl_p[0].valid && (ctl_p[0].slot == ctl_i.slot) &&
      (ctl_p[0].row == ctl_i.row);

  always_comb begin
    ctl_i_next         = ctl_i;
    ctl_i_next.forward = forward_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_i <= '0;
      ctl_m <= '0;
      ctl_d <= '0;
      ctl_x <= '0;
      for (int s = 0; s < LaneStages; s++) begin
        ctl_p[s] <= '0;
      end
      ctl_w <= '0;
    end else begin
      ctl_i.valid <= take_issue;
      if (take_issue) begin
        ctl_i.tag       <= issue_tag;
        ctl_i.slot      <= cur.slot;
        ctl_i.row       <= cur_row;
        ctl_i.first     <= (cur_row == '0);
        ctl_i.last      <= take_last;
        // A row that ends a badly framed packet is written poisoned like a
        // padded row, so a completion that races the framing abort still
        // reads it as uncorrectable.
        ctl_i.pad       <= !cur.replay && (row_pad || row_frame_err);
        ctl_i.frame_err <= !cur.replay && row_frame_err;
        ctl_i.forward   <= 1'b0;
        ctl_i.replay    <= cur.replay;
        ctl_i.park_late <= bound_late;
      end
      ctl_m    <= ctl_i_next;
      ctl_d    <= ctl_m;
      ctl_x    <= ctl_d;
      ctl_p[0] <= ctl_x;
      for (int s = 1; s < LaneStages; s++) begin
        ctl_p[s] <= ctl_p[s-1];
      end
      ctl_w <= ctl_p[LaneStages-1];
    end
  end

  always_comb begin
    rmw_rd_valid     = ctl_i.valid;
    rmw_rd_addr      = '0;
    rmw_rd_addr.slot = ctl_i.slot;
    rmw_rd_addr.row  = ctl_i.row;
    rmw_wr_addr      = '0;
    rmw_wr_addr.slot = ctl_w.slot;
    rmw_wr_addr.row  = ctl_w.row;
  end

  // ==========================================================================
  // Replay reads
  // ==========================================================================

  // A replay starts only once no row of its parking slot is left between
  // take and write, so every parked row has reached the macro before it is
  // read. The park can be the decision just ahead of a queued replay.
  logic slot_writing_cur;
  logic slot_writing_head;
  logic cur_park_clear;
  logic head_park_clear;

  function automatic logic in_pipe(logic valid, logic [SLOT_W-1:0] ctl_slot,
                                   logic [SLOT_W-1:0] slot);
    return valid && (ctl_slot == slot);
  endfunction

  always_comb begin
    slot_writing_cur = in_pipe(ctl_i.valid, ctl_i.slot, cur.park_slot) ||
        in_pipe(ctl_m.valid, ctl_m.slot, cur.park_slot) ||
        in_pipe(ctl_d.valid, ctl_d.slot, cur.park_slot) || in_pipe(
        ctl_x.valid, ctl_x.slot, cur.park_slot) || in_pipe(ctl_w.valid, ctl_w.slot, cur.park_slot);
    slot_writing_head = in_pipe(ctl_i.valid, ctl_i.slot, dec_head.park_slot) ||
        in_pipe(ctl_m.valid, ctl_m.slot, dec_head.park_slot) ||
        in_pipe(ctl_d.valid, ctl_d.slot, dec_head.park_slot) ||
        in_pipe(ctl_x.valid, ctl_x.slot, dec_head.park_slot) ||
        in_pipe(ctl_w.valid, ctl_w.slot, dec_head.park_slot);
    for (int s = 0; s < LaneStages; s++) begin
      slot_writing_cur = slot_writing_cur || in_pipe(ctl_p[s].valid, ctl_p[s].slot, cur.park_slot);
      slot_writing_head = slot_writing_head ||
          in_pipe(ctl_p[s].valid, ctl_p[s].slot, dec_head.park_slot);
    end
  end

  assign cur_park_clear = !slot_writing_cur;
  assign head_park_clear = !slot_writing_head &&
      !(cur_valid && !cur.replay && cur.accept && (cur.slot == dec_head.park_slot));

  sbr_replay_read #(
      .decision_t(decision_t),
      .buf_addr_t(buf_addr_t),
      .ID_W      (IdW)
  ) u_replay_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .cur_valid      (cur_valid),
      .cur            (cur),
      .cur_id         (cur_id),
      .cur_row        (cur_row),
      .cur_discard    (discard),
      .cur_park_clear (cur_park_clear),
      .head_valid     (!dec_empty),
      .head           (dec_head),
      .head_park_clear(head_park_clear),
      .bound_valid    (bound_valid),
      .bound_id       (bound_id),
      .bound_row      (bound_row),
      .bound_late     (bound_late),
      .bound_taken    (rep_take),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_offset_held(rep_offset_held),
      .rep_offset_want(rep_offset_want),
      .bld_offset_held(bld_offset_held)
  );

  // ==========================================================================
  // Replay ends
  // ==========================================================================

  logic                    rend_push;
  logic                    rend_full;
  logic                    rend_empty;
  replay_end_t             rend_in;
  logic        [RendW-1:0] rend_head_bits;

  assign rend_push = rep_finish;

  always_comb begin
    rend_in            = '0;
    rend_in.park_valid = cur.park_valid;
    rend_in.group      = cur.meta.group;
    rend_in.slot       = cur.park_slot;
    rend_in.gen        = cur.park_gen;
  end

  sbr_fifo #(
      .WIDTH(RendW),
      .DEPTH(REPLAY_CREDITS)
  ) u_rend_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (rend_push),
      .wdata(rend_in),
      .full (rend_full),
      .pop  (rend_valid && rend_ready),
      .rdata(rend_head_bits),
      .empty(rend_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rend_valid   = !rend_empty;
  assign rend         = replay_end_t'(rend_head_bits);

  // ==========================================================================
  // Lane control
  // ==========================================================================

  assign i_valid      = ctl_i.valid;
  assign m_valid      = ctl_m.valid;
  assign d_valid      = ctl_d.valid;
  assign d_forward    = ctl_d.forward;
  assign d_pad        = ctl_d.pad;
  assign d_replay     = ctl_d.replay;
  assign d_park_late  = ctl_d.park_late;

  assign rmw_wr_valid = ctl_w.valid;

  // Packet fields looked up at M, registered for the lanes' type select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_opcode    <= RED_SUM;
      d_dtype     <= DT_FP32;
      d_overwrite <= 1'b0;
    end else if (ctl_m.valid) begin
      d_opcode    <= ctx[ctl_m.tag].opcode;
      d_dtype     <= ctx[ctl_m.tag].dtype;
      d_overwrite <= ctx[ctl_m.tag].overwrite;
    end
  end

  // ==========================================================================
  // ECC and framing outcome per row
  // ==========================================================================

  // Only the stored word of an accumulate op is used. Overwrite ops, padded
  // rows and forwarded rows ignore what the read returned, flags included.
  // A forwarded row can read a word that is stale or never written, and its
  // poison arrives with the forwarded sum instead.
  logic                  read_used;
  logic                  park_used;
  logic [     Lanes-1:0] sbe_used;
  logic [     Lanes-1:0] ded_used;
  logic [     Lanes-1:0] park_sbe_used;
  logic [     Lanes-1:0] park_ded_used;
  logic [FlagCountW-1:0] sbe_count;
  logic [FlagCountW-1:0] ded_count;
  logic                  ded_hit;
  logic                  posted_q;
  logic                  posted_before;
  logic                  post_poison;
  logic                  post_framing;

  assign read_used = ctl_x.valid && !ctx[ctl_x.tag].overwrite && !ctl_x.pad && !ctl_x.forward;
  assign sbe_used = read_used ? x_sbe : '0;
  assign ded_used = read_used ? x_ded : '0;

  // The parked word of a replay row is used in every lane, as the operand
  // of a packet row is; a prefetch whose take slipped never reaches X
  assign park_used = ctl_x.valid && ctl_x.replay;
  assign park_sbe_used = park_used ? x_park_sbe : '0;
  assign park_ded_used = park_used ? x_park_ded : '0;

  assign sbe_count = count_lanes({park_sbe_used, sbe_used});
  assign ded_count = count_lanes({park_ded_used, ded_used});
  assign ded_hit = (ded_used != '0) || (park_ded_used != '0);

  // One poison op per packet; an uncorrectable word wins over framing
  assign posted_before = !ctl_x.first && posted_q;
  assign post_poison = ded_hit && !posted_before;
  assign post_framing = ctl_x.valid && ctl_x.last && ctl_x.frame_err && !posted_before && !ded_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q <= 1'b0;
    end else if (ctl_x.valid) begin
      posted_q <= posted_before || ded_hit || post_framing;
    end
  end

  // ==========================================================================
  // Poison queue
  // ==========================================================================

  logic                              poison_push;
  logic                              poison_full;
  logic                              poison_empty;
  slot_ref_t                         poison_in;
  logic      [$bits(slot_ref_t)-1:0] poison_head_bits;

  assign poison_push = post_poison || post_framing;

  always_comb begin
    poison_in        = '0;
    poison_in.slot   = ctl_x.slot;
    poison_in.gen    = ctx[ctl_x.tag].gen;
    poison_in.mark   = post_framing ? MARK_FRAMING : MARK_POISON;
    poison_in.reason = post_framing ? NT_FRAMING : NT_POISON;
  end

  sbr_fifo #(
      .WIDTH($bits(slot_ref_t)),
      .DEPTH(QueueDepth)
  ) u_poison_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (poison_push),
      .wdata(poison_in),
      .full (poison_full),
      .pop  (poison_valid && poison_ready),
      .rdata(poison_head_bits),
      .empty(poison_empty),
      .count(poison_count)
  );

  assign poison_valid = !poison_empty;
  assign poison_ref   = slot_ref_t'(poison_head_bits);

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic poisoned_q;
  logic poisoned_before;
  logic row_poisoned;

  assign poisoned_before = !ctl_w.first && poisoned_q;
  assign row_poisoned = (w_poison != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q <= 1'b0;
    end else if (ctl_w.valid) begin
      poisoned_q <= poisoned_before || row_poisoned;
    end
  end

  // The pend leaves the cycle after the last row's write request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend       <= '0;
    end else begin
      pend_valid <= ctl_w.valid && ctl_w.last && ctx[ctl_w.tag].complete && !ctl_w.frame_err &&
          !poisoned_before && !row_poisoned;
      if (ctl_w.valid && ctl_w.last) begin
        pend.slot <= ctx[ctl_w.tag].slot;
        pend.gen  <= ctx[ctl_w.tag].gen;
        pend.meta <= ctx[ctl_w.tag].meta;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  // One record per row with errors, drained as one event per word
  logic                            ecc_push;
  logic                            ecc_full;
  logic                            ecc_empty;
  logic                            ecc_pop;
  ecc_rec_t                        ecc_in;
  logic     [$bits(ecc_rec_t)-1:0] ecc_head_bits;
  logic                            drain_valid;
  ecc_rec_t                        drain;
  logic                            drain_done;
  cnt_evt_t                        drain_evt;

  assign ecc_push = (sbe_count != '0) || (ded_count != '0) || post_framing;

  always_comb begin
    ecc_in               = '0;
    ecc_in.group         = ctx[ctl_x.tag].meta.group;
    ecc_in.slot          = ctl_x.slot;
    ecc_in.seq           = ctx[ctl_x.tag].meta.seq;
    ecc_in.corrected     = sbe_count;
    ecc_in.uncorrectable = ded_count;
    ecc_in.framing       = post_framing;
  end

  sbr_fifo #(
      .WIDTH($bits(ecc_rec_t)),
      .DEPTH(QueueDepth)
  ) u_ecc_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ecc_push),
      .wdata(ecc_in),
      .full (ecc_full),
      .pop  (ecc_pop),
      .rdata(ecc_head_bits),
      .empty(ecc_empty),
      .count(ecc_count)
  );

  assign drain_done = drain_valid &&
      ((32'(drain.corrected) + 32'(drain.uncorrectable) + 32'(drain.framing)) == 1);
  assign ecc_pop = !ecc_empty && (!drain_valid || drain_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      drain       <= '0;
    end else if (ecc_pop) begin
      drain_valid <= 1'b1;
      drain       <= ecc_rec_t'(ecc_head_bits);
    end else if (drain_done) begin
      drain_valid <= 1'b0;
    end else if (drain_valid) begin
      if (drain.corrected != '0) begin
        drain.corrected <= drain.corrected - 1'b1;
      end else if (drain.uncorrectable != '0) begin
        drain.uncorrectable <= drain.uncorrectable - 1'b1;
      end else begin
        drain.framing <= 1'b0;
      end
    end
  end

  always_comb begin
    drain_evt             = '0;
    drain_evt.kind        = CE_ERROR;
    drain_evt.group_valid = 1'b1;
    drain_evt.group       = drain.group;
    drain_evt.reason      = DROP_NONE;
    drain_evt.slot        = drain.slot;
    drain_evt.seq         = drain.seq;
    if (drain.corrected != '0) begin
      drain_evt.fault = EV_ECC_CORRECTED;
    end else if (drain.uncorrectable != '0) begin
      drain_evt.fault = EV_ECC_UNCORRECTABLE;
    end else begin
      drain_evt.fault = EV_FRAMING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt       <= '0;
    end else begin
      evt_valid <= drain_valid;
      if (drain_valid) begin
        evt <= drain_evt;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Decisions held: queued plus the current one, split into headers and
  // replays. A replay's credit is out until op issue pops its end.
  logic [ DecCountW:0] held;
  logic [ DecCountW:0] replays_held;
  logic [ DecCountW:0] headers_held;
  logic [ DecCountW:0] replays_out;
  logic [Contexts-1:0] tag_busy;
  logic                dec_replay_in;
  logic                rend_pop;

  assign held = (DecCountW + 1)'(dec_count) + (DecCountW + 1)'(cur_valid);
  assign dec_replay_in = dec_valid && dec.replay;
  assign rend_pop = rend_valid && rend_ready;
  assign headers_held = held - replays_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replays_held <= '0;
      replays_out  <= '0;
    end else begin
      replays_held <= replays_held + (DecCountW + 1)'(dec_replay_in) - (DecCountW + 1)'(rend_push);
      replays_out  <= replays_out + (DecCountW + 1)'(dec_replay_in) - (DecCountW + 1)'(rend_pop);
    end
  end

  // FP8 rows alternate low and high halves of one beat; replay rows are
  // whole parked rows and take no part
  logic low_open;
  logic high_due;

  assign high_due = is_fp8(cur.dtype) && cur_row[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_open <= 1'b0;
    end else if (row_take) begin
      low_open <= !row_high && !row_last && is_fp8(cur.dtype);
    end
  end

  // Rows of every parking slot between take and write
  logic rep_slot_writing;

  always_comb begin
    rep_slot_writing = in_pipe(ctl_i.valid, ctl_i.slot, rep_rd_addr.slot) ||
        in_pipe(ctl_m.valid, ctl_m.slot, rep_rd_addr.slot) ||
        in_pipe(ctl_d.valid, ctl_d.slot, rep_rd_addr.slot) ||
        in_pipe(ctl_x.valid, ctl_x.slot, rep_rd_addr.slot) ||
        in_pipe(ctl_w.valid, ctl_w.slot, rep_rd_addr.slot);
    for (int s = 0; s < LaneStages; s++) begin
      rep_slot_writing = rep_slot_writing ||
          in_pipe(ctl_p[s].valid, ctl_p[s].slot, rep_rd_addr.slot);
    end
  end

  always_comb begin
    tag_busy = '0;
    for (int t = 0; t < Contexts; t++) begin
      tag_busy[t] = (ctl_i.valid && (ctl_i.tag == TagW'(t))) ||
          (ctl_m.valid && (ctl_m.tag == TagW'(t))) ||
          (ctl_d.valid && (ctl_d.tag == TagW'(t))) ||
          (ctl_x.valid && (ctl_x.tag == TagW'(t))) ||
          (ctl_w.valid && (ctl_w.tag == TagW'(t)));
      for (int s = 0; s < LaneStages; s++) begin
        tag_busy[t] = tag_busy[t] || (ctl_p[s].valid && (ctl_p[s].tag == TagW'(t)));
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_read_at_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_rd_valid |-> rmw_rd_addr.row[1:0] == phase);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_wr_valid == $past(
      rmw_rd_valid, RMW_LOOP
  ));

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_wr_valid |-> rmw_wr_addr == $past(
      rmw_rd_addr, RMW_LOOP
  ));

  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_wr_valid |-> rmw_wr_addr.row[1:0] == phase + RMW_WRITE_BANK);

  a_no_bank_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_rd_valid && rmw_wr_valid |-> rmw_rd_addr.row[1:0] != rmw_wr_addr.row[1:0]);

  a_decision_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push |-> !dec_full);

  a_header_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(headers_held) <= PACKET_CREDITS);

  a_replay_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(replays_out) <= REPLAY_CREDITS);

  a_rows_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> row_last == (cur_row == cur.last_row));

  a_frame_err_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) row_take && row_frame_err |-> row_last);

  a_last_row_from_last_entry :
  assert property (@(posedge clk) disable iff (!rst_n) row_take && row_last |-> row_entry_last);

  a_high_after_low :
  assert property (@(posedge clk) disable iff (!rst_n) row_take && row_high |-> low_open);

  a_low_then_high :
  assert property (@(posedge clk) disable iff (!rst_n) row_take && low_open |-> row_high);

  a_high_on_odd_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |-> row_high == high_due);

  // Replays: one end per decision, pushed as it leaves
  a_replay_end_on_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && cur_valid && cur.replay |-> rend_push);

  a_replay_end_source :
  assert property (@(posedge clk) disable iff (!rst_n) rend_push |-> cur_valid && cur.replay && load);

  a_replay_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) rend_push |-> !rend_full);

  a_replay_rows_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid && cur.replay |-> !row_ready && !row_take);

  a_replay_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid && cur.replay && cur.accept |->
      cur.park_valid && !cur.overwrite && cur.opcode == RED_SUM && 32'(cur.park_slot) < CFG.SLOTS);

  a_parking_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_take |-> slot_gen[cur.park_slot[SlotBits-1:0]] == cur.park_gen);

  // A take uses only the parking row prefetched for it, exactly D cycles before
  a_take_bound_early :
  assert property (@(posedge clk) disable iff (!rst_n) rep_take && !bound_late |-> $past(
      rep_rd_valid, 1
  ) && $past(
      rep_rd_addr.slot, 1
  ) == cur.park_slot && $past(
      rep_rd_addr.row, 1
  ) == cur_row);

  a_take_bound_late :
  assert property (@(posedge clk) disable iff (!rst_n) rep_take && bound_late |-> $past(
      rep_rd_valid, 2
  ) && $past(
      rep_rd_addr.slot, 2
  ) == cur.park_slot && $past(
      rep_rd_addr.row, 2
  ) == cur_row);

  // The parked word meets its row at X, from the read bound to its take
  a_parked_word_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_x.valid && ctl_x.replay && !ctl_x.park_late |-> $past(
      rep_rd_valid, TakeToX + 1
  ) && $past(
      rep_rd_addr.slot, TakeToX + 1
  ) == ctx[ctl_x.tag].park_slot && $past(
      rep_rd_addr.row, TakeToX + 1
  ) == ctl_x.row);

  a_parked_word_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_x.valid && ctl_x.replay && ctl_x.park_late |-> $past(
      rep_rd_valid, TakeToX + 2
  ) && $past(
      rep_rd_addr.slot, TakeToX + 2
  ) == ctx[ctl_x.tag].park_slot && $past(
      rep_rd_addr.row, TakeToX + 2
  ) == ctl_x.row);

  a_parking_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rep_rd_valid |-> !rep_slot_writing);

  a_replay_offset_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid && cur.replay && !discard && cur_row != '0 |->
      rep_offset_held != '0 && rep_offset_held == $past(
      rep_offset_held
  ));

  a_replay_offset_not_builders :
  assert property (@(posedge clk) disable iff (!rst_n) (rep_offset_held & bld_offset_held) == '0);

  a_accepted_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid && cur.accept |-> 32'(cur.slot) < CFG.SLOTS);

  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_x.valid && ctl_x.forward |->
      ctl_w.valid && ctl_w.slot == ctl_x.slot && ctl_w.row == ctl_x.row);

  // Every other op in flight is on another bank, so it is on another row
  a_single_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_i.valid |->
      !(ctl_m.valid && ctl_m.slot == ctl_i.slot && ctl_m.row == ctl_i.row) &&
      !(ctl_d.valid && ctl_d.slot == ctl_i.slot && ctl_d.row == ctl_i.row) &&
      !(ctl_x.valid && ctl_x.slot == ctl_i.slot && ctl_x.row == ctl_i.row) &&
      !(ctl_p[1].valid && ctl_p[1].slot == ctl_i.slot && ctl_p[1].row == ctl_i.row) &&
      !(ctl_p[2].valid && ctl_p[2].slot == ctl_i.slot && ctl_p[2].row == ctl_i.row) &&
      !(ctl_w.valid && ctl_w.slot == ctl_i.slot && ctl_w.row == ctl_i.row));

  a_lane_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid |-> d_opcode == ctx[ctl_d.tag].opcode && d_dtype == ctx[ctl_d.tag].dtype &&
      d_overwrite == ctx[ctl_d.tag].overwrite);

  a_context_free :
  assert property (@(posedge clk) disable iff (!rst_n) first_issue |-> !tag_busy[free_tag]);

  a_poison_room :
  assert property (@(posedge clk) disable iff (!rst_n) poison_push |-> !poison_full);

  a_ecc_room :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_push |-> !ecc_full);

  a_poison_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_valid && !poison_ready |=> poison_valid && $stable(
      poison_ref
  ));

  a_pend_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid |-> $past(rmw_wr_valid));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
