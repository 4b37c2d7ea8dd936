// ============================================================================
// sbr_counters.sv : per-group, drop-reason and global counters
// ============================================================================

module sbr_counters
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG          = SBR_CFG,
    parameter type      cnt_evt_t    = sbr_pkg::cnt_evt_t,
    parameter type      cnt_rd_req_t = sbr_pkg::cnt_rd_req_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    output logic                               init_done,
    input  logic        [evt_sources(CFG)-1:0] evt_valid,
    output logic        [evt_sources(CFG)-1:0] evt_room,
    /* verilator lint_off UNUSEDSIGNAL */
    // Slot and sequence are for the event queue only
    input  cnt_evt_t                           evt                    [evt_sources(CFG)],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               park_event,
    input  logic                               replay_event,
    input  logic                               clear_valid,
    input  logic        [         GROUP_W-1:0] clear_group,
    input  logic                               free_valid,
    input  logic        [         GROUP_W-1:0] free_group,
    input  logic                               rd_valid,
    input  cnt_rd_req_t                        rd_req,
    output logic                               rd_rsp_valid,
    output logic        [                31:0] rd_rsp_data,
    output logic                               ecc_corrected_pulse,
    output logic                               ecc_uncorrectable_pulse
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int Sources = evt_sources(CFG);
  localparam int Copies = CFG.STREAMS;
  localparam int GroupBits = $clog2(CFG.GROUPS);
  localparam int IndexBits = $clog2(GROUP_COUNTERS);
  localparam int CountersW = GROUP_COUNTERS * 32;
  localparam int RowW = CountersW + 1;
  localparam int Live = CountersW;
  localparam int IncW = $clog2(Sources + 1);
  // Every source may send an event in every cycle, and each per-group RMW
  // takes one bump per cycle. Header bumps (ingress drops and tracker
  // decisions, a retransmission inside its header's event) number one per
  // header, and a stream takes a header at most every other cycle. Each
  // stream's bumps have an RMW of their own, so the queues only absorb bursts
  // such as the tracker deciding the waiting headers back to back.
  localparam int SourceQueueDepth = 16;
  localparam int QueueCountW = $clog2(SourceQueueDepth + 1);
  localparam int RoomMargin = 4;
  localparam int ClearQueueDepth = 4;

  // One bump may move several counters of its group, so it carries a mask
  typedef struct packed {
    logic [GroupBits-1:0]      group;
    logic [GROUP_COUNTERS-1:0] mask;
  } bump_t;

  typedef enum logic [1:0] {
    RMW_BUMP  = 2'd0,
    RMW_CLEAR = 2'd1,
    RMW_READ  = 2'd2,
    RMW_FREE  = 2'd3
  } rmw_e;

  typedef struct packed {
    logic               second;
    cnt_kind_e          kind;
    logic               group_valid;
    logic [GROUP_W-1:0] group;
    drop_e              reason;
    event_code_e        fault;
    logic               retransmit;
  } evt_fields_t;

  typedef struct packed {
    logic                      valid;
    rmw_e                      kind;
    logic [GroupBits-1:0]      group;
    logic [IndexBits-1:0]      index;
    logic [GROUP_COUNTERS-1:0] mask;
  } rmw_t;

  typedef struct packed {
    logic                 valid;
    logic [GroupBits-1:0] group;
    logic [RowW-1:0]      row;
  } wr_t;

  // Fault codes that count as errors of their group
  function automatic logic is_error(event_code_e fault);
    return fault inside {EV_ECC_CORRECTED, EV_ECC_UNCORRECTABLE, EV_FRAMING, EV_TIMEOUT,
                         EV_EXPIRED, EV_POISON_ABORT};
  endfunction

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic        [Sources-1:0] in_valid_q;
  evt_fields_t               in_evt_q       [Sources];
  logic                      park_event_q;
  logic                      replay_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q     <= '0;
      park_event_q   <= 1'b0;
      replay_event_q <= 1'b0;
      for (int s = 0; s < Sources; s++) begin
        in_evt_q[s] <= '0;
      end
    end else begin
      in_valid_q     <= evt_valid;
      park_event_q   <= park_event;
      replay_event_q <= replay_event;
      for (int s = 0; s < Sources; s++) begin
        if (evt_valid[s]) begin
          in_evt_q[s].second      <= (CFG.STREAMS > 1) && (evt[s].stream != '0);
          in_evt_q[s].kind        <= evt[s].kind;
          in_evt_q[s].group_valid <= evt[s].group_valid;
          in_evt_q[s].group       <= evt[s].group;
          in_evt_q[s].reason      <= evt[s].reason;
          in_evt_q[s].fault       <= evt[s].fault;
          in_evt_q[s].retransmit  <= evt[s].retransmit;
        end
      end
    end
  end

  // ==========================================================================
  // Event decode
  // ==========================================================================

  logic  [Sources-1:0] bump_valid;
  bump_t               bump       [        Sources];
  logic  [Sources-1:0] global_hit [GLOBAL_COUNTERS];
  logic  [Sources-1:0] drop_hit   [   DROP_REASONS];

  always_comb begin
    for (int c = 0; c < GLOBAL_COUNTERS; c++) begin
      global_hit[c] = '0;
    end
    for (int r = 0; r < DROP_REASONS; r++) begin
      drop_hit[r] = '0;
    end

    for (int s = 0; s < Sources; s++) begin
      evt_fields_t                 e;
      logic                        known;
      logic        [IndexBits-1:0] index;
      e             = in_evt_q[s];
      known         = 1'b1;
      index         = '0;
      bump[s].group = e.group[GroupBits-1:0];
      case (e.kind)
        CE_ACCEPTED: index = IndexBits'(PC_PACKETS);
        CE_DROP: begin
          // An answered retransmission is not an error drop, and a header that
          // names no usable group counts for none
          index = (e.reason == DROP_RETRANSMIT) ? IndexBits'(PC_RETRANSMITS) : IndexBits'(PC_DROPS);
          known = !(e.reason inside {DROP_NONE, DROP_BAD_VERSION, DROP_GROUP_RANGE,
                                     DROP_GROUP_FREE});
        end
        default: begin
          index = IndexBits'(PC_ERRORS);
          known = is_error(e.fault);
        end
      endcase
      bump[s].mask = GROUP_COUNTERS'(1) << index;
      if (e.retransmit && (e.kind inside {CE_ACCEPTED, CE_DROP})) begin
        bump[s].mask[PC_RETRANSMITS] = 1'b1;
      end
      bump_valid[s] = in_valid_q[s] && known && e.group_valid && (32'(e.group) < CFG.GROUPS);

      if (in_valid_q[s]) begin
        global_hit[GC_PACKETS_IN][s]        = (e.kind == CE_PACKET_IN) && !e.second;
        global_hit[GC_PACKETS_OUT][s]       = (e.kind == CE_PACKET_OUT) && !e.second;
        global_hit[GC_PACKETS_IN1][s]       = (e.kind == CE_PACKET_IN) && e.second;
        global_hit[GC_PACKETS_OUT1][s]      = (e.kind == CE_PACKET_OUT) && e.second;
        global_hit[GC_ECC_CORRECTED][s]     = (e.fault == EV_ECC_CORRECTED);
        global_hit[GC_ECC_UNCORRECTABLE][s] = (e.fault == EV_ECC_UNCORRECTABLE);
        global_hit[GC_FRAMING][s]           = (e.fault == EV_FRAMING);
        global_hit[GC_COPY_DROPS][s]        = (e.fault == EV_COPY_DROPPED);
        global_hit[GC_NOTIFY_DROPS][s]      = (e.fault == EV_NOTIFY_DROPPED);
        for (int r = 1; r < DROP_REASONS; r++) begin
          drop_hit[r][s] = (e.kind == CE_DROP) && (32'(e.reason) == r);
        end
      end
    end
  end

  // ==========================================================================
  // Global and drop counters
  // ==========================================================================

  // Count the hits first and add in the next cycle, one add per stage
  logic [IncW-1:0] global_inc_q  [GLOBAL_COUNTERS];
  logic [IncW-1:0] drop_inc_q    [   DROP_REASONS];
  logic [    31:0] global_count_q[GLOBAL_COUNTERS];
  logic [    31:0] drop_count_q  [   DROP_REASONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < GLOBAL_COUNTERS; c++) begin
        global_inc_q[c]   <= '0;
        global_count_q[c] <= '0;
      end
      for (int r = 0; r < DROP_REASONS; r++) begin
        drop_inc_q[r]   <= '0;
        drop_count_q[r] <= '0;
      end
    end else begin
      for (int c = 0; c < GLOBAL_COUNTERS; c++) begin
        global_inc_q[c]   <= IncW'($countones(global_hit[c]));
        global_count_q[c] <= global_count_q[c] + 32'(global_inc_q[c]);
      end
      global_inc_q[GC_PARKS]   <= IncW'(park_event_q);
      global_inc_q[GC_REPLAYS] <= IncW'(replay_event_q);
      for (int r = 0; r < DROP_REASONS; r++) begin
        drop_inc_q[r]   <= IncW'($countones(drop_hit[r]));
        drop_count_q[r] <= drop_count_q[r] + 32'(drop_inc_q[r]);
      end
    end
  end

  // Interrupt pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_pulse     <= 1'b0;
      ecc_uncorrectable_pulse <= 1'b0;
    end else begin
      ecc_corrected_pulse     <= (global_hit[GC_ECC_CORRECTED] != '0);
      ecc_uncorrectable_pulse <= (global_hit[GC_ECC_UNCORRECTABLE] != '0);
    end
  end

  // ==========================================================================
  // Per-source queues
  // ==========================================================================

  // Each stream's bumps go to a copy of the per-group counters of its own, so
  // the headers of two streams never share one RMW. A read adds the copies.
  logic  [    Sources-1:0] bump_copy  [Copies];
  logic  [    Sources-1:0] queue_full [Copies];
  logic  [    Sources-1:0] queue_empty[Copies];
  logic  [    Sources-1:0] queue_pop  [Copies];
  bump_t                   queue_head [Copies] [Sources];
  logic  [QueueCountW-1:0] queue_count[Copies] [Sources];

  for (genvar c = 0; c < Copies; c++) begin : g_copy_queues
    for (genvar s = 0; s < Sources; s++) begin : g_source
      logic [$bits(bump_t)-1:0] head_bits;

      assign bump_copy[c][s] = bump_valid[s] && (32'(in_evt_q[s].second) == c);

      sbr_fifo #(
          .WIDTH($bits(bump_t)),
          .DEPTH(SourceQueueDepth)
      ) u_queue (
          .clk  (clk),
          .rst_n(rst_n),
          .push (bump_copy[c][s]),
          .wdata(bump[s]),
          .full (queue_full[c][s]),
          .pop  (queue_pop[c][s]),
          .rdata(head_bits),
          .empty(queue_empty[c][s]),
          .count(queue_count[c][s])
      );
      assign queue_head[c][s] = bump_t'(head_bits);
    end
  end

  // Room for the sources that wait for it, those that report one event per
  // word. A source sees room one cycle late and its event reaches the queue
  // two cycles after the step that sent it, so room keeps four places free
  // for the events still in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_room <= '0;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        evt_room[s] <= 1'b1;
        for (int c = 0; c < Copies; c++) begin
          if (32'(queue_count[c][s]) > SourceQueueDepth - RoomMargin) begin
            evt_room[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Group clears from create
  logic                 clear_empty;
  logic                 clear_full;
  logic                 clear_pop;
  logic [GroupBits-1:0] clear_head;
  logic                 clear_head_free;
  logic                 clear_push;
  logic                 clear_push_free;
  logic [GroupBits-1:0] clear_push_group;

  // Create and free come from one op stream, never in the same cycle
  assign clear_push_free = free_valid && (32'(free_group) < CFG.GROUPS);
  assign clear_push = (clear_valid && (32'(clear_group) < CFG.GROUPS)) || clear_push_free;
  assign clear_push_group = clear_push_free ? free_group[GroupBits-1:0] :
                                              clear_group[GroupBits-1:0];

  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy is not needed; overflow is covered by the FIFO assertion
  sbr_fifo #(
      .WIDTH(GroupBits + 1),
      .DEPTH(ClearQueueDepth)
  ) u_clear_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (clear_push),
      .wdata({clear_push_free, clear_push_group}),
      .full (clear_full),
      .pop  (clear_pop),
      .rdata({clear_head_free, clear_head}),
      .empty(clear_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic                 init_busy_q;
  logic [GroupBits-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
      init_done   <= 1'b0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (32'(init_row_q) == CFG.GROUPS - 1) begin
        init_busy_q <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Per-group read-modify-write
  // ==========================================================================

  // Software reads of a group counter go through the same pipeline, so they
  // see every update issued before them. Clears and reads enter every copy
  // in the same cycle, and each copy takes its own bumps.
  logic                 group_rd_q;
  logic                 group_rd_range_q;
  logic [GroupBits-1:0] group_rd_group_q;
  logic [IndexBits-1:0] group_rd_index_q;

  logic                 issue_clear;
  logic                 issue_read;
  logic                 issue_shared;
  logic [   Copies-1:0] issue_valid;
  logic [   Copies-1:0] read_done;
  logic [         31:0] read_word        [Copies];

  assign issue_clear  = !init_busy_q && !clear_empty;
  assign issue_read   = !init_busy_q && clear_empty && group_rd_q;
  assign issue_shared = init_busy_q || !clear_empty || group_rd_q;
  assign clear_pop    = issue_clear;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    logic [Sources-1:0] source_grant;
    logic               source_any;
    logic               issue_bump;
    rmw_t               issue;

    sbr_rr_arbiter #(
        .N(Sources)
    ) u_source_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (~queue_empty[c]),
        .advance    (issue_bump),
        .grant      (source_grant),
        .grant_valid(source_any)
    );

    assign issue_bump     = !issue_shared && source_any;
    assign queue_pop[c]   = issue_bump ? source_grant : '0;
    assign issue_valid[c] = issue.valid;

    always_comb begin
      issue       = '0;
      issue.valid = issue_clear || issue_read || issue_bump;
      if (issue_clear) begin
        issue.kind  = clear_head_free ? RMW_FREE : RMW_CLEAR;
        issue.group = clear_head;
      end else if (issue_read) begin
        issue.kind  = RMW_READ;
        issue.group = group_rd_group_q;
        issue.index = group_rd_index_q;
      end else begin
        issue.kind = RMW_BUMP;
        for (int s = 0; s < Sources; s++) begin
          if (source_grant[s]) begin
            issue.group = queue_head[c][s].group;
            issue.mask  = queue_head[c][s].mask;
          end
        end
      end
    end

    // Pipeline: read, capture, update, write
    rmw_t            capture_q;
    rmw_t            update_q;
    logic [RowW-1:0] ram_rd_data;
    logic [RowW-1:0] update_row_q;
    wr_t             write_q;
    wr_t             written_q;
    wr_t             written2_q;
    logic [RowW-1:0] current_row;
    logic [RowW-1:0] next_row;

    sbr_ram_1r1w #(
        .WIDTH(RowW),
        .DEPTH(CFG.GROUPS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (issue.valid),
        .rd_addr(issue.group),
        .rd_data(ram_rd_data),
        .wr_en  (init_busy_q || write_q.valid),
        .wr_addr(init_busy_q ? init_row_q : write_q.group),
        .wr_data(init_busy_q ? '0 : write_q.row)
    );

    // Rows written after this op's read are taken from the write history
    always_comb begin
      current_row = update_row_q;
      if (written2_q.valid && (written2_q.group == update_q.group)) begin
        current_row = written2_q.row;
      end
      if (written_q.valid && (written_q.group == update_q.group)) begin
        current_row = written_q.row;
      end
      if (write_q.valid && (write_q.group == update_q.group)) begin
        current_row = write_q.row;
      end
      read_word[c] = current_row[32*update_q.index+:32];
      read_done[c] = update_q.valid && (update_q.kind == RMW_READ);

      // Only a live group counts; create zeroes the row and marks it live, and
      // free keeps the counts readable but stops them
      next_row = current_row;
      if (update_q.kind == RMW_CLEAR) begin
        next_row       = '0;
        next_row[Live] = 1'b1;
      end else if (update_q.kind == RMW_FREE) begin
        next_row[Live] = 1'b0;
      end else if (current_row[Live]) begin
        // The counters of one row are added side by side, never in series
        for (int k = 0; k < GROUP_COUNTERS; k++) begin
          if (update_q.mask[k]) begin
            next_row[32*k+:32] = current_row[32*k+:32] + 32'd1;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture_q    <= '0;
        update_q     <= '0;
        update_row_q <= '0;
        write_q      <= '0;
        written_q    <= '0;
        written2_q   <= '0;
      end else begin
        capture_q <= issue;
        update_q  <= capture_q;
        if (capture_q.valid) begin
          update_row_q <= ram_rd_data;
        end
        write_q.valid <= update_q.valid && (update_q.kind != RMW_READ);
        write_q.group <= update_q.group;
        write_q.row   <= next_row;
        written_q     <= write_q;
        written2_q    <= written_q;
      end
    end
  end

  // Sum of the copies, one add at two streams
  logic [31:0] read_sum;

  always_comb begin
    read_sum = '0;
    for (int c = 0; c < Copies; c++) begin
      read_sum = read_sum + read_word[c];
    end
  end

  // ==========================================================================
  // Software reads
  // ==========================================================================

  logic        flop_rsp_q;
  logic [31:0] flop_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rd_q       <= 1'b0;
      group_rd_range_q <= 1'b0;
      group_rd_group_q <= '0;
      group_rd_index_q <= '0;
      flop_rsp_q       <= 1'b0;
      flop_data_q      <= '0;
      rd_rsp_valid     <= 1'b0;
      rd_rsp_data      <= '0;
    end else begin
      if (rd_valid && (rd_req.space == CR_GROUP)) begin
        group_rd_q       <= 1'b1;
        group_rd_range_q <= (32'(rd_req.group) < CFG.GROUPS);
        group_rd_group_q <= rd_req.group[GroupBits-1:0];
        group_rd_index_q <= rd_req.index[IndexBits-1:0];
      end else if (issue_read) begin
        group_rd_q <= 1'b0;
      end

      flop_rsp_q  <= rd_valid && (rd_req.space != CR_GROUP);
      flop_data_q <= '0;
      if (rd_req.space == CR_DROP) begin
        for (int r = 0; r < DROP_REASONS; r++) begin
          if (32'(rd_req.index) == r) begin
            flop_data_q <= drop_count_q[r];
          end
        end
      end else begin
        for (int c = 0; c < GLOBAL_COUNTERS; c++) begin
          if (32'(rd_req.index) == c) begin
            flop_data_q <= global_count_q[c];
          end
        end
      end

      rd_rsp_valid <= flop_rsp_q || read_done[0];
      if (flop_rsp_q) begin
        rd_rsp_data <= flop_data_q;
      end else if (read_done[0]) begin
        rd_rsp_data <= group_rd_range_q ? read_sum : '0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [Copies-1:0] copy_overflow;
  logic [Copies-1:0] copy_apart;

  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      copy_overflow[c] = (bump_copy[c] & queue_full[c]) != '0;
      copy_apart[c]    = (read_done[c] != read_done[0]);
    end
  end

  a_source_room :
  assert property (@(posedge clk) disable iff (!rst_n) copy_overflow == '0);

  // Every copy answers a read in the same cycle
  a_copies_together :
  assert property (@(posedge clk) disable iff (!rst_n) copy_apart == '0);

  a_clear_room :
  assert property (@(posedge clk) disable iff (!rst_n) clear_push |-> !clear_full);

  assert property (@(posedge clk) disable iff (!rst_n) !(clear_valid && free_valid));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !group_rd_q && !flop_rsp_q);

  // Every event moves at most one per-group counter
  logic [Sources-1:0] two_bumps;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      two_bumps[s] = in_valid_q[s] && is_error(in_evt_q[s].fault) &&
          (in_evt_q[s].kind inside {CE_ACCEPTED, CE_DROP});
    end
  end

  a_one_bump :
  assert property (@(posedge clk) disable iff (!rst_n) two_bumps == '0);

  // A bump moves its own counter and at most GRP_RETRANSMITS beside it
  logic [Sources-1:0] bad_mask;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      bad_mask[s] = bump_valid[s] &&
          ((bump[s].mask == '0) || ($countones(bump[s].mask) > 2) ||
           (($countones(bump[s].mask) == 2) && !bump[s].mask[PC_RETRANSMITS]));
    end
  end

  a_bump_mask :
  assert property (@(posedge clk) disable iff (!rst_n) bad_mask == '0);

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> issue_valid == '0);
`endif

endmodule
