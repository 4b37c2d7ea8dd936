// ============================================================================
// sbr_result_pack.sv : result row counts and FP8 beat packing
// ============================================================================

module sbr_result_pack
  import sbr_pkg::*;
#(
    parameter  sbr_cfg_t CFG       = SBR_CFG,
    localparam int       DataW     = CFG.STREAM_BITS,
    localparam int       RowBytesW = $clog2(CFG.STREAM_BITS / 8) + 1,
    localparam int       Streams   = CFG.STREAMS,
    localparam int       BankBits  = $clog2(rows(CFG) / CFG.STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // Datapath row counts of a starting read, of the meta read with its row
    // 0, and of the row being issued
    input  logic   [    LEN_W-1:0] start_length,
    input  dtype_e                 start_dtype,
    output logic   [    ROW_W-1:0] start_last_row,
    output logic                   start_low_only,
    input  logic   [    LEN_W-1:0] meta_length,
    input  dtype_e                 meta_dtype,
    output logic   [    ROW_W-1:0] meta_last_row,
    output logic                   meta_low_only,
    output logic                   meta_one_row,
    input  logic   [    LEN_W-1:0] issue_length,
    input  dtype_e                 issue_dtype,
    output logic   [RowBytesW-1:0] issue_last_bytes,

    // Checked rows, narrowed and masked
    input logic               row_valid,
    input logic   [ROW_W-1:0] row_index,
    input logic               row_last,
    input logic               row_low_only,
    input dtype_e             row_dtype,
    /* verilator lint_off UNUSEDSIGNAL */
    // The length is read by the assertions only
    input logic   [LEN_W-1:0] row_length,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [DataW-1:0] row_data    [Streams],

    // Beats to the packet buffer, one write port per bank
    output logic [Streams-1:0] beat_valid,
    output logic [BankBits-1:0] beat_index[Streams],
    output logic [DataW-1:0] beat_data[Streams]
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Rows = rows(CFG);
  localparam int KeepW = CFG.STREAM_BITS / 8;
  localparam int HalfW = DataW / 2;
  localparam int BeatShift = $clog2(KeepW);

  function automatic logic [ROW_W-1:0] clamp_row(logic [LEN_W-1:0] rows_less_one);
    return (32'(rows_less_one) > Rows - 1) ? ROW_W'(Rows - 1) : ROW_W'(rows_less_one);
  endfunction

  // An FP8 row holds LANES bytes, half a beat, so its count shifts one bit
  // less. Both counts are formed in parallel and the type selects at the end.
  function automatic logic [ROW_W-1:0] last_row_of(logic [LEN_W-1:0] length, dtype_e dtype);
    logic [LEN_W-1:0] length_less_one;
    logic [ROW_W-1:0] wide_last_row;
    logic [ROW_W-1:0] byte_last_row;
    length_less_one = length - 1'b1;
    wide_last_row   = clamp_row(length_less_one >> BeatShift);
    byte_last_row   = clamp_row(length_less_one >> (BeatShift - 1));
    return is_fp8(dtype) ? byte_last_row : wide_last_row;
  endfunction

  // A double row holds one FP8 beat, so only one stream packs FP8 halves
  function automatic logic [RowBytesW-1:0] last_bytes_of(logic [LEN_W-1:0] length, dtype_e dtype);
    logic [BeatShift-1:0] offset;
    offset = BeatShift'(length - 1'b1);
    if (is_fp8(dtype) && (Streams == 1)) begin
      offset[BeatShift-1] = 1'b0;
    end
    return RowBytesW'(offset) + 1'b1;
  endfunction

  // An odd row count leaves the high row of the last double row unused
  function automatic logic low_only_of(logic last_row_odd);
    return (Streams > 1) && !last_row_odd;
  endfunction

  // ==========================================================================
  // Row counts
  // ==========================================================================

  logic [ROW_W-1:0] start_stream_last_row;
  logic [ROW_W-1:0] meta_stream_last_row;

  assign start_stream_last_row = last_row_of(start_length, start_dtype);
  assign meta_stream_last_row = last_row_of(meta_length, meta_dtype);
  assign start_last_row = dp_last_row(CFG, start_stream_last_row);
  assign meta_last_row = dp_last_row(CFG, meta_stream_last_row);
  assign start_low_only = low_only_of(start_stream_last_row[0]);
  assign meta_low_only = low_only_of(meta_stream_last_row[0]);
  assign meta_one_row = is_fp8(
      meta_dtype
  ) ? (32'(meta_length) <= KeepW / 2 * Streams) : (32'(meta_length) <= KeepW * Streams);
  assign issue_last_bytes = last_bytes_of(issue_length, issue_dtype);

  // ==========================================================================
  // FP8 pairs
  // ==========================================================================

  // Row 2k is held until row 2k+1 completes the beat. A packet with an odd
  // row count writes its last row alone, and the narrowing leaves the high
  // half of every FP8 row at zero, so that beat needs no extra select.
  logic fp8_row;

  assign fp8_row = is_fp8(row_dtype);

  if (Streams == 1) begin : g_one_stream
    logic             high_row;
    logic             half_pending;
    logic [HalfW-1:0] low_half;

    assign high_row = fp8_row && row_index[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_pending <= 1'b0;
      end else if (row_valid) begin
        half_pending <= fp8_row && !row_index[0] && !row_last;
      end
    end

    always_ff @(posedge clk) begin
      if (row_valid && fp8_row && !row_index[0]) begin
        low_half <= row_data[0][HalfW-1:0];
      end
    end

    assign beat_valid[0] = row_valid && (!fp8_row || row_index[0] || row_last);
    assign beat_index[0] = fp8_row ? BankBits'(row_index >> 1) : BankBits'(row_index);
    assign beat_data[0]  = high_row ? {row_data[0][HalfW-1:0], low_half} : row_data[0];

`ifndef SYNTHESIS
    localparam int RowCountW = ROW_W + 1;

    logic [LEN_W-1:0] row_length_less_one;

    assign row_length_less_one = row_length - 1'b1;

    logic [RowCountW-1:0] rows_before;
    logic [RowCountW-1:0] rows_seen;
    logic [RowCountW-1:0] rows_expected;

    assign rows_seen = ((row_index == '0) ? '0 : rows_before) + 1'b1;
    assign rows_expected = RowCountW'(fp8_row ? (row_length_less_one >> (BeatShift - 1)) :
                                           (row_length_less_one >> BeatShift)) + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_before <= '0;
      end else if (row_valid) begin
        rows_before <= rows_seen;
      end
    end

    a_no_low_only :
    assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> !row_low_only);

    a_fp8_low_half_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && fp8_row |-> row_data[0][DataW-1:HalfW] == '0);

    a_high_after_low :
    assert property (@(posedge clk) disable iff (!rst_n) row_valid && high_row |-> half_pending);

    a_no_half_left :
    assert property (@(posedge clk) disable iff (!rst_n) row_valid && !high_row |-> !half_pending);

    // The only beat that leaves with an empty high half is an odd last row
    a_half_beat_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid[0] && fp8_row && !row_index[0] |-> row_last);

    a_rows_of_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_last |-> rows_seen == rows_expected);

    a_fp8_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && fp8_row |-> (row_length != '0) && (32'(row_length) <= MAX_FP8_PAYLOAD_BYTES));
`endif

  end else begin : g_two_streams
    // Double row k holds beats 2k and 2k + 1, or FP8 beat k. Bank p takes
    // the beats of parity p.
    assign beat_valid[0] = row_valid && (!fp8_row || !row_index[0]);
    assign beat_valid[1] = row_valid && (fp8_row ? row_index[0] : !row_low_only);
    logic [BankBits-1:0] bank_row;

    assign bank_row      = fp8_row ? BankBits'(row_index >> 1) : BankBits'(row_index);
    assign beat_index[0] = bank_row;
    assign beat_index[1] = bank_row;
    assign beat_data[0]  = row_data[0];
    assign beat_data[1]  = fp8_row ? row_data[0] : row_data[1];

`ifndef SYNTHESIS
    a_low_only_last :
    assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_low_only |-> row_last);
`endif
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int CountW = ROW_W + 2;

  logic [CountW-1:0] beats_before;
  logic [CountW-1:0] beats_seen;
  logic [ LEN_W-1:0] length_less_one;
  logic [CountW-1:0] beats_expected;

  assign beats_seen = ((row_index == '0) ? '0 : beats_before) + CountW'($countones(beat_valid));
  assign length_less_one = row_length - 1'b1;
  assign beats_expected = CountW'(length_less_one >> BeatShift) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_before <= '0;
    end else if (row_valid) begin
      beats_before <= beats_seen;
    end
  end

  a_rows_follow :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && (row_index != '0) |-> $past(
      row_valid
  ) && !$past(
      row_last
  ) && (row_index == $past(
      row_index
  ) + 1'b1));

  a_beats_of_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_last |-> beats_seen == beats_expected);
`endif

endmodule
