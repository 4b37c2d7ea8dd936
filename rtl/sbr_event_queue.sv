// ============================================================================
// sbr_event_queue.sv : fault record queue with one write port per source
// ============================================================================

module sbr_event_queue
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG         = SBR_CFG,
    parameter type      cnt_evt_t   = sbr_pkg::cnt_evt_t,
    parameter type      event_rec_t = sbr_pkg::event_rec_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic       [evt_sources(CFG)-1:0] evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Stream, counter kind and drop reason are for the counters only
    input  cnt_evt_t                          evt       [evt_sources(CFG)],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              head_valid,
    output event_rec_t                        head,
    input  logic                              pop,
    output logic                              pushed,
    output logic                              overflow
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int Sources = evt_sources(CFG);
  localparam int Depth = EVENT_QUEUE_DEPTH;
  localparam int PtrW = $clog2(Depth);
  localparam int CountW = $clog2(Depth + 1);
  localparam int RankW = $clog2(Sources + 1);

  if ((1 << PtrW) != Depth) begin : g_depth_check
    $error("EVENT_QUEUE_DEPTH must be a power of two");
  end

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic       [Sources-1:0] rec_valid_q;
  event_rec_t               rec_q       [Sources];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= '0;
      for (int s = 0; s < Sources; s++) begin
        rec_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Sources; s++) begin
        rec_valid_q[s] <= evt_valid[s] && (evt[s].fault != EV_NONE);
        if (evt_valid[s]) begin
          rec_q[s].code  <= evt[s].fault;
          rec_q[s].slot  <= evt[s].slot;
          rec_q[s].group <= evt[s].group;
          rec_q[s].seq   <= evt[s].seq;
          rec_q[s].mcast <= evt[s].mcast;
          rec_q[s].dest  <= evt[s].dest;
        end
      end
    end
  end

  // ==========================================================================
  // Placement
  // ==========================================================================

  // Records of one cycle take consecutive places after the tail in source
  // order; those that find no room are dropped and reported.
  logic       [   PtrW-1:0] head_ptr_q;
  logic       [   PtrW-1:0] tail_ptr_q;
  logic       [ CountW-1:0] count_q;
  event_rec_t               mem_q          [  Depth];

  logic                     pop_fire;
  logic       [ CountW-1:0] room;
  logic       [  RankW-1:0] rank           [Sources];
  logic       [Sources-1:0] accepted;
  logic       [  RankW-1:0] accepted_count;

  assign pop_fire = pop && head_valid;
  assign room     = CountW'(Depth) - count_q + CountW'(pop_fire);

  always_comb begin
    logic [RankW-1:0] seen;
    seen = '0;
    for (int s = 0; s < Sources; s++) begin
      rank[s]     = seen;
      accepted[s] = rec_valid_q[s] && (32'(seen) < 32'(room));
      seen        = seen + RankW'(rec_valid_q[s]);
    end
    accepted_count = RankW'($countones(accepted));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr_q <= '0;
      tail_ptr_q <= '0;
      count_q    <= '0;
      pushed     <= 1'b0;
      overflow   <= 1'b0;
    end else begin
      tail_ptr_q <= tail_ptr_q + PtrW'(accepted_count);
      head_ptr_q <= head_ptr_q + PtrW'(pop_fire);
      count_q    <= count_q + CountW'(accepted_count) - CountW'(pop_fire);
      pushed     <= (accepted != '0);
      overflow   <= ((rec_valid_q & ~accepted) != '0);
    end
  end

  // Record storage needs no reset; only entries below the count are read
  always_ff @(posedge clk) begin
    for (int s = 0; s < Sources; s++) begin
      if (accepted[s]) begin
        mem_q[tail_ptr_q+PtrW'(rank[s])] <= rec_q[s];
      end
    end
  end

  assign head_valid = (count_q != '0);
  assign head       = mem_q[head_ptr_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) tail_ptr_q == head_ptr_q + PtrW'(count_q));

  a_head_known :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head.code != EV_NONE);
`endif

endmodule
