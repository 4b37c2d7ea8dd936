// ============================================================================
// sbr_free_list_formal.sv : head refill harness for the free list
// ============================================================================

module sbr_free_list_formal
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fill_request,
    input logic                         release_request,
    input logic [$clog2(CFG.SLOTS)-1:0] slot,
    input logic                         release_second_request,
    input logic [$clog2(CFG.SLOTS)-1:0] second_release_slot,
    input logic                         pop_request,
    input logic                         second_request
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int CountW = $clog2(CFG.SLOTS + 1);
  localparam int Stages = QUARANTINE_CYCLES - 2;
  localparam int HeadDepth = 6;

  // ==========================================================================
  // Stage A rules
  // ==========================================================================

  // Stage A fills the list only in the sweep, when nothing is released,
  // releases a second slot only beside a first and different from it, takes
  // one or two heads in any cycle and only heads it sees, and never holds
  // more than SLOTS slots in the list and quarantine. A request that breaks
  // this becomes an idle cycle.
  logic                fill_valid;
  logic                release_valid;
  logic                release_second_valid;
  logic                pop;
  logic                pop_second;
  logic                head_valid;
  logic                second_valid;
  logic [  CountW-1:0] available;
  logic                room;
  logic                last_stage;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [SlotBits-1:0] head_slot;
  logic [SlotBits-1:0] second_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_stage = u_list.hold_valid[Stages-1];
  assign room = 32'(available) < CFG.SLOTS;
  assign release_valid = release_request && room;
  assign release_second_valid = release_valid && release_second_request &&
      (32'(available) + 2 <= CFG.SLOTS) && (second_release_slot != slot);
  assign fill_valid = fill_request && room && !release_request && !last_stage &&
      (u_list.hold_valid == '0) && (u_list.hold_second_valid == '0);
  assign pop = pop_request && head_valid;
  assign pop_second = pop && second_request && second_valid;

  sbr_free_list #(
      .CFG(CFG)
  ) u_list (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fill_valid          (fill_valid),
      .fill_slot           (slot),
      .release_valid       (release_valid),
      .release_slot        (slot),
      .release_second_valid(release_second_valid),
      .release_second_slot (second_release_slot),
      .pop                 (pop),
      .pop_second          (pop_second),
      .head_valid          (head_valid),
      .head_slot           (head_slot),
      .second_valid        (second_valid),
      .second_slot         (second_slot),
      .available           (available)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  int   hold_count;
  int   head_places;
  int   all_places;
  logic list_counts;
  logic list_heads;
  logic heads_ready;

  always_comb begin
    hold_count = 0;
    for (int j = 0; j < Stages; j++) begin
      hold_count = hold_count + 32'(u_list.hold_valid[j]) + 32'(u_list.hold_second_valid[j]);
    end
  end

  assign head_places = 32'(u_list.head_count) + 32'(u_list.fetch_q);
  assign all_places = head_places + 32'(u_list.bypass_q);

  assign list_counts = (32'(u_list.stored) <= CFG.SLOTS) &&
      (SlotBits'(u_list.wr_ptr - u_list.rd_ptr) == SlotBits'(u_list.stored)) &&
      (32'(u_list.free_count) == 32'(u_list.stored) + head_places) &&
      (all_places <= HeadDepth) &&
      (32'(available) == 32'(u_list.free_count) + 32'(u_list.bypass_q) + hold_count) &&
      (32'(available) <= CFG.SLOTS) &&
      ((u_list.hold_second_valid & ~u_list.hold_valid) == '0);

  assign list_heads = ((u_list.fetch_q == '0) || (32'(u_list.head_count) >= 2)) &&
      ((u_list.stored == '0) || (all_places >= HeadDepth - 2));

  assign heads_ready = 32'(u_list.head_count) >=
      ((32'(u_list.free_count) < 2) ? 32'(u_list.free_count) : 2);

`ifdef FORMAL

  // --------------------------------------------------------------------------
  // Immediate form for the formal flow
  // --------------------------------------------------------------------------
  // Reset held in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      p_list_counts : assert (list_counts);
      p_list_heads : assert (list_heads);
      p_heads_ready : assert (heads_ready);
    end
  end

  // Two heads taken in consecutive cycles with the RAM refilling, arriving
  // slots joining the heads behind a fetched word, two slots arriving at
  // once into empty heads and taken together in the cycle after they land,
  // one of two arrivals written behind a bypassed one, and two written
  logic second_q;
  logic two_bypassed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q       <= 1'b0;
      two_bypassed_q <= 1'b0;
    end else begin
      second_q       <= pop_second;
      two_bypassed_q <= (u_list.bypass_q == 2'd2) && (u_list.head_count == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_two_every_cycle : cover (second_q && pop_second && (u_list.fetch_q == 2'd2));
      c_join_behind_fetch : cover ((u_list.bypass != '0) && (u_list.fetch == 2'd1) && pop_second);
      c_two_arrive_empty : cover (two_bypassed_q && pop_second);
      c_one_bypassed_one_written : cover ((u_list.bypass == 2'd1) && (u_list.writes == 2'd1));
      c_two_written : cover ((u_list.writes == 2'd2) && pop_second);
    end
  end

`else

  // --------------------------------------------------------------------------
  // Concurrent form for simulation
  // --------------------------------------------------------------------------
  a_list_counts :
  assert property (@(posedge clk) disable iff (!rst_n) list_counts);

  a_list_heads :
  assert property (@(posedge clk) disable iff (!rst_n) list_heads);

  a_heads_ready :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ready);

`endif

endmodule
