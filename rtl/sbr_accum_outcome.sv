// ============================================================================
// sbr_accum_outcome.sv : accumulator row errors, poison, completions and events
// ============================================================================

module sbr_accum_outcome
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG        = SBR_CFG,
    parameter type      pkt_meta_t = sbr_pkg::pkt_meta_t,
    parameter type      pending_t  = sbr_pkg::pending_t,
    parameter type      slot_ref_t = sbr_pkg::slot_ref_t,
    parameter type      cnt_evt_t  = sbr_pkg::cnt_evt_t,
    parameter int       TAKE_TO_X  = 4
) (
    input logic clk,
    input logic rst_n,

    // Row at the lane input, with its packet fields. A park names its chunk,
    // not its parking slot.
    input logic                     x_valid,
    input logic [       SLOT_W-1:0] x_chunk_slot,
    input logic                     x_first,
    input logic                     x_last,
    input logic                     x_pad,
    input logic                     x_frame_err,
    input logic                     x_forward,
    input logic                     x_replay,
    input logic                     x_overwrite,
    input logic [        GEN_W-1:0] x_chunk_gen,
    input logic [      GROUP_W-1:0] x_group,
    input logic [        SEQ_W-1:0] x_seq,
    input logic [dp_lanes(CFG)-1:0] x_sbe,
    input logic [dp_lanes(CFG)-1:0] x_ded,
    input logic [dp_lanes(CFG)-1:0] x_park_sbe,
    input logic [dp_lanes(CFG)-1:0] x_park_ded,

    // Row at the write, with its packet fields
    input logic                          w_valid,
    input logic                          w_first,
    input logic                          w_last,
    input logic                          w_frame_err,
    input logic                          w_complete,
    input logic      [       SLOT_W-1:0] w_slot,
    input logic      [        GEN_W-1:0] w_gen,
    input pkt_meta_t                     w_meta,
    input logic      [dp_lanes(CFG)-1:0] w_poison,

    // Room for every row between take and X
    output logic hold,

    // Completions, poison and events
    output logic      pend_valid,
    output pending_t  pend,
    output logic      poison_valid,
    input  logic      poison_ready,
    output slot_ref_t poison_ref,
    input  logic      evt_room,
    output logic      evt_valid,
    output cnt_evt_t  evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Lanes = dp_lanes(CFG);
  localparam int FlagCountW = $clog2(2 * Lanes + 1);
  localparam int QueueDepth = 8;
  localparam int QueueCountW = $clog2(QueueDepth + 1);
  localparam int RowsToQueues = TAKE_TO_X + 1;
  localparam int RowsToEvents = RowsToQueues + 1;

  typedef struct packed {
    logic [GROUP_W-1:0]    group;
    logic [SLOT_W-1:0]     slot;
    logic [SEQ_W-1:0]      seq;
    logic [FlagCountW-1:0] corrected;
    logic [FlagCountW-1:0] uncorrectable;
    logic                  framing;
  } ecc_rec_t;

  // Balanced adder tree over the lane flags of the stored and parked words
  function automatic logic [FlagCountW-1:0] count_lanes(logic [2*Lanes-1:0] flags);
    logic [FlagCountW-1:0] node[4*Lanes-1];
    for (int i = 0; i < 2 * Lanes; i++) begin
      node[2*Lanes-1+i] = FlagCountW'(flags[i]);
    end
    for (int i = 2 * Lanes - 2; i >= 0; i--) begin
      node[i] = node[2*i+1] + node[2*i+2];
    end
    return node[0];
  endfunction

  // ==========================================================================
  // Queue room
  // ==========================================================================

  // Hold new rows while an ECC record or poison op could find no room
  logic                   poison_room;
  logic                   ecc_room;
  logic [QueueCountW-1:0] poison_count;
  logic [QueueCountW-1:0] ecc_count;

  assign poison_room = 32'(poison_count) <= QueueDepth - RowsToQueues;
  assign ecc_room = 32'(ecc_count) <= QueueDepth - RowsToEvents;
  assign hold = !poison_room || !ecc_room;

  // ==========================================================================
  // ECC and framing outcome per row
  // ==========================================================================

  // Only the stored word of an accumulate op is used. Overwrite ops, padded
  // rows and forwarded rows ignore what the read returned, flags included.
  // A forwarded row can read a word that is stale or never written, and its
  // poison arrives with the forwarded sum instead.
  logic             read_used;
  logic             park_used;
  logic [Lanes-1:0] sbe_used;
  logic [Lanes-1:0] ded_used;
  logic [Lanes-1:0] park_sbe_used;
  logic [Lanes-1:0] park_ded_used;
  logic             ded_hit;
  logic             posted_q;
  logic             posted_before;
  logic             post_poison;
  logic             post_framing;

  assign read_used = x_valid && !x_overwrite && !x_pad && !x_forward;
  assign sbe_used = read_used ? x_sbe : '0;
  assign ded_used = read_used ? x_ded : '0;

  // The parked word of a replay row is used in every lane, as the operand
  // of a packet row is; a prefetch whose take slipped never reaches X
  assign park_used = x_valid && x_replay;
  assign park_sbe_used = park_used ? x_park_sbe : '0;
  assign park_ded_used = park_used ? x_park_ded : '0;

  assign ded_hit = (ded_used != '0) || (park_ded_used != '0);

  // One poison op per packet; an uncorrectable word wins over framing
  assign posted_before = !x_first && posted_q;
  assign post_poison = ded_hit && !posted_before;
  assign post_framing = x_valid && x_last && x_frame_err && !posted_before && !ded_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q <= 1'b0;
    end else if (x_valid) begin
      posted_q <= posted_before || ded_hit || post_framing;
    end
  end

  // ==========================================================================
  // Poison queue
  // ==========================================================================

  logic                              poison_push;
  logic                              poison_full;
  logic                              poison_empty;
  slot_ref_t                         poison_in;
  logic      [$bits(slot_ref_t)-1:0] poison_head_bits;

  assign poison_push = post_poison || post_framing;

  always_comb begin
    poison_in        = '0;
    poison_in.slot   = x_chunk_slot;
    poison_in.gen    = x_chunk_gen;
    poison_in.mark   = post_framing ? MARK_FRAMING : MARK_POISON;
    poison_in.reason = post_framing ? NT_FRAMING : NT_POISON;
  end

  sbr_fifo #(
      .WIDTH($bits(slot_ref_t)),
      .DEPTH(QueueDepth)
  ) u_poison_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (poison_push),
      .wdata(poison_in),
      .full (poison_full),
      .pop  (poison_valid && poison_ready),
      .rdata(poison_head_bits),
      .empty(poison_empty),
      .count(poison_count)
  );

  assign poison_valid = !poison_empty;
  assign poison_ref   = slot_ref_t'(poison_head_bits);

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic poisoned_q;
  logic poisoned_before;
  logic row_poisoned;

  assign poisoned_before = !w_first && poisoned_q;
  assign row_poisoned = (w_poison != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q <= 1'b0;
    end else if (w_valid) begin
      poisoned_q <= poisoned_before || row_poisoned;
    end
  end

  // The pend leaves the cycle after the last row's write request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend       <= '0;
    end else begin
      pend_valid <= w_valid && w_last && w_complete && !w_frame_err && !poisoned_before &&
          !row_poisoned;
      if (w_valid && w_last) begin
        pend.slot <= w_slot;
        pend.gen  <= w_gen;
        pend.meta <= w_meta;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  // The row's flags are registered before they are counted, so the count
  // tree does not share a stage with the row control that gates them
  logic [     Lanes-1:0] sbe_q;
  logic [     Lanes-1:0] ded_q;
  logic [     Lanes-1:0] park_sbe_q;
  logic [     Lanes-1:0] park_ded_q;
  logic                  framing_q;
  logic [   GROUP_W-1:0] group_q;
  logic [    SLOT_W-1:0] slot_q;
  logic [     SEQ_W-1:0] seq_q;
  logic [FlagCountW-1:0] sbe_count;
  logic [FlagCountW-1:0] ded_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_q      <= '0;
      ded_q      <= '0;
      park_sbe_q <= '0;
      park_ded_q <= '0;
      framing_q  <= 1'b0;
    end else begin
      sbe_q      <= sbe_used;
      ded_q      <= ded_used;
      park_sbe_q <= park_sbe_used;
      park_ded_q <= park_ded_used;
      framing_q  <= post_framing;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid) begin
      group_q <= x_group;
      slot_q  <= x_chunk_slot;
      seq_q   <= x_seq;
    end
  end

  assign sbe_count = count_lanes({park_sbe_q, sbe_q});
  assign ded_count = count_lanes({park_ded_q, ded_q});

  // One record per row with errors, drained as one event per word while the
  // counters have room, so a long run of error words holds the take instead
  // of losing counts
  logic                            ecc_push;
  logic                            ecc_full;
  logic                            ecc_empty;
  logic                            ecc_pop;
  ecc_rec_t                        ecc_in;
  logic     [$bits(ecc_rec_t)-1:0] ecc_head_bits;
  logic                            drain_valid;
  logic                            drain_step;
  ecc_rec_t                        drain;
  logic                            drain_done;
  cnt_evt_t                        drain_evt;

  assign ecc_push = (sbe_q != '0) || (ded_q != '0) || (park_sbe_q != '0) || (park_ded_q != '0) ||
      framing_q;

  always_comb begin
    ecc_in               = '0;
    ecc_in.group         = group_q;
    ecc_in.slot          = slot_q;
    ecc_in.seq           = seq_q;
    ecc_in.corrected     = sbe_count;
    ecc_in.uncorrectable = ded_count;
    ecc_in.framing       = framing_q;
  end

  sbr_fifo #(
      .WIDTH($bits(ecc_rec_t)),
      .DEPTH(QueueDepth)
  ) u_ecc_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ecc_push),
      .wdata(ecc_in),
      .full (ecc_full),
      .pop  (ecc_pop),
      .rdata(ecc_head_bits),
      .empty(ecc_empty),
      .count(ecc_count)
  );

  assign drain_step = drain_valid && evt_room;
  assign drain_done = drain_step &&
      ((32'(drain.corrected) + 32'(drain.uncorrectable) + 32'(drain.framing)) == 1);
  assign ecc_pop = !ecc_empty && (!drain_valid || drain_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      drain       <= '0;
    end else if (ecc_pop) begin
      drain_valid <= 1'b1;
      drain       <= ecc_rec_t'(ecc_head_bits);
    end else if (drain_done) begin
      drain_valid <= 1'b0;
    end else if (drain_step) begin
      if (drain.corrected != '0) begin
        drain.corrected <= drain.corrected - 1'b1;
      end else if (drain.uncorrectable != '0) begin
        drain.uncorrectable <= drain.uncorrectable - 1'b1;
      end else begin
        drain.framing <= 1'b0;
      end
    end
  end

  always_comb begin
    drain_evt             = '0;
    drain_evt.kind        = CE_ERROR;
    drain_evt.group_valid = 1'b1;
    drain_evt.group       = drain.group;
    drain_evt.reason      = DROP_NONE;
    drain_evt.slot        = drain.slot;
    drain_evt.seq         = drain.seq;
    if (drain.corrected != '0) begin
      drain_evt.fault = EV_ECC_CORRECTED;
    end else if (drain.uncorrectable != '0) begin
      drain_evt.fault = EV_ECC_UNCORRECTABLE;
    end else begin
      drain_evt.fault = EV_FRAMING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt       <= '0;
    end else begin
      evt_valid <= drain_step;
      if (drain_step) begin
        evt <= drain_evt;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_poison_room :
  assert property (@(posedge clk) disable iff (!rst_n) poison_push |-> !poison_full);

  a_ecc_room :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_push |-> !ecc_full);

  a_poison_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_valid && !poison_ready |=> poison_valid && $stable(
      poison_ref
  ));

  a_pend_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid |-> $past(w_valid));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
