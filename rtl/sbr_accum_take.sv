// ============================================================================
// sbr_accum_take.sv : accumulator decision queue, row take and replay ends
// ============================================================================

module sbr_accum_take
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG          = SBR_CFG,
    parameter type      decision_t   = sbr_pkg::decision_t,
    parameter type      buf_addr_t   = sbr_pkg::buf_addr_t,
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

    // Current decision and its take
    output logic                     cur_valid,
    output decision_t                cur,
    output logic      [   ROW_W-1:0] cur_row,
    output logic      [  SLOT_W-1:0] head_park_slot,
    input  logic                     hold,
    output logic                     take_issue,
    output logic      [STREAM_W-1:0] take_stream,
    output logic                     take_high,
    output logic                     take_last,
    output logic                     take_pad,
    output logic                     take_frame_err,
    output logic                     take_low_only,
    output logic                     first_issue,
    output logic                     bound_late,

    // Parking slots clear of rows still to be written
    input logic cur_park_clear,
    input logic head_park_clear,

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
    output replay_end_t rend
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int DecW = $bits(decision_t);
  localparam int DecCountW = $clog2(DEC_QUEUE_DEPTH + 1);
  localparam int IdW = 2;
  localparam int RendW = $bits(replay_end_t);

  // ==========================================================================
  // Decision queues
  // ==========================================================================

  // One queue in issue order at one stream. At two streams each stream and
  // the replays have their own, and the oldest decision that is ready starts.
  logic                     load;
  logic                     dec_empty;
  logic                     dec_pop;
  logic                     dec_bypass;
  decision_t                dec_head;
  decision_t                dec_next;
  logic                     head_valid;
  logic                     next_stale;
  logic      [STREAM_W-1:0] port;

  if (CFG.STREAMS == 1) begin : g_one_queue
    logic                 dec_full;
    logic                 dec_push;
    logic [DecCountW-1:0] dec_count;
    logic [     DecW-1:0] dec_head_bits;

    assign dec_push = dec_valid && !dec_bypass;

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

    assign dec_head   = decision_t'(dec_head_bits);
    assign dec_bypass = load && dec_empty && dec_valid;
    assign dec_next   = dec_empty ? dec : dec_head;
    assign head_valid = !dec_empty;

    // At one stream the headers that arrive while a decision waits here are
    // bounded by the ingress credits, far fewer than the generation range
    // needs to wrap, so the current decision's own check is enough.
    assign next_stale = 1'b0;

    // Whole packets and generation writes matter only to the two-stream pick
    /* verilator lint_off UNUSEDSIGNAL */
    logic whole_unused;
    assign whole_unused = ^{row_whole[0], gen_write_valid, gen_write_slot[0], gen_write_slot[1]};
    /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */
    a_decision_never_lost :
    assert property (@(posedge clk) disable iff (!rst_n) dec_push |-> !dec_full);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end else begin : g_stream_queues
    logic      next_valid;
    logic      replay_next;
    decision_t replay_head;
    logic      port_busy   [CFG.STREAMS];

    always_comb begin
      for (int s = 0; s < CFG.STREAMS; s++) begin
        port_busy[s] = cur_valid && !cur.replay && (32'(port) == s);
      end
    end

    sbr_accum_dispatch #(
        .CFG       (CFG),
        .decision_t(decision_t)
    ) u_dispatch (
        .clk            (clk),
        .rst_n          (rst_n),
        .dec_valid      (dec_valid),
        .dec            (dec),
        .slot_gen       (slot_gen),
        .gen_write_valid(gen_write_valid),
        .gen_write_slot (gen_write_slot),
        .row_whole      (row_whole),
        .port_busy      (port_busy),
        .next_valid     (next_valid),
        .next           (dec_next),
        .next_stale     (next_stale),
        .next_pop       (dec_pop),
        .replay_next    (replay_next),
        .replay_head    (replay_head)
    );

    // The replay reader looks at the replay head only while it is the pick
    assign dec_empty  = !next_valid;
    assign dec_bypass = 1'b0;
    assign dec_head   = replay_head;
    assign head_valid = replay_next;
  end

  // The take counts datapath rows, so the last row is converted once
  logic      cur_low_last;
  decision_t head_dp;
  decision_t next_dp;
  logic      head_low_last;
  logic      next_low_last;

  always_comb begin
    head_dp          = dec_head;
    head_dp.last_row = dp_last_row(CFG, dec_head.last_row);
    next_dp          = dec_next;
    next_dp.last_row = dp_last_row(CFG, dec_next.last_row);
    head_low_last    = (CFG.STREAMS > 1) && !dec_head.last_row[0];
    next_low_last    = (CFG.STREAMS > 1) && !dec_next.last_row[0];
  end

  assign head_park_slot = dec_head.park_slot;

  // ==========================================================================
  // Row pairing and issue
  // ==========================================================================

  // Rows of the current decision are taken one cycle ahead of their read,
  // so the row is taken when the next phase matches its bank. The slot
  // generation is checked in the same cycle; the slot quarantine covers the
  // extra cycle.
  logic [  IdW-1:0] cur_id;
  logic             cur_stale;
  logic             gen_match;
  logic             phase_due;
  logic             discard;
  logic             row_take;
  logic             rep_take;
  logic             take;
  logic             rep_finish;
  logic             finish;
  logic             bound_valid;
  logic [  IdW-1:0] bound_id;
  logic [ROW_W-1:0] bound_row;
  logic             bound_match;
  logic             port_valid;
  logic             port_last;
  logic             port_take;

  assign gen_match = (slot_gen[cur.slot[SlotBits-1:0]] == cur.gen);
  assign phase_due = (cur_row[1:0] == phase + 2'd1);
  assign discard = !cur.accept || cur_stale;

  // The generation compare gates only the issue, never row_ready, so the
  // 1,024-way generation mux stays off the ingress handshake. A row of a
  // packet that went stale still waits for its phase before it is dropped.
  assign port = (CFG.STREAMS > 1) ? cur.stream : '0;
  assign port_valid = row_valid[port];
  assign port_last = row_last[port];
  assign port_take = cur_valid && !cur.replay && (discard || (phase_due && !hold));
  assign row_take = port_valid && port_take;

  always_comb begin
    for (int s = 0; s < CFG.STREAMS; s++) begin
      row_ready[s] = port_take && (32'(port) == s);
    end
  end

  assign take_stream = port;
  assign take_pad = !cur.replay && (row_pad[port] || row_frame_err[port]);
  assign take_frame_err = !cur.replay && row_frame_err[port];
  assign take_low_only = cur_low_last && (cur_row == cur.last_row);

  // A replay takes its own rows, each only with the parking row prefetched
  // for exactly this take. It ends at once when refused or stale, and a
  // generation lost at a take drops that row as for a packet.
  assign bound_match = bound_valid && (bound_id == cur_id) && (bound_row == cur_row);
  assign rep_take = cur_valid && cur.replay && !discard && phase_due && !hold && bound_match;
  assign rep_finish = cur_valid && cur.replay && (discard || (rep_take && take_last));

  assign take = row_take || rep_take;
  assign take_last = cur.replay ? (cur_row == cur.last_row) : port_last;
  assign take_issue = take && !discard && gen_match;
  assign take_high = row_high[port] && !cur.replay;
  assign first_issue = take_issue && (cur_row == '0);
  assign finish = (row_take && port_last) || rep_finish;

  assign load = !cur_valid || finish;
  assign dec_pop = load && !dec_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid    <= 1'b0;
      cur          <= '0;
      cur_id       <= '0;
      cur_row      <= '0;
      cur_stale    <= 1'b0;
      cur_low_last <= 1'b0;
    end else if (load) begin
      cur_valid <= !dec_empty || dec_bypass;
      cur_row   <= '0;
      cur_stale <= !dec_empty && next_stale;
      if (!dec_empty || dec_bypass) begin
        cur_id       <= cur_id + 1'b1;
        cur          <= next_dp;
        cur_low_last <= next_low_last;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < CFG.STREAMS; s++) begin
        packet_retire[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < CFG.STREAMS; s++) begin
        packet_retire[s] <= row_take && port_last && (32'(port) == s);
      end
    end
  end

  // ==========================================================================
  // Replay reads
  // ==========================================================================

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
      .cur_low_last   (cur_low_last),
      .head_valid     (head_valid),
      .head           (head_dp),
      .head_park_clear(head_park_clear),
      .head_low_last  (head_low_last),
      .bound_valid    (bound_valid),
      .bound_id       (bound_id),
      .bound_row      (bound_row),
      .bound_late     (bound_late),
      .bound_taken    (rep_take),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_low_only(rep_rd_low_only),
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

  assign rend_valid = !rend_empty;
  assign rend       = replay_end_t'(rend_head_bits);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Replays held in the queues or the take, and replay credits still out
  // until op issue pops the end
  logic [DecCountW:0] replays_held;
  logic [DecCountW:0] replays_out;
  logic               dec_replay_in;
  logic               high_taken;
  logic               last_taken;
  logic               rend_pop;

  assign high_taken = row_take && row_high[port];
  assign last_taken = row_take && port_last;
  assign dec_replay_in = dec_valid && dec.replay;
  assign rend_pop = rend_valid && rend_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replays_held <= '0;
      replays_out  <= '0;
    end else begin
      replays_held <= replays_held + (DecCountW + 1)'(dec_replay_in) - (DecCountW + 1)'(rend_push);
      replays_out  <= replays_out + (DecCountW + 1)'(dec_replay_in) - (DecCountW + 1)'(rend_pop);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  if (CFG.STREAMS == 1) begin : g_one_stream_checks
    // Decisions held: queued plus the current one, less the replays
    logic [DecCountW:0] held;
    logic [DecCountW:0] headers_held;

    assign held = (DecCountW + 1)'(g_one_queue.dec_count) + (DecCountW + 1)'(cur_valid);
    assign headers_held = held - replays_held;

    // FP8 rows alternate low and high halves of one beat; replay rows are
    // whole parked rows and take no part
    logic low_open;
    logic high_due;

    assign high_due = is_fp8(cur.dtype) && cur_row[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_open <= 1'b0;
      end else if (row_take) begin
        low_open <= !row_high[port] && !port_last && is_fp8(cur.dtype);
      end
    end

    a_header_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(headers_held) <= PACKET_CREDITS);

    a_high_after_low :
    assert property (@(posedge clk) disable iff (!rst_n) high_taken |-> low_open);

    a_low_then_high :
    assert property (@(posedge clk) disable iff (!rst_n) row_take && low_open |-> row_high[port]);

    a_high_on_odd_row :
    assert property (@(posedge clk) disable iff (!rst_n) row_take |-> row_high[port] == high_due);
  end else begin : g_stream_checks
    // Every row of a started packet is already in its stream's queue
    a_whole_packet_rows :
    assert property (@(posedge clk) disable iff (!rst_n) cur_valid && !cur.replay |-> port_valid);

    a_one_entry_per_double_row :
    assert property (@(posedge clk) disable iff (!rst_n) !high_taken);

    a_rows_on_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_take |-> row_ready[port] && !row_ready[CFG.STREAMS-1-32'(port)]);
  end

  a_replay_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(replays_out) <= REPLAY_CREDITS);

  a_rows_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> port_last == (cur_row == cur.last_row));

  a_frame_err_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take && row_frame_err[port] |-> port_last);

  a_last_row_from_last_entry :
  assert property (@(posedge clk) disable iff (!rst_n) last_taken |-> row_entry_last[port]);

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
      cur_valid && cur.replay |-> !port_take && !row_take);

  a_replay_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid && cur.replay && cur.accept |->
      cur.park_valid && !cur.overwrite && cur.opcode == RED_SUM && 32'(cur.park_slot) < CFG.SLOTS);

  a_parking_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_take |-> slot_gen[cur.park_slot[SlotBits-1:0]] == cur.park_gen);

  // Edges since reset, so that no $past reaches back across a short reset
  logic [2-1:0] past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[2-2:0], 1'b1};
    end
  end

  // A take uses only the parking row prefetched for it, exactly D cycles before
  a_take_bound_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[0] && rep_take && !bound_late |-> $past(
      rep_rd_valid, 1
  ) && $past(
      rep_rd_addr.slot, 1
  ) == cur.park_slot && $past(
      rep_rd_addr.row, 1
  ) == cur_row);

  a_take_bound_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[1] && rep_take && bound_late |-> $past(
      rep_rd_valid, 2
  ) && $past(
      rep_rd_addr.slot, 2
  ) == cur.park_slot && $past(
      rep_rd_addr.row, 2
  ) == cur_row);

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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
