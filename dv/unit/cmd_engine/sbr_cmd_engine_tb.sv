// ============================================================================
// sbr_cmd_engine_tb.sv : command engine with flat op and response fields
// ============================================================================

module sbr_cmd_engine_tb
  import sbr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    init_done,
    input  logic                    push_valid,
    output logic                    push_ready,
    input  logic [CMD_WORDS*32-1:0] push_words,
    output logic [             4:0] cmd_free,
    output logic                    op_valid,
    input  logic                    op_ready,
    output logic [             3:0] op_kind,
    output logic [     GROUP_W-1:0] op_group,
    output logic [             2:0] op_cmd,
    output logic [       TAG_W-1:0] op_tag,
    output logic [     EPOCH_W-1:0] op_epoch,
    output logic [  CHILDREN_W-1:0] op_children,
    output logic [      WLOG_W-1:0] op_window_log2,
    output logic                    op_child_order,
    output logic [     QUOTA_W-1:0] op_quota,
    output logic                    op_walk,
    output logic [       POS_W-1:0] op_pos,
    output logic                    op_copy,
    output logic                    op_last,
    input  logic                    rsp_valid,
    input  logic [     GROUP_W-1:0] rsp_group,
    input  logic [             2:0] rsp_cmd,
    input  logic [       TAG_W-1:0] rsp_tag,
    input  logic [             3:0] rsp_status,
    input  logic                    rsp_used_zero,
    input  logic                    rsp_walk,
    input  logic                    rsp_walk_last,
    input  logic                    rsp_is_walk,
    input  logic                    idle_valid,
    input  logic [     GROUP_W-1:0] idle_group,
    output logic                    compl_valid,
    input  logic                    compl_pop,
    output logic [ HDR_GROUP_W-1:0] compl_group,
    output logic [       TAG_W-1:0] compl_tag,
    output logic [             3:0] compl_opcode,
    output logic [             3:0] compl_status,
    output logic [             5:0] compl_count,
    output logic                    compl_pushed
);

  op_t      op;
  cmd_rsp_t cmd_rsp;
  compl_t   compl_head;

  always_comb begin
    cmd_rsp           = '0;
    cmd_rsp.group     = rsp_group;
    cmd_rsp.cmd       = cmd_op_e'(rsp_cmd);
    cmd_rsp.tag       = rsp_tag;
    cmd_rsp.status    = status_e'(rsp_status);
    cmd_rsp.used_zero = rsp_used_zero;
    cmd_rsp.walk      = walk_e'(rsp_walk);
    cmd_rsp.walk_last = rsp_walk_last;
    cmd_rsp.is_walk   = rsp_is_walk;
  end

  sbr_cmd_engine u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .push_valid        (push_valid),
      .push_ready        (push_ready),
      .push_words        (push_words),
      .cmd_free          (cmd_free),
      .op_valid          (op_valid),
      .op_ready          (op_ready),
      .op                (op),
      .cmd_rsp_valid     (rsp_valid),
      .cmd_rsp           (cmd_rsp),
      .idle_valid        (idle_valid),
      .idle_group        (idle_group),
      .compl_valid       (compl_valid),
      .compl_pop         (compl_pop),
      .compl_head        (compl_head),
      .compl_count       (compl_count),
      .compl_pushed      (compl_pushed),
      // No header traffic here, so every command passes its barrier at once
      .hdr_accepted_count('0),
      .hdr_taken_count   ('0)
  );

  assign op_kind        = op.kind;
  assign op_group       = op.group;
  assign op_cmd         = op.cmd.cmd;
  assign op_tag         = op.cmd.tag;
  assign op_epoch       = op.cmd.cfg.epoch;
  assign op_children    = op.cmd.cfg.children;
  assign op_window_log2 = op.cmd.cfg.window_log2;
  assign op_child_order = op.cmd.cfg.child_order;
  assign op_quota       = op.cmd.quota;
  assign op_walk        = op.cmd.walk;
  assign op_pos         = op.cmd.pos;
  assign op_copy        = op.cmd.copy;
  assign op_last        = op.cmd.last;
  assign compl_group    = compl_head.group;
  assign compl_tag      = compl_head.tag;
  assign compl_opcode   = compl_head.opcode;
  assign compl_status   = compl_head.status;

endmodule
