// ============================================================================
// sbr_result_start.sv : result read start, offsets and held copy
// ============================================================================

module sbr_result_start
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG        = SBR_CFG,
    parameter type      copy_req_t = sbr_pkg::copy_req_t,
    parameter type      pkt_meta_t = sbr_pkg::pkt_meta_t
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      1:0] phase,
    input logic [GEN_W-1:0] slot_gen[CFG.SLOTS],

    // Result read offsets
    input  logic [1:0] rep_offset_held,
    input  logic       rep_offset_want,
    output logic [1:0] bld_offset_held,

    // Releases, for the held copy check only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              release_valid,
    input logic [SLOT_W-1:0] release_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // Copy requests
    input  logic      copy_valid,
    output logic      copy_ready,
    input  copy_req_t copy_in,
    output logic      copy_done,
    output copy_req_t copy,

    // Pending result candidate
    input  logic                   any_pending,
    input  logic                   cand_valid,
    output logic                   cand_take,
    input  logic      [SLOT_W-1:0] cand_slot,
    input  logic                   cand_meta_known,
    input  logic      [ GEN_W-1:0] cand_gen,
    input  pkt_meta_t              cand_meta,
    output logic                   lookup_valid,

    // Class grants from egress
    output logic res_backlog,
    output logic cpy_backlog,
    input  logic grant_result,
    input  logic grant_copy,
    output logic read_start,

    // Read port and packet buffer state
    input  logic                   buffer_room,
    input  logic                   port_free,
    input  logic                   read_end,
    output logic                   go,
    output logic                   go_copy,
    output logic                   go_new,
    output logic      [SLOT_W-1:0] go_slot,
    output logic      [ GEN_W-1:0] go_gen,
    output logic                   go_known,
    output pkt_meta_t              go_meta
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int SlotBits = $clog2(CFG.SLOTS);

  // A read starts one cycle before its row 0 is read. Row 0 sits on bank 0,
  // so offset A reads it at phase 2 and offset B at phase 1. The phase
  // counter leaves reset at zero, which is the B start phase.
  localparam logic [1:0] StartPhaseA = 2'd3 - RESULT_READ_BANK_A;
  localparam logic [1:0] StartPhaseB = 2'd3 - RESULT_READ_BANK_B;
  localparam int OffsetA = 0;
  localparam int OffsetB = 1;
  localparam logic [1:0] HeldA = 2'b01;
  localparam logic [1:0] HeldB = 2'b10;

  // ==========================================================================
  // Start phases
  // ==========================================================================

  // Start conditions are registered, so only the grants reach read_start.
  // The replay reader raises its hold of offset A after phase 2 and of B
  // after phase 1, so a hold seen a cycle before the start is still seen at
  // the start. A hold that ends in that cycle costs the offset one turn.
  // While a replay waits for an offset, packets start on A only. B then
  // falls free for the replay's claim at phase 1 within one packet.
  logic start_a;
  logic start_b;
  logic start_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_a <= (StartPhaseA == 2'd0);
      start_b <= (StartPhaseB == 2'd0);
    end else begin
      start_a <= (phase == StartPhaseA - 1'b1) && !rep_offset_held[OffsetA];
      start_b <= (phase == StartPhaseB - 1'b1) && !rep_offset_held[OffsetB] && !rep_offset_want;
    end
  end

  assign start_cycle = start_a || start_b;

  // Offset held from the start to the last row read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bld_offset_held <= '0;
    end else if (go) begin
      bld_offset_held <= start_b ? HeldB : HeldA;
    end else if (read_end) begin
      bld_offset_held <= '0;
    end
  end

  // ==========================================================================
  // Held copy
  // ==========================================================================

  logic copy_held;
  logic copy_live;
  logic copy_take;
  logic copy_in_gen_ok;
  logic copy_gen_ok;
  logic copy_stale;
  logic copy_leave;

  // The next queued copy is taken into a register when the hold is empty, so
  // copy_ready, copy_done and cpy_backlog all leave from flops and no egress
  // grant reaches the reliability unit. The queue frees the entry on
  // copy_done, one cycle after the start or drop.
  assign copy_ready = !copy_held;
  assign copy_take = copy_valid && copy_ready;
  assign copy_in_gen_ok = (copy_in.gen == slot_gen[copy_in.slot[SlotBits-1:0]]);
  assign copy_gen_ok = (copy.gen == slot_gen[copy.slot[SlotBits-1:0]]);

  // The generation check is registered, and a copy started in the cycle its
  // slot is released is discarded after its read. The backlog stays set while
  // the hold refills from a queue that has more entries, to avoid losing the
  // copy turn in the gap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_held   <= 1'b0;
      copy_live   <= 1'b0;
      copy        <= '0;
      copy_done   <= 1'b0;
      cpy_backlog <= 1'b0;
    end else begin
      copy_done   <= copy_leave;
      cpy_backlog <= copy_valid || (copy_held && !copy_leave);
      if (copy_take) begin
        copy_held <= 1'b1;
        copy_live <= copy_in_gen_ok;
        copy      <= copy_in;
      end else begin
        copy_live <= copy_gen_ok;
        if (copy_leave) begin
          copy_held <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Start
  // ==========================================================================

  logic start_ok;

  // Egress grants at most one class, so the read order is the packet order
  assign start_ok = start_cycle && buffer_room && port_free;
  assign go_copy = start_ok && grant_copy && copy_held && copy_live;
  assign go_new = start_ok && grant_result && cand_valid;
  assign go = go_copy || go_new;

  // A copy whose slot has moved on is dropped without a count
  assign copy_stale = copy_held && !copy_live;
  assign copy_leave = go_copy || copy_stale;
  assign cand_take = go_new;
  assign lookup_valid = go_copy;

  // A class keeps its turn while the pick refills its candidate or a stale
  // copy request is dropped, so the turn is not lost to a short gap.
  assign res_backlog = cand_valid || any_pending;
  assign read_start = go;

  assign go_slot = grant_copy ? copy.slot : cand_slot;
  assign go_gen = grant_copy ? copy.gen : cand_gen;
  assign go_known = grant_copy || cand_meta_known;
  assign go_meta = grant_copy ? copy.meta : cand_meta;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_result && grant_copy));

  a_copy_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |-> !copy_held);

  a_copy_held_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) copy_held |-> cpy_backlog);

  // A registered check stays true until the slot's release arrives
  a_copy_live_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_held && copy_live && !(release_valid && (release_slot == copy.slot)) |->
      copy_gen_ok);

  a_start_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_a |-> phase == StartPhaseA);

  a_start_phase_b :
  assert property (@(posedge clk) disable iff (!rst_n) start_b |-> phase == StartPhaseB);

  a_start_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_a |-> !rep_offset_held[OffsetA]);

  a_start_free_b :
  assert property (@(posedge clk) disable iff (!rst_n) start_b |-> !rep_offset_held[OffsetB]);

  a_start_b_not_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) start_b |-> !$past(rep_offset_want));

  a_offset_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(bld_offset_held) <= 1);

  a_replay_offset_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(rep_offset_held) <= 1);

  a_offsets_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (rep_offset_held & bld_offset_held) == '0);

  // A replay hold may appear only two phases after the builder's start on
  // the same offset, so that each side sees the other's registered mask, and
  // only on an offset the builder did not hold in the claim cycle
  logic [1:0] replay_held_last;
  logic [1:0] builder_held_last;
  logic [1:0] replay_claims;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_held_last  <= '0;
      builder_held_last <= '0;
    end else begin
      replay_held_last  <= rep_offset_held;
      builder_held_last <= bld_offset_held;
    end
  end

  assign replay_claims = rep_offset_held & ~replay_held_last;

  a_replay_claim_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_claims[OffsetA] |-> phase == StartPhaseA + 2'd2);

  a_replay_claim_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_claims[OffsetB] |-> phase == StartPhaseB + 2'd2);

  a_replay_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) (replay_claims & builder_held_last) == '0);
`endif

endmodule
