// ============================================================================
// sbr_accum_dispatch.sv : per-stream decision queues and oldest-ready pick
// ============================================================================

module sbr_accum_dispatch
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG        = SBR_CFG,
    parameter type      decision_t = sbr_pkg::decision_t
) (
    input logic clk,
    input logic rst_n,

    // Decisions in issue order
    input logic                       dec_valid,
    input decision_t                  dec,
    input logic      [     GEN_W-1:0] slot_gen       [ CFG.SLOTS],
    input logic      [GEN_WRITES-1:0] gen_write_valid,
    input logic      [    SLOT_W-1:0] gen_write_slot [GEN_WRITES],

    // Whole packet at the head of each row port, and ports the take is on
    input logic row_whole[CFG.STREAMS],
    input logic port_busy[CFG.STREAMS],

    // Next decision to start
    output logic      next_valid,
    output decision_t next,
    output logic      next_stale,
    input  logic      next_pop,

    // Replay queue head, for the parking prefetch
    output logic      replay_next,
    output decision_t replay_head
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Queues = CFG.STREAMS + 1;
  localparam int ReplayQueue = CFG.STREAMS;
  localparam int MaxDepth = PACKET_CREDITS;
  localparam int PtrW = $clog2(MaxDepth);
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int DecW = $bits(decision_t);
  localparam int AgeW = 8;
  localparam int ReplayPtrW = $clog2(REPLAY_CREDITS);

  // Ages compare modulo 2^AgeW, so every decision held must be within half
  // the range of every other
  if (CFG.STREAMS * PACKET_CREDITS + REPLAY_CREDITS + 2 >= 2 ** (AgeW - 1)) begin : g_age_check
    $error("decision age counter is too narrow for the queues");
  end

  if (REPLAY_CREDITS > MaxDepth) begin : g_depth_check
    $error("replay queue is deeper than a stream queue");
  end

  function automatic int queue_depth(int queue);
    return (queue == ReplayQueue) ? REPLAY_CREDITS : PACKET_CREDITS;
  endfunction

  typedef struct packed {
    logic              accept;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic [AgeW-1:0]   age;
  } key_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
  } park_key_t;

  // a issued before b
  function automatic logic age_older(logic [AgeW-1:0] a, logic [AgeW-1:0] b);
    logic [AgeW-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[AgeW-1];
  endfunction

  function automatic logic same_chunk(logic accept, logic [SLOT_W-1:0] slot_a,
                                      logic [GEN_W-1:0] gen_a, logic [SLOT_W-1:0] slot_b,
                                      logic [GEN_W-1:0] gen_b);
    return accept && (slot_a == slot_b) && (gen_a == gen_b);
  endfunction

  // ==========================================================================
  // Issue age
  // ==========================================================================

  logic [AgeW-1:0] issue_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_age <= '0;
    end else if (dec_valid) begin
      issue_age <= issue_age + 1'b1;
    end
  end

  // ==========================================================================
  // Generation watch
  // ==========================================================================

  // A waiting decision goes stale at the first change of its slot's
  // generation after it was decided, and stays stale, so a generation that
  // wraps back to the same value while a stream pauses never matches again.
  // Generation writes name their slot, so each entry compares slot numbers
  // and the generation select is needed only for the decision pushed.
  logic                push_written;
  logic                push_stale;
  logic [MaxDepth-1:0] written      [Queues];
  logic [MaxDepth-1:0] stale        [Queues];
  logic [  Queues-1:0] head_stale;

  function automatic logic slot_written(logic [GEN_WRITES-1:0] write_valid,
                                        logic [SLOT_W-1:0] write_slot[GEN_WRITES],
                                        logic [SLOT_W-1:0] slot);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < GEN_WRITES; w++) begin
      if (write_valid[w] && (write_slot[w] == slot)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic      [  Queues-1:0] push;
  logic      [  Queues-1:0] pop;
  logic      [  Queues-1:0] full;
  logic      [  Queues-1:0] empty;
  logic      [  Queues-1:0] pick;
  decision_t                body_head [        Queues];
  key_t                     head_key  [        Queues];
  key_t                     keys      [        Queues] [MaxDepth];
  logic      [MaxDepth-1:0] held      [        Queues];
  park_key_t                park_keys [REPLAY_CREDITS];
  park_key_t                park_head;
  key_t                     key_in;

  always_comb begin
    key_in        = '0;
    key_in.accept = dec.accept;
    key_in.slot   = dec.slot;
    key_in.gen    = dec.gen;
    key_in.age    = issue_age;
  end

  assign push_written = slot_written(gen_write_valid, gen_write_slot, dec.slot);
  assign push_stale = dec.accept && (push_written || (slot_gen[dec.slot[SlotBits-1:0]] != dec.gen));

  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      for (int i = 0; i < MaxDepth; i++) begin
        written[q][i] = slot_written(gen_write_valid, gen_write_slot, keys[q][i].slot);
      end
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    localparam int Depth = queue_depth(q);

    localparam int CountW = $clog2(Depth + 1);

    logic [  DecW-1:0] body_bits;
    logic [  PtrW-1:0] rd_ptr;
    logic [  PtrW-1:0] wr_ptr;
    logic [CountW-1:0] count;
    key_t              head_reg;

    function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
      return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
    endfunction

    if (q == ReplayQueue) begin : g_replay
      assign push[q] = dec_valid && dec.replay;

      // Parking slots the waiting replays will read
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < REPLAY_CREDITS; i++) begin
            park_keys[i] <= '0;
          end
        end else if (push[q]) begin
          park_keys[wr_ptr[ReplayPtrW-1:0]] <= '{
              valid: dec.accept && dec.park_valid,
              slot: dec.park_slot,
              gen: dec.park_gen
          };
        end
      end

      assign park_head = park_keys[rd_ptr[ReplayPtrW-1:0]];
    end else begin : g_stream
      assign push[q] = dec_valid && !dec.replay && (32'(dec.stream) == q);
    end
    assign pop[q] = next_pop && pick[q];

    sbr_fifo_1r1w #(
        .WIDTH(DecW),
        .DEPTH(Depth)
    ) u_body (
        .clk  (clk),
        .rst_n(rst_n),
        .push (push[q]),
        .wdata(dec),
        .full (full[q]),
        .pop  (pop[q]),
        .rdata(body_bits),
        .empty(empty[q]),
        .count(count)
    );

    assign body_head[q] = decision_t'(body_bits);

    // Keys of every waiting entry stay in flops for the same-chunk search
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr   <= '0;
        wr_ptr   <= '0;
        held[q]  <= '0;
        stale[q] <= '0;
        head_reg <= '0;
        for (int i = 0; i < MaxDepth; i++) begin
          keys[q][i] <= '0;
        end
      end else begin
        if (push[q]) begin
          wr_ptr <= next_ptr(wr_ptr);
          keys[q][wr_ptr] <= key_in;
        end
        if (pop[q]) begin
          rd_ptr <= next_ptr(rd_ptr);
        end

        // The head key is kept in its own register, loaded as the head moves,
        // so the search starts from a flop and not from the key mux
        if (pop[q] && (32'(count) > 1)) begin
          head_reg <= keys[q][next_ptr(rd_ptr)];
        end else if (push[q] && (empty[q] || (pop[q] && (32'(count) == 1)))) begin
          head_reg <= key_in;
        end

        for (int i = 0; i < Depth; i++) begin
          if (push[q] && (32'(wr_ptr) == i)) begin
            held[q][i] <= 1'b1;
          end else if (pop[q] && (32'(rd_ptr) == i)) begin
            held[q][i] <= 1'b0;
          end
        end

        for (int i = 0; i < Depth; i++) begin
          if (push[q] && (32'(wr_ptr) == i)) begin
            stale[q][i] <= push_stale;
          end else if (held[q][i] && written[q][i]) begin
            stale[q][i] <= 1'b1;
          end
        end
      end
    end

    assign head_key[q]   = head_reg;
    assign head_stale[q] = stale[q][rd_ptr];

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */
    a_head_register :
    assert property (@(posedge clk) disable iff (!rst_n) !empty[q] |-> head_reg == keys[q][rd_ptr]);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  // ==========================================================================
  // Head state, registered
  // ==========================================================================

  // Each flag describes the head of the cycle before. A head that moved, or
  // a queue that was empty, is not known yet and holds every pick for one
  // cycle, so the compares never sit in front of the start mux.
  logic [Queues-1:0] known;
  logic [Queues-1:0] blocked;
  logic [Queues-1:0] older        [Queues];
  logic [Queues-1:0] waiting;
  logic [Queues-1:0] live;

  // Older waiting entries of the same live chunk in the other queues. A
  // replay also reads its parking slot, so it waits for an older park into
  // that slot, and a decision into a parking slot waits for an older replay
  // that reads it.
  logic              park_waiting;
  key_t              last_key     [Queues];

  always_comb begin
    waiting      = '0;
    park_waiting = 1'b0;
    for (int q = 0; q < Queues; q++) begin
      for (int other = 0; other < CFG.STREAMS; other++) begin
        if (other != q) begin
          for (int i = 0; i < PACKET_CREDITS; i++) begin
            if (held[other][i] && !stale[other][i] && same_chunk(
                    keys[other][i].accept,
                    keys[other][i].slot,
                    keys[other][i].gen,
                    head_key[q].slot,
                    head_key[q].gen
                ) && age_older(
                    keys[other][i].age, head_key[q].age
                )) begin
              waiting[q] = 1'b1;
            end
          end
        end
      end
      if (q != ReplayQueue) begin
        for (int i = 0; i < REPLAY_CREDITS; i++) begin
          if (held[ReplayQueue][i] && !stale[ReplayQueue][i] && age_older(
                  keys[ReplayQueue][i].age, head_key[q].age
              ) && (same_chunk(
                  keys[ReplayQueue][i].accept,
                  keys[ReplayQueue][i].slot,
                  keys[ReplayQueue][i].gen,
                  head_key[q].slot,
                  head_key[q].gen
              ) || same_chunk(
                  park_keys[i].valid,
                  park_keys[i].slot,
                  park_keys[i].gen,
                  head_key[q].slot,
                  head_key[q].gen
              ))) begin
            waiting[q] = 1'b1;
          end
        end
      end
      // A head seen last cycle is checked against its slot generation from
      // the registered key, so the generation mux follows a flop; a new head
      // counts as live until then.
      live[q] = !known[q] || (slot_gen[last_key[q].slot[SlotBits-1:0]] == last_key[q].gen);
    end
    for (int other = 0; other < CFG.STREAMS; other++) begin
      for (int i = 0; i < PACKET_CREDITS; i++) begin
        if (held[other][i] && !stale[other][i] && same_chunk(
                keys[other][i].accept,
                keys[other][i].slot,
                keys[other][i].gen,
                park_head.slot,
                park_head.gen
            ) && age_older(
                keys[other][i].age, head_key[ReplayQueue].age
            )) begin
          park_waiting = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known   <= '0;
      blocked <= '0;
      for (int q = 0; q < Queues; q++) begin
        older[q]    <= '0;
        last_key[q] <= '0;
      end
    end else begin
      for (int q = 0; q < Queues; q++) begin
        known[q]    <= !empty[q] && !pop[q];
        last_key[q] <= head_key[q];
        blocked[q] <= head_key[q].accept && live[q] && !head_stale[q] && waiting[q];
        if (q == ReplayQueue && park_head.valid && park_waiting) begin
          blocked[q] <= 1'b1;
        end
        for (int r = 0; r < Queues; r++) begin
          older[q][r] <= age_older(head_key[q].age, head_key[r].age);
        end
      end
    end
  end

  // ==========================================================================
  // Oldest ready pick
  // ==========================================================================

  // Whole packets are taken as they show, so a stream's next packet can start
  // in the start right after its last one
  logic [Queues-1:0] ready;
  logic [Queues-1:0] candidate;
  logic              settled;

  always_comb begin
    ready[ReplayQueue] = 1'b1;
    for (int s = 0; s < CFG.STREAMS; s++) begin
      ready[s] = row_whole[s] && !port_busy[s];
    end
  end

  always_comb begin
    settled = 1'b1;
    for (int q = 0; q < Queues; q++) begin
      candidate[q] = known[q] && ready[q] && !blocked[q];
      if (!empty[q] && !known[q]) begin
        settled = 1'b0;
      end
    end
    for (int q = 0; q < Queues; q++) begin
      pick[q] = settled && candidate[q];
      for (int r = 0; r < Queues; r++) begin
        if (r != q && candidate[r] && older[r][q]) begin
          pick[q] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    next       = '0;
    next_stale = 1'b0;
    for (int q = 0; q < Queues; q++) begin
      if (pick[q]) begin
        next       = body_head[q];
        next_stale = head_stale[q];
      end
    end
  end

  assign next_valid  = (pick != '0);
  assign replay_next = pick[ReplayQueue];
  assign replay_head = body_head[ReplayQueue];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Any older decision of the started one's live chunk, or of a replay's
  // parking slot, still waiting
  logic passed_own_chunk;
  logic passed_park;
  key_t next_key;

  always_comb begin
    next_key         = '0;
    passed_own_chunk = 1'b0;
    passed_park      = 1'b0;
    for (int q = 0; q < Queues; q++) begin
      if (pick[q]) begin
        next_key = head_key[q];
      end
    end
    for (int q = 0; q < Queues; q++) begin
      for (int i = 0; i < queue_depth(q); i++) begin
        if (held[q][i] && !stale[q][i] && same_chunk(
                keys[q][i].accept, keys[q][i].slot, keys[q][i].gen, next_key.slot, next_key.gen
            ) && age_older(
                keys[q][i].age, next_key.age
            )) begin
          passed_own_chunk = 1'b1;
        end
        if (held[q][i] && next.replay && next.park_valid && same_chunk(
                keys[q][i].accept, keys[q][i].slot, keys[q][i].gen, next.park_slot, next.park_gen
            ) && age_older(
                keys[q][i].age, next_key.age
            )) begin
          passed_park = 1'b1;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  for (genvar q = 0; q < Queues; q++) begin : g_queue_checks
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) push[q] |-> !full[q]);

    a_head_key :
    assert property (@(posedge clk) disable iff (!rst_n)
        !empty[q] |-> head_key[q].slot == body_head[q].slot && head_key[q].gen == body_head[q].gen &&
        head_key[q].accept == body_head[q].accept);
  end

  a_one_queue_per_decision :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> $onehot(push));

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));

  a_start_in_chunk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_pop && next_key.accept && !next_stale &&
      slot_gen[next_key.slot[SlotBits-1:0]] == next_key.gen |-> !passed_own_chunk);

  a_replay_after_park :
  assert property (@(posedge clk) disable iff (!rst_n) next_pop |-> !passed_park);

  a_start_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_pop && !next.replay |-> row_whole[next.stream]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
