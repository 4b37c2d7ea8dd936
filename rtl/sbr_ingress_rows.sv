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
    input  logic                       push,
    input  logic                       push_pad,
    input  logic [          ROW_W-1:0] push_extra,
    input  logic                       push_last,
    input  logic                       push_frame_err,
    input  logic                       push_fp8,
    input  logic                       push_single_end,
    input  logic [      RowCountW-1:0] push_rows,
    input  logic [      RowCountW-1:0] push_owed,
    output logic                       room_one,
    output logic                       room_two,
    output logic                       owed_pending,
    output logic                       pay_full,
    input  logic                       hdr_pop,
    output logic                       row_valid,
    input  logic                       row_ready,
    output logic [CFG.STREAM_BITS-1:0] row_data,
    output logic                       row_last,
    output logic                       row_pad,
    output logic                       row_frame_err,
    output logic                       row_high,
    output logic                       row_entry_last
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int DataW = CFG.STREAM_BITS;
  localparam int PayloadDepth = CREDITS;
  localparam int PayloadAddrW = $clog2(PayloadDepth);
  localparam int PayloadCountW = $clog2(PayloadDepth + 1);
  localparam int StageDepth = 2;
  localparam int StageCountW = $clog2(StageDepth + 1);
  localparam int AheadW = $clog2(PACKET_CREDITS + 1) + 1;

  // One queue entry is one stream beat. An entry can stand for further
  // padded beats after its own, so a packet that ends early is padded at the
  // row port and never holds the stream. An FP8 entry gives two rows per
  // beat, except a last beat that carries only the packet's odd last row.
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
  if (CREDITS < rows(CFG) || CREDITS < 2) begin : g_credit_check
    $error("row credits do not cover the rows of the largest payload");
  end

  // ==========================================================================
  // Row credits
  // ==========================================================================

  // A payload beat is charged its rows when it is accepted. The padded rows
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
  assign charged_rows = (push ? push_rows : '0) + (owed_charge ? owed_rows : '0);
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

  row_entry_t              pay_in;
  logic                    pay_pop;
  logic                    pay_empty;
  logic       [EntryW-1:0] pay_rdata;
  row_entry_t              pay_out;

  always_comb begin
    pay_in.data       = beat_data;
    pay_in.pad        = push_pad;
    pay_in.extra      = push_extra;
    pay_in.last       = push_last;
    pay_in.frame_err  = push_frame_err;
    pay_in.fp8        = push_fp8;
    pay_in.single_end = push_single_end;
  end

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
        ram_wr_ptr <= ram_wr_ptr + 1'b1;
      end
      if (ram_read) begin
        ram_rd_ptr <= ram_rd_ptr + 1'b1;
      end
      if (push != ram_read) begin
        ram_count <= push ? ram_count + 1'b1 : ram_count - 1'b1;
      end
      ram_read_pending <= ram_read;
    end
  end

  // The data field takes every accepted beat, so the padded entry of a
  // header-only packet, written a cycle after its beat, still holds the data
  // of a beat that was sent.
  always_ff @(posedge clk) begin
    if (beat) begin
      write_entry.data <= pay_in.data;
    end
    if (push) begin
      write_entry.pad        <= pay_in.pad;
      write_entry.extra      <= pay_in.extra;
      write_entry.last       <= pay_in.last;
      write_entry.frame_err  <= pay_in.frame_err;
      write_entry.fp8        <= pay_in.fp8;
      write_entry.single_end <= pay_in.single_end;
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

  sbr_fifo #(
      .WIDTH(EntryW),
      .DEPTH(StageDepth)
  ) u_payload_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ram_read_pending),
      .wdata(ram_read_data),
      .full (stage_full),
      .pop  (pay_pop),
      .rdata(pay_rdata),
      .empty(pay_empty),
      .count(stage_count)
  );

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
  // packet at the queue head has been taken by op issue. The whole beat is
  // shown for both rows of an FP8 beat, and the lanes select the half.
  assign row_valid = !pay_empty && (hdr_ahead != '0);
  assign final_beat = (pad_index == pay_out.extra);
  assign beat_done = !pay_out.fp8 || high || (final_beat && pay_out.single_end);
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
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // Rows taken from the entry at the head, counted apart from the port state
  localparam int EntryRowsW = ROW_W + 2;

  logic [EntryRowsW-1:0] entry_rows;
  logic [EntryRowsW-1:0] entry_rows_taken;
  logic                  last_take_low;
  logic                  last_take_popped;

  assign entry_rows = pay_out.fp8 ?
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
      (RowCountW+1)'(credits_used) + (RowCountW+1)'(push ? push_rows : '0) + (RowCountW+1)'(owed_charge ? owed_rows : '0) <=
      (RowCountW+1)'(CREDITS));

  a_owed_once :
  assert property (@(posedge clk) disable iff (!rst_n) push && push_owed != '0 |-> !owed_pending);

  a_push_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> push_rows <= RowCountW'(2) && (push_rows != '0 || push_owed != '0));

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
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_high |-> pay_out.fp8);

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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
