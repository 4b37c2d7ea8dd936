// ============================================================================
// sbr_top.sv : Sambalpur-INR in-network reduction engine
// ============================================================================

module sbr_top
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic clk,
    input logic rst_n,

    // Ingress streams
    input  logic [CFG.STREAMS-1:0][  CFG.STREAM_BITS-1:0] s_axis_tdata,
    input  logic [CFG.STREAMS-1:0][CFG.STREAM_BITS/8-1:0] s_axis_tkeep,
    input  logic [CFG.STREAMS-1:0]                        s_axis_tvalid,
    output logic [CFG.STREAMS-1:0]                        s_axis_tready,
    input  logic [CFG.STREAMS-1:0]                        s_axis_tlast,
    input  logic [CFG.STREAMS-1:0][       TUSER_IN_W-1:0] s_axis_tuser,

    // Egress streams
    output logic [CFG.STREAMS-1:0][  CFG.STREAM_BITS-1:0] m_axis_tdata,
    output logic [CFG.STREAMS-1:0][CFG.STREAM_BITS/8-1:0] m_axis_tkeep,
    output logic [CFG.STREAMS-1:0]                        m_axis_tvalid,
    input  logic [CFG.STREAMS-1:0]                        m_axis_tready,
    output logic [CFG.STREAMS-1:0]                        m_axis_tlast,
    output logic [CFG.STREAMS-1:0][      TUSER_OUT_W-1:0] m_axis_tuser,

    // Control port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic irq
);

  // ==========================================================================
  // Derived sizes
  // ==========================================================================

  localparam int Lanes = dp_lanes(CFG);
  localparam int DataW = CFG.STREAM_BITS;
  localparam int RowW = dp_bits(CFG);
  localparam int KeepW = CFG.STREAM_BITS / 8;
  localparam int SumW = Lanes * WORD_W;
  localparam int EventInputs = evt_sources(CFG);

  // Egress beats of every stream
  typedef logic [CFG.STREAMS-1:0][DataW-1:0] stream_data_t;
  typedef logic [CFG.STREAMS-1:0][KeepW-1:0] stream_keep_t;

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================

  logic rst_sync_n;
  logic init_done;
  logic alloc_init_done;
  logic tracker_init_done;
  logic reliability_init_done;
  logic counters_init_done;

  sbr_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= alloc_init_done & tracker_init_done & reliability_init_done & counters_init_done;
    end
  end

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Ingress to issue and accumulator, one element per stream

  logic         [CFG.STREAMS-1:0] stream_hdr_valid;
  logic         [CFG.STREAMS-1:0] stream_hdr_ready;
  hdr_req_t                       stream_hdr              [CFG.STREAMS];
  logic         [CFG.STREAMS-1:0] hdr_arrival;
  logic                           row_valid               [CFG.STREAMS];
  logic                           row_ready               [CFG.STREAMS];
  logic         [       RowW-1:0] row_data                [CFG.STREAMS];
  logic                           row_last                [CFG.STREAMS];
  logic                           row_pad                 [CFG.STREAMS];
  logic                           row_frame_err           [CFG.STREAMS];
  logic                           row_high                [CFG.STREAMS];
  logic                           row_entry_last          [CFG.STREAMS];
  logic                           row_whole               [CFG.STREAMS];
  logic                           packet_retire           [CFG.STREAMS];

  // Headers in arrival order and the command barrier counts
  logic                           hdr_valid;
  logic                           hdr_ready;
  hdr_req_t                       hdr_req;
  logic         [  BARRIER_W-1:0] hdr_accepted_count;
  logic         [  BARRIER_W-1:0] hdr_taken_count;

  // Issue and pipeline stages
  logic                           op_valid;
  op_t                            op;
  logic                           g2a_valid;
  g2a_t                           g2a;
  logic                           a2t_valid;
  a2t_t                           a2t;
  logic                           drain_gap_valid;
  logic                           drain_gap_ready;

  // Group state between table and allocator
  logic         [    GROUP_W-1:0] grp_rd_group;
  group_state_e                   grp_rd_state;
  logic                           grp_rd_ptr;
  logic                           grp_wr_valid;
  logic         [    GROUP_W-1:0] grp_wr_group;
  group_state_e                   grp_wr_state;
  logic                           grp_wr_ptr;
  logic                           newest_wr_valid;
  logic         [    GROUP_W-1:0] newest_wr_group;
  logic                           newest_wr_all;
  logic         [      POS_W-1:0] newest_wr_pos;
  logic                           newest_wr_set;
  logic         [      SEQ_W-1:0] newest_wr_seq;

  // Spawned and background ops
  logic                           trk_spawn_valid;
  op_t                            trk_spawn;
  logic                           sent_valid;
  logic                           sent_ready;
  slot_ref_t                      sent_ref;
  logic                           dp_poison_valid;
  logic                           dp_poison_ready;
  slot_ref_t                      dp_poison_ref;
  logic                           bld_poison_valid;
  logic                           bld_poison_ready;
  slot_ref_t                      bld_poison_ref;
  logic                           expire_valid;
  logic                           expire_ready;
  slot_ref_t                      expire_ref;
  logic                           cmd_op_valid;
  logic                           cmd_op_ready;
  op_t                            cmd_op;

  // Child-order replays and their ends
  logic                           replay_valid;
  logic                           replay_ready;
  replay_req_t                    replay_req;
  logic                           rend_valid;
  logic                           rend_ready;
  replay_end_t                    rend;
  logic                           park_event;
  logic                           replay_event;

  // Allocator outputs
  logic         [      GEN_W-1:0] slot_gen                [  CFG.SLOTS];
  logic         [ GEN_WRITES-1:0] gen_write_valid;
  logic         [     SLOT_W-1:0] gen_write_slot          [ GEN_WRITES];
  logic                           release_valid;
  logic         [     SLOT_W-1:0] release_slot;
  logic                           cmd_rsp_valid;
  cmd_rsp_t                       cmd_rsp;
  logic                           idle_valid;
  logic         [    GROUP_W-1:0] idle_group;
  logic         [       SLOT_W:0] free_slots;
  logic                           grp_status_valid;
  logic         [    GROUP_W-1:0] grp_status_group;
  logic         [    QUOTA_W-1:0] grp_status_used;
  logic         [    QUOTA_W-1:0] grp_status_quota;
  group_state_e                   grp_status_state;
  logic                           grp_status_child_order;

  // Tracker outputs
  logic                           dec_valid;
  decision_t                      dec;
  logic                           dl_wr_valid;
  deadline_wr_t                   dl_wr;
  logic                           copy_req_valid;
  copy_req_t                      copy_req;
  logic                           notify_req_valid;
  pkt_meta_t                      notify_req;
  logic         [     TICK_W-1:0] now_tick;

  // Reliability outputs
  logic                           copy_valid;
  logic                           copy_ready;
  copy_req_t                      copy;
  logic                           copy_done;
  logic                           notify_valid;
  logic                           notify_ready;
  pkt_meta_t                      notify;
  logic                           bld_notify_valid;
  pkt_meta_t                      bld_notify;

  // Accumulator and buffer
  logic         [            1:0] phase;
  logic                           rmw_rd_valid;
  buf_addr_t                      rmw_rd_addr;
  logic                           rmw_rd_low_only;
  logic         [       SumW-1:0] rmw_rd_data;
  logic         [      Lanes-1:0] rmw_rd_sbe;
  logic         [      Lanes-1:0] rmw_rd_ded;
  logic                           rmw_wr_valid;
  buf_addr_t                      rmw_wr_addr;
  logic         [       SumW-1:0] rmw_wr_data;
  logic         [      Lanes-1:0] rmw_wr_poison;
  logic                           res_rd_valid;
  buf_addr_t                      res_rd_addr;
  logic                           res_rd_low_only;
  logic         [       SumW-1:0] res_rd_data;
  logic         [      Lanes-1:0] res_rd_sbe;
  logic         [      Lanes-1:0] res_rd_ded;
  logic                           rep_rd_valid;
  buf_addr_t                      rep_rd_addr;
  logic                           rep_rd_low_only;
  logic         [       SumW-1:0] rep_rd_data;
  logic         [      Lanes-1:0] rep_rd_sbe;
  logic         [      Lanes-1:0] rep_rd_ded;
  logic         [            1:0] rep_offset_held;
  logic                           rep_offset_want;
  logic         [            1:0] bld_offset_held;
  err_inject_t                    err_inject;
  logic                           err_inject_used;
  logic                           pend_valid;
  pending_t                       pend;

  // Builder to egress
  logic                           res_backlog;
  logic                           cpy_backlog;
  logic                           grant_result;
  logic                           grant_copy;
  logic                           read_start;
  logic                           pkt_valid;
  logic                           pkt_skip;
  beat_tag_t                      pkt_tag;
  logic                           pkt_drop;
  logic         [CFG.STREAMS-1:0] stream_busy;
  logic         [CFG.STREAMS-1:0] beat_pull;
  stream_data_t                   beat_data;
  stream_keep_t                   beat_keep;
  logic         [CFG.STREAMS-1:0] beat_last;
  tuser_out_t                     beat_user               [CFG.STREAMS];
  beat_tag_t                      beat_tag                [CFG.STREAMS];
  logic         [CFG.STREAMS-1:0] egress_evt_valid;
  cnt_evt_t                       egress_evt              [CFG.STREAMS];
  logic                           notify_credit;

  // Registers and command engine
  logic         [CFG.STREAMS-1:0] ingress_enable;
  logic         [           23:0] wrr_weights;
  logic                           cmd_push_valid;
  logic                           cmd_push_ready;
  cmd_words_t                     cmd_push_words;
  logic         [            4:0] cmd_free;
  logic                           compl_valid;
  logic                           compl_pop;
  compl_t                         compl_head;
  logic         [            5:0] compl_count;
  logic                           compl_pushed;

  // Counters and events
  logic         [EventInputs-1:0] evt_valid;
  cnt_evt_t                       evt                     [EventInputs];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sources that report one event per word wait for room
  logic         [EventInputs-1:0] evt_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           cnt_rd_valid;
  cnt_rd_req_t                    cnt_rd_req;
  logic                           cnt_rd_rsp_valid;
  logic         [           31:0] cnt_rd_rsp_data;
  logic                           cnt_clear_valid;
  logic         [    GROUP_W-1:0] cnt_clear_group;
  logic                           cnt_free_valid;
  logic                           ecc_corrected_pulse;
  logic                           ecc_uncorrectable_pulse;
  logic                           event_valid;
  event_rec_t                     event_head;
  logic                           event_pop;
  logic                           event_pushed;
  logic                           event_overflow;

  localparam int EvIngress = 0;
  localparam int EvTracker = 1;
  localparam int EvAccum = 2;
  localparam int EvBuilder = 3;
  localparam int EvReliability = 4;
  localparam int EvEgress = 5;
  localparam int EvIngress1 = EVT_SOURCES;
  localparam int EvEgress1 = EVT_SOURCES + 1;

  // Per-group counters restart on create
  assign cnt_clear_valid = cmd_rsp_valid && !cmd_rsp.is_walk && (cmd_rsp.cmd == CO_CREATE) &&
                           (cmd_rsp.status == ST_OK);
  assign cnt_clear_group = cmd_rsp.group;

  // Per-group counters stop when the group is freed
  assign cnt_free_valid = cmd_rsp_valid && !cmd_rsp.is_walk && (cmd_rsp.cmd == CO_FREE) &&
                          (cmd_rsp.status == ST_OK);

  // ==========================================================================
  // Ingress parser and checker, one per stream
  // ==========================================================================

  for (genvar s = 0; s < CFG.STREAMS; s++) begin : g_ingress
    localparam int EvSource = (s == 0) ? EvIngress : EvIngress1;

    sbr_ingress #(
        .CFG      (CFG),
        .STREAM   (s),
        .hdr_req_t(hdr_req_t),
        .cnt_evt_t(cnt_evt_t)
    ) u_ingress (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .init_done     (init_done),
        .enable        (ingress_enable[s]),
        .s_axis_tdata  (s_axis_tdata[s]),
        .s_axis_tkeep  (s_axis_tkeep[s]),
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
        .hdr_arrival   (hdr_arrival[s]),
        .evt_valid     (evt_valid[EvSource]),
        .evt           (evt[EvSource])
    );

`ifndef SYNTHESIS
    // The two-stream accumulator starts a packet on row_whole and then
    // expects every row of it in consecutive cycles
    a_row_whole_at_last :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        row_valid[s] && row_ready[s] && row_last[s] |-> row_whole[s]);
`endif
  end

  // ==========================================================================
  // Slot-op pipeline
  // ==========================================================================

  sbr_arrival_order #(
      .CFG      (CFG),
      .hdr_req_t(hdr_req_t)
  ) u_arrival_order (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .arrival           (hdr_arrival),
      .in_valid          (stream_hdr_valid),
      .in_ready          (stream_hdr_ready),
      .in_hdr            (stream_hdr),
      .out_valid         (hdr_valid),
      .out_ready         (hdr_ready),
      .out_hdr           (hdr_req),
      .hdr_accepted_count(hdr_accepted_count),
      .hdr_taken_count   (hdr_taken_count)
  );

  sbr_op_issue #(
      .CFG         (CFG),
      .op_t        (op_t),
      .hdr_req_t   (hdr_req_t),
      .slot_ref_t  (slot_ref_t),
      .replay_req_t(replay_req_t),
      .replay_end_t(replay_end_t)
  ) u_op_issue (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .hdr_valid       (hdr_valid),
      .hdr_ready       (hdr_ready),
      .hdr             (hdr_req),
      .trk_spawn_valid (trk_spawn_valid),
      .trk_spawn       (trk_spawn),
      .sent_valid      (sent_valid),
      .sent_ready      (sent_ready),
      .sent_ref        (sent_ref),
      .dp_poison_valid (dp_poison_valid),
      .dp_poison_ready (dp_poison_ready),
      .dp_poison_ref   (dp_poison_ref),
      .bld_poison_valid(bld_poison_valid),
      .bld_poison_ready(bld_poison_ready),
      .bld_poison_ref  (bld_poison_ref),
      .expire_valid    (expire_valid),
      .expire_ready    (expire_ready),
      .expire_ref      (expire_ref),
      .cmd_op_valid    (cmd_op_valid),
      .cmd_op_ready    (cmd_op_ready),
      .cmd_op          (cmd_op),
      .replay_valid    (replay_valid),
      .replay_ready    (replay_ready),
      .replay_req      (replay_req),
      .rend_valid      (rend_valid),
      .rend_ready      (rend_ready),
      .rend            (rend),
      .gap_valid       (drain_gap_valid),
      .gap_ready       (drain_gap_ready),
      .op_valid        (op_valid),
      .op              (op)
  );

  sbr_group_table #(
      .CFG  (CFG),
      .op_t (op_t),
      .g2a_t(g2a_t)
  ) u_group_table (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .op_valid          (op_valid),
      .op                (op),
      .g2a_valid         (g2a_valid),
      .g2a               (g2a),
      .grp_rd_group      (grp_rd_group),
      .grp_rd_state      (grp_rd_state),
      .grp_rd_ptr        (grp_rd_ptr),
      .grp_wr_valid      (grp_wr_valid),
      .grp_wr_group      (grp_wr_group),
      .grp_wr_state      (grp_wr_state),
      .grp_wr_ptr        (grp_wr_ptr),
      .newest_wr_valid   (newest_wr_valid),
      .newest_wr_group   (newest_wr_group),
      .newest_wr_all     (newest_wr_all),
      .newest_wr_pos     (newest_wr_pos),
      .newest_wr_set     (newest_wr_set),
      .newest_wr_seq     (newest_wr_seq),
      .status_group      (grp_status_group),
      .status_state      (grp_status_state),
      .status_child_order(grp_status_child_order)
  );

  sbr_slot_alloc #(
      .CFG      (CFG),
      .g2a_t    (g2a_t),
      .a2t_t    (a2t_t),
      .cmd_rsp_t(cmd_rsp_t)
  ) u_slot_alloc (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done      (alloc_init_done),
      .g2a_valid      (g2a_valid),
      .g2a            (g2a),
      .grp_rd_group   (grp_rd_group),
      .grp_rd_state   (grp_rd_state),
      .grp_rd_ptr     (grp_rd_ptr),
      .grp_wr_valid   (grp_wr_valid),
      .grp_wr_group   (grp_wr_group),
      .grp_wr_state   (grp_wr_state),
      .grp_wr_ptr     (grp_wr_ptr),
      .newest_wr_valid(newest_wr_valid),
      .newest_wr_group(newest_wr_group),
      .newest_wr_all  (newest_wr_all),
      .newest_wr_pos  (newest_wr_pos),
      .newest_wr_set  (newest_wr_set),
      .newest_wr_seq  (newest_wr_seq),
      .a2t_valid      (a2t_valid),
      .a2t            (a2t),
      .slot_gen       (slot_gen),
      .gen_write_valid(gen_write_valid),
      .gen_write_slot (gen_write_slot),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .cmd_rsp_valid  (cmd_rsp_valid),
      .cmd_rsp        (cmd_rsp),
      .idle_valid     (idle_valid),
      .idle_group     (idle_group),
      .free_slots     (free_slots),
      .gap_valid      (drain_gap_valid),
      .gap_ready      (drain_gap_ready),
      .status_rd_valid(grp_status_valid),
      .status_rd_group(grp_status_group),
      .status_rd_used (grp_status_used),
      .status_rd_quota(grp_status_quota)
  );

  sbr_tracker #(
      .CFG          (CFG),
      .a2t_t        (a2t_t),
      .op_t         (op_t),
      .decision_t   (decision_t),
      .deadline_wr_t(deadline_wr_t),
      .copy_req_t   (copy_req_t),
      .pkt_meta_t   (pkt_meta_t),
      .cnt_evt_t    (cnt_evt_t),
      .replay_req_t (replay_req_t)
  ) u_tracker (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_done       (tracker_init_done),
      .now_tick        (now_tick),
      .a2t_valid       (a2t_valid),
      .a2t             (a2t),
      .dec_valid       (dec_valid),
      .dec             (dec),
      .spawn_valid     (trk_spawn_valid),
      .spawn           (trk_spawn),
      .dl_wr_valid     (dl_wr_valid),
      .dl_wr           (dl_wr),
      .copy_req_valid  (copy_req_valid),
      .copy_req        (copy_req),
      .notify_req_valid(notify_req_valid),
      .notify_req      (notify_req),
      .evt_valid       (evt_valid[EvTracker]),
      .evt             (evt[EvTracker]),
      .replay_valid    (replay_valid),
      .replay_ready    (replay_ready),
      .replay_req      (replay_req),
      .park_event      (park_event),
      .replay_event    (replay_event)
  );

  // ==========================================================================
  // Command engine
  // ==========================================================================

  sbr_cmd_engine #(
      .CFG      (CFG),
      .op_t     (op_t),
      .cmd_rsp_t(cmd_rsp_t),
      .compl_t  (compl_t)
  ) u_cmd_engine (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .init_done         (init_done),
      .push_valid        (cmd_push_valid),
      .push_ready        (cmd_push_ready),
      .push_words        (cmd_push_words),
      .cmd_free          (cmd_free),
      .op_valid          (cmd_op_valid),
      .op_ready          (cmd_op_ready),
      .op                (cmd_op),
      .cmd_rsp_valid     (cmd_rsp_valid),
      .cmd_rsp           (cmd_rsp),
      .idle_valid        (idle_valid),
      .idle_group        (idle_group),
      .compl_valid       (compl_valid),
      .compl_pop         (compl_pop),
      .compl_head        (compl_head),
      .compl_count       (compl_count),
      .compl_pushed      (compl_pushed),
      .hdr_accepted_count(hdr_accepted_count),
      .hdr_taken_count   (hdr_taken_count)
  );

  // ==========================================================================
  // Reliability unit
  // ==========================================================================

  sbr_reliability #(
      .CFG          (CFG),
      .deadline_wr_t(deadline_wr_t),
      .copy_req_t   (copy_req_t),
      .pkt_meta_t   (pkt_meta_t),
      .slot_ref_t   (slot_ref_t),
      .cnt_evt_t    (cnt_evt_t)
  ) u_reliability (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_done       (reliability_init_done),
      .now_tick        (now_tick),
      .dl_wr_valid     (dl_wr_valid),
      .dl_wr           (dl_wr),
      .expire_valid    (expire_valid),
      .expire_ready    (expire_ready),
      .expire_ref      (expire_ref),
      .copy_req_valid  (copy_req_valid),
      .copy_req        (copy_req),
      .notify_req_valid(notify_req_valid),
      .notify_req      (notify_req),
      .bld_notify_valid(bld_notify_valid),
      .bld_notify      (bld_notify),
      .copy_valid      (copy_valid),
      .copy_ready      (copy_ready),
      .copy            (copy),
      .copy_done       (copy_done),
      .notify_valid    (notify_valid),
      .notify_ready    (notify_ready),
      .notify          (notify),
      .notify_credit   (notify_credit),
      .evt_valid       (evt_valid[EvReliability]),
      .evt             (evt[EvReliability])
  );

  // ==========================================================================
  // Accumulator datapath and aggregation buffer
  // ==========================================================================

  sbr_accum #(
      .CFG         (CFG),
      .decision_t  (decision_t),
      .pending_t   (pending_t),
      .slot_ref_t  (slot_ref_t),
      .buf_addr_t  (buf_addr_t),
      .cnt_evt_t   (cnt_evt_t),
      .replay_end_t(replay_end_t)
  ) u_accum (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .phase          (phase),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_data       (row_data),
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
      .rmw_rd_valid   (rmw_rd_valid),
      .rmw_rd_addr    (rmw_rd_addr),
      .rmw_rd_low_only(rmw_rd_low_only),
      .rmw_rd_data    (rmw_rd_data),
      .rmw_rd_sbe     (rmw_rd_sbe),
      .rmw_rd_ded     (rmw_rd_ded),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_addr    (rmw_wr_addr),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_poison  (rmw_wr_poison),
      .pend_valid     (pend_valid),
      .pend           (pend),
      .poison_valid   (dp_poison_valid),
      .poison_ready   (dp_poison_ready),
      .poison_ref     (dp_poison_ref),
      .evt_room       (evt_room[EvAccum]),
      .evt_valid      (evt_valid[EvAccum]),
      .evt            (evt[EvAccum]),
      .rend_valid     (rend_valid),
      .rend_ready     (rend_ready),
      .rend           (rend),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_low_only(rep_rd_low_only),
      .rep_rd_data    (rep_rd_data),
      .rep_rd_sbe     (rep_rd_sbe),
      .rep_rd_ded     (rep_rd_ded),
      .rep_offset_held(rep_offset_held),
      .rep_offset_want(rep_offset_want),
      .bld_offset_held(bld_offset_held)
  );

  sbr_agg_buffer #(
      .CFG         (CFG),
      .buf_addr_t  (buf_addr_t),
      .err_inject_t(err_inject_t)
  ) u_agg_buffer (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .phase          (phase),
      .rmw_rd_valid   (rmw_rd_valid),
      .rmw_rd_addr    (rmw_rd_addr),
      .rmw_rd_low_only(rmw_rd_low_only),
      .rmw_rd_data    (rmw_rd_data),
      .rmw_rd_sbe     (rmw_rd_sbe),
      .rmw_rd_ded     (rmw_rd_ded),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_addr    (rmw_wr_addr),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_poison  (rmw_wr_poison),
      .res_rd_valid   (res_rd_valid),
      .res_rd_addr    (res_rd_addr),
      .res_rd_low_only(res_rd_low_only),
      .res_rd_data    (res_rd_data),
      .res_rd_sbe     (res_rd_sbe),
      .res_rd_ded     (res_rd_ded),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_low_only(rep_rd_low_only),
      .rep_rd_data    (rep_rd_data),
      .rep_rd_sbe     (rep_rd_sbe),
      .rep_rd_ded     (rep_rd_ded),
      .err_inject     (err_inject),
      .err_inject_used(err_inject_used)
  );

  // ==========================================================================
  // Result builder and egress scheduler
  // ==========================================================================

  sbr_result_builder #(
      .CFG        (CFG),
      .decision_t (decision_t),
      .pending_t  (pending_t),
      .copy_req_t (copy_req_t),
      .pkt_meta_t (pkt_meta_t),
      .slot_ref_t (slot_ref_t),
      .buf_addr_t (buf_addr_t),
      .tuser_out_t(tuser_out_t),
      .beat_tag_t (beat_tag_t),
      .cnt_evt_t  (cnt_evt_t)
  ) u_result_builder (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .phase          (phase),
      .slot_gen       (slot_gen),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .dec_valid      (dec_valid),
      .dec            (dec),
      .pend_valid     (pend_valid),
      .pend           (pend),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy_in        (copy),
      .copy_done      (copy_done),
      .rd_valid       (res_rd_valid),
      .rd_addr        (res_rd_addr),
      .rd_low_only    (res_rd_low_only),
      .rd_data        (res_rd_data),
      .rd_sbe         (res_rd_sbe),
      .rd_ded         (res_rd_ded),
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
      .poison_valid   (bld_poison_valid),
      .poison_ready   (bld_poison_ready),
      .poison_ref     (bld_poison_ref),
      .notify_valid   (bld_notify_valid),
      .notify         (bld_notify),
      .evt_room       (evt_room[EvBuilder]),
      .evt_valid      (evt_valid[EvBuilder]),
      .evt            (evt[EvBuilder]),
      .rep_offset_held(rep_offset_held),
      .rep_offset_want(rep_offset_want),
      .bld_offset_held(bld_offset_held)
  );

  sbr_egress_sched #(
      .CFG        (CFG),
      .pkt_meta_t (pkt_meta_t),
      .slot_ref_t (slot_ref_t),
      .tuser_out_t(tuser_out_t),
      .beat_tag_t (beat_tag_t),
      .cnt_evt_t  (cnt_evt_t)
  ) u_egress_sched (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .init_done    (init_done),
      .weights      (wrr_weights),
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
      .evt_valid    (egress_evt_valid),
      .evt          (egress_evt)
  );

  // Egress counter events, stream 1 on the last source
  assign evt_valid[EvEgress] = egress_evt_valid[0];
  assign evt[EvEgress]       = egress_evt[0];

  if (CFG.STREAMS > 1) begin : g_egress1_evt
    assign evt_valid[EvEgress1] = egress_evt_valid[1];
    assign evt[EvEgress1]       = egress_evt[1];
  end

  // ==========================================================================
  // Counters, events and registers
  // ==========================================================================

  sbr_counters #(
      .CFG         (CFG),
      .cnt_evt_t   (cnt_evt_t),
      .cnt_rd_req_t(cnt_rd_req_t)
  ) u_counters (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .init_done              (counters_init_done),
      .evt_room               (evt_room),
      .evt_valid              (evt_valid),
      .evt                    (evt),
      .clear_valid            (cnt_clear_valid),
      .clear_group            (cnt_clear_group),
      .free_valid             (cnt_free_valid),
      .free_group             (cnt_clear_group),
      .rd_valid               (cnt_rd_valid),
      .rd_req                 (cnt_rd_req),
      .rd_rsp_valid           (cnt_rd_rsp_valid),
      .rd_rsp_data            (cnt_rd_rsp_data),
      .ecc_corrected_pulse    (ecc_corrected_pulse),
      .ecc_uncorrectable_pulse(ecc_uncorrectable_pulse),
      .park_event             (park_event),
      .replay_event           (replay_event)
  );

  sbr_event_queue #(
      .CFG        (CFG),
      .cnt_evt_t  (cnt_evt_t),
      .event_rec_t(event_rec_t)
  ) u_event_queue (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .evt_valid (evt_valid),
      .evt       (evt),
      .head_valid(event_valid),
      .head      (event_head),
      .pop       (event_pop),
      .pushed    (event_pushed),
      .overflow  (event_overflow)
  );

  sbr_regs #(
      .CFG         (CFG),
      .compl_t     (compl_t),
      .event_rec_t (event_rec_t),
      .cnt_rd_req_t(cnt_rd_req_t),
      .err_inject_t(err_inject_t)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .irq                    (irq),
      .init_done              (init_done),
      .free_slots             (free_slots),
      .grp_status_valid       (grp_status_valid),
      .grp_status_group       (grp_status_group),
      .grp_status_used        (grp_status_used),
      .grp_status_quota       (grp_status_quota),
      .grp_status_state       (grp_status_state),
      .grp_status_child_order (grp_status_child_order),
      .ingress_enable         (ingress_enable),
      .wrr_weights            (wrr_weights),
      .err_inject             (err_inject),
      .err_inject_used        (err_inject_used),
      .cmd_push_valid         (cmd_push_valid),
      .cmd_push_ready         (cmd_push_ready),
      .cmd_push_words         (cmd_push_words),
      .cmd_free               (cmd_free),
      .compl_valid            (compl_valid),
      .compl_pop              (compl_pop),
      .compl_head             (compl_head),
      .compl_count            (compl_count),
      .compl_pushed           (compl_pushed),
      .event_valid            (event_valid),
      .event_head             (event_head),
      .event_pop              (event_pop),
      .event_pushed           (event_pushed),
      .event_overflow         (event_overflow),
      .cnt_rd_valid           (cnt_rd_valid),
      .cnt_rd_req             (cnt_rd_req),
      .cnt_rd_rsp_valid       (cnt_rd_rsp_valid),
      .cnt_rd_rsp_data        (cnt_rd_rsp_data),
      .ecc_corrected_pulse    (ecc_corrected_pulse),
      .ecc_uncorrectable_pulse(ecc_uncorrectable_pulse)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_ingress_before_init :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !init_done |-> s_axis_tready == '0);

  a_no_egress_before_init :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !init_done |-> m_axis_tvalid == '0);

  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_sync_n) init_done |=> init_done);

  for (genvar s = 0; s < CFG.STREAMS; s++) begin : g_egress_checks
    a_egress_stable :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        m_axis_tvalid[s] && !m_axis_tready[s] |=> m_axis_tvalid[s] &&
        $stable(
        {m_axis_tdata[s], m_axis_tkeep[s], m_axis_tlast[s], m_axis_tuser[s]}
    ));
  end

  // The buffer reports no error on the unused high row of a low-only read
  a_low_only_read :
  assert property (@(posedge clk) disable iff (!rst_sync_n) res_rd_low_only |-> res_rd_valid);

  a_free_slots_range :
  assert property (@(posedge clk) disable iff (!rst_sync_n) init_done |->
      32'(free_slots) <= CFG.SLOTS);

  // Result reads against RMW ops in flight

  // An RMW op holds its row from its read request until its write reaches the
  // macro, RMW_LOOP + 1 cycles later. Copy reads are left out, because an
  // upward re-send may overlap the parent's result and is then discarded.
  logic                   reading_new_result;
  logic      [RMW_LOOP:1] rmw_flight_valid;
  buf_addr_t              rmw_flight_addr    [1:RMW_LOOP];
  logic                   result_read_clash;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      reading_new_result <= 1'b0;
      rmw_flight_valid   <= '0;
    end else begin
      if (read_start) begin
        reading_new_result <= grant_result;
      end
      rmw_flight_valid <= {rmw_flight_valid[RMW_LOOP-1:1], rmw_rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    rmw_flight_addr[1] <= rmw_rd_addr;
    for (int age = 2; age <= RMW_LOOP; age++) begin
      rmw_flight_addr[age] <= rmw_flight_addr[age-1];
    end
  end

  always_comb begin
    result_read_clash = rmw_rd_valid && (rmw_rd_addr == res_rd_addr);
    for (int age = 1; age <= RMW_LOOP; age++) begin
      result_read_clash |= rmw_flight_valid[age] && (rmw_flight_addr[age] == res_rd_addr);
    end
  end

  a_result_read_after_rmw_write :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      res_rd_valid && reading_new_result |-> !result_read_clash);
`endif

endmodule
