// ============================================================================
// sbr_ingress_tb.sv : every ingress stream with the arrival order
// ============================================================================

module sbr_ingress_tb
  import sbr_pkg::*;
#(
    parameter  sbr_cfg_t CFG     = SBR_CFG,
    localparam int       Streams = CFG.STREAMS,
    localparam int       BeatW   = CFG.STREAM_BITS,
    localparam int       RowW    = dp_bits(CFG)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   init_done,
    input  logic [    Streams-1:0]                 enable,
    input  logic [    Streams-1:0][     BeatW-1:0] s_axis_tdata,
    input  logic [    Streams-1:0]                 s_axis_tvalid,
    output logic [    Streams-1:0]                 s_axis_tready,
    input  logic [    Streams-1:0]                 s_axis_tlast,
    input  logic [    Streams-1:0][TUSER_IN_W-1:0] s_axis_tuser,
    output logic [    Streams-1:0]                 row_valid,
    input  logic [    Streams-1:0]                 row_ready,
    output logic [    Streams-1:0][      RowW-1:0] row_data,
    output logic [    Streams-1:0]                 row_last,
    output logic [    Streams-1:0]                 row_pad,
    output logic [    Streams-1:0]                 row_frame_err,
    output logic [    Streams-1:0]                 row_high,
    output logic [    Streams-1:0]                 row_entry_last,
    output logic [    Streams-1:0]                 row_whole,
    input  logic [    Streams-1:0]                 packet_retire,
    output logic                                   hdr_valid,
    input  logic                                   hdr_ready,
    output logic [   STREAM_W-1:0]                 hdr_stream,
    output logic [    GROUP_W-1:0]                 hdr_group,
    output logic [      SEQ_W-1:0]                 hdr_seq,
    output logic [HDR_CHILD_W-1:0]                 hdr_child,
    output logic [      LEN_W-1:0]                 hdr_length,
    output logic [      ROW_W-1:0]                 hdr_last_row,
    output logic [  BARRIER_W-1:0]                 hdr_accepted_count,
    output logic [  BARRIER_W-1:0]                 hdr_taken_count,
    output logic [    Streams-1:0]                 evt_valid
);

  logic     [Streams-1:0] stream_hdr_valid;
  logic     [Streams-1:0] stream_hdr_ready;
  hdr_req_t               stream_hdr       [Streams];
  logic     [Streams-1:0] arrival;
  hdr_req_t               hdr;

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    cnt_evt_t evt;

    sbr_ingress #(
        .CFG   (CFG),
        .STREAM(s)
    ) u_ingress (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done     (init_done),
        .enable        (enable[s]),
        .s_axis_tdata  (s_axis_tdata[s]),
        .s_axis_tkeep  ('1),
        .s_axis_tvalid (s_axis_tvalid[s]),
        .s_axis_tready (s_axis_tready[s]),
        .s_axis_tlast  (s_axis_tlast[s]),
        .s_axis_tuser  (s_axis_tuser[s]),
        .hdr_valid     (stream_hdr_valid[s]),
        .hdr_ready     (stream_hdr_ready[s]),
        .hdr           (stream_hdr[s]),
        .row_valid     (row_valid[s]),
        .row_ready     (row_ready[s]),
        .row_data      (row_data[s]),
        .row_last      (row_last[s]),
        .row_pad       (row_pad[s]),
        .row_frame_err (row_frame_err[s]),
        .row_high      (row_high[s]),
        .row_entry_last(row_entry_last[s]),
        .row_whole     (row_whole[s]),
        .packet_retire (packet_retire[s]),
        .hdr_arrival   (arrival[s]),
        .evt_valid     (evt_valid[s]),
        .evt           (evt)
    );
  end

  sbr_arrival_order #(
      .CFG(CFG)
  ) u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .arrival           (arrival),
      .in_valid          (stream_hdr_valid),
      .in_ready          (stream_hdr_ready),
      .in_hdr            (stream_hdr),
      .out_valid         (hdr_valid),
      .out_ready         (hdr_ready),
      .out_hdr           (hdr),
      .hdr_accepted_count(hdr_accepted_count),
      .hdr_taken_count   (hdr_taken_count)
  );

  // Header fields that identify a packet to the bench
  assign hdr_stream   = hdr.stream;
  assign hdr_group    = hdr.group;
  assign hdr_seq      = hdr.seq;
  assign hdr_child    = hdr.child;
  assign hdr_length   = hdr.length;
  assign hdr_last_row = hdr.last_row;

endmodule
