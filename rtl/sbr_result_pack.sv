// ============================================================================
// sbr_result_pack.sv : result row counts and FP8 beat packing
// ============================================================================

module sbr_result_pack
  import sbr_pkg::*;
#(
    parameter  sbr_cfg_t CFG       = SBR_CFG,
    localparam int       DataW     = CFG.STREAM_BITS,
    localparam int       RowBytesW = $clog2(CFG.STREAM_BITS / 8) + 1,
    localparam int       RowBits   = $clog2(rows(CFG))
) (
    input logic clk,
    input logic rst_n,

    // Row counts of a starting read, of the meta read with its row 0, and of
    // the row being issued
    input  logic   [    LEN_W-1:0] start_length,
    input  dtype_e                 start_dtype,
    output logic   [    ROW_W-1:0] start_last_row,
    input  logic   [    LEN_W-1:0] meta_length,
    input  dtype_e                 meta_dtype,
    output logic   [    ROW_W-1:0] meta_last_row,
    output logic                   meta_one_row,
    input  logic   [    LEN_W-1:0] issue_length,
    input  dtype_e                 issue_dtype,
    output logic   [RowBytesW-1:0] issue_last_bytes,

    // Checked rows, narrowed and masked
    input logic               row_valid,
    input logic   [ROW_W-1:0] row_index,
    input logic               row_last,
    input dtype_e             row_dtype,
    /* verilator lint_off UNUSEDSIGNAL */
    // The length is read by the assertions only
    input logic   [LEN_W-1:0] row_length,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [DataW-1:0] row_data,

    // Beats to the packet buffer
    output logic               beat_valid,
    output logic [RowBits-1:0] beat_index,
    output logic [  DataW-1:0] beat_data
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

  function automatic logic [RowBytesW-1:0] last_bytes_of(logic [LEN_W-1:0] length, dtype_e dtype);
    logic [BeatShift-1:0] offset;
    offset = BeatShift'(length - 1'b1);
    if (is_fp8(dtype)) begin
      offset[BeatShift-1] = 1'b0;
    end
    return RowBytesW'(offset) + 1'b1;
  endfunction

  // ==========================================================================
  // Row counts
  // ==========================================================================

  assign start_last_row = last_row_of(start_length, start_dtype);
  assign meta_last_row = last_row_of(meta_length, meta_dtype);
  assign meta_one_row = is_fp8(
      meta_dtype
  ) ? (32'(meta_length) <= KeepW / 2) : (32'(meta_length) <= KeepW);
  assign issue_last_bytes = last_bytes_of(issue_length, issue_dtype);

  // ==========================================================================
  // FP8 pairs
  // ==========================================================================

  // Row 2k is held until row 2k+1 completes the beat. A packet with an odd
  // row count writes its last row alone, and the narrowing leaves the high
  // half of every FP8 row at zero, so that beat needs no extra select.
  logic             fp8_row;
  logic             high_row;
  logic             half_pending;
  logic [HalfW-1:0] low_half;

  assign fp8_row  = is_fp8(row_dtype);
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
      low_half <= row_data[HalfW-1:0];
    end
  end

  assign beat_valid = row_valid && (!fp8_row || row_index[0] || row_last);
  assign beat_index = fp8_row ? RowBits'(row_index >> 1) : RowBits'(row_index);
  assign beat_data  = high_row ? {row_data[HalfW-1:0], low_half} : row_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int CountW = ROW_W + 1;

  logic [CountW-1:0] rows_before;
  logic [CountW-1:0] beats_before;
  logic [CountW-1:0] rows_seen;
  logic [CountW-1:0] beats_seen;
  logic [ LEN_W-1:0] length_less_one;
  logic [CountW-1:0] rows_expected;
  logic [CountW-1:0] beats_expected;

  assign rows_seen = ((row_index == '0) ? '0 : rows_before) + 1'b1;
  assign beats_seen = ((row_index == '0) ? '0 : beats_before) + CountW'(beat_valid);
  assign length_less_one = row_length - 1'b1;
  assign rows_expected = CountW'(fp8_row ? (length_less_one >> (BeatShift - 1)) :
                                           (length_less_one >> BeatShift)) + 1'b1;
  assign beats_expected = CountW'(length_less_one >> BeatShift) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_before  <= '0;
      beats_before <= '0;
    end else if (row_valid) begin
      rows_before  <= rows_seen;
      beats_before <= beats_seen;
    end
  end

  a_fp8_low_half_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && fp8_row |-> row_data[DataW-1:HalfW] == '0);

  a_high_after_low :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && high_row |-> half_pending);

  a_no_half_left :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !high_row |-> !half_pending);

  // The only beat that leaves with an empty high half is an odd last row
  a_half_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && fp8_row && !row_index[0] |-> row_last);

  a_rows_follow :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && (row_index != '0) |-> $past(
      row_valid
  ) && !$past(
      row_last
  ) && (row_index == $past(
      row_index
  ) + 1'b1));

  a_rows_of_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_last |-> rows_seen == rows_expected);

  a_beats_of_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_last |-> beats_seen == beats_expected);

  a_fp8_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && fp8_row |-> (row_length != '0) && (32'(row_length) <= MAX_FP8_PAYLOAD_BYTES));
`endif

endmodule
