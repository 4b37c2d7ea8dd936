// ============================================================================
// sbr_reliability.sv : timeout tick, deadline sweep, copy and notify queues
// ============================================================================

module sbr_reliability
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG           = SBR_CFG,
    parameter type      deadline_wr_t = sbr_pkg::deadline_wr_t,
    parameter type      copy_req_t    = sbr_pkg::copy_req_t,
    parameter type      pkt_meta_t    = sbr_pkg::pkt_meta_t,
    parameter type      slot_ref_t    = sbr_pkg::slot_ref_t,
    parameter type      cnt_evt_t     = sbr_pkg::cnt_evt_t
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              init_done,
    output logic [TICK_W-1:0] now_tick,

    // Deadline shadow and expiries
    input  logic         dl_wr_valid,
    input  deadline_wr_t dl_wr,
    output logic         expire_valid,
    input  logic         expire_ready,
    output slot_ref_t    expire_ref,

    // Requests in
    input logic      copy_req_valid,
    input copy_req_t copy_req,
    input logic      notify_req_valid,
    input pkt_meta_t notify_req,
    input logic      bld_notify_valid,
    input pkt_meta_t bld_notify,

    // Requests out
    output logic      copy_valid,
    input  logic      copy_ready,
    output copy_req_t copy,
    input  logic      copy_done,
    output logic      notify_valid,
    input  logic      notify_ready,
    output pkt_meta_t notify,
    input  logic      notify_credit,

    output logic     evt_valid,
    output cnt_evt_t evt
);

  localparam int SlotW = $clog2(CFG.SLOTS);
  localparam int DivW = $clog2(TICK_CYCLES);
  localparam int CopyDepth = 16;
  localparam int CopyGroupLimit = 2;
  localparam int NotifyDepth = 32;
  localparam int EventDepth = 32;
  localparam int EventPtrW = $clog2(EventDepth);
  localparam int EventCountW = $clog2(EventDepth + 1);
  localparam int EventSources = 3;

  // ==========================================================================
  // Timeout tick
  // ==========================================================================

  logic [DivW-1:0] tick_div;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_div <= '0;
      now_tick <= '0;
    end else begin
      if (32'(tick_div) == TICK_CYCLES - 1) begin
        tick_div <= '0;
        now_tick <= now_tick + 1'b1;
      end else begin
        tick_div <= tick_div + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic             init_busy;
  logic [SlotW-1:0] init_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_ptr  <= '0;
      init_done <= 1'b0;
    end else if (init_busy) begin
      init_ptr <= init_ptr + 1'b1;
      if (32'(init_ptr) == CFG.SLOTS - 1) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Deadline shadow
  // ==========================================================================

  typedef struct packed {
    logic [GEN_W-1:0]  gen;
    logic              armed;
    logic [TICK_W-1:0] deadline;
  } shadow_t;

  localparam int ShadowW = $bits(shadow_t);

  logic                shadow_rd_en;
  logic    [SlotW-1:0] shadow_rd_addr;
  shadow_t             shadow_rd_data;
  logic                shadow_wr_en;
  logic    [SlotW-1:0] shadow_wr_addr;
  shadow_t             shadow_wr_data;
  logic    [SlotW-1:0] dl_slot;
  shadow_t             dl_entry;

  assign dl_slot           = SlotW'(dl_wr.slot);
  assign dl_entry.gen      = dl_wr.gen;
  assign dl_entry.armed    = dl_wr.armed;
  assign dl_entry.deadline = dl_wr.deadline;

  // The shadow RAM has one write port, and the tracker may write it in every
  // cycle, so it is the tracker's and the initialization sweep's alone
  always_comb begin
    shadow_wr_en   = init_busy || dl_wr_valid;
    shadow_wr_addr = dl_slot;
    shadow_wr_data = dl_entry;
    if (init_busy) begin
      shadow_wr_addr = init_ptr;
      shadow_wr_data = '0;
    end
  end

  sbr_ram_1r1w #(
      .WIDTH(ShadowW),
      .DEPTH(CFG.SLOTS)
  ) u_shadow_ram (
      .clk    (clk),
      .rd_en  (shadow_rd_en),
      .rd_addr(shadow_rd_addr),
      .rd_data(shadow_rd_data),
      .wr_en  (shadow_wr_en),
      .wr_addr(shadow_wr_addr),
      .wr_data(shadow_wr_data)
  );

  // ==========================================================================
  // Expiry sweep
  // ==========================================================================

  // One slot is read per cycle. A tracker write to the slot between its read
  // and its expiry makes the read stale, so that slot waits for the next lap.
  logic             sweep_go;
  logic [SlotW-1:0] sweep_ptr;
  logic             read_valid;
  logic [SlotW-1:0] read_slot;
  logic             read_stale;
  logic             read_expired;
  logic             found;
  logic             expire_overwritten;
  logic             expire_shown;
  logic             expire_hit;
  logic             expired_set;

  assign sweep_go = init_done && !expire_valid;
  assign shadow_rd_en = sweep_go;
  assign shadow_rd_addr = sweep_ptr;
  assign found = read_valid && !read_stale && !read_expired && shadow_rd_data.armed && tick_reached(
      now_tick, shadow_rd_data.deadline
  ) && !(dl_wr_valid && (dl_slot == read_slot));
  assign expire_shown = expire_valid && expire_ready;
  assign expire_hit = dl_wr_valid && (dl_slot == SlotW'(expire_ref.slot));
  assign expired_set = expire_shown && !expire_overwritten && !expire_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ptr          <= '0;
      read_valid         <= 1'b0;
      read_slot          <= '0;
      read_stale         <= 1'b0;
      expire_valid       <= 1'b0;
      expire_ref         <= '0;
      expire_overwritten <= 1'b0;
    end else begin
      read_valid <= sweep_go && !found;
      read_slot  <= sweep_ptr;
      read_stale <= dl_wr_valid && (dl_slot == sweep_ptr);

      // The read issued in the cycle of a find is dropped and issued again later
      if (found) begin
        sweep_ptr <= read_slot + 1'b1;
      end else if (sweep_go) begin
        sweep_ptr <= sweep_ptr + 1'b1;
      end

      if (found) begin
        expire_valid       <= 1'b1;
        expire_ref         <= '0;
        expire_ref.slot    <= SLOT_W'(read_slot);
        expire_ref.gen     <= shadow_rd_data.gen;
        expire_ref.mark    <= MARK_NONE;
        expire_ref.reason  <= NT_NONE;
        expire_overwritten <= 1'b0;
      end else if (expire_shown) begin
        expire_valid <= 1'b0;
      end else if (expire_hit) begin
        expire_overwritten <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Expired slots
  // ==========================================================================

  // A shown expiry marks its slot until the tracker next writes the slot's
  // deadline, so the sweep never posts it twice. The mark is kept in flops
  // beside the RAM, because the tracker can take the RAM's write port in
  // every cycle and a disarm write could wait for ever.
  logic [CFG.SLOTS-1:0] expired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired      <= '0;
      read_expired <= 1'b0;
    end else begin
      read_expired <= expired[sweep_ptr];
      if (expired_set) begin
        expired[SlotW'(expire_ref.slot)] <= 1'b1;
      end
      if (dl_wr_valid) begin
        expired[dl_slot] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Copy and notification queues
  // ==========================================================================

  logic copy_drop;
  logic notify_drop;
  logic bld_notify_drop;

  sbr_copy_queue #(
      .copy_req_t (copy_req_t),
      .DEPTH      (CopyDepth),
      .GROUP_LIMIT(CopyGroupLimit)
  ) u_copy_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (copy_req_valid),
      .req       (copy_req),
      .drop_valid(copy_drop),
      .out_valid (copy_valid),
      .out_ready (copy_ready),
      .out       (copy),
      .out_done  (copy_done)
  );

  sbr_notify_queue #(
      .pkt_meta_t(pkt_meta_t),
      .DEPTH     (NotifyDepth)
  ) u_notify_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (notify_req_valid),
      .first       (notify_req),
      .first_drop  (notify_drop),
      .second_valid(bld_notify_valid),
      .second      (bld_notify),
      .second_drop (bld_notify_drop),
      .out_valid   (notify_valid),
      .out_ready   (notify_ready),
      .out         (notify),
      .credit      (notify_credit)
  );

  // ==========================================================================
  // Drop events
  // ==========================================================================

  // The tracker sends at most one copy or notification request per cycle,
  // and the builder notifies at most once per copy read, whose request was
  // either pushed or dropped once. Since the queue was last empty, drops
  // therefore number at most one per cycle plus the 16 copies queued then,
  // against one pop per cycle, so 32 places are enough; asserted below.
  // A place keeps only what the record shows
  typedef struct packed {
    logic               copy;
    logic [GROUP_W-1:0] group;
    logic [SLOT_W-1:0]  slot;
    logic [SEQ_W-1:0]   seq;
    logic               mcast;
    logic [DEST_W-1:0]  dest;
  } drop_rec_t;

  drop_rec_t                    drop_rec     [EventSources];
  logic      [EventSources-1:0] drop_push;
  drop_rec_t                    event_mem    [  EventDepth];
  drop_rec_t                    event_next;
  cnt_evt_t                     event_out;
  logic      [   EventPtrW-1:0] event_head;
  logic      [   EventPtrW-1:0] event_tail;
  logic      [ EventCountW-1:0] event_count;
  logic      [ EventCountW-1:0] event_pushes;
  logic                         event_pop;

  always_comb begin
    drop_push         = {bld_notify_drop, notify_drop, copy_drop};
    drop_rec[0]       = '0;
    drop_rec[1]       = '0;
    drop_rec[2]       = '0;
    drop_rec[0].copy  = 1'b1;
    drop_rec[0].group = copy_req.meta.group;
    drop_rec[0].slot  = copy_req.slot;
    drop_rec[0].seq   = copy_req.meta.seq;
    drop_rec[1].group = notify_req.group;
    drop_rec[1].seq   = notify_req.seq;
    drop_rec[1].mcast = notify_req.mcast;
    drop_rec[1].dest  = notify_req.dest;
    drop_rec[2].group = bld_notify.group;
    drop_rec[2].seq   = bld_notify.seq;
    drop_rec[2].mcast = bld_notify.mcast;
    drop_rec[2].dest  = bld_notify.dest;
  end

  always_comb begin
    event_next            = event_mem[event_head];
    event_out             = '0;
    event_out.kind        = CE_NONE;
    event_out.group_valid = 1'b1;
    event_out.group       = event_next.group;
    event_out.reason      = DROP_NONE;
    event_out.fault       = event_next.copy ? EV_COPY_DROPPED : EV_NOTIFY_DROPPED;
    event_out.slot        = event_next.slot;
    event_out.seq         = event_next.seq;
    event_out.mcast       = event_next.mcast;
    event_out.dest        = event_next.dest;
  end

  always_comb begin
    event_pushes = '0;
    for (int k = 0; k < EventSources; k++) begin
      event_pushes = event_pushes + EventCountW'(drop_push[k]);
    end
  end

  assign event_pop = (event_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_head  <= '0;
      event_tail  <= '0;
      event_count <= '0;
      evt_valid   <= 1'b0;
      evt         <= '0;
    end else begin
      evt_valid <= event_pop;
      if (event_pop) begin
        evt        <= event_out;
        event_head <= event_head + 1'b1;
      end
      event_tail  <= event_tail + EventPtrW'(event_pushes);
      event_count <= event_count + event_pushes - EventCountW'(event_pop);
    end
  end

  // Pushes of one cycle take consecutive places in source order
  logic [EventPtrW-1:0] event_at[EventSources];

  always_comb begin
    event_at[0] = event_tail;
    for (int k = 1; k < EventSources; k++) begin
      event_at[k] = event_at[k-1] + EventPtrW'(drop_push[k-1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < EventSources; k++) begin
      if (drop_push[k]) begin
        event_mem[event_at[k]] <= drop_rec[k];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_no_write_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) dl_wr_valid |-> init_done);

  a_expire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (expire_valid && !expire_ready) |=> (expire_valid && $stable(
      expire_ref
  )));

  a_sweep_holds_for_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) expire_valid |-> !shadow_rd_en);

  a_one_tracker_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_req_valid && notify_req_valid));

  // The registered mark against the flops it was read from
  a_expired_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> !expired[read_slot]);

  a_event_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(event_count) + 32'(event_pushes) - 32'(event_pop)) <= EventDepth);

  a_tick_step :
  assert property (@(posedge clk) disable iff (!rst_n) (now_tick != $past(
      now_tick
  )) |-> (now_tick == $past(
      now_tick
  ) + 1'b1));

`endif

endmodule
