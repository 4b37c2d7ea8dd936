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

    // Payload rows
    input  logic row_valid,
    output logic row_ready,
    input  logic row_last,
    input  logic row_frame_err,
    input  logic row_high,
    input  logic row_entry_last,
    output logic packet_retire,

    // Header decisions
    input logic                  dec_valid,
    input decision_t             dec,
    input logic      [GEN_W-1:0] slot_gen [CFG.SLOTS],

    // Current decision and its take
    output logic                   cur_valid,
    output decision_t              cur,
    output logic      [ ROW_W-1:0] cur_row,
    output logic      [SLOT_W-1:0] head_park_slot,
    input  logic                   hold,
    output logic                   take_issue,
    output logic                   take_high,
    output logic                   take_last,
    output logic                   first_issue,
    output logic                   bound_late,

    // Parking slots clear of rows still to be written
    input logic cur_park_clear,
    input logic head_park_clear,

    // Buffer parking reads and result read offsets
    output logic            rep_rd_valid,
    output buf_addr_t       rep_rd_addr,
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
  logic             load;
  logic             bound_valid;
  logic [  IdW-1:0] bound_id;
  logic [ROW_W-1:0] bound_row;
  logic             bound_match;

  assign gen_match = (slot_gen[cur.slot[SlotBits-1:0]] == cur.gen);
  assign phase_due = (cur_row[1:0] == phase + 2'd1);
  assign discard = !cur.accept || cur_stale;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_retire <= 1'b0;
    end else begin
      packet_retire <= row_take && row_last;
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

  assign rend_valid = !rend_empty;
  assign rend       = replay_end_t'(rend_head_bits);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Decisions held: queued plus the current one, split into headers and
  // replays. A replay's credit is out until op issue pops its end.
  logic [DecCountW:0] held;
  logic [DecCountW:0] replays_held;
  logic [DecCountW:0] headers_held;
  logic [DecCountW:0] replays_out;
  logic               dec_replay_in;
  logic               rend_pop;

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

  /* verilator lint_off SYNCASYNCNET */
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
