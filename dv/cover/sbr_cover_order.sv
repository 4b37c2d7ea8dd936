// ============================================================================
// sbr_cover_order.sv : child-order mode cover points
// ============================================================================

module sbr_cover_order
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic clk,
    input logic rst_n
);

  localparam int RunW = 3;

  // ==========================================================================
  // Stage A verdicts
  // ==========================================================================

  logic        decided;
  logic        header;
  co_verdict_e verdict;
  drop_e       drop;

  assign decided = sbr_top.a2t_valid;
  assign header  = sbr_top.a2t.op.kind == OK_HDR;
  assign verdict = sbr_top.a2t.co_verdict;
  assign drop    = sbr_top.a2t.drop;

  c_verdict_fold :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && header && (verdict == CV_FOLD) && !sbr_top.a2t.alloc_new);
  c_verdict_fold_opening :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && header && (verdict == CV_FOLD) && sbr_top.a2t.alloc_new);
  c_verdict_park :
  cover property (@(posedge clk) disable iff (!rst_n) decided && header && (verdict == CV_PARK));
  c_verdict_open_park :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && header && (verdict == CV_OPEN_PARK));
  c_verdict_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && header && (verdict == CV_DROP) && (drop == DROP_DUPLICATE));
  c_verdict_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && header && (verdict == CV_DROP) && (drop == DROP_MISMATCH));
  c_verdict_park_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && header && (verdict == CV_DROP) && (drop == DROP_NO_SLOT));
  c_verdict_replay :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && (sbr_top.a2t.op.kind == OK_REPLAY) && (verdict == CV_REPLAY));
  c_fold_completes :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && header && (verdict == CV_FOLD) && sbr_top.a2t.co_complete);
  c_replay_completes :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && (verdict == CV_REPLAY) && sbr_top.a2t.co_complete);

  // ==========================================================================
  // Runs of replays on one chunk
  // ==========================================================================

  logic              replay_accepted;
  logic [SLOT_W-1:0] run_slot;
  logic [  RunW-1:0] run_length;

  assign replay_accepted = decided && (verdict == CV_REPLAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_slot   <= '0;
      run_length <= '0;
    end else if (replay_accepted) begin
      run_slot <= sbr_top.a2t.slot;
      if ((sbr_top.a2t.slot == run_slot) && (run_length != '1)) begin
        run_length <= run_length + 1'b1;
      end else if (sbr_top.a2t.slot != run_slot) begin
        run_length <= RunW'(1);
      end
    end
  end

  c_replay_run_of_three :
  cover property (@(posedge clk) disable iff (!rst_n) run_length >= RunW'(3));

  // ==========================================================================
  // Parking slot release paths
  // ==========================================================================

  // Stage A never refuses a replay in practice, so a replay end without a
  // parking slot has no cover point. A replay is issued only from a pending
  // bit, the tracker clears the bit in the step that spawns the chunk's
  // release, and ops keep their issue order through stage A.

  c_release_after_replay :
  cover property (@(posedge clk) disable iff (!rst_n)
      decided && (sbr_top.a2t.op.kind == OK_PREL));
  c_chunk_release_drains :
  cover property (@(posedge clk) disable iff (!rst_n)
      sbr_top.u_slot_alloc.u_park_dir.release_drains);
  c_drain_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      sbr_top.u_slot_alloc.u_park_dir.drain_valid && sbr_top.u_slot_alloc.u_park_dir.drain_entry &&
      sbr_top.u_slot_alloc.u_park_dir.drain_issue);
  c_drain_fifo_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      32'(sbr_top.u_slot_alloc.u_park_dir.fifo_count) >= 2);

  // ==========================================================================
  // Accumulator and buffer
  // ==========================================================================

  c_replay_decision :
  cover property (@(posedge clk) disable iff (!rst_n) sbr_top.dec_valid && sbr_top.dec.replay);
  c_parking_write_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      (sbr_top.u_accum.u_ctrl.u_take.cur_valid &&
       sbr_top.u_accum.u_ctrl.u_take.cur.replay &&
       !sbr_top.u_accum.u_ctrl.cur_park_clear) ||
      (!sbr_top.u_accum.u_ctrl.u_take.dec_empty &&
       sbr_top.u_accum.u_ctrl.u_take.dec_head.replay &&
       !sbr_top.u_accum.u_ctrl.head_park_clear));
  c_slipped_take :
  cover property (@(posedge clk) disable iff (!rst_n) sbr_top.u_accum.u_ctrl.u_take.u_replay_read.slip);
  c_shared_read_offsets :
  cover property (@(posedge clk) disable iff (!rst_n)
      (sbr_top.rep_offset_held != '0) && (sbr_top.bld_offset_held != '0));
  c_replay_offset_a :
  cover property (@(posedge clk) disable iff (!rst_n) sbr_top.rep_offset_held[0]);
  c_replay_offset_b :
  cover property (@(posedge clk) disable iff (!rst_n) sbr_top.rep_offset_held[1]);

endmodule

bind sbr_top sbr_cover_order #(.CFG(CFG)) u_cover_order (
    .clk  (clk),
    .rst_n(rst_n)
);
