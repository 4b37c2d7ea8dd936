// ============================================================================
// sbr_arrival_order.sv : header issue in port arrival order
// ============================================================================

module sbr_arrival_order
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type hdr_req_t = sbr_pkg::hdr_req_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic     [CFG.STREAMS-1:0] arrival,
    input  logic     [CFG.STREAMS-1:0] in_valid,
    output logic     [CFG.STREAMS-1:0] in_ready,
    input  hdr_req_t                   in_hdr            [CFG.STREAMS],
    output logic                       out_valid,
    input  logic                       out_ready,
    output hdr_req_t                   out_hdr,
    output logic     [  BARRIER_W-1:0] hdr_accepted_count,
    output logic     [  BARRIER_W-1:0] hdr_taken_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Streams = CFG.STREAMS;
  localparam int OrderDepth = Streams * HDR_WAIT_LIMIT;
  localparam int OrderPtrW = $clog2(OrderDepth);
  localparam int OrderCountW = $clog2(OrderDepth + 1);
  localparam int ArrivalsW = $clog2(Streams + 1);

  if (Streams < 1 || Streams > MAX_STREAMS) begin : g_stream_check
    $error("stream count out of range");
  end

  // ==========================================================================
  // Order FIFO of stream numbers
  // ==========================================================================

  // Every header that enters a stream's header queue enters this FIFO in the
  // same cycle, stream 0 first when both arrive together. An empty FIFO shows
  // the first arrival at once, as an empty header queue does.
  logic [  ArrivalsW-1:0] arrivals;
  logic [   STREAM_W-1:0] first_arrival;
  logic [   STREAM_W-1:0] head_stream;
  logic                   order_empty;
  logic                   order_valid;
  logic                   issue;
  logic [OrderCountW-1:0] order_count;
  logic [  OrderPtrW-1:0] order_wr_ptr;
  logic [  OrderPtrW-1:0] order_rd_ptr;
  logic [   STREAM_W-1:0] order_mem     [OrderDepth];

  function automatic logic [OrderPtrW-1:0] order_step(logic [OrderPtrW-1:0] ptr, int unsigned step);
    int unsigned next;
    next = 32'(ptr) + step;
    return OrderPtrW'((next >= OrderDepth) ? next - OrderDepth : next);
  endfunction

  function automatic int unsigned arrivals_below(int s);
    int unsigned below;
    below = 0;
    for (int lower = 0; lower < s; lower++) begin
      below += 32'(arrival[lower]);
    end
    return below;
  endfunction

  always_comb begin
    arrivals      = '0;
    first_arrival = '0;
    for (int s = Streams - 1; s >= 0; s--) begin
      arrivals = arrivals + ArrivalsW'(arrival[s]);
      if (arrival[s]) begin
        first_arrival = STREAM_W'(s);
      end
    end
  end

  assign order_empty = (order_count == '0);
  assign order_valid = !order_empty || (arrivals != '0);
  assign head_stream = order_empty ? first_arrival : order_mem[order_rd_ptr];

  // Arrivals are written in stream order from the write pointer on
  always_ff @(posedge clk) begin
    for (int s = 0; s < Streams; s++) begin
      if (arrival[s]) begin
        order_mem[order_step(order_wr_ptr, arrivals_below(s))] <= STREAM_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_ptr <= '0;
      order_rd_ptr <= '0;
      order_count  <= '0;
    end else begin
      order_wr_ptr <= order_step(order_wr_ptr, 32'(arrivals));
      if (issue) begin
        order_rd_ptr <= order_step(order_rd_ptr, 1);
      end
      order_count <= order_count + OrderCountW'(arrivals) - OrderCountW'(issue);
    end
  end

  // ==========================================================================
  // Header select
  // ==========================================================================

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      in_ready[s] = out_ready && (head_stream == STREAM_W'(s));
    end
  end

  // Every waiting header has an order entry, so the head stream alone says
  // whether a header waits. At one stream this is the ingress handshake.
  assign out_valid = in_valid[head_stream];
  assign out_hdr = in_hdr[head_stream];
  assign issue = out_valid && out_ready;

  // ==========================================================================
  // Command barrier counts
  // ==========================================================================

  // Headers accepted and issued over every stream. The accepted count keeps
  // its successors in registers and shows one of them while headers arrive,
  // so a command pushed in the cycle after a header beat is marked behind it.
  // Issue follows arrival order, so once the issued count reaches a mark,
  // every header counted by the mark has been issued.
  logic [BARRIER_W-1:0] accepted;
  logic [BARRIER_W-1:0] accepted_plus[1:Streams];

  always_comb begin
    hdr_accepted_count = accepted;
    for (int n = 1; n <= Streams; n++) begin
      if (arrivals == ArrivalsW'(n)) begin
        hdr_accepted_count = accepted_plus[n];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted        <= '0;
      hdr_taken_count <= '0;
      for (int n = 1; n <= Streams; n++) begin
        accepted_plus[n] <= BARRIER_W'(n);
      end
    end else begin
      if (arrivals != '0) begin
        accepted <= hdr_accepted_count;
        for (int n = 1; n <= Streams; n++) begin
          accepted_plus[n] <= hdr_accepted_count + BARRIER_W'(n);
        end
      end
      if (issue) begin
        hdr_taken_count <= hdr_taken_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Arrival stamps per stream, kept apart from the order FIFO. The header
  // issued must be the oldest waiting one, stream 0 first within a cycle.
  localparam int StampDepth = 2 * HDR_WAIT_LIMIT;
  localparam int StampPtrW = $clog2(StampDepth);

  logic [31:0] cycle;
  logic [31:0] stamp[Streams][StampDepth];
  logic [StampPtrW-1:0] stamp_wr[Streams];
  logic [StampPtrW-1:0] stamp_rd[Streams];
  logic [Streams-1:0] stamp_waiting;
  logic [31:0] stamp_head[Streams];
  logic issue_oldest;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      stamp_waiting[s] = (stamp_wr[s] != stamp_rd[s]) || arrival[s];
      stamp_head[s] = (stamp_wr[s] != stamp_rd[s]) ? stamp[s][stamp_rd[s]] : cycle;
    end
    issue_oldest = 1'b1;
    for (int s = 0; s < Streams; s++) begin
      if (stamp_waiting[s] && (s != 32'(head_stream))) begin
        if ((stamp_head[s] < stamp_head[head_stream]) ||
            ((stamp_head[s] == stamp_head[head_stream]) && (s < 32'(head_stream)))) begin
          issue_oldest = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      for (int s = 0; s < Streams; s++) begin
        stamp_wr[s] <= '0;
        stamp_rd[s] <= '0;
      end
    end else begin
      cycle <= cycle + 1'b1;
      for (int s = 0; s < Streams; s++) begin
        if (arrival[s]) begin
          stamp_wr[s] <= stamp_wr[s] + 1'b1;
        end
        if (issue && (head_stream == STREAM_W'(s))) begin
          stamp_rd[s] <= stamp_rd[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Streams; s++) begin
      if (arrival[s]) begin
        stamp[s][stamp_wr[s]] <= cycle;
      end
    end
  end

  // Waived because the disable iff terms are the only synchronous use of
  // rst_n, which the linter reports as a mixed reset.
  /* verilator lint_off SYNCASYNCNET */
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(order_count) + 32'(arrivals) - 32'(issue) <= OrderDepth);

  a_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> order_valid);

  a_head_has_header :
  assert property (@(posedge clk) disable iff (!rst_n) order_valid |-> in_valid[head_stream]);

  a_order_matches_queues :
  assert property (@(posedge clk) disable iff (!rst_n) order_valid == (in_valid != '0));

  a_issue_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> stamp_waiting[head_stream] && issue_oldest);

  a_issue_stream :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> out_hdr.stream == head_stream);

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready));

  a_accepted_plus :
  assert property (@(posedge clk) disable iff (!rst_n) accepted_plus[1] == accepted + 1'b1);

  a_taken_behind_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted - hdr_taken_count == BARRIER_W'(order_count));

  for (genvar s = 0; s < Streams; s++) begin : g_stream_asserts
    // The offer is held in a register of its own, because $stable on an
    // element of an unpacked array port is mis-sampled by Verilator
    hdr_req_t offered;
    hdr_req_t offered_q;
    logic     stalled_q;

    assign offered = in_hdr[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= in_valid[s] && !in_ready[s];
      end
    end

    always_ff @(posedge clk) begin
      offered_q <= offered;
    end

    a_hdr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        stalled_q |-> in_valid[s] && (offered == offered_q));

    a_stream_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[s] |-> offered.stream == STREAM_W'(s));

    a_stamps_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        StampPtrW'(stamp_wr[s] - stamp_rd[s]) <= StampPtrW'(HDR_WAIT_LIMIT));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
