// ============================================================================
// sbr_slot_alloc.sv : stage A, window map, quotas and slot ownership
// ============================================================================

module sbr_slot_alloc
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type g2a_t = sbr_pkg::g2a_t,
    parameter type a2t_t = sbr_pkg::a2t_t,
    parameter type cmd_rsp_t = sbr_pkg::cmd_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          init_done,
    input  logic                          g2a_valid,
    input  g2a_t                          g2a,
    output logic         [   GROUP_W-1:0] grp_rd_group,
    input  group_state_e                  grp_rd_state,
    input  logic                          grp_rd_ptr,
    output logic                          grp_wr_valid,
    output logic         [   GROUP_W-1:0] grp_wr_group,
    output group_state_e                  grp_wr_state,
    output logic                          grp_wr_ptr,
    output logic                          newest_wr_valid,
    output logic         [   GROUP_W-1:0] newest_wr_group,
    output logic                          newest_wr_all,
    output logic         [     POS_W-1:0] newest_wr_pos,
    output logic                          newest_wr_set,
    output logic         [     SEQ_W-1:0] newest_wr_seq,
    output logic                          a2t_valid,
    output a2t_t                          a2t,
    output logic         [     GEN_W-1:0] slot_gen       [ CFG.SLOTS],
    output logic         [GEN_WRITES-1:0] gen_write_valid,
    output logic         [    SLOT_W-1:0] gen_write_slot [GEN_WRITES],
    output logic                          release_valid,
    output logic         [    SLOT_W-1:0] release_slot,
    output logic                          cmd_rsp_valid,
    output cmd_rsp_t                      cmd_rsp,
    output logic                          idle_valid,
    output logic         [   GROUP_W-1:0] idle_group,
    output logic         [      SLOT_W:0] free_slots,
    output logic                          gap_valid,
    input  logic                          gap_ready,
    input  logic                          status_rd_valid,
    // Builds with fewer groups read only the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [   GROUP_W-1:0] status_rd_group,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [   QUOTA_W-1:0] status_rd_used,
    output logic         [   QUOTA_W-1:0] status_rd_quota
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int GroupBits = $clog2(CFG.GROUPS);
  localparam int PosBits = $clog2(CFG.MAX_WINDOW);
  localparam int MapRows = CFG.GROUPS * CFG.MAX_WINDOW;
  localparam int SweepLen = (MapRows > CFG.SLOTS) ? MapRows : CFG.SLOTS;
  localparam int SweepW = $clog2(SweepLen + 1);
  localparam int ChildBits = (CFG.MAX_CHILDREN > 1) ? $clog2(CFG.MAX_CHILDREN) : 1;

  // One map copy and one map row (both copies of a window position)
  typedef struct packed {
    copy_state_e         state;
    logic [SlotBits-1:0] slot;
    logic [LAP_W-1:0]    lap;
    release_mark_e       mark;
  } map_copy_t;

  typedef struct packed {
    map_copy_t copy1;
    map_copy_t copy0;
  } map_row_t;

  // Used count and quota of one group
  typedef struct packed {
    logic [QUOTA_W-1:0] used;
    logic [QUOTA_W-1:0] quota;
  } usage_t;

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic [SweepW-1:0] sweep_index;
  logic              sweeping;

  assign sweeping = !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= '0;
      init_done   <= 1'b0;
    end else if (sweeping) begin
      sweep_index <= sweep_index + 1'b1;
      init_done   <= (32'(sweep_index) == SweepLen - 1);
    end
  end

  // ==========================================================================
  // Read and directory cycles
  // ==========================================================================

  logic                         drain_valid;
  logic                         drain_entry;
  logic         [ SlotBits-1:0] drain_slot;
  logic                         drain_second;
  logic         [ SlotBits-1:0] drain_second_slot;
  logic         [GroupBits-1:0] drain_group;
  logic                         drain_issue;
  logic                         op_dir_read;
  logic         [ SlotBits-1:0] op_dir_slot;
  logic                         usage_read;
  logic         [GroupBits-1:0] usage_read_group;
  logic                         dec_op;
  logic                         dec_drain;
  logic                         dec_drain_entry;
  logic         [ SlotBits-1:0] dec_drain_slot;
  logic                         dec_drain_second;
  logic         [ SlotBits-1:0] dec_drain_second_slot;
  sbr_pkg::op_t                 op_q;
  logic         [  GROUP_W-1:0] group_q;
  group_cfg_t                   cfg_q;
  group_state_e                 state_q;
  logic                         copy_q;
  logic         [    LAP_W-1:0] lap_q;
  logic         [  PosBits-1:0] map_pos_q;
  map_row_t                     row;
  drop_e                        hdr_drop_q;
  logic                         ref_gen_match_q;
  status_e                      cmd_status;
  logic                         newest_valid;
  logic         [    SEQ_W-1:0] newest_age;
  logic                         map_write;
  map_row_t                     row_next;

  sbr_alloc_lookup #(
      .CFG      (CFG),
      .g2a_t    (g2a_t),
      .map_row_t(map_row_t)
  ) u_lookup (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .sweeping             (sweeping),
      .sweep_index          (sweep_index),
      .g2a_valid            (g2a_valid),
      .g2a                  (g2a),
      .grp_rd_group         (grp_rd_group),
      .grp_rd_state         (grp_rd_state),
      .grp_rd_ptr           (grp_rd_ptr),
      .grp_wr_valid         (grp_wr_valid),
      .grp_wr_group         (grp_wr_group),
      .grp_wr_state         (grp_wr_state),
      .grp_wr_ptr           (grp_wr_ptr),
      .drain_valid          (drain_valid),
      .drain_entry          (drain_entry),
      .drain_slot           (drain_slot),
      .drain_second         (drain_second),
      .drain_second_slot    (drain_second_slot),
      .drain_group          (drain_group),
      .drain_issue          (drain_issue),
      .op_dir_read          (op_dir_read),
      .op_dir_slot          (op_dir_slot),
      .usage_read           (usage_read),
      .usage_read_group     (usage_read_group),
      .slot_gen             (slot_gen),
      .newest_wr_valid      (newest_wr_valid),
      .newest_wr_group      (newest_wr_group),
      .newest_wr_all        (newest_wr_all),
      .newest_wr_pos        (newest_wr_pos),
      .newest_wr_set        (newest_wr_set),
      .newest_wr_seq        (newest_wr_seq),
      .map_write            (map_write),
      .row_next             (row_next),
      .dec_op               (dec_op),
      .dec_drain            (dec_drain),
      .dec_drain_entry      (dec_drain_entry),
      .dec_drain_slot       (dec_drain_slot),
      .dec_drain_second     (dec_drain_second),
      .dec_drain_second_slot(dec_drain_second_slot),
      .op_q                 (op_q),
      .group_q              (group_q),
      .cfg_q                (cfg_q),
      .state_q              (state_q),
      .copy_q               (copy_q),
      .lap_q                (lap_q),
      .map_pos_q            (map_pos_q),
      .row                  (row),
      .hdr_drop_q           (hdr_drop_q),
      .ref_gen_match_q      (ref_gen_match_q),
      .cmd_status           (cmd_status),
      .newest_valid         (newest_valid),
      .newest_age           (newest_age)
  );

  // ==========================================================================
  // Decide cycle
  // ==========================================================================

  usage_t                     usage;
  logic                       head_valid;
  logic        [SlotBits-1:0] head_slot;
  logic                       second_valid;
  logic        [SlotBits-1:0] second_slot;
  logic        [   GEN_W-1:0] gen_head_next;
  logic        [   GEN_W-1:0] gen_second_next;
  co_verdict_e                dir_verdict;
  drop_e                      verdict_drop;
  logic                       fold_overwrite;
  logic                       fold_complete;
  logic                       fold_replay_next;
  logic                       park_take;
  logic        [SlotBits-1:0] replay_slot;
  logic                       release_drains;
  logic                       existing;
  logic                       alloc;
  logic                       ordered_open;
  logic                       open_park;
  logic                       is_replay;
  logic                       room_one;
  logic        [SlotBits-1:0] chunk_slot;
  logic        [SlotBits-1:0] park_head;
  logic                       release_exec;
  logic                       prel_exec;
  logic                       drain_release;
  logic                       drain_second_release;
  logic                       is_prel;
  logic                       replay_take;
  logic                       count_up;
  logic        [SlotBits-1:0] ref_slot;
  logic                       usage_write;
  usage_t                     usage_next;

  sbr_alloc_decide #(
      .CFG       (CFG),
      .a2t_t     (a2t_t),
      .cmd_rsp_t (cmd_rsp_t),
      .map_copy_t(map_copy_t),
      .map_row_t (map_row_t),
      .usage_t   (usage_t)
  ) u_decide (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sweeping            (sweeping),
      .sweep_index         (sweep_index),
      .dec_op              (dec_op),
      .dec_drain           (dec_drain),
      .dec_drain_entry     (dec_drain_entry),
      .dec_drain_second    (dec_drain_second),
      .op_q                (op_q),
      .group_q             (group_q),
      .cfg_q               (cfg_q),
      .state_q             (state_q),
      .copy_q              (copy_q),
      .lap_q               (lap_q),
      .map_pos_q           (map_pos_q),
      .row                 (row),
      .hdr_drop_q          (hdr_drop_q),
      .ref_gen_match_q     (ref_gen_match_q),
      .cmd_status          (cmd_status),
      .newest_valid        (newest_valid),
      .newest_age          (newest_age),
      .usage               (usage),
      .head_valid          (head_valid),
      .head_slot           (head_slot),
      .second_valid        (second_valid),
      .second_slot         (second_slot),
      .gen_head_next       (gen_head_next),
      .gen_second_next     (gen_second_next),
      .slot_gen            (slot_gen),
      .dir_verdict         (dir_verdict),
      .verdict_drop        (verdict_drop),
      .fold_overwrite      (fold_overwrite),
      .fold_complete       (fold_complete),
      .fold_replay_next    (fold_replay_next),
      .park_take           (park_take),
      .replay_slot         (replay_slot),
      .existing            (existing),
      .alloc               (alloc),
      .ordered_open        (ordered_open),
      .open_park           (open_park),
      .is_replay           (is_replay),
      .room_one            (room_one),
      .chunk_slot          (chunk_slot),
      .park_head           (park_head),
      .release_exec        (release_exec),
      .prel_exec           (prel_exec),
      .drain_release       (drain_release),
      .drain_second_release(drain_second_release),
      .is_prel             (is_prel),
      .replay_take         (replay_take),
      .count_up            (count_up),
      .ref_slot            (ref_slot),
      .usage_write         (usage_write),
      .usage_next          (usage_next),
      .map_write           (map_write),
      .row_next            (row_next),
      .newest_wr_valid     (newest_wr_valid),
      .newest_wr_group     (newest_wr_group),
      .newest_wr_all       (newest_wr_all),
      .newest_wr_pos       (newest_wr_pos),
      .newest_wr_set       (newest_wr_set),
      .newest_wr_seq       (newest_wr_seq),
      .a2t_valid           (a2t_valid),
      .a2t                 (a2t),
      .release_valid       (release_valid),
      .release_slot        (release_slot),
      .cmd_rsp_valid       (cmd_rsp_valid),
      .cmd_rsp             (cmd_rsp),
      .idle_valid          (idle_valid),
      .idle_group          (idle_group)
  );

  // ==========================================================================
  // Parking directory
  // ==========================================================================

  // Chunk slot whose directory row the decide cycle takes, from the
  // forwarded map row
  logic [SlotBits-1:0] dir_row_slot;

  assign dir_row_slot = (op_q.kind != OK_HDR) ? ref_slot : copy_q ? row.copy1.slot : row.copy0.slot;

  sbr_park_dir #(
      .CFG(CFG)
  ) u_park_dir (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_read          (op_dir_read),
      .op_read_slot     (op_dir_slot),
      .dec_existing     (existing),
      .dec_alloc        (alloc),
      .dec_ordered      (ordered_open),
      .dec_open_park    (open_park),
      .dec_replay       (is_replay && ref_gen_match_q),
      .dec_release      (release_exec),
      .dec_row_slot     (dir_row_slot),
      .dec_slot         (chunk_slot),
      .dec_group        (group_q[GroupBits-1:0]),
      .dec_child        (op_q.hdr.child[ChildBits-1:0]),
      .dec_opcode       (op_q.hdr.opcode),
      .dec_dtype        (op_q.hdr.dtype),
      .dec_length       (op_q.hdr.length),
      .dec_seq          (op_q.hdr.seq),
      .dec_children     (cfg_q.children),
      .park_room        (room_one),
      .park_head        (park_head),
      .verdict          (dir_verdict),
      .verdict_drop     (verdict_drop),
      .fold_overwrite   (fold_overwrite),
      .fold_complete    (fold_complete),
      .fold_replay_next (fold_replay_next),
      .park_take        (park_take),
      .replay_slot      (replay_slot),
      .release_drains   (release_drains),
      .gap_valid        (gap_valid),
      .gap_ready        (gap_ready),
      .drain_valid      (drain_valid),
      .drain_entry      (drain_entry),
      .drain_slot       (drain_slot),
      .drain_second     (drain_second),
      .drain_second_slot(drain_second_slot),
      .drain_group      (drain_group),
      .drain_issue      (drain_issue)
  );

  // ==========================================================================
  // Slot pool
  // ==========================================================================

  sbr_alloc_pool #(
      .CFG    (CFG),
      .usage_t(usage_t)
  ) u_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sweeping             (sweeping),
      .sweep_index          (sweep_index),
      .count_up             (count_up),
      .alloc                (alloc),
      .open_park            (open_park),
      .release_exec         (release_exec),
      .release_drains       (release_drains),
      .prel_exec            (prel_exec),
      .drain_release        (drain_release),
      .drain_second_release (drain_second_release),
      .dec_drain            (dec_drain),
      .dec_drain_entry      (dec_drain_entry),
      .dec_drain_slot       (dec_drain_slot),
      .dec_drain_second_slot(dec_drain_second_slot),
      .ref_slot             (ref_slot),
      .ref_gen              (op_q.target.gen),
      .head_valid           (head_valid),
      .head_slot            (head_slot),
      .second_valid         (second_valid),
      .second_slot          (second_slot),
      .free_slots           (free_slots),
      .slot_gen             (slot_gen),
      .gen_head_next        (gen_head_next),
      .gen_second_next      (gen_second_next),
      .gen_write_valid      (gen_write_valid),
      .gen_write_slot       (gen_write_slot),
      .usage_read           (usage_read),
      .usage_read_group     (usage_read_group),
      .group_q              (group_q),
      .usage_write          (usage_write),
      .usage_next           (usage_next),
      .usage                (usage),
      .status_rd_valid      (status_rd_valid),
      .status_rd_group      (status_rd_group[GroupBits-1:0]),
      .status_rd_used       (status_rd_used),
      .status_rd_quota      (status_rd_quota),
      .init_done            (init_done),
      .park_take            (park_take),
      .is_prel              (is_prel),
      .ref_op               (dec_op && (op_q.kind inside {OK_RELEASE, OK_REPLAY, OK_PREL})),
      .ref_gen_match_q      (ref_gen_match_q),
      .replay_take          (replay_take),
      .replay_slot          (replay_slot)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A gap granted in cycle c leaves op issue's output empty in c + 1, so
  // stage A's read cycle c + 3 has no op
  a_gap_empty :
  assert property (@(posedge clk) disable iff (!rst_n) gap_valid && gap_ready |-> ##3 !g2a_valid);

  a_no_op_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) g2a_valid |-> init_done);
`endif

endmodule
