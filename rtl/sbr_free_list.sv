// ============================================================================
// sbr_free_list.sv : free slot queue behind a release quarantine
// ============================================================================

module sbr_free_list
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    localparam int SlotBits = $clog2(CFG.SLOTS),
    localparam int CountW = $clog2(CFG.SLOTS + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                fill_valid,
    input  logic [SlotBits-1:0] fill_slot,
    input  logic                release_valid,
    input  logic [SlotBits-1:0] release_slot,
    input  logic                pop,
    input  logic                pop_second,
    output logic                head_valid,
    output logic [SlotBits-1:0] head_slot,
    output logic                second_valid,
    output logic [SlotBits-1:0] second_slot,
    output logic [  CountW-1:0] available
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // A slot released in decision cycle X is in the head queue at cycle
  // X + QUARANTINE_CYCLES, so the op that decides that many cycles after the
  // releasing op is the first that can take it.
  localparam int Stages = QUARANTINE_CYCLES - 1;

  // Four head registers keep two heads ready for an op that takes two slots
  // every other cycle while the RAM refills them one per cycle.
  localparam int HeadDepth = 4;
  localparam int HeadCountW = $clog2(HeadDepth + 1);

  // ==========================================================================
  // Quarantine
  // ==========================================================================

  logic [  Stages-1:0] hold_valid;
  logic [SlotBits-1:0] hold_slot  [Stages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= '0;
    end else begin
      hold_valid <= {hold_valid[Stages-2:0], release_valid};
    end
  end

  always_ff @(posedge clk) begin
    hold_slot[0] <= release_slot;
    for (int i = 1; i < Stages; i++) begin
      hold_slot[i] <= hold_slot[i-1];
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  logic                  push;
  logic [  SlotBits-1:0] push_slot;
  logic [    CountW-1:0] free_count;
  logic [  SlotBits-1:0] wr_ptr;
  logic [  SlotBits-1:0] rd_ptr;
  logic [    CountW-1:0] stored;
  logic                  fetch;
  logic                  fetch_q;
  logic                  bypass;
  logic                  write;
  logic [  SlotBits-1:0] rd_data;
  logic [HeadCountW-1:0] head_count;
  logic [  SlotBits-1:0] heads      [HeadDepth];
  logic [HeadCountW-1:0] pops;
  logic [HeadCountW-1:0] kept;

  assign push      = fill_valid || hold_valid[Stages-1];
  assign push_slot = fill_valid ? fill_slot : hold_slot[Stages-1];

  assign pops      = HeadCountW'(pop) + HeadCountW'(pop_second);
  assign kept      = head_count - pops;

  // Heads refill from the RAM in order, and an arriving slot joins them
  // directly when the RAM holds nothing older. The fetched word lands first,
  // because a slot written to the RAM behind it would leave two free slots
  // with one head for a cycle.
  assign fetch     = (stored != '0) && (32'(kept) + 32'(fetch_q) < HeadDepth);
  assign bypass    = push && (stored == '0) && (32'(kept) + 32'(fetch_q) < HeadDepth);
  assign write     = push && !bypass;

  sbr_ram_1r1w #(
      .WIDTH(SlotBits),
      .DEPTH(CFG.SLOTS)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(rd_ptr),
      .rd_data(rd_data),
      .wr_en  (write),
      .wr_addr(wr_ptr),
      .wr_data(push_slot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      stored     <= '0;
      fetch_q    <= 1'b0;
      head_count <= '0;
      free_count <= '0;
      available  <= '0;
    end else begin
      if (write) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored     <= stored + CountW'(write) - CountW'(fetch);
      fetch_q    <= fetch;
      head_count <= kept + HeadCountW'(fetch_q) + HeadCountW'(bypass);
      free_count <= free_count + CountW'(push) - CountW'(pops);
      available  <= available + CountW'(fill_valid || release_valid) - CountW'(pops);
    end
  end

  // Shift out the taken heads and append the arriving slot
  always_ff @(posedge clk) begin
    for (int i = 0; i < HeadDepth; i++) begin
      if (32'(i) + 32'(pops) < HeadDepth) begin
        heads[i] <= heads[i+32'(pops)];
      end
      if ((32'(i) == 32'(kept)) && fetch_q) begin
        heads[i] <= rd_data;
      end
      if ((32'(i) == 32'(kept) + 32'(fetch_q)) && bypass) begin
        heads[i] <= push_slot;
      end
    end
  end

  assign head_valid   = (head_count != '0);
  assign head_slot    = heads[0];
  assign second_valid = (32'(head_count) > 1);
  assign second_slot  = heads[1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_pop_second :
  assert property (@(posedge clk) disable iff (!rst_n) pop_second |-> pop && second_valid);

  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> !pop);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(free_count) < CFG.SLOTS);

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_valid && (hold_valid[Stages-1] || release_valid)));

  a_heads_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(head_count) + 32'(fetch_q) <= HeadDepth);

  // Two heads whenever two slots are free and past quarantine
  a_heads_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(head_count) >= ((32'(free_count) < 2) ? 32'(free_count) : 2));

  a_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(available) == 32'(free_count) + $countones(
      hold_valid
  ));

  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stored) + 32'(head_count) + 32'(fetch_q) == 32'(free_count));
`endif

endmodule
