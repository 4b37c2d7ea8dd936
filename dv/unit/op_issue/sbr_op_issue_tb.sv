// ============================================================================
// sbr_op_issue_tb.sv : op issue with flat source and op fields
// ============================================================================

module sbr_op_issue_tb
  import sbr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               hdr_valid,
    output logic               hdr_ready,
    input  logic [GROUP_W-1:0] hdr_group,
    input  logic [  SEQ_W-1:0] hdr_seq,
    input  logic               spawn_valid,
    input  logic               spawn_release,
    input  logic [GROUP_W-1:0] spawn_group,
    input  logic [  SEQ_W-1:0] spawn_seq,
    input  logic               sent_valid,
    output logic               sent_ready,
    input  logic [ SLOT_W-1:0] sent_slot,
    input  logic               dp_poison_valid,
    output logic               dp_poison_ready,
    input  logic [ SLOT_W-1:0] dp_poison_slot,
    input  logic               bld_poison_valid,
    output logic               bld_poison_ready,
    input  logic [ SLOT_W-1:0] bld_poison_slot,
    input  logic               expire_valid,
    output logic               expire_ready,
    input  logic [ SLOT_W-1:0] expire_slot,
    input  logic               cmd_op_valid,
    output logic               cmd_op_ready,
    input  logic               cmd_op_walk,
    input  logic [GROUP_W-1:0] cmd_op_group,
    input  logic [  TAG_W-1:0] cmd_op_tag,
    input  logic               replay_valid,
    output logic               replay_ready,
    input  logic [GROUP_W-1:0] replay_group,
    input  logic [ SLOT_W-1:0] replay_slot,
    input  logic               rend_valid,
    output logic               rend_ready,
    input  logic               rend_park,
    input  logic [GROUP_W-1:0] rend_group,
    input  logic [ SLOT_W-1:0] rend_slot,
    input  logic               gap_valid,
    output logic               gap_ready,
    output logic               op_valid,
    output logic [        3:0] op_kind,
    output logic [GROUP_W-1:0] op_group,
    output logic [  SEQ_W-1:0] op_seq,
    output logic [ SLOT_W-1:0] op_slot,
    output logic [  TAG_W-1:0] op_tag
);

  hdr_req_t    hdr;
  op_t         trk_spawn;
  slot_ref_t   sent_ref;
  slot_ref_t   dp_poison_ref;
  slot_ref_t   bld_poison_ref;
  slot_ref_t   expire_ref;
  op_t         cmd_op;
  replay_req_t replay_req;
  replay_end_t rend;
  op_t         op;

  // Source fields
  always_comb begin
    hdr                 = '0;
    hdr.group           = hdr_group;
    hdr.seq             = hdr_seq;

    trk_spawn           = '0;
    trk_spawn.kind      = spawn_release ? OK_RELEASE : OK_ACK;
    trk_spawn.group     = spawn_group;
    trk_spawn.hdr.seq   = spawn_seq;

    sent_ref            = '0;
    sent_ref.slot       = sent_slot;
    dp_poison_ref       = '0;
    dp_poison_ref.slot  = dp_poison_slot;
    bld_poison_ref      = '0;
    bld_poison_ref.slot = bld_poison_slot;
    expire_ref          = '0;
    expire_ref.slot     = expire_slot;

    cmd_op              = '0;
    cmd_op.kind         = cmd_op_walk ? OK_WALK : OK_CMD;
    cmd_op.group        = cmd_op_group;
    cmd_op.cmd.tag      = cmd_op_tag;

    replay_req          = '0;
    replay_req.group    = replay_group;
    replay_req.slot     = replay_slot;

    rend                = '0;
    rend.park_valid     = rend_park;
    rend.group          = rend_group;
    rend.slot           = rend_slot;
  end

  sbr_op_issue u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .hdr_valid       (hdr_valid),
      .hdr_ready       (hdr_ready),
      .hdr             (hdr),
      .trk_spawn_valid (spawn_valid),
      .trk_spawn       (trk_spawn),
      .sent_valid      (sent_valid),
      .sent_ready      (sent_ready),
      .sent_ref        (sent_ref),
      .dp_poison_valid (dp_poison_valid),
      .dp_poison_ready (dp_poison_ready),
      .dp_poison_ref   (dp_poison_ref),
      .bld_poison_valid(bld_poison_valid),
      .bld_poison_ready(bld_poison_ready),
      .bld_poison_ref  (bld_poison_ref),
      .expire_valid    (expire_valid),
      .expire_ready    (expire_ready),
      .expire_ref      (expire_ref),
      .cmd_op_valid    (cmd_op_valid),
      .cmd_op_ready    (cmd_op_ready),
      .cmd_op          (cmd_op),
      .replay_valid    (replay_valid),
      .replay_ready    (replay_ready),
      .replay_req      (replay_req),
      .rend_valid      (rend_valid),
      .rend_ready      (rend_ready),
      .rend            (rend),
      .gap_valid       (gap_valid),
      .gap_ready       (gap_ready),
      .op_valid        (op_valid),
      .op              (op)
  );

  // Op fields that identify an op to the bench
  assign op_kind  = op.kind;
  assign op_group = op.group;
  assign op_seq   = op.hdr.seq;
  assign op_slot  = op.target.slot;
  assign op_tag   = op.cmd.tag;

endmodule
