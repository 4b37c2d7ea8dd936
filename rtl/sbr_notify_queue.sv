// ============================================================================
// sbr_notify_queue.sv : notification queue with two push ports
// ============================================================================

module sbr_notify_queue
  import sbr_pkg::*;
#(
    parameter  type pkt_meta_t = sbr_pkg::pkt_meta_t,
    parameter  int  DEPTH      = 16,
    localparam int  PtrW       = $clog2(DEPTH),
    localparam int  CountW     = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Tracker requests go ahead of builder requests in one cycle
    input  logic      first_valid,
    input  pkt_meta_t first,
    output logic      first_drop,
    input  logic      second_valid,
    input  pkt_meta_t second,
    output logic      second_drop,

    output logic      out_valid,
    input  logic      out_ready,
    output pkt_meta_t out,

    // One place back for each notification beat taken on m_axis
    input logic credit
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  pkt_meta_t              entries[DEPTH];
  logic      [  PtrW-1:0] head;
  logic      [  PtrW-1:0] tail;
  logic      [CountW-1:0] count;
  logic                   pop;

  assign out_valid = (count != '0);
  assign out       = entries[head];
  assign pop       = out_valid && out_ready;

  // ==========================================================================
  // Admission
  // ==========================================================================

  // A popped word keeps its place until its beat has left m_axis. A credit
  // returned in this cycle frees a place for a push in the same cycle.
  logic [CountW-1:0] owed;
  logic [  CountW:0] space;
  logic              take_first;
  logic              take_second;
  logic [  PtrW-1:0] second_at;
  logic [       1:0] pushes;

  assign space = (CountW + 1)'(DEPTH) - (CountW + 1)'(count) - (CountW + 1)'(owed) +
      (CountW + 1)'(credit);
  assign take_first = first_valid && (space != '0);
  assign take_second = second_valid && (space > (take_first ? 1 : 0));
  assign second_at = take_first ? (tail + 1'b1) : tail;
  assign pushes = 2'(take_first) + 2'(take_second);
  assign first_drop = first_valid && !take_first;
  assign second_drop = second_valid && !take_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
      owed  <= '0;
    end else begin
      if (pop) begin
        head <= head + 1'b1;
      end
      tail  <= tail + PtrW'(pushes);
      count <= count + CountW'(pushes) - CountW'(pop);
      owed  <= owed + CountW'(pop) - CountW'(credit);
    end
  end

  always_ff @(posedge clk) begin
    if (take_first) begin
      entries[tail] <= first;
    end
    if (take_second) begin
      entries[second_at] <= second;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  initial begin
    assert ((1 << PtrW) == DEPTH)
    else $error("notification queue depth must be a power of two");
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(owed) <= DEPTH);

  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n) credit |-> owed != '0);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out
  )));

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (first_drop || second_drop) |->
      (32'(count) + 32'(owed) + 32'(pushes) - 32'(credit) == DEPTH));

`endif

endmodule
