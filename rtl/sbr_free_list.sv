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
    input  logic                release_second_valid,
    input  logic [SlotBits-1:0] release_second_slot,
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
  // releasing op is the first that can take it. The last cycle of the delay
  // is the bypass register, which joins the heads behind the fetched words.
  localparam int Stages = QUARANTINE_CYCLES - 2;

  // Two heads can be taken in every cycle. The refill is decided from the
  // registers alone, as if two heads were taken, so the RAM ports never wait
  // for the decide cycle. Six head registers hold what arrives when none is
  // taken, and two words in flight from the RAM banks and the bypass
  // register cover the one-cycle read latency.
  localparam int HeadDepth = 6;
  localparam int HeadCountW = $clog2(HeadDepth + 1);
  localparam int BankDepth = CFG.SLOTS / 2;
  localparam int BankAddrW = SlotBits - 1;

  // ==========================================================================
  // Quarantine
  // ==========================================================================

  // The second lane carries a slot only beside one in the first lane, and
  // the first lane goes ahead of it in the queue
  logic [  Stages-1:0] hold_valid;
  logic [SlotBits-1:0] hold_slot         [Stages];
  logic [  Stages-1:0] hold_second_valid;
  logic [SlotBits-1:0] hold_second_slot  [Stages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid        <= '0;
      hold_second_valid <= '0;
    end else begin
      hold_valid        <= {hold_valid[Stages-2:0], release_valid};
      hold_second_valid <= {hold_second_valid[Stages-2:0], release_second_valid};
    end
  end

  always_ff @(posedge clk) begin
    hold_slot[0]        <= release_slot;
    hold_second_slot[0] <= release_second_slot;
    for (int i = 1; i < Stages; i++) begin
      hold_slot[i]        <= hold_slot[i-1];
      hold_second_slot[i] <= hold_second_slot[i-1];
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  logic                  push;
  logic [           1:0] pushes;
  logic [  SlotBits-1:0] push_slot    [        2];
  logic [           1:0] bypass;
  logic [           1:0] bypass_q;
  logic [  SlotBits-1:0] bypass_slot_q[        2];
  logic [           1:0] writes;
  logic [  SlotBits-1:0] write_slot   [        2];
  logic [    CountW-1:0] free_count;
  logic [  SlotBits-1:0] wr_ptr;
  logic [  SlotBits-1:0] rd_ptr;
  logic [    CountW-1:0] stored;
  logic [           1:0] fetch;
  logic [           1:0] fetch_q;
  logic                  fetch_bank_q;
  logic [HeadCountW-1:0] head_count;
  logic [  SlotBits-1:0] heads        [HeadDepth];
  logic [HeadCountW-1:0] pops;
  logic [HeadCountW-1:0] kept;
  logic [HeadCountW-1:0] room;
  logic [    CountW-1:0] stored_left;

  assign push = fill_valid || hold_valid[Stages-1];
  assign pushes = 2'(push) + 2'(hold_second_valid[Stages-1]);
  assign push_slot[0] = fill_valid ? fill_slot : hold_slot[Stages-1];
  assign push_slot[1] = hold_second_slot[Stages-1];

  assign pops = HeadCountW'(pop) + HeadCountW'(pop_second);
  assign kept = head_count - pops;
  assign room = HeadCountW'(HeadDepth) - head_count - HeadCountW'(fetch_q) - HeadCountW'(bypass_q);

  // Fetch as many stored words as the heads have room for, up to one per
  // bank. While the RAM holds a word, at least four head places are filled
  // or on their way, so two heads are ready in the cycle after any two are
  // taken.
  always_comb begin
    fetch = '0;
    if ((stored != '0) && (room != '0)) begin
      fetch = ((32'(stored) >= 2) && (32'(room) >= 2)) ? 2'd2 : 2'd1;
    end
  end

  // Arriving slots bypass the RAM when every stored word is fetched in this
  // cycle, as many as there are head places left behind those words. They
  // join the heads with the fetched words, and a slot that finds no place
  // is written behind them, so the queue order is kept.
  logic [HeadCountW-1:0] bypass_room;

  assign stored_left = stored - CountW'(fetch);
  assign bypass_room = (room > HeadCountW'(fetch)) ? room - HeadCountW'(fetch) : '0;

  always_comb begin
    bypass = '0;
    if (stored_left == '0) begin
      bypass = (32'(bypass_room) < 32'(pushes)) ? 2'(bypass_room) : pushes;
    end
  end

  assign writes = pushes - bypass;
  assign write_slot[0] = (bypass == 2'd1) ? push_slot[1] : push_slot[0];
  assign write_slot[1] = push_slot[1];

  // Even and odd queue positions sit in separate banks, so two consecutive
  // words are read in one cycle
  logic [BankAddrW-1:0] bank_rd_addr [2];
  logic                 bank_rd_en   [2];
  logic [ SlotBits-1:0] bank_rd_data [2];
  logic [BankAddrW-1:0] next_addr;
  logic                 bank_wr_en   [2];
  logic [BankAddrW-1:0] bank_wr_addr [2];
  logic [ SlotBits-1:0] bank_wr_data [2];
  logic [BankAddrW-1:0] next_wr_addr;

  assign next_addr = rd_ptr[SlotBits-1:1] + BankAddrW'(rd_ptr[0]);
  assign next_wr_addr = wr_ptr[SlotBits-1:1] + BankAddrW'(wr_ptr[0]);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_rd_en[b]   = (fetch == 2'd2) || ((fetch == 2'd1) && (rd_ptr[0] == 1'(b)));
    assign bank_rd_addr[b] = (rd_ptr[0] == 1'(b)) ? rd_ptr[SlotBits-1:1] : next_addr;

    // First written word at the write pointer, the second in the other bank
    assign bank_wr_en[b]   = (writes == 2'd2) || ((writes == 2'd1) && (wr_ptr[0] == 1'(b)));
    assign bank_wr_addr[b] = (wr_ptr[0] == 1'(b)) ? wr_ptr[SlotBits-1:1] : next_wr_addr;
    assign bank_wr_data[b] = (wr_ptr[0] == 1'(b)) ? write_slot[0] : write_slot[1];

    sbr_ram_1r1w #(
        .WIDTH(SlotBits),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b]),
        .rd_data(bank_rd_data[b]),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b])
    );
  end

  // Fetched words in queue order
  logic [SlotBits-1:0] fetched[2];

  assign fetched[0] = bank_rd_data[fetch_bank_q];
  assign fetched[1] = bank_rd_data[!fetch_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      stored       <= '0;
      fetch_q      <= '0;
      fetch_bank_q <= 1'b0;
      bypass_q     <= '0;
      head_count   <= '0;
      free_count   <= '0;
      available    <= '0;
    end else begin
      wr_ptr <= wr_ptr + SlotBits'(writes);
      rd_ptr <= rd_ptr + SlotBits'(fetch);
      stored <= stored_left + CountW'(writes);
      fetch_q <= fetch;
      fetch_bank_q <= rd_ptr[0];
      bypass_q <= bypass;
      head_count <= kept + HeadCountW'(fetch_q) + HeadCountW'(bypass_q);
      free_count <= free_count + CountW'(writes) + CountW'(bypass_q) - CountW'(pops);
      available    <= available + CountW'(fill_valid || release_valid) +
          CountW'(release_second_valid) - CountW'(pops);
    end
  end

  // Shift out the taken heads, then append the fetched words and the
  // bypassed slots
  always_ff @(posedge clk) begin
    bypass_slot_q <= push_slot;
    for (int i = 0; i < HeadDepth; i++) begin
      if (32'(i) + 32'(pops) < HeadDepth) begin
        heads[i] <= heads[i+32'(pops)];
      end
      for (int k = 0; k < 2; k++) begin
        if ((32'(i) == 32'(kept) + k) && (32'(fetch_q) > k)) begin
          heads[i] <= fetched[k];
        end
      end
      for (int k = 0; k < 2; k++) begin
        if ((32'(i) == 32'(kept) + 32'(fetch_q) + k) && (32'(bypass_q) > k)) begin
          heads[i] <= bypass_slot_q[k];
        end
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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> 32'(free_count) + 32'(bypass_q) + 32'(pushes) <= CFG.SLOTS);

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_valid && (hold_valid[Stages-1] || release_valid || hold_second_valid[Stages-1] ||
                       release_second_valid)));

  a_second_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_second_valid |-> release_valid && (release_second_slot != release_slot));

  a_second_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_second_valid[Stages-1] |-> hold_valid[Stages-1]);

  a_heads_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(head_count) + 32'(fetch_q) + 32'(bypass_q) <= HeadDepth);

  // Four head places or more are taken while the RAM holds a word
  a_heads_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stored != '0) |-> 32'(head_count) + 32'(fetch_q) + 32'(bypass_q) >= HeadDepth - 2);

  // Two heads whenever two slots are free and past quarantine, also in the
  // cycle after two were taken
  a_heads_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(head_count) >= ((32'(free_count) < 2) ? 32'(free_count) : 2));

  a_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(available) == 32'(free_count) + 32'(bypass_q) + $countones(
      hold_valid
  ) + $countones(
      hold_second_valid
  ));

  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stored) + 32'(head_count) + 32'(fetch_q) == 32'(free_count));

  // Queue order: the heads are the oldest slots that have left the
  // quarantine and not been taken, in the order they left it
  logic        [SlotBits-1:0] order          [CFG.SLOTS];
  int unsigned                order_first;
  int unsigned                order_next;
  logic                       heads_in_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_first <= 0;
      order_next  <= 0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (32'(pushes) > k) begin
          order[(order_next+k)%CFG.SLOTS] <= push_slot[k];
        end
      end
      order_next  <= (order_next + 32'(pushes)) % CFG.SLOTS;
      order_first <= (order_first + 32'(pops)) % CFG.SLOTS;
    end
  end

  always_comb begin
    heads_in_order = 1'b1;
    for (int i = 0; i < HeadDepth; i++) begin
      if ((32'(i) < 32'(head_count)) && (heads[i] != order[(order_first+i)%CFG.SLOTS])) begin
        heads_in_order = 1'b0;
      end
    end
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) heads_in_order);
`endif

endmodule
