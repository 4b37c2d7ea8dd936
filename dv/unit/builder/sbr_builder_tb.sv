// ============================================================================
// sbr_builder_tb.sv : result builder and egress with flat fields
// ============================================================================

module sbr_builder_tb
  import sbr_pkg::*;
#(
    localparam sbr_cfg_t CFG     = SBR_CFG,
    localparam int       Streams = CFG.STREAMS,
    localparam int       DataW   = CFG.STREAM_BITS,
    localparam int       KeepW   = CFG.STREAM_BITS / 8,
    localparam int       DpLanes = dp_lanes(CFG)
) (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] weights,

    // Completed results
    input logic                   pend_valid,
    input logic [     SLOT_W-1:0] pend_slot,
    input logic [            2:0] pend_kind,
    input logic [    GROUP_W-1:0] pend_group,
    input logic [    EPOCH_W-1:0] pend_epoch,
    input logic [      SEQ_W-1:0] pend_seq,
    input logic [            1:0] pend_opcode,
    input logic [            2:0] pend_dtype,
    input logic [      LEN_W-1:0] pend_length,
    input logic                   pend_mcast,
    input logic [     DEST_W-1:0] pend_dest,
    input logic [HDR_CHILD_W-1:0] pend_child,

    // Copy requests
    input  logic                   copy_valid,
    output logic                   copy_ready,
    input  logic [     SLOT_W-1:0] copy_slot,
    input  logic [    GROUP_W-1:0] copy_group,
    input  logic [    EPOCH_W-1:0] copy_epoch,
    input  logic [      SEQ_W-1:0] copy_seq,
    input  logic [            2:0] copy_dtype,
    input  logic [      LEN_W-1:0] copy_length,
    input  logic [     DEST_W-1:0] copy_dest,
    input  logic [HDR_CHILD_W-1:0] copy_child,
    output logic                   copy_done,

    // Notifications
    input  logic                   notify_valid,
    output logic                   notify_ready,
    input  logic [    GROUP_W-1:0] notify_group,
    input  logic [    EPOCH_W-1:0] notify_epoch,
    input  logic [      SEQ_W-1:0] notify_seq,
    input  logic [HDR_CHILD_W-1:0] notify_child,
    input  logic [            7:0] notify_status,
    input  logic                   notify_mcast,
    input  logic [     DEST_W-1:0] notify_dest,
    output logic                   notify_credit,

    // Sent ops
    output logic              sent_valid,
    input  logic              sent_ready,
    output logic [SLOT_W-1:0] sent_slot,

    // Buffer read port
    output logic                      rd_valid,
    output logic [        SLOT_W-1:0] rd_slot,
    output logic [         ROW_W-1:0] rd_row,
    output logic                      rd_low_only,
    input  logic [DpLanes*WORD_W-1:0] rd_data,
    input  logic [       DpLanes-1:0] rd_sbe,
    input  logic [       DpLanes-1:0] rd_ded,

    // Errors
    output logic poison_valid,
    output logic bld_notify_valid,
    output logic bld_evt_valid,

    // Streams
    output logic [Streams-1:0][      DataW-1:0] m_axis_tdata,
    output logic [Streams-1:0][      KeepW-1:0] m_axis_tkeep,
    output logic [Streams-1:0]                  m_axis_tvalid,
    input  logic [Streams-1:0]                  m_axis_tready,
    output logic [Streams-1:0]                  m_axis_tlast,
    output logic [Streams-1:0][TUSER_OUT_W-1:0] m_axis_tuser,
    output logic [Streams-1:0]                  evt_valid,
    output logic [Streams-1:0][   STREAM_W-1:0] evt_stream,
    output logic [Streams-1:0][     SLOT_W-1:0] evt_slot,
    output logic [        3:0]                  buffers_in_use
);

  // ==========================================================================
  // Phase and slot generations
  // ==========================================================================

  logic [      1:0] phase;
  logic [GEN_W-1:0] slot_gen[CFG.SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < CFG.SLOTS; slot++) begin
      slot_gen[slot] = '0;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  pending_t  pend;
  pkt_meta_t notify;
  decision_t dec;
  copy_req_t copy;

  always_comb begin
    pend             = '0;
    pend.slot        = pend_slot;
    pend.meta.kind   = pkt_kind_e'(pend_kind);
    pend.meta.group  = pend_group;
    pend.meta.epoch  = pend_epoch;
    pend.meta.seq    = pend_seq;
    pend.meta.opcode = red_op_e'(pend_opcode);
    pend.meta.dtype  = dtype_e'(pend_dtype);
    pend.meta.length = pend_length;
    pend.meta.mcast  = pend_mcast;
    pend.meta.dest   = pend_dest;
    pend.meta.child  = pend_child;

    notify           = '0;
    notify.kind      = PK_NOTIFY;
    notify.group     = notify_group;
    notify.epoch     = notify_epoch;
    notify.seq       = notify_seq;
    notify.child     = notify_child;
    notify.status    = notify_e'(notify_status);
    notify.mcast     = notify_mcast;
    notify.dest      = notify_dest;

    copy             = '0;
    copy.slot        = copy_slot;
    copy.meta.kind   = PK_COPY;
    copy.meta.group  = copy_group;
    copy.meta.epoch  = copy_epoch;
    copy.meta.seq    = copy_seq;
    copy.meta.dtype  = dtype_e'(copy_dtype);
    copy.meta.length = copy_length;
    copy.meta.dest   = copy_dest;
    copy.meta.child  = copy_child;

    dec              = '0;
  end

  // ==========================================================================
  // Builder and egress
  // ==========================================================================

  logic                                res_backlog;
  logic                                cpy_backlog;
  logic                                grant_result;
  logic                                grant_copy;
  logic                                read_start;
  logic                                pkt_valid;
  logic                                pkt_skip;
  beat_tag_t                           pkt_tag;
  logic                                pkt_drop;
  logic       [Streams-1:0]            stream_busy;
  logic       [Streams-1:0]            beat_pull;
  logic       [Streams-1:0][DataW-1:0] beat_data;
  logic       [Streams-1:0][KeepW-1:0] beat_keep;
  logic       [Streams-1:0]            beat_last;
  tuser_out_t                          beat_user       [Streams];
  beat_tag_t                           beat_tag        [Streams];
  buf_addr_t                           rd_addr;
  slot_ref_t                           poison_ref;
  pkt_meta_t                           bld_notify;
  cnt_evt_t                            bld_evt;
  cnt_evt_t                            evt             [Streams];
  slot_ref_t                           sent_ref;
  logic       [        1:0]            bld_offset_held;

  sbr_result_builder u_builder (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .slot_gen       (slot_gen),
      .rep_offset_held(2'b00),
      .rep_offset_want(1'b0),
      .bld_offset_held(bld_offset_held),
      .release_valid  (1'b0),
      .release_slot   ('0),
      .dec_valid      (1'b0),
      .dec            (dec),
      .pend_valid     (pend_valid),
      .pend           (pend),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy_in        (copy),
      .copy_done      (copy_done),
      .rd_valid       (rd_valid),
      .rd_addr        (rd_addr),
      .rd_low_only    (rd_low_only),
      .rd_data        (rd_data),
      .rd_sbe         (rd_sbe),
      .rd_ded         (rd_ded),
      .res_backlog    (res_backlog),
      .cpy_backlog    (cpy_backlog),
      .grant_result   (grant_result),
      .grant_copy     (grant_copy),
      .read_start     (read_start),
      .pkt_valid      (pkt_valid),
      .pkt_skip       (pkt_skip),
      .pkt_tag        (pkt_tag),
      .pkt_drop       (pkt_drop),
      .stream_busy    (stream_busy),
      .beat_pull      (beat_pull),
      .beat_data      (beat_data),
      .beat_keep      (beat_keep),
      .beat_last      (beat_last),
      .beat_user      (beat_user),
      .beat_tag       (beat_tag),
      .poison_valid   (poison_valid),
      .poison_ready   (1'b1),
      .poison_ref     (poison_ref),
      .notify_valid   (bld_notify_valid),
      .notify         (bld_notify),
      .evt_room       (1'b1),
      .evt_valid      (bld_evt_valid),
      .evt            (bld_evt)
  );

  sbr_egress_sched u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (1'b1),
      .weights      (weights),
      .res_backlog  (res_backlog),
      .cpy_backlog  (cpy_backlog),
      .grant_result (grant_result),
      .grant_copy   (grant_copy),
      .read_start   (read_start),
      .pkt_valid    (pkt_valid),
      .pkt_skip     (pkt_skip),
      .pkt_tag      (pkt_tag),
      .pkt_drop     (pkt_drop),
      .stream_busy  (stream_busy),
      .beat_pull    (beat_pull),
      .beat_data    (beat_data),
      .beat_keep    (beat_keep),
      .beat_last    (beat_last),
      .beat_user    (beat_user),
      .beat_tag     (beat_tag),
      .notify_valid (notify_valid),
      .notify_ready (notify_ready),
      .notify       (notify),
      .notify_credit(notify_credit),
      .sent_valid   (sent_valid),
      .sent_ready   (sent_ready),
      .sent_ref     (sent_ref),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .evt_valid    (evt_valid),
      .evt          (evt)
  );

  // ==========================================================================
  // Flat outputs
  // ==========================================================================

  assign rd_slot   = rd_addr.slot;
  assign rd_row    = rd_addr.row;
  assign sent_slot = sent_ref.slot;

  for (genvar s = 0; s < Streams; s++) begin : g_evt
    assign evt_stream[s] = evt[s].stream;
    assign evt_slot[s]   = evt[s].slot;
  end

  assign buffers_in_use = 4'(packet_buffers(CFG) - $countones(u_builder.u_pool.buf_free));

endmodule
