// ============================================================================
// sbr_egress_sched.sv : weighted round robin egress stream master
// ============================================================================

module sbr_egress_sched
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type pkt_meta_t = sbr_pkg::pkt_meta_t,
    parameter type slot_ref_t = sbr_pkg::slot_ref_t,
    parameter type tuser_out_t = sbr_pkg::tuser_out_t,
    parameter type beat_tag_t = sbr_pkg::beat_tag_t,
    parameter type cnt_evt_t = sbr_pkg::cnt_evt_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        init_done,
    input  logic [23:0] weights,
    input  logic        res_backlog,
    input  logic        cpy_backlog,
    output logic        grant_result,
    output logic        grant_copy,
    input  logic        read_start,

    // Packet presented by the builder, and its beats on each stream
    input  logic                                                pkt_valid,
    input  logic                                                pkt_skip,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the new result flag of the presented packet is read here
    input  beat_tag_t                                           pkt_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                pkt_drop,
    output logic       [CFG.STREAMS-1:0]                        stream_busy,
    output logic       [CFG.STREAMS-1:0]                        beat_pull,
    input  logic       [CFG.STREAMS-1:0][  CFG.STREAM_BITS-1:0] beat_data,
    input  logic       [CFG.STREAMS-1:0][CFG.STREAM_BITS/8-1:0] beat_keep,
    input  logic       [CFG.STREAMS-1:0]                        beat_last,
    input  tuser_out_t                                          beat_user  [CFG.STREAMS],
    input  beat_tag_t                                           beat_tag   [CFG.STREAMS],

    // Notifications and sent ops
    input  logic      notify_valid,
    output logic      notify_ready,
    input  pkt_meta_t notify,
    output logic      notify_credit,
    output logic      sent_valid,
    input  logic      sent_ready,
    output slot_ref_t sent_ref,

    // Egress streams
    output logic     [CFG.STREAMS-1:0][   CFG.STREAM_BITS-1:0] m_axis_tdata,
    output logic     [CFG.STREAMS-1:0][ CFG.STREAM_BITS/8-1:0] m_axis_tkeep,
    output logic     [CFG.STREAMS-1:0]                         m_axis_tvalid,
    input  logic     [CFG.STREAMS-1:0]                         m_axis_tready,
    output logic     [CFG.STREAMS-1:0]                         m_axis_tlast,
    output logic     [CFG.STREAMS-1:0][$bits(tuser_out_t)-1:0] m_axis_tuser,
    output logic     [CFG.STREAMS-1:0]                         evt_valid,
    output cnt_evt_t                                           evt          [CFG.STREAMS]
);

  // ==========================================================================
  // Sizes and classes
  // ==========================================================================

  localparam int DataW = CFG.STREAM_BITS;
  localparam int KeepW = CFG.STREAM_BITS / 8;
  localparam int UserW = $bits(tuser_out_t);
  localparam int SentDepth = 4;
  localparam int SentCountW = $clog2(SentDepth + 1);
  localparam int SentW = $bits(slot_ref_t);
  localparam int WeightW = 8;
  localparam int Streams = CFG.STREAMS;
  localparam int OrderDepth = packet_buffers(CFG) + 1;
  localparam int BusyCountW = $clog2(MAX_STREAMS + 1);
  localparam int OweW = 3;
  localparam int OrderCountW = $clog2(OrderDepth + 1);

  typedef enum logic [1:0] {
    CL_RESULT = 2'd0,
    CL_COPY   = 2'd1,
    CL_NOTIFY = 2'd2
  } traffic_class_e;

  function automatic traffic_class_e next_class(traffic_class_e from_class);
    case (from_class)
      CL_RESULT: return CL_COPY;
      CL_COPY:   return CL_NOTIFY;
      default:   return CL_RESULT;
    endcase
  endfunction

  // One packet in the order of decisions. A notification carries its meta; a
  // built packet comes from the builder in the same order.
  typedef struct packed {
    logic      notice;
    pkt_meta_t meta;
  } order_t;

  localparam int OrderW = $bits(order_t);

  // Everything but the data of one beat on its way to m_axis
  typedef struct packed {
    logic [KeepW-1:0]   keep;
    logic               last;
    logic [UserW-1:0]   user;
    logic               new_result;
    logic               notice;
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   gen;
    logic [GROUP_W-1:0] group;
  } beat_side_t;

  // ==========================================================================
  // Class decision
  // ==========================================================================

  // The class of every packet is decided here, as results and copies start
  // their reads and as notifications leave their queue, so the weights hold
  // for the packets on m_axis and not only among packets already built.
  traffic_class_e                   current;
  logic           [    WeightW-1:0] used;
  logic                             order_full;
  logic                             order_empty;
  logic           [OrderCountW-1:0] order_count;
  logic                             order_room_out;

  logic           [            2:0] eligible;
  assign eligible[CL_RESULT] = init_done && res_backlog;
  assign eligible[CL_COPY]   = init_done && cpy_backlog;
  assign eligible[CL_NOTIFY] = init_done && notify_valid;

  // Weight of the class holding the turn, zero read as one
  logic [WeightW-1:0] weight_raw;
  logic [WeightW-1:0] weight;

  always_comb begin
    case (current)
      CL_RESULT: weight_raw = weights[7:0];
      CL_COPY:   weight_raw = weights[15:8];
      default:   weight_raw = weights[23:16];
    endcase
  end

  assign weight = (weight_raw == '0) ? WeightW'(1) : weight_raw;

  traffic_class_e following;
  traffic_class_e after_following;
  traffic_class_e pick;
  logic           pick_valid;
  logic           pick_fresh;

  assign following = next_class(current);
  assign after_following = next_class(following);

  always_comb begin
    pick       = current;
    pick_valid = 1'b1;
    pick_fresh = 1'b1;
    if (eligible[current] && (used < weight)) begin
      pick_fresh = 1'b0;
    end else if (eligible[following]) begin
      pick = following;
    end else if (eligible[after_following]) begin
      pick = after_following;
    end else if (!eligible[current]) begin
      pick_valid = 1'b0;
    end
  end

  // A granted read waits for its start slot in the builder, and the turn
  // waits with it.
  logic notify_take;
  logic decide;

  assign grant_result = pick_valid && (pick == CL_RESULT) && !order_room_out;
  assign grant_copy   = pick_valid && (pick == CL_COPY) && !order_room_out;
  assign notify_take  = pick_valid && (pick == CL_NOTIFY) && !order_room_out;
  assign notify_ready = notify_take;
  assign decide       = read_start || notify_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= CL_RESULT;
      used    <= '0;
    end else if (decide) begin
      current <= pick;
      used    <= pick_fresh ? WeightW'(1) : used + 1'b1;
    end
  end

  // ==========================================================================
  // Packet order
  // ==========================================================================

  order_t                  order_in;
  order_t                  order_head;
  logic   [    OrderW-1:0] order_rdata;
  logic                    order_pop;
  logic   [   Streams-1:0] in_packet;
  logic   [BusyCountW-1:0] busy_count;

  assign order_in.notice = notify_take;
  assign order_in.meta   = notify;
  assign order_head      = order_t'(order_rdata);

  // A packet leaves the order when it is bound to a stream, and it keeps its
  // entry's worth of room until its last beat is pulled, as a packet at the
  // head of one stream always did.
  assign busy_count      = BusyCountW'($countones(in_packet));
  assign order_room_out  = (32'(order_count) + 32'(busy_count)) >= OrderDepth;

  sbr_fifo #(
      .WIDTH(OrderW),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (decide),
      .wdata(order_in),
      .full (order_full),
      .pop  (order_pop),
      .rdata(order_rdata),
      .empty(order_empty),
      .count(order_count)
  );

  // ==========================================================================
  // Stream binding
  // ==========================================================================

  // Beats are pulled only on registered state, never on m_axis_tready, so
  // the packet-buffer read address does not depend on an input port. The
  // head of the order goes to the lowest free stream, so a held stream never
  // holds the other.
  logic       [ Streams-1:0] skid_valid;
  logic       [ Streams-1:0] stream_free;
  logic       [ Streams-1:0] sent_room;
  logic       [ Streams-1:0] first_pull;
  logic       [ Streams-1:0] pull;
  logic                      any_free;
  logic       [STREAM_W-1:0] target;
  logic                      head_notice;
  logic                      head_built;
  logic                      pull_skip;
  logic                      dispatch;
  hdr_t                      notify_hdr;
  logic       [   DataW-1:0] notice_data;
  beat_side_t                notice_side;
  logic       [   DataW-1:0] pull_data   [Streams];
  beat_side_t                pull_side   [Streams];

  // At two streams the head goes to a stream whose tready was high in the
  // last cycle, so it never waits on a held stream, idle or not. Only when
  // every idle stream is held does it go to one of them anyway, because a
  // sink may wait for tvalid before it raises tready. One stream still pulls
  // into its skid, which keeps packets back to back.
  logic       [ Streams-1:0] ready_seen;
  logic       [ Streams-1:0] stalled;
  logic       [ Streams-1:0] stream_idle;
  logic       [ Streams-1:0] stream_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen <= '0;
    end else begin
      ready_seen <= m_axis_tready;
    end
  end

  assign stalled     = (Streams > 1) ? (m_axis_tvalid & ~ready_seen) : '0;
  assign stream_idle = ~skid_valid & ~in_packet & ~stalled;
  assign stream_open = (Streams > 1) ? (stream_idle & ready_seen) : stream_idle;
  assign stream_free = (stream_open != '0) ? stream_open : stream_idle;
  assign any_free    = (stream_free != '0);

  always_comb begin
    target = '0;
    for (int s = Streams - 1; s >= 0; s--) begin
      if (stream_free[s]) begin
        target = STREAM_W'(s);
      end
    end
  end

  assign head_notice = !order_empty && order_head.notice;
  assign head_built = !order_empty && !order_head.notice && pkt_valid;
  assign pull_skip = head_built && pkt_skip && !(&in_packet);
  assign dispatch = any_free && (head_notice || (head_built && !pkt_skip &&
      (!pkt_tag.new_result || sent_room[target])));

  assign order_pop = pull_skip || dispatch;
  assign pkt_drop = pull_skip;
  assign stream_busy = in_packet;

  assign notify_hdr = make_hdr(order_head.meta);
  assign notice_data = DataW'(notify_hdr);

  always_comb begin
    notice_side        = '0;
    notice_side.keep   = '1;
    notice_side.last   = 1'b1;
    notice_side.user   = UserW'(make_tuser(order_head.meta));
    notice_side.notice = 1'b1;
    notice_side.group  = order_head.meta.group;
  end

  for (genvar s = 0; s < Streams; s++) begin : g_pull
    assign first_pull[s] = dispatch && (target == STREAM_W'(s));
    assign pull[s] = first_pull[s] || (in_packet[s] && !skid_valid[s]);
    assign beat_pull[s] = pull[s] && !(first_pull[s] && head_notice);

    always_comb begin
      pull_side[s] = '0;
      if (first_pull[s] && head_notice) begin
        pull_data[s] = notice_data;
        pull_side[s] = notice_side;
      end else begin
        pull_data[s]            = beat_data[s];
        pull_side[s].keep       = beat_keep[s];
        pull_side[s].last       = beat_last[s];
        pull_side[s].user       = UserW'(beat_user[s]);
        pull_side[s].new_result = beat_tag[s].new_result;
        pull_side[s].slot       = beat_tag[s].slot;
        pull_side[s].gen        = beat_tag[s].gen;
        pull_side[s].group      = beat_tag[s].group;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_packet[s] <= 1'b0;
      end else if (pull[s]) begin
        in_packet[s] <= !pull_side[s].last;
      end
    end
  end

  // ==========================================================================
  // Output stages
  // ==========================================================================

  beat_side_t               out_side     [Streams];
  logic       [Streams-1:0] packet_done;
  logic       [Streams-1:0] notice_taken;

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    sbr_egress_stream #(
        .CFG      (CFG),
        .side_t   (beat_side_t),
        .cnt_evt_t(cnt_evt_t),
        .STREAM   (s)
    ) u_stream (
        .clk          (clk),
        .rst_n        (rst_n),
        .pull         (pull[s]),
        .pull_data    (pull_data[s]),
        .pull_side    (pull_side[s]),
        .skid_valid   (skid_valid[s]),
        .m_axis_tdata (m_axis_tdata[s]),
        .m_axis_tvalid(m_axis_tvalid[s]),
        .m_axis_tready(m_axis_tready[s]),
        .out_side     (out_side[s]),
        .packet_done  (packet_done[s]),
        .notice_taken (notice_taken[s]),
        .evt_valid    (evt_valid[s]),
        .evt          (evt[s])
    );

    assign m_axis_tkeep[s] = out_side[s].keep;
    assign m_axis_tlast[s] = out_side[s].last;
    assign m_axis_tuser[s] = out_side[s].user;
  end

  // A notification stops counting against its queue once its beat is taken.
  // Two taken in one cycle return their credits one after the other.
  logic [BusyCountW-1:0] notices_now;
  logic [      OweW-1:0] credit_owed;
  logic [      OweW-1:0] credit_total;

  assign notices_now  = BusyCountW'($countones(notice_taken));
  assign credit_total = credit_owed + OweW'(notices_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notify_credit <= 1'b0;
      credit_owed   <= '0;
    end else begin
      notify_credit <= (credit_total != '0);
      credit_owed   <= (credit_total != '0) ? credit_total - 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Sent queues
  // ==========================================================================

  // Each stream queues the sent ops of its own packets. Sent entries owed are
  // counted from the first beat of a new result, so a queue never overflows
  // while packets are on their way out.
  logic [   Streams-1:0] sent_empty;
  logic [   Streams-1:0] sent_full;
  logic [   Streams-1:0] sent_pop;
  logic [     SentW-1:0] sent_rdata [Streams];
  logic [SentCountW-1:0] sent_count [Streams];
  logic [SentCountW-1:0] sent_owed  [Streams];

  for (genvar s = 0; s < Streams; s++) begin : g_sent
    slot_ref_t sent_in;
    logic      sent_push;
    logic      owe;

    always_comb begin
      sent_in        = '0;
      sent_in.slot   = out_side[s].slot;
      sent_in.gen    = out_side[s].gen;
      sent_in.mark   = MARK_NONE;
      sent_in.reason = NT_NONE;
    end

    assign sent_push = packet_done[s] && out_side[s].new_result;
    assign sent_room[s] = (sent_owed[s] < SentCountW'(SentDepth));
    assign owe = first_pull[s] && !head_notice && pkt_tag.new_result;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_owed[s] <= '0;
      end else if (owe != sent_pop[s]) begin
        sent_owed[s] <= sent_pop[s] ? sent_owed[s] - 1'b1 : sent_owed[s] + 1'b1;
      end
    end

    sbr_fifo #(
        .WIDTH(SentW),
        .DEPTH(SentDepth)
    ) u_sent_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (sent_push),
        .wdata(sent_in),
        .full (sent_full[s]),
        .pop  (sent_pop[s]),
        .rdata(sent_rdata[s]),
        .empty(sent_empty[s]),
        .count(sent_count[s])
    );
  end

  // One sent op at a time, the queue after the last one served first. The
  // choice is kept while the op waits, so the output stays stable.
  logic [STREAM_W-1:0] sent_pick;
  logic [STREAM_W-1:0] sent_last;
  logic [STREAM_W-1:0] sent_held_pick;
  logic                sent_waiting;
  logic [STREAM_W-1:0] sent_other;

  assign sent_other = (Streams > 1) ? ~sent_last : '0;

  always_comb begin
    if (sent_waiting) begin
      sent_pick = sent_held_pick;
    end else if (!sent_empty[sent_other]) begin
      sent_pick = sent_other;
    end else begin
      sent_pick = sent_last;
    end
  end

  assign sent_valid = !sent_empty[sent_pick];
  assign sent_ref   = slot_ref_t'(sent_rdata[sent_pick]);

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      sent_pop[s] = sent_valid && sent_ready && (sent_pick == STREAM_W'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_last      <= '0;
      sent_held_pick <= '0;
      sent_waiting   <= 1'b0;
    end else begin
      sent_waiting   <= sent_valid && !sent_ready;
      sent_held_pick <= sent_pick;
      if (sent_valid && sent_ready) begin
        sent_last <= sent_pick;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Handshake holds
  localparam int SentBundleW = 1 + SentW;

  logic                   sent_stalled;
  logic [            2:0] decisions;
  logic [SentBundleW-1:0] sent_bundle;

  assign sent_stalled = sent_valid && !sent_ready;
  assign decisions = {grant_result, grant_copy, notify_take};
  assign sent_bundle = {sent_valid, sent_ref};

  // Waived because the disable iff terms are the only synchronous use of
  // rst_n, which the linter reports as a mixed reset.
  /* verilator lint_off SYNCASYNCNET */
  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> m_axis_tvalid == '0);

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(decisions));

  a_start_granted :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> grant_result || grant_copy);

  a_built_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> order_count != '0);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !order_full);

  a_one_bind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_pull));

  a_bind_free_stream :
  assert property (@(posedge clk) disable iff (!rst_n) (first_pull & ~stream_free) == '0);

  a_bind_open_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_open != '0 |-> (first_pull & ~stream_open) == '0);

  a_bind_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(dispatch && pull_skip));

  a_notify_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) (first_pull & in_packet) == '0);

  a_credit_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_owed <= OweW'(Streams));

  a_sent_stable :
  assert property (@(posedge clk) disable iff (!rst_n) sent_stalled |=> $stable(sent_bundle));

  for (genvar s = 0; s < Streams; s++) begin : g_sent_checks
    a_sent_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        packet_done[s] && out_side[s].new_result |-> !sent_full[s]);

    a_sent_owed_range :
    assert property (@(posedge clk) disable iff (!rst_n) sent_owed[s] <= SentCountW'(SentDepth));

    a_sent_fifo_within_owed :
    assert property (@(posedge clk) disable iff (!rst_n) sent_count[s] <= sent_owed[s]);

    a_m_axis_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[s] && !m_axis_tready[s] |=> m_axis_tvalid[s] &&
        $stable(
        {m_axis_tdata[s], m_axis_tkeep[s], m_axis_tlast[s], m_axis_tuser[s]}
    ));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
