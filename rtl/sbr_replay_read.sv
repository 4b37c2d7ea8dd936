// ============================================================================
// sbr_replay_read.sv : parking row prefetch for child-order replays
// ============================================================================

module sbr_replay_read
  import sbr_pkg::*;
#(
    parameter type decision_t = sbr_pkg::decision_t,
    parameter type buf_addr_t = sbr_pkg::buf_addr_t,
    parameter int  ID_W       = 2
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] phase,

    // Current decision and the one queued behind it
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  cur_valid,
    input decision_t             cur,
    input logic      [ ID_W-1:0] cur_id,
    input logic      [ROW_W-1:0] cur_row,
    input logic                  cur_discard,
    input logic                  cur_park_clear,
    input logic                  cur_low_last,
    input logic                  head_valid,
    input decision_t             head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  head_park_clear,
    input logic                  head_low_last,

    // Prefetch due at its take this cycle
    output logic             bound_valid,
    output logic [ ID_W-1:0] bound_id,
    output logic [ROW_W-1:0] bound_row,
    output logic             bound_late,
    input  logic             bound_taken,

    // Buffer parking read
    output logic      rep_rd_valid,
    output buf_addr_t rep_rd_addr,
    output logic      rep_rd_low_only,

    // Result read offsets
    output logic [1:0] rep_offset_held,
    output logic       rep_offset_want,
    input  logic [1:0] bld_offset_held
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // A read made at offset A (phase + 2) is bound to the take one cycle later,
  // at offset B (phase + 3) two cycles later. The read itself leaves a flop one
  // cycle after its decision, so a decision looks Ahead = D + 1 cycles forward.
  localparam int Ahead = 3;
  localparam logic [1:0] HeldA = 2'b01;
  localparam logic [1:0] HeldB = 2'b10;

  // Longest run of the want flag. The builder holds one offset at a time, so
  // A is free at phase 2 while it reads on B. It starts nothing on B once a
  // phase 3 shows the flag, so after it moves to A, B is free at the next
  // phase 1. The bound does not depend on the packet length.
  localparam int OffsetWaitMax = 6;

  typedef struct packed {
    logic              valid;
    logic [ID_W-1:0]   id;
    logic [ROW_W-1:0]  row;
    logic              late;
    logic              low_only;
    logic [SLOT_W-1:0] slot;
  } fetch_t;

  // ==========================================================================
  // Offset claim
  // ==========================================================================

  // Offset A is claimed only at phase 2 and B only at phase 1, while the
  // builder starts on B at phase 0 and on A at phase 1, so the registered
  // masks always show a claim before the other side can make its own.
  logic         cur_open;
  logic         head_open;
  logic         fetch_busy;
  logic         want_offset;
  logic   [1:0] held_q;
  logic   [1:0] held_next;
  logic         want_q;
  logic         late;
  logic   [1:0] lead;
  fetch_t       fetch       [Ahead];
  // The read keeps the whole entry; only slot and row reach the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_t       read_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cur_open = cur_valid && cur.replay && !cur_discard;
  assign head_open = head_valid && head.replay && head.accept;
  assign fetch_busy = fetch[0].valid || fetch[1].valid || fetch[2].valid || read_q.valid;
  assign want_offset = cur_open || head_open || fetch_busy;

  always_comb begin
    held_next = held_q;
    if (held_q == '0) begin
      if (want_offset && phase == 2'd2 && !bld_offset_held[0]) begin
        held_next = HeldA;
      end else if (want_offset && phase == 2'd1 && !bld_offset_held[1]) begin
        held_next = HeldB;
      end
    end else if (!want_offset) begin
      held_next = '0;
    end
  end

  // The want flag stops the builder's starts on B, so a builder that
  // alternates offsets back to back cannot keep a replay waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      want_q <= 1'b0;
    end else begin
      held_q <= held_next;
      want_q <= want_offset && (held_next == '0);
    end
  end

  assign rep_offset_held = held_q;
  assign rep_offset_want = want_q;
  assign late = held_q[1];
  assign lead = late ? 2'd3 : 2'd2;

  // ==========================================================================
  // Next row to fetch
  // ==========================================================================

  // The chain continues from the newest prefetch, whose take is the cycle
  // before the one being fetched for. With no chain, the first untaken row
  // of an open replay is next, or row 0 of a queued replay once the
  // decision ahead is sure to be finished in time.
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_t              newest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                chained;
  logic                on_cur;
  logic                on_head;
  logic                past_last;
  logic   [ ROW_W-1:0] cand_row;
  logic   [  ID_W-1:0] cand_id;
  logic                cand_ok;
  logic   [   ROW_W:0] ahead_rows;
  logic   [       1:0] ahead_wait;
  logic                ahead_done;
  logic   [ ROW_W-1:0] cand_last;
  logic   [SLOT_W-1:0] cand_slot;
  logic                cand_low_only;
  logic                aligned;
  logic                insert;
  logic                slip;

  assign newest = late ? fetch[2] : fetch[1];
  assign chained = newest.valid;

  // An accepted packet ahead takes its remaining rows at consecutive cycles
  // from the next phase of its current row. Row 0 behind it can be fetched
  // once its last take falls before the fetched take, if every row comes in
  // time; a packet that pauses makes the fetch slip.
  assign ahead_rows = {1'b0, cur.last_row} - {1'b0, cur_row} + 1'b1;
  assign ahead_wait = cur_row[1:0] - 2'd1 - phase;
  assign ahead_done = !cur_valid || (cur.replay && cur_discard) ||
      (!cur.replay && cur.accept && !cur_discard &&
       ({3'b000, ahead_wait} + ahead_rows <= {3'b000, lead}));

  always_comb begin
    on_cur    = 1'b0;
    on_head   = 1'b0;
    cand_row  = '0;
    cand_id   = cur_id + 1'b1;
    past_last = 1'b0;
    if (chained) begin
      if (newest.id == cur_id) begin
        past_last = (newest.row == cur.last_row);
        on_cur    = !past_last;
        on_head   = past_last;
        cand_row  = past_last ? '0 : newest.row + 1'b1;
        cand_id   = past_last ? cur_id + 1'b1 : cur_id;
      end else if (newest.id == cur_id + 1'b1) begin
        on_head  = (newest.row != head.last_row);
        cand_row = newest.row + 1'b1;
      end
    end else if (cur_open) begin
      on_cur   = 1'b1;
      cand_row = cur_row;
      cand_id  = cur_id;
    end else begin
      on_head = ahead_done;
    end
  end

  assign cand_ok = on_cur ? cur_open && cur_park_clear : on_head && head_open && head_park_clear;
  assign cand_slot = on_cur ? cur.park_slot : head.park_slot;
  assign cand_last = on_cur ? cur.last_row : head.last_row;
  assign cand_low_only = (cand_row == cand_last) && (on_cur ? cur_low_last : head_low_last);

  // The row's bank must be the one read at the next cycle's offset
  assign aligned = (cand_row[1:0] == phase + lead + 2'd1);

  assign slip = fetch[0].valid && !bound_taken;
  assign insert = (held_q != '0) && cand_ok && aligned && (cand_row <= cand_last) && !slip;

  // ==========================================================================
  // Prefetches in flight
  // ==========================================================================

  // Entry k is bound to the take k cycles from now. A slipped take flushes
  // every prefetch behind it, because each is bound to a take that now
  // cannot happen; the rows are read again at their next phase.
  fetch_t fetch_in;

  always_comb begin
    fetch_in          = '0;
    fetch_in.valid    = insert;
    fetch_in.id       = cand_id;
    fetch_in.row      = cand_row;
    fetch_in.late     = late;
    fetch_in.low_only = cand_low_only;
    fetch_in.slot     = cand_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < Ahead; k++) begin
        fetch[k] <= '0;
      end
      read_q <= '0;
    end else begin
      if (slip) begin
        for (int k = 0; k < Ahead; k++) begin
          fetch[k] <= '0;
        end
      end else begin
        fetch[0] <= fetch[1];
        fetch[1] <= late ? fetch[2] : fetch_in;
        fetch[2] <= late ? fetch_in : '0;
      end
      read_q <= fetch_in;
      read_q.valid <= insert;
    end
  end

  assign bound_valid = fetch[0].valid;
  assign bound_id    = fetch[0].id;
  assign bound_row   = fetch[0].row;
  assign bound_late  = fetch[0].late;

  always_comb begin
    rep_rd_valid     = read_q.valid;
    rep_rd_addr      = '0;
    rep_rd_addr.slot = read_q.slot;
    rep_rd_addr.row  = read_q.row;
    rep_rd_low_only  = read_q.valid && read_q.low_only;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [1:0] read_offset;
  logic [3:0] wait_cycles;

  assign read_offset = rep_rd_addr.row[1:0] - phase;

  // Cycles the want flag has been up before this one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= '0;
    end else if (!want_q) begin
      wait_cycles <= '0;
    end else if (wait_cycles != '1) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_offset_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(held_q));

  a_offset_not_builders :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q & bld_offset_held) == '0);

  a_claim_phase :
  assert property (@(posedge clk) disable iff (!rst_n) held_q != '0 && $past(
      held_q
  ) == '0 |-> (held_q == HeldA && $past(
      phase
  ) == 2'd2) || (held_q == HeldB && $past(
      phase
  ) == 2'd1));

  a_offset_steady :
  assert property (@(posedge clk) disable iff (!rst_n) held_q != '0 && $past(
      held_q
  ) != '0 |-> held_q == $past(
      held_q
  ));

  a_read_on_held_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_rd_valid |-> (read_offset == RESULT_READ_BANK_A && held_q == HeldA) ||
      (read_offset == RESULT_READ_BANK_B && held_q == HeldB));

  a_fetch_late_matches :
  assert property (@(posedge clk) disable iff (!rst_n) fetch[0].valid |-> fetch[0].late == late);

  a_want_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) want_q |-> held_q == '0);

  a_offset_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) want_q |-> 32'(wait_cycles) < OffsetWaitMax);

  a_chain_rows_known :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> !$isunknown(
      {cand_slot, cand_row}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
