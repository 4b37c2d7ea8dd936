// ============================================================================
// sbr_ingress_rows.sv : ingress payload queue, row credits and row port
// ============================================================================

module sbr_ingress_rows
  import sbr_pkg::*;
#(
    parameter  sbr_cfg_t CFG       = SBR_CFG,
    parameter  int       CREDITS   = ROW_CREDITS,
    localparam int       RowCountW = $clog2(CREDITS + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       beat,
    input  logic [CFG.STREAM_BITS-1:0] beat_data,
    input  logic                       beat_high,
    input  logic                       push,
    input  logic                       push_pad,
    input  logic [          ROW_W-1:0] push_extra,
    input  logic                       push_last,
    input  logic                       push_frame_err,
    input  logic                       push_fp8,
    input  logic                       push_single_end,
    input  logic [      RowCountW-1:0] charge_rows,
    input  logic [      RowCountW-1:0] push_owed,
    output logic                       room_one,
    output logic                       room_two,
    output logic                       owed_pending,
    output logic                       pay_full,
    input  logic                       hdr_pop,
    output logic                       row_valid,
    input  logic                       row_ready,
    output logic [   dp_bits(CFG)-1:0] row_data,
    output logic                       row_last,
    output logic                       row_pad,
    output logic                       row_frame_err,
    output logic                       row_high,
    output logic                       row_entry_last,
    output logic                       row_whole
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam bit Pair = (CFG.STREAMS > 1);
  localparam int BeatW = CFG.STREAM_BITS;
  localparam int DataW = dp_bits(CFG);
  localparam int PayloadDepth = CREDITS;
  localparam int PayloadAddrW = $clog2(PayloadDepth);
  localparam int PayloadCountW = $clog2(PayloadDepth + 1);
  localparam int StageDepth = 2;
  localparam int StageCountW = $clog2(StageDepth + 1);
  localparam int AheadW = $clog2(PACKET_CREDITS + 1) + 1;

  // One queue entry is one datapath row: a stream beat at one stream, and at
  // two streams two beats (low half first) or one FP8 beat in the low half.
  // An entry can stand for further padded entries after its own, so a packet
  // that ends early is padded at the row port and never holds the stream. An
  // FP8 entry at one stream gives two rows, except a last beat that carries
  // only the packet's odd last row.
  typedef struct packed {
    logic [DataW-1:0] data;
    logic             pad;
    logic [ROW_W-1:0] extra;
    logic             last;
    logic             frame_err;
    logic             fp8;
    logic             single_end;
  } row_entry_t;

  localparam int EntryW = $bits(row_entry_t);

  // A header-only packet owes every row of the largest payload at once
  if (CREDITS < dp_rows(CFG) || CREDITS < 2) begin : g_credit_check
    $error("row credits do not cover the rows of the largest payload");
  end

  // ==========================================================================
  // Row credits
  // ==========================================================================

  // A payload beat is charged its rows when it is accepted, and at two
  // streams an entry is charged by the beat that opens it. The padded rows
  // of a packet that ends early are owed instead and charged at once when
  // enough credits are free. Admission stops while rows are owed, so the
  // credits free up before the padded entry reaches the row port.
  logic [RowCountW-1:0] credits_used;
  logic [RowCountW-1:0] credits_free;
  logic [RowCountW-1:0] owed_rows;
  logic                 owed_charge;
  logic [RowCountW-1:0] charged_rows;
  logic                 row_take;

  assign credits_free = RowCountW'(CREDITS) - credits_used;
  assign owed_pending = (owed_rows != '0);
  assign owed_charge = owed_pending && (credits_free >= owed_rows);
  assign charged_rows = charge_rows + (owed_charge ? owed_rows : '0);
  assign room_one = (credits_used < RowCountW'(CREDITS));
  assign room_two = (credits_used < RowCountW'(CREDITS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
      owed_rows    <= '0;
    end else begin
      credits_used <= credits_used + charged_rows - RowCountW'(row_take);
      if (push && (push_owed != '0)) begin
        owed_rows <= push_owed;
      end else if (owed_charge) begin
        owed_rows <= '0;
      end
    end
  end

  // ==========================================================================
  // Payload queue
  // ==========================================================================

  logic                    pay_pop;
  logic                    pay_empty;
  logic       [EntryW-1:0] pay_rdata;
  row_entry_t              pay_out;

  function automatic logic [PayloadAddrW-1:0] payload_next(logic [PayloadAddrW-1:0] ptr);
    return (32'(ptr) == PayloadDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Entries wait in a 1R1W RAM and move into a two-entry show-ahead stage.
  // A read is issued only when the stage has room for it once the RAM data
  // arrives a cycle later, counting this cycle's pop, which keeps one entry
  // per cycle.
  //
  // The write is registered, so no s_axis pin reaches the RAM in its own
  // cycle. The count takes an entry when it is accepted, and the entry in the
  // write register is not read before it lands.
  logic                           write_valid;
  row_entry_t                     write_entry;
  logic       [PayloadCountW-1:0] ram_count;
  logic                           ram_readable;
  logic       [ PayloadAddrW-1:0] ram_wr_ptr;
  logic       [ PayloadAddrW-1:0] ram_rd_ptr;
  logic                           ram_read;
  logic                           ram_read_pending;
  logic       [       EntryW-1:0] ram_read_data;
  logic                           stage_full;
  logic       [  StageCountW-1:0] stage_count;
  logic       [    StageCountW:0] stage_after_pop;

  assign pay_full = (ram_count == PayloadCountW'(PayloadDepth));
  assign stage_after_pop = {1'b0, stage_count} + (StageCountW+1)'(ram_read_pending) -
                           (StageCountW+1)'(pay_pop);
  assign ram_readable = (ram_count > PayloadCountW'(write_valid));
  assign ram_read = ram_readable && (stage_after_pop < (StageCountW + 1)'(StageDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_ptr       <= '0;
      ram_rd_ptr       <= '0;
      ram_count        <= '0;
      ram_read_pending <= 1'b0;
      write_valid      <= 1'b0;
    end else begin
      write_valid <= push;
      if (write_valid) begin
        ram_wr_ptr <= payload_next(ram_wr_ptr);
      end
      if (ram_read) begin
        ram_rd_ptr <= payload_next(ram_rd_ptr);
      end
      if (push != ram_read) begin
        ram_count <= push ? ram_count + 1'b1 : ram_count - 1'b1;
      end
      ram_read_pending <= ram_read;
    end
  end

  // The data field takes every accepted beat, so the padded entry of a
  // header-only packet, written a cycle after its beat, still holds the data
  // of a beat that was sent. At two streams the high half also takes every
  // beat, so the unused high half of an odd packet's last entry is known.
  always_ff @(posedge clk) begin
    if (beat && !beat_high) begin
      write_entry.data[BeatW-1:0] <= beat_data;
    end
    if (Pair && beat) begin
      write_entry.data[DataW-1:DataW-BeatW] <= beat_data;
    end
    if (push) begin
      write_entry.pad        <= push_pad;
      write_entry.extra      <= push_extra;
      write_entry.last       <= push_last;
      write_entry.frame_err  <= push_frame_err;
      write_entry.fp8        <= push_fp8;
      write_entry.single_end <= push_single_end;
    end
  end

  sbr_ram_1r1w #(
      .WIDTH(EntryW),
      .DEPTH(PayloadDepth)
  ) u_payload_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(ram_rd_ptr),
      .rd_data(ram_read_data),
      .wr_en  (write_valid),
      .wr_addr(ram_wr_ptr),
      .wr_data(write_entry)
  );

  // Two stage halves at two streams, so neither holds more flops than the
  // flow takes as one array
  localparam int StageHighW = (EntryW > 2 * BeatW) ? BeatW : 0;
  localparam int StageLowW = EntryW - StageHighW;

  sbr_fifo #(
      .WIDTH(StageLowW),
      .DEPTH(StageDepth)
  ) u_payload_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ram_read_pending),
      .wdata(ram_read_data[StageLowW-1:0]),
      .full (stage_full),
      .pop  (pay_pop),
      .rdata(pay_rdata[StageLowW-1:0]),
      .empty(pay_empty),
      .count(stage_count)
  );

  if (StageHighW > 0) begin : g_stage_high
    logic                   high_full;
    logic                   high_empty;
    logic [StageCountW-1:0] high_count;

    sbr_fifo #(
        .WIDTH(StageHighW),
        .DEPTH(StageDepth)
    ) u_payload_stage_high (
        .clk  (clk),
        .rst_n(rst_n),
        .push (ram_read_pending),
        .wdata(ram_read_data[EntryW-1:StageLowW]),
        .full (high_full),
        .pop  (pay_pop),
        .rdata(pay_rdata[EntryW-1:StageLowW]),
        .empty(high_empty),
        .count(high_count)
    );

`ifndef SYNTHESIS
    a_stage_halves_together :
    assert property (@(posedge clk) disable iff (!rst_n)
        (high_count == stage_count) && (high_full == stage_full) && (high_empty == pay_empty));
`endif
  end

  assign pay_out = row_entry_t'(pay_rdata);

  // ==========================================================================
  // Row port
  // ==========================================================================

  logic [ ROW_W-1:0] pad_index;
  logic              high;
  logic              final_beat;
  logic              beat_done;
  logic              entry_done;
  logic [AheadW-1:0] hdr_ahead;

  // Rows follow their header: they are shown only once the header of the
  // packet at the queue head has been taken by op issue. At one stream the
  // whole beat is shown for both rows of an FP8 beat, and the lanes select
  // the half. At two streams every entry is one take.
  assign row_valid = !pay_empty && (hdr_ahead != '0);
  assign final_beat = (pad_index == pay_out.extra);
  assign beat_done = Pair || !pay_out.fp8 || high || (final_beat && pay_out.single_end);
  assign entry_done = final_beat && beat_done;
  assign row_data = pay_out.data;
  assign row_pad = pay_out.pad || (pad_index != '0);
  assign row_last = pay_out.last && entry_done;
  assign row_frame_err = pay_out.frame_err && entry_done;
  assign row_high = high;
  assign row_entry_last = pay_out.last;

  assign row_take = row_valid && row_ready;
  assign pay_pop = row_take && entry_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_index <= '0;
      high      <= 1'b0;
    end else if (row_take) begin
      high <= !beat_done;
      if (beat_done) begin
        pad_index <= entry_done ? '0 : pad_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_ahead <= '0;
    end else if (hdr_pop != (row_take && row_last)) begin
      hdr_ahead <= hdr_pop ? hdr_ahead + 1'b1 : hdr_ahead - 1'b1;
    end
  end

  // ==========================================================================
  // Whole packets
  // ==========================================================================

  // A packet counts as whole two cycles after its last entry is written to
  // the RAM. By then every entry of it is in the stage or readable behind
  // it, so the stage delivers the packet at one entry per cycle from its
  // first take on. Packets become whole in queue order, so the count says
  // whether the packet at the head is whole.
  logic              landed_last;
  logic [AheadW-1:0] whole_count;
  logic              whole_end;

  assign whole_end = row_take && row_last;
  assign row_whole = (whole_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_last <= 1'b0;
      whole_count <= '0;
    end else begin
      landed_last <= write_valid && write_entry.last;
      if (landed_last != whole_end) begin
        whole_count <= landed_last ? whole_count + 1'b1 : whole_count - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // Rows taken from the entry at the head, counted apart from the port state
  localparam int EntryRowsW = ROW_W + 2;

  logic [EntryRowsW-1:0] entry_rows;
  logic [EntryRowsW-1:0] entry_rows_taken;
  logic                  last_take_low;
  logic                  last_take_popped;

  assign entry_rows = (!Pair && pay_out.fp8) ?
      (EntryRowsW'(pay_out.extra) + 1'b1) * 2 - EntryRowsW'(pay_out.single_end) :
      EntryRowsW'(pay_out.extra) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_rows_taken <= '0;
      last_take_low    <= 1'b0;
      last_take_popped <= 1'b0;
    end else if (row_take) begin
      entry_rows_taken <= pay_pop ? '0 : entry_rows_taken + 1'b1;
      last_take_low    <= !row_high;
      last_take_popped <= pay_pop;
    end
  end

  // Waived because the disable iff terms are the only synchronous use of
  // rst_n, which the linter reports as a mixed reset.
  /* verilator lint_off SYNCASYNCNET */
  a_row_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits_used <= RowCountW'(CREDITS));

  a_row_credit_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> (RowCountW+1)'(credits_used) + (RowCountW+1)'(owed_charge ? owed_rows : '0) != '0);

  a_row_credit_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
      (RowCountW+1)'(credits_used) + (RowCountW+1)'(charge_rows) + (RowCountW+1)'(owed_charge ? owed_rows : '0) <=
      (RowCountW+1)'(CREDITS));

  a_owed_once :
  assert property (@(posedge clk) disable iff (!rst_n) push && push_owed != '0 |-> !owed_pending);

  a_charge_rows :
  assert property (@(posedge clk) disable iff (!rst_n) charge_rows <= RowCountW'(Pair ? 1 : 2));

  // At two streams the beat that closes an entry may have been charged for
  // at the beat that opened it
  if (!Pair) begin : g_push_charged
    a_push_charged :
    assert property (@(posedge clk) disable iff (!rst_n)
        push |-> charge_rows != '0 || push_owed != '0);
  end

  a_payload_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !pay_full);

  a_payload_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= PayloadCountW'(PayloadDepth));

  a_payload_write_lands_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && write_valid |-> ram_rd_ptr != ram_wr_ptr);

  a_payload_stage_push :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read_pending |-> !stage_full);

  a_pad_within_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pad_index != '0 |-> !pay_empty && pay_out.last && pad_index <= pay_out.extra);

  a_single_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pay_empty && pay_out.single_end |-> pay_out.fp8 && pay_out.last);

  a_entry_pop_after_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> pay_pop == (entry_rows_taken + 1'b1 == entry_rows));

  a_high_fp8_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_high |-> pay_out.fp8 && !Pair);

  a_high_after_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take && row_high |-> last_take_low && !last_take_popped);

  a_last_row_on_last_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take && row_last |-> row_entry_last && pay_pop);

  a_last_entry_ends_packet :
  assert property (@(posedge clk) disable iff (!rst_n) pay_pop && pay_out.last |-> row_last);

  a_frame_err_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_frame_err |-> row_last);

  // A whole packet leaves the port at one row per take, with no gap
  logic whole_taking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_taking <= 1'b0;
    end else if (row_take) begin
      whole_taking <= row_whole && !row_last;
    end
  end

  a_whole_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) whole_taking |-> row_valid);

  a_whole_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) row_take && row_last |-> row_whole);

  a_whole_stays :
  assert property (@(posedge clk) disable iff (!rst_n) row_whole && !whole_end |=> row_whole);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
