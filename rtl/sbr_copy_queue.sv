// ============================================================================
// sbr_copy_queue.sv : bounded copy queue with per-group limit
// ============================================================================

module sbr_copy_queue
  import sbr_pkg::*;
#(
    parameter  type copy_req_t  = sbr_pkg::copy_req_t,
    parameter  int  DEPTH       = 16,
    parameter  int  GROUP_LIMIT = 2,
    localparam int  PtrW        = $clog2(DEPTH),
    localparam int  CountW      = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Requests from the tracker
    input  logic      req_valid,
    input  copy_req_t req,
    output logic      drop_valid,

    // Requests to the result builder
    output logic      out_valid,
    input  logic      out_ready,
    output copy_req_t out,
    input  logic      out_done
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  copy_req_t             entries  [DEPTH];
  logic      [DEPTH-1:0] occupied;
  logic      [ PtrW-1:0] head;
  logic      [ PtrW-1:0] next;
  logic      [ PtrW-1:0] tail;
  logic                  take;
  logic                  pop;

  // The builder takes the entry at next into a register of its own. The entry
  // keeps its place at the head until out_done, so it still counts against its
  // group and still answers duplicates while the builder holds it.
  assign out_valid = occupied[next];
  assign out       = entries[next];
  assign take      = out_valid && out_ready;
  assign pop       = out_done;

  // ==========================================================================
  // Admission
  // ==========================================================================

  // The head leaving in this cycle no longer counts against its group, but a
  // request equal to it is still answered by it.
  logic [ DEPTH-1:0] staying;
  logic [ DEPTH-1:0] same_group;
  logic [ DEPTH-1:0] same_copy;
  logic [CountW-1:0] group_count;
  logic              duplicate;
  logic              at_limit;
  logic              queue_full;
  logic              push;

  always_comb begin
    staying = occupied;
    if (pop) begin
      staying[head] = 1'b0;
    end
  end

  always_comb begin
    group_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      same_group[i] = staying[i] && (entries[i].meta.group == req.meta.group);
      same_copy[i]  = occupied[i] && (entries[i].slot == req.slot) &&
          (entries[i].gen == req.gen) && (entries[i].meta.mcast == req.meta.mcast) &&
          (entries[i].meta.dest == req.meta.dest);
      group_count = group_count + CountW'(same_group[i]);
    end
  end

  assign duplicate  = |same_copy;
  assign at_limit   = (32'(group_count) >= GROUP_LIMIT);
  assign queue_full = &staying;
  assign push       = req_valid && !duplicate && !at_limit && !queue_full;
  assign drop_valid = req_valid && !duplicate && (at_limit || queue_full);

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
      head     <= '0;
      next     <= '0;
      tail     <= '0;
    end else begin
      if (pop) begin
        head <= head + 1'b1;
      end
      if (take) begin
        next <= next + 1'b1;
      end
      if (push) begin
        tail <= tail + 1'b1;
      end
      occupied <= staying | (push ? (DEPTH'(1) << tail) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[tail] <= req;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  initial begin
    assert ((1 << PtrW) == DEPTH)
    else $error("copy queue depth must be a power of two");
  end

  a_push_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !staying[tail]);

  // The builder holds one entry, and only the head can be done
  a_one_handed_over :
  assert property (@(posedge clk) disable iff (!rst_n) PtrW'(next - head) <= PtrW'(1));

  a_done_handed_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_done |-> occupied[head] && (next != head));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out
  )));

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry_checks
    logic [CountW-1:0] peers;

    always_comb begin
      peers = '0;
      for (int j = 0; j < DEPTH; j++) begin
        peers = peers + CountW'(occupied[j] && (entries[j].meta.group == entries[i].meta.group));
      end
    end

    a_group_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        occupied[i] |-> (32'(peers) <= GROUP_LIMIT));

    for (genvar j = i + 1; j < DEPTH; j++) begin : g_pair
      a_no_duplicate :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(occupied[i] && occupied[j] && (entries[i].slot == entries[j].slot) &&
            (entries[i].gen == entries[j].gen) &&
            (entries[i].meta.mcast == entries[j].meta.mcast) &&
            (entries[i].meta.dest == entries[j].meta.dest)));
    end
  end

`endif

endmodule
