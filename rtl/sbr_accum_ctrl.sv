// ============================================================================
// sbr_accum_ctrl.sv : accumulator control, packet contexts and row pipeline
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

    // Payload rows of every stream
    input  logic row_valid     [CFG.STREAMS],
    output logic row_ready     [CFG.STREAMS],
    input  logic row_last      [CFG.STREAMS],
    input  logic row_pad       [CFG.STREAMS],
    input  logic row_frame_err [CFG.STREAMS],
    input  logic row_high      [CFG.STREAMS],
    input  logic row_entry_last[CFG.STREAMS],
    input  logic row_whole     [CFG.STREAMS],
    output logic packet_retire [CFG.STREAMS],

    // Header decisions
    input logic                       dec_valid,
    input decision_t                  dec,
    input logic      [     GEN_W-1:0] slot_gen       [ CFG.SLOTS],
    input logic      [GEN_WRITES-1:0] gen_write_valid,
    input logic      [    SLOT_W-1:0] gen_write_slot [GEN_WRITES],

    // Buffer read-modify-write addresses
    output logic      rmw_rd_valid,
    output buf_addr_t rmw_rd_addr,
    output logic      rmw_rd_low_only,
    output logic      rmw_wr_valid,
    output buf_addr_t rmw_wr_addr,

    // Buffer parking reads and result read offsets
    output logic            rep_rd_valid,
    output buf_addr_t       rep_rd_addr,
    output logic            rep_rd_low_only,
    output logic      [1:0] rep_offset_held,
    output logic            rep_offset_want,
    input  logic      [1:0] bld_offset_held,

    // Replay ends
    output logic        rend_valid,
    input  logic        rend_ready,
    output replay_end_t rend,

    // Lane control and status
    output logic                        take_issue,
    output logic    [     STREAM_W-1:0] take_stream,
    output logic                        take_high,
    output logic                        i_valid,
    output logic                        m_valid,
    output logic                        d_valid,
    output red_op_e                     d_opcode,
    output dtype_e                      d_dtype,
    output logic                        d_overwrite,
    output logic                        d_forward,
    output logic                        d_pad,
    output logic                        d_replay,
    output logic                        d_park_late,
    input  logic    [dp_lanes(CFG)-1:0] x_sbe,
    input  logic    [dp_lanes(CFG)-1:0] x_ded,
    input  logic    [dp_lanes(CFG)-1:0] x_park_sbe,
    input  logic    [dp_lanes(CFG)-1:0] x_park_ded,
    input  logic    [dp_lanes(CFG)-1:0] w_poison,

    // Completions, poison and events
    output logic      pend_valid,
    output pending_t  pend,
    output logic      poison_valid,
    input  logic      poison_ready,
    output slot_ref_t poison_ref,
    input  logic      evt_room,
    output logic      evt_valid,
    output cnt_evt_t  evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Contexts = 4;
  localparam int TagW = $clog2(Contexts);
  localparam int ReadStages = 3;
  localparam int LaneStages = 3;
  localparam int ReadToWrite = ReadStages + LaneStages + 1;

  // A row taken now pushes its poison op and ECC record at its X stage,
  // behind every row already between the take and X.
  localparam int TakeToX = 1 + ReadStages;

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
    logic              low_only;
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
    logic [SLOT_W-1:0] chunk_slot;
    logic [GEN_W-1:0]  chunk_gen;
    red_op_e           opcode;
    dtype_e            dtype;
    pkt_meta_t         meta;
    logic [SLOT_W-1:0] park_slot;
  } context_t;

  // ==========================================================================
  // Decision queue and row take
  // ==========================================================================

  logic                   cur_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The row count and the replay's own parking fields stay with the take
  decision_t              cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ ROW_W-1:0] cur_row;
  logic      [SLOT_W-1:0] head_park_slot;
  logic                   hold;
  logic                   take_last;
  logic                   take_pad;
  logic                   take_frame_err;
  logic                   take_low_only;
  logic                   first_issue;
  logic                   bound_late;
  logic                   cur_park_clear;
  logic                   head_park_clear;

  sbr_accum_take #(
      .CFG         (CFG),
      .decision_t  (decision_t),
      .buf_addr_t  (buf_addr_t),
      .replay_end_t(replay_end_t)
  ) u_take (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_last       (row_last),
      .row_pad        (row_pad),
      .row_frame_err  (row_frame_err),
      .row_high       (row_high),
      .row_entry_last (row_entry_last),
      .row_whole      (row_whole),
      .packet_retire  (packet_retire),
      .dec_valid      (dec_valid),
      .dec            (dec),
      .slot_gen       (slot_gen),
      .gen_write_valid(gen_write_valid),
      .gen_write_slot (gen_write_slot),
      .cur_valid      (cur_valid),
      .cur            (cur),
      .cur_row        (cur_row),
      .head_park_slot (head_park_slot),
      .hold           (hold),
      .take_issue     (take_issue),
      .take_stream    (take_stream),
      .take_high      (take_high),
      .take_last      (take_last),
      .take_pad       (take_pad),
      .take_frame_err (take_frame_err),
      .take_low_only  (take_low_only),
      .first_issue    (first_issue),
      .bound_late     (bound_late),
      .cur_park_clear (cur_park_clear),
      .head_park_clear(head_park_clear),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_low_only(rep_rd_low_only),
      .rep_offset_held(rep_offset_held),
      .rep_offset_want(rep_offset_want),
      .bld_offset_held(bld_offset_held),
      .rend_valid     (rend_valid),
      .rend_ready     (rend_ready),
      .rend           (rend)
  );

  // ==========================================================================
  // Packet contexts
  // ==========================================================================

  // One per packet with rows in the pipeline
  logic     [TagW-1:0] cur_tag;
  logic     [TagW-1:0] free_tag;
  logic     [TagW-1:0] issue_tag;
  context_t            ctx       [Contexts];

  assign issue_tag = first_issue ? free_tag : cur_tag;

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
          chunk_slot: cur.park ? cur.park_slot : cur.slot,
          chunk_gen: cur.park ? cur.park_gen : cur.gen,
          opcode: cur.opcode,
          dtype: cur.dtype,
          meta: cur.meta,
          park_slot: cur.park_slot
      };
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
        ctl_i.pad       <= take_pad;
        ctl_i.frame_err <= take_frame_err;
        ctl_i.low_only  <= take_low_only;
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
    rmw_rd_low_only  = ctl_i.valid && ctl_i.low_only;
    rmw_rd_addr      = '0;
    rmw_rd_addr.slot = ctl_i.slot;
    rmw_rd_addr.row  = ctl_i.row;
    rmw_wr_addr      = '0;
    rmw_wr_addr.slot = ctl_w.slot;
    rmw_wr_addr.row  = ctl_w.row;
  end

  // ==========================================================================
  // Parking slots still being written
  // ==========================================================================

  // A replay starts only once no row of its parking slot is left between
  // take and write, so every parked row has reached the macro before it is
  // read. The park can be the decision just ahead of a queued replay.
  logic slot_writing_cur;
  logic slot_writing_head;

  function automatic logic in_pipe(logic valid, logic [SLOT_W-1:0] ctl_slot,
                                   logic [SLOT_W-1:0] slot);
    return valid && (ctl_slot == slot);
  endfunction

  always_comb begin
    slot_writing_cur = in_pipe(ctl_i.valid, ctl_i.slot, cur.park_slot) ||
        in_pipe(ctl_m.valid, ctl_m.slot, cur.park_slot) ||
        in_pipe(ctl_d.valid, ctl_d.slot, cur.park_slot) || in_pipe(
        ctl_x.valid, ctl_x.slot, cur.park_slot) || in_pipe(ctl_w.valid, ctl_w.slot, cur.park_slot);
    slot_writing_head = in_pipe(ctl_i.valid, ctl_i.slot, head_park_slot) ||
        in_pipe(ctl_m.valid, ctl_m.slot, head_park_slot) ||
        in_pipe(ctl_d.valid, ctl_d.slot, head_park_slot) ||
        in_pipe(ctl_x.valid, ctl_x.slot, head_park_slot) ||
        in_pipe(ctl_w.valid, ctl_w.slot, head_park_slot);
    for (int s = 0; s < LaneStages; s++) begin
      slot_writing_cur = slot_writing_cur || in_pipe(ctl_p[s].valid, ctl_p[s].slot, cur.park_slot);
      slot_writing_head = slot_writing_head ||
          in_pipe(ctl_p[s].valid, ctl_p[s].slot, head_park_slot);
    end
  end

  assign cur_park_clear = !slot_writing_cur;
  assign head_park_clear = !slot_writing_head &&
      !(cur_valid && !cur.replay && cur.accept && (cur.slot == head_park_slot));

  // ==========================================================================
  // Lane control
  // ==========================================================================

  assign i_valid = ctl_i.valid;
  assign m_valid = ctl_m.valid;
  assign d_valid = ctl_d.valid;
  assign d_forward = ctl_d.forward;
  assign d_pad = ctl_d.pad;
  assign d_replay = ctl_d.replay;
  assign d_park_late = ctl_d.park_late;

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
  // Row outcome
  // ==========================================================================

  sbr_accum_outcome #(
      .CFG       (CFG),
      .pkt_meta_t(pkt_meta_t),
      .pending_t (pending_t),
      .slot_ref_t(slot_ref_t),
      .cnt_evt_t (cnt_evt_t),
      .TAKE_TO_X (TakeToX)
  ) u_outcome (
      .clk         (clk),
      .rst_n       (rst_n),
      .x_valid     (ctl_x.valid),
      .x_chunk_slot(ctx[ctl_x.tag].chunk_slot),
      .x_first     (ctl_x.first),
      .x_last      (ctl_x.last),
      .x_pad       (ctl_x.pad),
      .x_frame_err (ctl_x.frame_err),
      .x_forward   (ctl_x.forward),
      .x_replay    (ctl_x.replay),
      .x_overwrite (ctx[ctl_x.tag].overwrite),
      .x_chunk_gen (ctx[ctl_x.tag].chunk_gen),
      .x_group     (ctx[ctl_x.tag].meta.group),
      .x_seq       (ctx[ctl_x.tag].meta.seq),
      .x_sbe       (x_sbe),
      .x_ded       (x_ded),
      .x_park_sbe  (x_park_sbe),
      .x_park_ded  (x_park_ded),
      .w_valid     (ctl_w.valid),
      .w_first     (ctl_w.first),
      .w_last      (ctl_w.last),
      .w_frame_err (ctl_w.frame_err),
      .w_complete  (ctx[ctl_w.tag].complete),
      .w_slot      (ctx[ctl_w.tag].slot),
      .w_gen       (ctx[ctl_w.tag].gen),
      .w_meta      (ctx[ctl_w.tag].meta),
      .w_poison    (w_poison),
      .hold        (hold),
      .pend_valid  (pend_valid),
      .pend        (pend),
      .poison_valid(poison_valid),
      .poison_ready(poison_ready),
      .poison_ref  (poison_ref),
      .evt_room    (evt_room),
      .evt_valid   (evt_valid),
      .evt         (evt)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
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

  logic [Contexts-1:0] tag_busy;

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

  // Edges since reset, so that no $past reaches back across a short reset
  localparam int PastDepth = (RMW_LOOP > TakeToX + 2) ? RMW_LOOP : TakeToX + 2;

  logic [PastDepth-1:0] past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[PastDepth-2:0], 1'b1};
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_read_at_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_rd_valid |-> rmw_rd_addr.row[1:0] == phase);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[RMW_LOOP-1] |-> rmw_wr_valid == $past(
      rmw_rd_valid, RMW_LOOP
  ));

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[RMW_LOOP-1] && rmw_wr_valid |-> rmw_wr_addr == $past(
      rmw_rd_addr, RMW_LOOP
  ));

  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_wr_valid |-> rmw_wr_addr.row[1:0] == phase + RMW_WRITE_BANK);

  a_no_bank_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_rd_valid && rmw_wr_valid |-> rmw_rd_addr.row[1:0] != rmw_wr_addr.row[1:0]);

  // The parked word meets its row at X, from the read bound to its take
  a_parked_word_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[TakeToX] && ctl_x.valid && ctl_x.replay && !ctl_x.park_late |-> $past(
      rep_rd_valid, TakeToX + 1
  ) && $past(
      rep_rd_addr.slot, TakeToX + 1
  ) == ctx[ctl_x.tag].park_slot && $past(
      rep_rd_addr.row, TakeToX + 1
  ) == ctl_x.row);

  a_parked_word_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[TakeToX+1] && ctl_x.valid && ctl_x.replay && ctl_x.park_late |-> $past(
      rep_rd_valid, TakeToX + 2
  ) && $past(
      rep_rd_addr.slot, TakeToX + 2
  ) == ctx[ctl_x.tag].park_slot && $past(
      rep_rd_addr.row, TakeToX + 2
  ) == ctl_x.row);

  a_parking_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rep_rd_valid |-> !rep_slot_writing);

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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
