// ============================================================================
// sbr_result_errors.sv : builder poison, copy errors and ECC events
// ============================================================================

module sbr_result_errors
  import sbr_pkg::*;
#(
    parameter  sbr_cfg_t CFG        = SBR_CFG,
    parameter  type      pkt_meta_t = sbr_pkg::pkt_meta_t,
    parameter  type      slot_ref_t = sbr_pkg::slot_ref_t,
    parameter  type      cnt_evt_t  = sbr_pkg::cnt_evt_t,
    parameter  int       OpenW      = 2,
    localparam int       WordCountW = $clog2(rows(CFG) * lanes(CFG) + 1)
) (
    input logic clk,
    input logic rst_n,

    // Outcome of a read, with its error word counts
    input logic                       finish,
    input logic                       finish_gen_ok,
    input logic                       finish_ded,
    input logic                       finish_new_result,
    input logic      [    SLOT_W-1:0] finish_slot,
    input logic      [     GEN_W-1:0] finish_gen,
    input pkt_meta_t                  finish_meta,
    input logic      [WordCountW-1:0] finish_corrected,
    input logic      [WordCountW-1:0] finish_uncorrectable,

    // Room for every read that can still finish
    input  logic [OpenW-1:0] checks_open,
    output logic             room,

    output logic      poison_valid,
    input  logic      poison_ready,
    output slot_ref_t poison_ref,
    output logic      notify_valid,
    output pkt_meta_t notify,
    input  logic      evt_room,
    output logic      evt_valid,
    output cnt_evt_t  evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int PoisonDepth = 4;
  localparam int EccDepth = 4;
  localparam int PoisonCountW = $clog2(PoisonDepth + 1);
  localparam int EccCountW = $clog2(EccDepth + 1);

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [GROUP_W-1:0]    group;
    logic [SEQ_W-1:0]      seq;
    logic [WordCountW-1:0] corrected;
    logic [WordCountW-1:0] uncorrectable;
  } ecc_rec_t;

  logic                    poison_push;
  logic                    copy_error;
  logic                    ecc_push;
  logic [PoisonCountW-1:0] poison_count;
  logic [   EccCountW-1:0] ecc_count;

  // A changed generation silences the outcome, but its words still count
  assign poison_push = finish && finish_gen_ok && finish_ded && finish_new_result;
  assign copy_error = finish && finish_gen_ok && finish_ded && !finish_new_result &&
      (finish_meta.kind == PK_COPY);
  assign ecc_push = finish && ((finish_corrected != '0) || (finish_uncorrectable != '0));

  assign room = (32'(poison_count) + 32'(checks_open) < PoisonDepth) &&
      (32'(ecc_count) + 32'(checks_open) < EccDepth);

  // ==========================================================================
  // Poison queue
  // ==========================================================================

  slot_ref_t poison_in;
  logic      poison_full;
  logic      poison_empty;

  always_comb begin
    poison_in        = '0;
    poison_in.slot   = finish_slot;
    poison_in.gen    = finish_gen;
    poison_in.mark   = MARK_POISON;
    poison_in.reason = NT_POISON;
  end

  sbr_fifo #(
      .WIDTH($bits(slot_ref_t)),
      .DEPTH(PoisonDepth)
  ) u_poison_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (poison_push),
      .wdata(poison_in),
      .full (poison_full),
      .pop  (poison_valid && poison_ready),
      .rdata(poison_ref),
      .empty(poison_empty),
      .count(poison_count)
  );

  assign poison_valid = !poison_empty;

  // ==========================================================================
  // Copy error notification
  // ==========================================================================

  pkt_meta_t copy_error_meta;

  always_comb begin
    copy_error_meta        = finish_meta;
    copy_error_meta.kind   = PK_NOTIFY;
    copy_error_meta.length = '0;
    copy_error_meta.mcast  = 1'b0;
    copy_error_meta.status = NT_ECC_COPY;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notify_valid <= 1'b0;
      notify       <= '0;
    end else begin
      notify_valid <= copy_error;
      if (copy_error) begin
        notify <= copy_error_meta;
      end
    end
  end

  // ==========================================================================
  // ECC events
  // ==========================================================================

  // One record per read with errors, drained as one event per word while the
  // counters have room; a full record FIFO holds new reads through room
  ecc_rec_t ecc_in;
  ecc_rec_t ecc_head;
  logic     ecc_full;
  logic     ecc_empty;
  logic     ecc_pop;
  logic     drain_valid;
  logic     drain_step;
  ecc_rec_t drain;
  logic     drain_done;

  always_comb begin
    ecc_in               = '0;
    ecc_in.slot          = finish_slot;
    ecc_in.group         = finish_meta.group;
    ecc_in.seq           = finish_meta.seq;
    ecc_in.corrected     = finish_corrected;
    ecc_in.uncorrectable = finish_uncorrectable;
  end

  sbr_fifo #(
      .WIDTH($bits(ecc_rec_t)),
      .DEPTH(EccDepth)
  ) u_ecc_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ecc_push),
      .wdata(ecc_in),
      .full (ecc_full),
      .pop  (ecc_pop),
      .rdata(ecc_head),
      .empty(ecc_empty),
      .count(ecc_count)
  );

  assign drain_step = drain_valid && evt_room;
  assign drain_done = drain_step && ((drain.corrected + drain.uncorrectable) == WordCountW'(1));
  assign ecc_pop = !ecc_empty && (!drain_valid || drain_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      drain       <= '0;
    end else if (ecc_pop) begin
      drain_valid <= 1'b1;
      drain       <= ecc_head;
    end else if (drain_done) begin
      drain_valid <= 1'b0;
    end else if (drain_step) begin
      if (drain.corrected != '0) begin
        drain.corrected <= drain.corrected - 1'b1;
      end else begin
        drain.uncorrectable <= drain.uncorrectable - 1'b1;
      end
    end
  end

  cnt_evt_t ecc_evt;

  always_comb begin
    ecc_evt             = '0;
    ecc_evt.kind        = CE_ERROR;
    ecc_evt.group_valid = 1'b1;
    ecc_evt.group       = drain.group;
    ecc_evt.reason      = DROP_NONE;
    ecc_evt.fault       = (drain.corrected != '0) ? EV_ECC_CORRECTED : EV_ECC_UNCORRECTABLE;
    ecc_evt.slot        = drain.slot;
    ecc_evt.seq         = drain.seq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt       <= '0;
    end else begin
      evt_valid <= drain_step;
      if (drain_step) begin
        evt <= ecc_evt;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic poison_wait;

  assign poison_wait = poison_valid && !poison_ready;

  a_poison_room :
  assert property (@(posedge clk) disable iff (!rst_n) poison_push |-> !poison_full);

  a_ecc_room :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_push |-> !ecc_full);

  a_poison_stable :
  assert property (@(posedge clk) disable iff (!rst_n) poison_wait |=> $stable(poison_ref));

  a_drain_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid |-> (drain.corrected != '0) || (drain.uncorrectable != '0));

  a_outcome_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(poison_push && copy_error));
`endif

endmodule
