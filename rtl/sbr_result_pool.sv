// ============================================================================
// sbr_result_pool.sv : result packet buffers and their stream binding
// ============================================================================

module sbr_result_pool
  import sbr_pkg::*;
#(
    parameter  sbr_cfg_t CFG         = SBR_CFG,
    parameter  type      pkt_meta_t  = sbr_pkg::pkt_meta_t,
    parameter  type      tuser_out_t = sbr_pkg::tuser_out_t,
    parameter  type      beat_tag_t  = sbr_pkg::beat_tag_t,
    parameter  int       OpenW       = 2,
    localparam int       Buffers     = packet_buffers(CFG),
    localparam int       BufW        = $clog2(packet_buffers(CFG)),
    localparam int       Streams     = CFG.STREAMS,
    localparam int       BankBits    = $clog2(rows(CFG) / CFG.STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // Claim by a starting read
    output logic                   free_any,
    output logic      [  BufW-1:0] free_index,
    input  logic                   claim,
    input  logic      [SLOT_W-1:0] claim_slot,
    input  logic                   claim_new_result,
    input  logic      [ GEN_W-1:0] claim_gen,
    input  pkt_meta_t              claim_meta,

    // Meta read from the meta RAM with row 0
    input logic                  meta_valid,
    input logic      [ BufW-1:0] meta_buf,
    input logic      [GEN_W-1:0] meta_gen,
    input pkt_meta_t             meta,

    // Narrowed beats of the buffer being filled, and the check after them
    input  logic      [           BufW-1:0] fill_buf,
    input  logic      [        Streams-1:0] wr_valid,
    input  logic      [       BankBits-1:0] wr_row    [Streams],
    input  logic      [CFG.STREAM_BITS-1:0] wr_data   [Streams],
    input  logic                            finish,
    input  logic                            finish_ok,
    output pkt_meta_t                       fill_meta,
    input  logic      [          OpenW-1:0] reads_open,

    // Packet presented in read order, bound to a stream by its first beat
    output logic                                            pkt_valid,
    output logic                                            pkt_skip,
    output beat_tag_t                                       pkt_tag,
    input  logic                                            pkt_drop,
    input  logic       [Streams-1:0]                        stream_busy,
    input  logic       [Streams-1:0]                        beat_pull,
    output logic       [Streams-1:0][  CFG.STREAM_BITS-1:0] beat_data,
    output logic       [Streams-1:0][CFG.STREAM_BITS/8-1:0] beat_keep,
    output logic       [Streams-1:0]                        beat_last,
    output tuser_out_t                                      beat_user  [Streams],
    output beat_tag_t                                       beat_tag   [Streams]
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int DataW = CFG.STREAM_BITS;
  localparam int KeepW = CFG.STREAM_BITS / 8;
  localparam int OrderCountW = $clog2(Buffers + 1);

  // ==========================================================================
  // Free buffer
  // ==========================================================================

  logic [Buffers-1:0] buf_free;

  always_comb begin
    free_index = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (buf_free[b]) begin
        free_index = BufW'(b);
      end
    end
  end

  assign free_any = (buf_free != '0);

  // ==========================================================================
  // Packet buffers
  // ==========================================================================

  logic       [Buffers-1:0] buf_ready;
  logic       [Buffers-1:0] buf_accept;
  pkt_meta_t                buf_meta   [Buffers];
  logic       [  DataW-1:0] buf_data   [Buffers];
  logic       [  KeepW-1:0] buf_keep   [Buffers];
  logic       [Buffers-1:0] buf_last;
  logic       [Buffers-1:0] buf_skip;
  tuser_out_t               buf_user   [Buffers];
  beat_tag_t                buf_tag    [Buffers];

  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    sbr_packet_buffer #(
        .CFG        (CFG),
        .pkt_meta_t (pkt_meta_t),
        .tuser_out_t(tuser_out_t),
        .beat_tag_t (beat_tag_t)
    ) u_buffer (
        .clk             (clk),
        .rst_n           (rst_n),
        .claim           (claim && (free_index == BufW'(b))),
        .claim_slot      (claim_slot),
        .claim_new_result(claim_new_result),
        .claim_gen       (claim_gen),
        .claim_meta      (claim_meta),
        .meta_valid      (meta_valid && (meta_buf == BufW'(b))),
        .meta_gen        (meta_gen),
        .meta            (meta),
        .wr_valid        (wr_valid & {Streams{fill_buf == BufW'(b)}}),
        .wr_row          (wr_row),
        .wr_data         (wr_data),
        .finish          (finish && (fill_buf == BufW'(b))),
        .finish_ok       (finish_ok),
        .free            (buf_free[b]),
        .ready           (buf_ready[b]),
        .held_meta       (buf_meta[b]),
        .beat_data       (buf_data[b]),
        .beat_keep       (buf_keep[b]),
        .beat_last       (buf_last[b]),
        .beat_skip       (buf_skip[b]),
        .beat_user       (buf_user[b]),
        .beat_tag        (buf_tag[b]),
        .beat_accept     (buf_accept[b])
    );
  end

  assign fill_meta = buf_meta[fill_buf];

  // ==========================================================================
  // Packet order and stream binding
  // ==========================================================================

  // Reads finish in the order they started, which is the order egress
  // granted them. A failed read keeps its place and is passed over as a
  // drop. The head leaves the order when a free stream pulls its first
  // beat, and that stream then reads its bound buffer to the last beat.
  logic [       BufW-1:0] out_head;
  logic                   out_empty;
  logic                   out_full;
  logic [OrderCountW-1:0] out_count;
  logic [    Streams-1:0] bind_now;
  logic [       BufW-1:0] bound     [Streams];
  logic [       BufW-1:0] source    [Streams];

  assign bind_now = beat_pull & ~stream_busy;

  sbr_fifo #(
      .WIDTH(BufW),
      .DEPTH(Buffers)
  ) u_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (finish),
      .wdata(fill_buf),
      .full (out_full),
      .pop  (pkt_drop || (bind_now != '0)),
      .rdata(out_head),
      .empty(out_empty),
      .count(out_count)
  );

  assign pkt_valid = !out_empty;
  assign pkt_skip  = buf_skip[out_head];
  assign pkt_tag   = buf_tag[out_head];

  for (genvar s = 0; s < Streams; s++) begin : g_bind
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bound[s] <= '0;
      end else if (bind_now[s]) begin
        bound[s] <= out_head;
      end
    end

    assign source[s]    = stream_busy[s] ? bound[s] : out_head;
    assign beat_data[s] = buf_data[source[s]];
    assign beat_keep[s] = buf_keep[source[s]];
    assign beat_last[s] = buf_last[source[s]];
    assign beat_user[s] = buf_user[source[s]];
    assign beat_tag[s]  = buf_tag[source[s]];
  end

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      buf_accept[b] = pkt_drop && (out_head == BufW'(b));
      for (int s = 0; s < Streams; s++) begin
        buf_accept[b] |= beat_pull[s] && (source[s] == BufW'(b));
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  int unsigned ready_count;
  int unsigned filling_count;
  int unsigned busy_count;

  assign ready_count   = $countones(buf_ready);
  assign filling_count = Buffers - $countones(buf_free) - ready_count;
  assign busy_count    = $countones(stream_busy);

  // Everything the head must hold while it waits
  typedef struct packed {
    logic            skip;
    beat_tag_t       tag;
    logic [BufW-1:0] head;
  } head_t;

  head_t head_beat;
  logic  head_wait;

  assign head_wait = pkt_valid && !pkt_drop && (bind_now == '0);
  assign head_beat = '{pkt_skip, pkt_tag, out_head};

  a_claim_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> free_any);

  // Pool occupancy: a buffer fills for exactly one open read, and a ready
  // buffer is either presented in order or bound to one busy stream
  a_filling_open :
  assert property (@(posedge clk) disable iff (!rst_n) filling_count == 32'(reads_open));

  a_ready_buffers_queued :
  assert property (@(posedge clk) disable iff (!rst_n) ready_count == 32'(out_count) + busy_count);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(finish && out_full));

  // Each packet leaves on exactly one stream, once
  a_one_bind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bind_now));

  a_bind_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bind_now != '0) |-> pkt_valid && !pkt_skip && !pkt_drop);

  a_drop_presented :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_drop |-> pkt_valid && pkt_skip);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait |=> pkt_valid && $stable(
      head_beat
  ));

  for (genvar s = 0; s < Streams; s++) begin : g_stream_checks
    a_bound_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_busy[s] |-> buf_ready[bound[s]] && !buf_skip[bound[s]]);

    a_bound_not_presented :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_busy[s] && pkt_valid |-> bound[s] != out_head);

    for (genvar t = s + 1; t < Streams; t++) begin : g_other
      a_bound_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          stream_busy[s] && stream_busy[t] |-> bound[s] != bound[t]);
    end
  end
`endif

endmodule
