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
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                init_done,
    input  logic       [                  23:0] weights,
    input  logic                                res_backlog,
    input  logic                                cpy_backlog,
    output logic                                grant_result,
    output logic                                grant_copy,
    input  logic                                read_start,
    input  logic                                pkt_valid,
    input  logic                                pkt_skip,
    output logic                                pkt_ready,
    input  logic       [   CFG.STREAM_BITS-1:0] pkt_data,
    input  logic       [ CFG.STREAM_BITS/8-1:0] pkt_keep,
    input  logic                                pkt_last,
    input  tuser_out_t                          pkt_user,
    input  beat_tag_t                           pkt_tag,
    input  logic                                notify_valid,
    output logic                                notify_ready,
    input  pkt_meta_t                           notify,
    output logic                                notify_credit,
    output logic                                sent_valid,
    input  logic                                sent_ready,
    output slot_ref_t                           sent_ref,
    output logic       [   CFG.STREAM_BITS-1:0] m_axis_tdata,
    output logic       [ CFG.STREAM_BITS/8-1:0] m_axis_tkeep,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    output logic                                m_axis_tlast,
    output logic       [$bits(tuser_out_t)-1:0] m_axis_tuser,
    output logic                                evt_valid,
    output cnt_evt_t                            evt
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
  localparam int OrderDepth = 4;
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

  assign grant_result = pick_valid && (pick == CL_RESULT) && !order_full;
  assign grant_copy   = pick_valid && (pick == CL_COPY) && !order_full;
  assign notify_take  = pick_valid && (pick == CL_NOTIFY) && !order_full;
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

  order_t              order_in;
  order_t              order_head;
  logic   [OrderW-1:0] order_rdata;
  logic                order_pop;

  assign order_in.notice = notify_take;
  assign order_in.meta   = notify;
  assign order_head      = order_t'(order_rdata);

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
  // Beat pull
  // ==========================================================================

  // Beats are pulled only on registered state, never on m_axis_tready, so
  // the packet-buffer read address does not depend on an input port.
  logic                        skid_valid;
  logic                        in_packet;
  logic       [SentCountW-1:0] sent_owed;
  logic                        sent_room;
  logic                        head_notice;
  logic                        head_built;
  logic                        pull_skip;
  logic                        pull_beat;
  logic                        sent_pop;
  hdr_t                        notify_hdr;
  logic       [     DataW-1:0] beat_data;
  beat_side_t                  beat_side;

  // A new result may start only while the sent queue has room for its entry
  assign sent_room = (sent_owed < SentCountW'(SentDepth));

  assign head_notice = !order_empty && order_head.notice;
  assign head_built = !order_empty && !order_head.notice && pkt_valid;
  assign pull_skip = head_built && pkt_skip;
  assign pull_beat = !skid_valid && (head_notice || (head_built && !pkt_skip &&
      (in_packet || !pkt_tag.new_result || sent_room)));

  assign pkt_ready = pull_skip || (pull_beat && !head_notice);
  assign order_pop = pull_skip || (pull_beat && (head_notice || pkt_last));

  assign notify_hdr = make_hdr(order_head.meta);

  always_comb begin
    beat_side = '0;
    if (head_notice) begin
      beat_data        = DataW'(notify_hdr);
      beat_side.keep   = '1;
      beat_side.last   = 1'b1;
      beat_side.user   = UserW'(make_tuser(order_head.meta));
      beat_side.notice = 1'b1;
      beat_side.group  = order_head.meta.group;
    end else begin
      beat_data            = pkt_data;
      beat_side.keep       = pkt_keep;
      beat_side.last       = pkt_last;
      beat_side.user       = UserW'(pkt_user);
      beat_side.new_result = pkt_tag.new_result;
      beat_side.slot       = pkt_tag.slot;
      beat_side.gen        = pkt_tag.gen;
      beat_side.group      = pkt_tag.group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (pull_beat) begin
      in_packet <= !beat_side.last;
    end
  end

  // Sent entries owed: counted from the first beat of a new result, so the
  // queue never overflows while packets are on their way out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_owed <= '0;
    end else if ((pull_beat && !in_packet && beat_side.new_result) != sent_pop) begin
      sent_owed <= sent_pop ? sent_owed - 1'b1 : sent_owed + 1'b1;
    end
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================

  // m_axis is the main register. A beat pulled while m_axis stalls waits in
  // the skid register, and no beat is pulled while the skid holds one.
  beat_side_t             out_side;
  beat_side_t             skid_side;
  logic       [DataW-1:0] skid_data;
  logic                   main_free;
  logic                   main_load;
  logic                   skid_load;
  logic                   packet_done;

  assign main_free = !m_axis_tvalid || m_axis_tready;
  assign main_load = main_free && (skid_valid || pull_beat);
  assign skid_load = !main_free && pull_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      out_side      <= '0;
      skid_valid    <= 1'b0;
      skid_side     <= '0;
    end else begin
      if (main_load) begin
        m_axis_tvalid <= 1'b1;
        out_side      <= skid_valid ? skid_side : beat_side;
      end else if (m_axis_tready) begin
        m_axis_tvalid <= 1'b0;
      end

      if (skid_load) begin
        skid_valid <= 1'b1;
        skid_side  <= beat_side;
      end else if (main_free) begin
        skid_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (main_load) begin
      m_axis_tdata <= skid_valid ? skid_data : beat_data;
    end
    if (skid_load) begin
      skid_data <= beat_data;
    end
  end

  assign m_axis_tkeep = out_side.keep;
  assign m_axis_tlast = out_side.last;
  assign m_axis_tuser = out_side.user;

  assign packet_done  = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  // A notification stops counting against its queue once its beat is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notify_credit <= 1'b0;
    end else begin
      notify_credit <= m_axis_tvalid && m_axis_tready && out_side.notice;
    end
  end

  // ==========================================================================
  // Sent queue
  // ==========================================================================

  slot_ref_t                  sent_in;
  logic                       sent_push;
  logic                       sent_full;
  logic                       sent_empty;
  logic      [     SentW-1:0] sent_rdata;
  logic      [SentCountW-1:0] sent_count;

  always_comb begin
    sent_in        = '0;
    sent_in.slot   = out_side.slot;
    sent_in.gen    = out_side.gen;
    sent_in.mark   = MARK_NONE;
    sent_in.reason = NT_NONE;
  end

  assign sent_push = packet_done && out_side.new_result;
  assign sent_pop  = sent_valid && sent_ready;

  sbr_fifo #(
      .WIDTH(SentW),
      .DEPTH(SentDepth)
  ) u_sent_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (sent_push),
      .wdata(sent_in),
      .full (sent_full),
      .pop  (sent_pop),
      .rdata(sent_rdata),
      .empty(sent_empty),
      .count(sent_count)
  );

  assign sent_valid = !sent_empty;
  assign sent_ref   = slot_ref_t'(sent_rdata);

  // ==========================================================================
  // Counter event
  // ==========================================================================

  cnt_evt_t packet_out_evt;

  always_comb begin
    packet_out_evt             = '0;
    packet_out_evt.kind        = CE_PACKET_OUT;
    packet_out_evt.group_valid = 1'b1;
    packet_out_evt.group       = out_side.group;
    packet_out_evt.reason      = DROP_NONE;
    packet_out_evt.fault       = EV_NONE;
    packet_out_evt.slot        = out_side.slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt       <= '0;
    end else begin
      evt_valid <= packet_done;
      evt       <= packet_out_evt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Handshake holds
  localparam int OutBundleW = 1 + DataW + KeepW + 1 + UserW;
  localparam int SentBundleW = 1 + SentW;

  logic                   out_stalled;
  logic                   sent_stalled;
  logic [            2:0] decisions;
  logic [ OutBundleW-1:0] out_bundle;
  logic [SentBundleW-1:0] sent_bundle;

  assign out_stalled = m_axis_tvalid && !m_axis_tready;
  assign sent_stalled = sent_valid && !sent_ready;
  assign decisions = {grant_result, grant_copy, notify_take};
  assign out_bundle = {m_axis_tvalid, m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};
  assign sent_bundle = {sent_valid, sent_ref};

  // Waived because the disable iff terms are the only synchronous use of
  // rst_n, which the linter reports as a mixed reset.
  /* verilator lint_off SYNCASYNCNET */
  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !m_axis_tvalid);

  a_m_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stalled |=> $stable(out_bundle));

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(decisions));

  a_start_granted :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> grant_result || grant_copy);

  a_built_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> order_count != '0);

  a_no_pull_past_skid :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> !pull_beat);

  // Full rate: a cycle with m_axis_tready high leaves the skid empty, so a
  // beat can be pulled in every cycle that m_axis takes one.
  a_skid_empty_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tready |=> !skid_valid);

  a_notify_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) in_packet |-> !head_notice);

  a_sent_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) sent_push |-> !sent_full);

  a_sent_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) sent_owed <= SentCountW'(SentDepth));

  a_sent_fifo_within_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sent_count <= sent_owed);

  a_sent_stable :
  assert property (@(posedge clk) disable iff (!rst_n) sent_stalled |=> $stable(sent_bundle));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
