// ============================================================================
// sbr_ingress.sv : ingress header checker and payload row queue
// ============================================================================

module sbr_ingress
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter int STREAM = 0,
    parameter type hdr_req_t = sbr_pkg::hdr_req_t,
    parameter type cnt_evt_t = sbr_pkg::cnt_evt_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             init_done,
    input  logic                             enable,
    input  logic     [  CFG.STREAM_BITS-1:0] s_axis_tdata,
    input  logic     [CFG.STREAM_BITS/8-1:0] s_axis_tkeep,
    input  logic                             s_axis_tvalid,
    output logic                             s_axis_tready,
    input  logic                             s_axis_tlast,
    input  logic     [       TUSER_IN_W-1:0] s_axis_tuser,
    output logic                             hdr_valid,
    input  logic                             hdr_ready,
    output hdr_req_t                         hdr,
    output logic                             row_valid,
    input  logic                             row_ready,
    output logic     [     dp_bits(CFG)-1:0] row_data,
    output logic                             row_last,
    output logic                             row_pad,
    output logic                             row_frame_err,
    output logic                             row_high,
    output logic                             row_entry_last,
    output logic                             row_whole,
    input  logic                             packet_retire,
    output logic                             hdr_arrival,
    output logic                             evt_valid,
    output cnt_evt_t                         evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam bit Pair = (CFG.STREAMS > 1);
  localparam int DataW = dp_bits(CFG);
  localparam int BeatShift = $clog2(beat_bytes(CFG));
  localparam int LaneShift = $clog2(lanes(CFG));

  // At two streams the credits count payload queue entries (double rows),
  // enough for two packets of the largest size and the one being read
  localparam int RowCredits = Pair ? 3 * dp_rows(CFG) : ROW_CREDITS;
  localparam int RowCountW = $clog2(RowCredits + 1);
  localparam int CreditW = $clog2(PACKET_CREDITS + 1);
  localparam int HeaderWaitLimit = HDR_WAIT_LIMIT;
  localparam int HdrQueueDepth = HeaderWaitLimit;
  localparam int HdrPtrW = $clog2(HdrQueueDepth);
  localparam int HdrCountW = $clog2(HdrQueueDepth + 1);

  typedef enum logic [1:0] {
    BEAT_HEADER,
    BEAT_PAYLOAD,
    BEAT_DISCARD
  } beat_state_e;

  // ==========================================================================
  // Header decode and static checks
  // ==========================================================================

  hdr_t                  in_hdr;
  tuser_in_t             in_user;
  logic                  wide_type;
  logic                  fp8_type;
  logic                  length_bad;
  logic                  group_in_range;
  drop_e                 drop;
  logic                  static_pass;
  logic      [LEN_W-1:0] length_minus_one;
  logic      [ROW_W-1:0] new_last_row;
  logic      [ROW_W-1:0] new_last_beat;
  logic      [ROW_W-1:0] new_last_entry;
  logic                  new_single_end;
  hdr_req_t              new_hdr;

  assign in_hdr = hdr_t'(s_axis_tdata[HDR_BITS-1:0]);
  assign in_user = tuser_in_t'(s_axis_tuser);

  assign wide_type = (in_hdr.dtype == HDR_DT_FP32) || (in_hdr.dtype == HDR_DT_INT32);
  assign fp8_type = (in_hdr.dtype == HDR_DT_FP8_E4M3) || (in_hdr.dtype == HDR_DT_FP8_E5M2);

  always_comb begin
    if (in_user.length == '0) begin
      length_bad = 1'b1;
    end else if (fp8_type) begin
      length_bad = (in_user.length > LEN_W'(MAX_FP8_PAYLOAD_BYTES));
    end else begin
      length_bad = (in_user.length > LEN_W'(MAX_PAYLOAD_BYTES)) || in_user.length[0] ||
                   (wide_type && in_user.length[1]);
    end
  end

  assign group_in_range = in_hdr.group < HDR_GROUP_W'(CFG.GROUPS);

  always_comb begin
    if (in_hdr.version != 4'(HDR_VERSION)) begin
      drop = DROP_BAD_VERSION;
    end else if (in_hdr.opcode > HDR_OPC_MAX) begin
      drop = DROP_BAD_OPCODE;
    end else if (in_hdr.dtype > HDR_DT_FP8_E5M2) begin
      drop = DROP_BAD_DTYPE;
    end else if (length_bad) begin
      drop = DROP_BAD_LENGTH;
    end else if (in_hdr.notify || in_hdr.flag_reserved) begin
      drop = DROP_BAD_FLAGS;
    end else if (!group_in_range) begin
      drop = DROP_GROUP_RANGE;
    end else begin
      drop = DROP_NONE;
    end
  end

  assign static_pass = (drop == DROP_NONE);

  // Last payload beat, ceil(length / beat bytes) - 1, and last row, which
  // for FP8 is ceil(length / lanes) - 1. An FP8 packet with an odd row count
  // ends on a beat that carries one row.
  assign length_minus_one = in_user.length - 1'b1;
  assign new_last_beat = ROW_W'(length_minus_one >> BeatShift);
  assign new_last_row = fp8_type ? ROW_W'(length_minus_one >> LaneShift) : new_last_beat;
  assign new_single_end = !Pair && fp8_type && !new_last_row[0];
  assign new_last_entry = Pair ? dp_last_row(CFG, new_last_row) : new_last_beat;

  always_comb begin
    new_hdr            = '0;
    new_hdr.stream     = STREAM_W'(STREAM);
    new_hdr.group      = GROUP_W'(in_hdr.group);
    new_hdr.epoch      = in_hdr.epoch;
    new_hdr.seq        = in_hdr.seq;
    new_hdr.child      = in_hdr.child;
    new_hdr.opcode     = red_op_e'(in_hdr.opcode[1:0]);
    new_hdr.dtype      = dtype_e'(in_hdr.dtype[2:0]);
    new_hdr.result     = in_hdr.result;
    new_hdr.retransmit = in_hdr.retransmit;
    new_hdr.src_port   = in_user.src_port;
    new_hdr.length     = in_user.length;
    new_hdr.last_row   = new_last_row;
  end

  // ==========================================================================
  // Checked header
  // ==========================================================================

  // The check results of a header beat are registered with the header, which
  // takes credits, queue entries and events in the next cycle. This keeps the
  // decode off the fanout of the accept, the longest path from the s_axis
  // pins. Admission already counts the checked header, so this stage never
  // stalls, and the header queue shows the header in that same cycle.
  logic     checked_valid;
  logic     checked_last;
  logic     checked_pass;
  drop_e    checked_drop;
  logic     checked_in_range;
  hdr_req_t checked_hdr;
  logic     header_beat;
  logic     credit_take;
  logic     pad_take;
  logic     static_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_valid <= 1'b0;
      checked_last  <= 1'b0;
      checked_pass  <= 1'b0;
    end else begin
      checked_valid <= header_beat;
      if (header_beat) begin
        checked_last <= s_axis_tlast;
        checked_pass <= static_pass;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_beat) begin
      checked_drop     <= drop;
      checked_in_range <= group_in_range;
      checked_hdr      <= new_hdr;
    end
  end

  assign credit_take = checked_valid && checked_pass;
  assign pad_take    = credit_take && checked_last;
  assign static_drop = checked_valid && !checked_pass;

  // ==========================================================================
  // Beat tracking
  // ==========================================================================

  beat_state_e                 state;
  logic        [    ROW_W-1:0] beat_count;
  logic        [    ROW_W-1:0] last_beat;
  logic        [    ROW_W-1:0] last_entry;
  logic        [    ROW_W-1:0] entry_index;
  logic                        beat_opens;
  logic                        beat_closes;
  logic                        beat_high;
  logic                        packet_fp8;
  logic                        packet_single_end;
  logic        [RowCountW-1:0] rows_left;
  logic                        need_two;
  logic        [RowCountW-1:0] beat_rows;
  logic        [  CreditW-1:0] credits_used;
  logic        [HdrCountW-1:0] hdr_count;
  logic                        room_one;
  logic                        room_two;
  logic                        owed_pending;
  logic                        room_now;
  logic                        header_open;
  logic                        payload_open;
  logic                        pay_full;
  logic                        beat_accept;
  logic                        beat;
  logic                        payload_beat;
  logic                        discard_beat;
  logic                        first_discard;
  logic                        beat_is_last;
  logic                        hold_header;
  logic                        pad_behind;
  logic                        skip_payload;

  // Copies of the check result for admission alone. They keep the
  // high-fanout check flags off the s_axis_tready path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_header  <= 1'b0;
      pad_behind   <= 1'b0;
      skip_payload <= 1'b0;
    end else begin
      hold_header  <= header_beat && s_axis_tlast && !static_pass;
      pad_behind   <= header_beat && s_axis_tlast && static_pass;
      skip_payload <= header_beat && !s_axis_tlast && !static_pass;
    end
  end

  // A header beat takes a credit, a header queue entry and, when it ends the
  // packet, a payload entry.
  assign room_now = (credits_used != CreditW'(PACKET_CREDITS)) &&
                    (hdr_count < HdrCountW'(HeaderWaitLimit)) && !pay_full;

  // A header beat that follows a statically dropped header-only packet waits
  // one cycle, because that drop leaves its second event queued. A header
  // beat also waits while HeaderWaitLimit headers wait for op issue, which
  // bounds its lag when spawned ops hold the op pipeline. Behind a padded
  // packet the stream waits until its padded rows have their credits, which
  // costs cycles only after a framing error.
  assign header_open = enable && !hold_header && !pad_behind && !owed_pending && room_now;

  // A payload beat needs its row credits, two for an FP8 beat with two rows.
  // At two streams a beat that opens an entry needs one credit, and the beat
  // that fills its high half needs none.
  assign payload_open = Pair ? (!beat_opens || room_one) : (need_two ? room_two : room_one);

  // Entry of the beat at the port. At two streams beats 2k and 2k + 1 share
  // an entry, except for FP8, where every beat has one.
  assign entry_index = (Pair && !packet_fp8) ? (beat_count >> 1) : beat_count;
  assign beat_high = Pair && !packet_fp8 && beat_count[0] && (state == BEAT_PAYLOAD);
  assign beat_opens = !beat_high;
  assign beat_closes = !Pair || beat_high || packet_fp8 || beat_is_last || s_axis_tlast;

  // The first beat after a dropped header is discarded
  assign first_discard = (state == BEAT_PAYLOAD) && static_drop;

  always_comb begin
    case (state)
      BEAT_HEADER:  beat_accept = header_open;
      BEAT_PAYLOAD: beat_accept = payload_open || skip_payload;
      default:      beat_accept = 1'b1;
    endcase
  end

  assign s_axis_tready = init_done && beat_accept;

  assign beat = s_axis_tvalid && s_axis_tready;
  assign header_beat = beat && (state == BEAT_HEADER);
  assign payload_beat = beat && (state == BEAT_PAYLOAD) && !static_drop;
  assign discard_beat = beat && ((state == BEAT_DISCARD) || first_discard);
  assign beat_is_last = (beat_count == last_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= BEAT_HEADER;
      beat_count        <= '0;
      last_beat         <= '0;
      last_entry        <= '0;
      packet_fp8        <= 1'b0;
      packet_single_end <= 1'b0;
      rows_left         <= '0;
      need_two          <= 1'b0;
    end else begin
      if (first_discard) begin
        state <= BEAT_DISCARD;
      end

      if (header_beat) begin
        beat_count        <= '0;
        last_beat         <= new_last_beat;
        last_entry        <= new_last_entry;
        packet_fp8        <= fp8_type;
        packet_single_end <= new_single_end;
        rows_left         <= RowCountW'(Pair ? new_last_entry : new_last_row) + 1'b1;
        need_two          <= !Pair && fp8_type && !(new_single_end && (new_last_beat == '0));
        state             <= s_axis_tlast ? BEAT_HEADER : BEAT_PAYLOAD;
      end

      if (payload_beat) begin
        beat_count <= beat_count + 1'b1;
        rows_left <= rows_left - beat_rows;
        need_two <= !Pair && packet_fp8 && !(packet_single_end && (beat_count + 1'b1 == last_beat));
        if (s_axis_tlast) begin
          state <= BEAT_HEADER;
        end else if (beat_is_last) begin
          state <= BEAT_DISCARD;
        end
      end

      if (discard_beat && s_axis_tlast) begin
        state <= BEAT_HEADER;
      end
    end
  end

  // ==========================================================================
  // Packet credits
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else if (credit_take != packet_retire) begin
      credits_used <= credit_take ? credits_used + 1'b1 : credits_used - 1'b1;
    end
  end

  // ==========================================================================
  // Header queue
  // ==========================================================================

  // Admission holds the queue to HeaderWaitLimit entries, counting the
  // checked header. An empty queue passes the checked header straight to its
  // output, and an entry written and taken in one cycle leaves the count
  // unchanged.
  logic                   hdr_empty;
  logic                   hdr_pop;
  logic     [HdrPtrW-1:0] hdr_wr_ptr;
  logic     [HdrPtrW-1:0] hdr_rd_ptr;
  hdr_req_t               hdr_mem    [HdrQueueDepth];

  function automatic logic [HdrPtrW-1:0] hdr_next(logic [HdrPtrW-1:0] ptr);
    return (32'(ptr) == HdrQueueDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign hdr_empty = (hdr_count == '0);
  assign hdr_valid = !hdr_empty || credit_take;
  assign hdr = hdr_empty ? checked_hdr : hdr_mem[hdr_rd_ptr];
  assign hdr_pop = hdr_valid && hdr_ready;

  // Every checked header is written at the write pointer, which moves only
  // for a header that passed. This keeps the pass flag, which also drives
  // hdr_valid, off the write enables.
  always_ff @(posedge clk) begin
    if (checked_valid) begin
      hdr_mem[hdr_wr_ptr] <= checked_hdr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wr_ptr <= '0;
      hdr_rd_ptr <= '0;
      hdr_count  <= '0;
    end else begin
      if (credit_take) begin
        hdr_wr_ptr <= hdr_next(hdr_wr_ptr);
      end
      if (hdr_pop) begin
        hdr_rd_ptr <= hdr_next(hdr_rd_ptr);
      end
      if (credit_take != hdr_pop) begin
        hdr_count <= credit_take ? hdr_count + 1'b1 : hdr_count - 1'b1;
      end
    end
  end

  // Arrival strobe for the order of issue and the command barrier. A header
  // counts from the edge that takes its beat, and every stream checks its
  // header in the cycle after that edge.
  assign hdr_arrival = credit_take;

  // ==========================================================================
  // Payload queue and row port
  // ==========================================================================

  logic                 pay_push;
  logic                 push_pad;
  logic [    ROW_W-1:0] push_extra;
  logic                 push_last;
  logic                 push_frame_err;
  logic [RowCountW-1:0] push_rows;
  logic [RowCountW-1:0] push_owed;

  assign beat_rows = Pair ? RowCountW'(beat_opens) : RowCountW'(need_two ? 2 : 1);

  // Framing is judged on the beat where the declared length ends. A packet
  // that ends early owes the rows of its padded beats, and a header-only
  // packet owes every row. The padded entry of a header-only packet is
  // written once its header is checked, which never meets a payload beat.
  always_comb begin
    pay_push       = 1'b0;
    push_pad       = 1'b0;
    push_extra     = '0;
    push_last      = 1'b0;
    push_frame_err = 1'b0;
    push_rows      = '0;
    push_owed      = '0;

    if (pad_take) begin
      pay_push       = 1'b1;
      push_pad       = 1'b1;
      push_extra     = last_entry;
      push_last      = 1'b1;
      push_frame_err = 1'b1;
      push_owed      = rows_left;
    end

    if (payload_beat) begin
      pay_push  = beat_closes;
      push_rows = beat_rows;
      if (beat_is_last) begin
        push_last      = 1'b1;
        push_frame_err = !s_axis_tlast;
      end else if (s_axis_tlast) begin
        push_extra     = last_entry - entry_index;
        push_last      = 1'b1;
        push_frame_err = 1'b1;
        push_owed      = rows_left - beat_rows;
      end
    end
  end

  sbr_ingress_rows #(
      .CFG    (CFG),
      .CREDITS(RowCredits)
  ) u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat           (beat),
      .beat_data      (s_axis_tdata),
      .beat_high      (beat_high),
      .push           (pay_push),
      .push_pad       (push_pad),
      .push_extra     (push_extra),
      .push_last      (push_last),
      .push_frame_err (push_frame_err),
      .push_fp8       (packet_fp8),
      .push_single_end(packet_single_end && push_last),
      .charge_rows    (push_rows),
      .push_owed      (push_owed),
      .room_one       (room_one),
      .room_two       (room_two),
      .owed_pending   (owed_pending),
      .pay_full       (pay_full),
      .hdr_pop        (hdr_pop),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_data       (row_data),
      .row_last       (row_last),
      .row_pad        (row_pad),
      .row_frame_err  (row_frame_err),
      .row_high       (row_high),
      .row_entry_last (row_entry_last),
      .row_whole      (row_whole)
  );

  // ==========================================================================
  // Counter events
  // ==========================================================================

  cnt_evt_t packet_in_evt;
  cnt_evt_t drop_evt;
  cnt_evt_t evt_hold;
  logic     evt_hold_valid;

  always_comb begin
    packet_in_evt             = '0;
    packet_in_evt.stream      = STREAM_W'(STREAM);
    packet_in_evt.kind        = CE_PACKET_IN;
    packet_in_evt.group_valid = checked_in_range;
    packet_in_evt.group       = checked_hdr.group;
    packet_in_evt.reason      = DROP_NONE;
    packet_in_evt.fault       = EV_NONE;
    packet_in_evt.seq         = checked_hdr.seq;

    drop_evt                  = packet_in_evt;
    drop_evt.kind             = CE_DROP;
    drop_evt.reason           = checked_drop;
    drop_evt.retransmit       = checked_hdr.retransmit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid      <= 1'b0;
      evt            <= '0;
      evt_hold_valid <= 1'b0;
    end else begin
      evt_valid      <= checked_valid || evt_hold_valid;
      evt            <= evt_hold_valid ? evt_hold : packet_in_evt;
      evt_hold_valid <= static_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (static_drop) begin
      evt_hold <= drop_evt;
    end
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // Input tkeep is not checked, and the header's status and reserved fields
  // are ignored on input.
  logic unused_inputs;
  assign unused_inputs = ^{s_axis_tkeep, in_hdr.status, in_hdr.reserved};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int ShadowDepth = 2 * PACKET_CREDITS;
  localparam int ShadowPtrW = $clog2(ShadowDepth);

  logic row_take;
  logic packet_end;

  assign row_take   = row_valid && row_ready;
  assign packet_end = row_take && row_last;

  // Shadow of the declared last row and last beat of every packet between
  // header and row port. A beat is counted at its first row, which is never
  // a high row. At two streams both are the last entry.
  logic [ROW_W-1:0] shadow_last_row[ShadowDepth];
  logic [ROW_W-1:0] shadow_last_beat[ShadowDepth];
  logic [ShadowPtrW-1:0] shadow_wr;
  logic [ShadowPtrW-1:0] shadow_rd;
  logic [ShadowPtrW:0] shadow_count;
  logic [ShadowPtrW:0] shadow_ahead;
  logic [ROW_W-1:0] shadow_row;
  logic [ROW_W-1:0] shadow_beat;
  logic shadow_beat_started;
  logic [ROW_W-1:0] take_beat;

  // Beat of the row being taken within its packet
  assign take_beat = !shadow_beat_started ? '0 : (row_high ? shadow_beat : shadow_beat + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr           <= '0;
      shadow_rd           <= '0;
      shadow_count        <= '0;
      shadow_ahead        <= '0;
      shadow_row          <= '0;
      shadow_beat         <= '0;
      shadow_beat_started <= 1'b0;
    end else begin
      if (credit_take) begin
        shadow_wr <= shadow_wr + 1'b1;
      end
      if (row_take) begin
        shadow_row <= row_last ? '0 : shadow_row + 1'b1;
      end
      if (row_take && !row_high) begin
        shadow_beat <= take_beat;
      end
      if (row_take) begin
        shadow_beat_started <= !row_last;
      end
      if (packet_end) begin
        shadow_rd <= shadow_rd + 1'b1;
      end
      if (credit_take != packet_end) begin
        shadow_count <= credit_take ? shadow_count + 1'b1 : shadow_count - 1'b1;
      end
      if (hdr_pop != packet_end) begin
        shadow_ahead <= hdr_pop ? shadow_ahead + 1'b1 : shadow_ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (credit_take) begin
      shadow_last_row[shadow_wr] <= Pair ? dp_last_row(
          CFG, checked_hdr.last_row
      ) : checked_hdr.last_row;
      shadow_last_beat[shadow_wr] <= Pair ? dp_last_row(
          CFG, checked_hdr.last_row
      ) : ROW_W'((checked_hdr.length - 1'b1) >> BeatShift);
    end
  end

  // Shadow of the header queue, in the order headers were checked
  localparam int ShadowHdrDepth = 2 * HdrQueueDepth;
  localparam int ShadowHdrPtrW = $clog2(ShadowHdrDepth);

  hdr_req_t shadow_hdr[ShadowHdrDepth];
  logic [ShadowHdrPtrW-1:0] shadow_hdr_wr;
  logic [ShadowHdrPtrW-1:0] shadow_hdr_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_hdr_wr <= '0;
      shadow_hdr_rd <= '0;
    end else begin
      if (credit_take) begin
        shadow_hdr_wr <= shadow_hdr_wr + 1'b1;
      end
      if (hdr_pop) begin
        shadow_hdr_rd <= shadow_hdr_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (credit_take) begin
      shadow_hdr[shadow_hdr_wr] <= checked_hdr;
    end
  end

  // A header taken in the cycle it is checked has no shadow entry yet
  logic     shadow_hdr_empty;
  hdr_req_t shadow_hdr_head;

  assign shadow_hdr_empty = (shadow_hdr_wr == shadow_hdr_rd);
  assign shadow_hdr_head  = shadow_hdr_empty ? checked_hdr : shadow_hdr[shadow_hdr_rd];

  // Handshake holds
  logic             hdr_stalled;
  logic             row_stalled;
  logic [DataW+5:0] row_bundle;

  assign hdr_stalled = hdr_valid && !hdr_ready;
  assign row_stalled = row_valid && !row_ready;
  assign row_bundle = {
    row_valid, row_data, row_last, row_pad, row_frame_err, row_high, row_entry_last
  };

  // Waived because the disable iff terms are the only synchronous use of
  // rst_n, which the linter reports as a mixed reset.
  /* verilator lint_off SYNCASYNCNET */
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_axis_tready);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits_used <= CreditW'(PACKET_CREDITS));

  a_credit_returned_once :
  assert property (@(posedge clk) disable iff (!rst_n) packet_retire |-> credits_used != '0);

  a_header_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_beat |-> credits_used + CreditW'(credit_take) < CreditW'(PACKET_CREDITS));

  a_checked_once :
  assert property (@(posedge clk) disable iff (!rst_n) checked_valid == $past(header_beat));

  a_admission_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      {hold_header, pad_behind, skip_payload} ==
      {static_drop && checked_last, pad_take, static_drop && !checked_last});

  a_checked_header_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_valid && state == BEAT_HEADER |-> checked_last);

  a_hdr_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_valid |-> hdr_count < HdrCountW'(HdrQueueDepth));

  a_hdr_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_pop |-> !hdr_empty || credit_take);

  a_header_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_count + HdrCountW'(credit_take) <= HdrCountW'(HeaderWaitLimit));

  a_hdr_queue_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) CreditW'(hdr_count) <= credits_used);

  a_header_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_pop |-> (!shadow_hdr_empty || credit_take) && hdr == shadow_hdr_head);

  a_pad_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pad_take |-> !payload_beat);

  a_no_owed_in_payload :
  assert property (@(posedge clk) disable iff (!rst_n) state == BEAT_PAYLOAD |-> !owed_pending);

  a_rows_charged_by_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_beat && beat_is_last |-> rows_left == beat_rows);

  a_owed_rows_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_push && push_frame_err |-> rows_left == push_rows + push_owed);

  a_event_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) checked_valid |-> !evt_hold_valid);

  a_row_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> shadow_ahead != '0 && shadow_count != '0);

  a_headers_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_ahead <= shadow_count);

  a_shadow_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_count <= (ShadowPtrW+1)'(ShadowDepth));

  a_rows_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> row_last == (shadow_row == shadow_last_row[shadow_rd]));

  a_beats_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_end |-> take_beat == shadow_last_beat[shadow_rd]);

  a_last_row_from_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take && (shadow_row == shadow_last_row[shadow_rd]) |-> row_entry_last);

  a_frame_err_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_frame_err |-> row_last);

  a_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_stalled |=> hdr_valid && $stable(hdr));

  a_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n) row_stalled |=> $stable(row_bundle));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
