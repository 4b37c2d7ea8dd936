// ============================================================================
// tb_slot_alloc.sv : stage A testbench top with the group table
// ============================================================================

module tb_slot_alloc
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input  logic                         clk,
    input  logic                         rst_n,
    output logic                         init_done,
    input  logic                         g2a_valid,
    input  logic [     $bits(g2a_t)-1:0] g2a_bits,
    output logic                         a2t_valid,
    output logic [     $bits(a2t_t)-1:0] a2t_bits,
    output logic                         release_valid,
    output logic [           SLOT_W-1:0] release_slot,
    output logic                         cmd_rsp_valid,
    output logic [ $bits(cmd_rsp_t)-1:0] cmd_rsp_bits,
    output logic                         idle_valid,
    output logic [          GROUP_W-1:0] idle_group,
    output logic [             SLOT_W:0] free_slots,
    output logic                         gap_valid,
    input  logic                         gap_ready,
    output logic [  CFG.SLOTS*GEN_W-1:0] gens,
    output logic [       GEN_WRITES-1:0] gen_write_valid,
    output logic [GEN_WRITES*SLOT_W-1:0] gen_write_slots,
    input  logic [          GROUP_W-1:0] status_group,
    output logic [          QUOTA_W-1:0] status_used,
    output logic [          QUOTA_W-1:0] status_quota,
    output logic [                  1:0] status_state,
    output logic                         status_child_order,
    output logic [                 31:0] owned_count,
    output logic                         table_valid,
    output logic [     $bits(g2a_t)-1:0] table_bits
);

  logic         [GROUP_W-1:0] grp_rd_group;
  group_state_e               grp_rd_state;
  logic                       grp_rd_ptr;
  logic                       grp_wr_valid;
  logic         [GROUP_W-1:0] grp_wr_group;
  group_state_e               grp_wr_state;
  logic                       grp_wr_ptr;
  logic         [  GEN_W-1:0] slot_gen        [ CFG.SLOTS];
  logic         [ SLOT_W-1:0] gen_write_slot  [GEN_WRITES];
  logic                       newest_wr_valid;
  logic         [GROUP_W-1:0] newest_wr_group;
  logic                       newest_wr_all;
  logic         [  POS_W-1:0] newest_wr_pos;
  logic                       newest_wr_set;
  logic         [  SEQ_W-1:0] newest_wr_seq;
  g2a_t                       stimulus;
  g2a_t                       table_g2a;
  logic                       table_g2a_valid;
  g2a_t                       stage_g2a;
  group_cfg_t                 cfg0_delay      [         2];
  group_cfg_t                 cfg1_delay      [         2];
  a2t_t                       a2t;
  cmd_rsp_t                   cmd_rsp;
  group_state_e               status_state_e;

  assign status_state = status_state_e;

  // Ops pass through the group table, which adds the newest chunk of the
  // group. Both configuration copies come from the stimulus, delayed to meet
  // the op at stage A.
  assign stimulus = g2a_bits;

  sbr_group_table #(
      .CFG(CFG)
  ) u_group_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .op_valid          (g2a_valid),
      .op                (stimulus.op),
      .g2a_valid         (table_g2a_valid),
      .g2a               (table_g2a),
      .grp_rd_group      (grp_rd_group),
      .grp_rd_state      (grp_rd_state),
      .grp_rd_ptr        (grp_rd_ptr),
      .grp_wr_valid      (grp_wr_valid),
      .grp_wr_group      (grp_wr_group),
      .grp_wr_state      (grp_wr_state),
      .grp_wr_ptr        (grp_wr_ptr),
      .newest_wr_valid   (newest_wr_valid),
      .newest_wr_group   (newest_wr_group),
      .newest_wr_all     (newest_wr_all),
      .newest_wr_pos     (newest_wr_pos),
      .newest_wr_set     (newest_wr_set),
      .newest_wr_seq     (newest_wr_seq),
      .status_group      (status_group),
      .status_state      (status_state_e),
      .status_child_order(status_child_order)
  );

  always_ff @(posedge clk) begin
    cfg0_delay[0] <= stimulus.cfg0;
    cfg1_delay[0] <= stimulus.cfg1;
    cfg0_delay[1] <= cfg0_delay[0];
    cfg1_delay[1] <= cfg1_delay[0];
  end

  always_comb begin
    stage_g2a      = table_g2a;
    stage_g2a.cfg0 = cfg0_delay[1];
    stage_g2a.cfg1 = cfg1_delay[1];
  end

  sbr_slot_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .g2a_valid      (table_g2a_valid),
      .g2a            (stage_g2a),
      .grp_rd_group   (grp_rd_group),
      .grp_rd_state   (grp_rd_state),
      .grp_rd_ptr     (grp_rd_ptr),
      .grp_wr_valid   (grp_wr_valid),
      .grp_wr_group   (grp_wr_group),
      .grp_wr_state   (grp_wr_state),
      .grp_wr_ptr     (grp_wr_ptr),
      .newest_wr_valid(newest_wr_valid),
      .newest_wr_group(newest_wr_group),
      .newest_wr_all  (newest_wr_all),
      .newest_wr_pos  (newest_wr_pos),
      .newest_wr_set  (newest_wr_set),
      .newest_wr_seq  (newest_wr_seq),
      .a2t_valid      (a2t_valid),
      .a2t            (a2t),
      .slot_gen       (slot_gen),
      .gen_write_valid(gen_write_valid),
      .gen_write_slot (gen_write_slot),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .cmd_rsp_valid  (cmd_rsp_valid),
      .cmd_rsp        (cmd_rsp),
      .idle_valid     (idle_valid),
      .idle_group     (idle_group),
      .free_slots     (free_slots),
      .gap_valid      (gap_valid),
      .gap_ready      (gap_ready),
      .status_rd_valid(1'b1),
      .status_rd_group(status_group),
      .status_rd_used (status_used),
      .status_rd_quota(status_quota)
  );

  // Group table output, with the configuration rows as the table holds them
  assign table_valid  = table_g2a_valid;
  assign table_bits   = table_g2a;

  assign a2t_bits     = a2t;
  assign cmd_rsp_bits = cmd_rsp;

  // Observation of generations and of the ownership shadow
  for (genvar i = 0; i < CFG.SLOTS; i++) begin : g_gens
    assign gens[i*GEN_W+:GEN_W] = slot_gen[i];
  end

  for (genvar w = 0; w < GEN_WRITES; w++) begin : g_gen_writes
    assign gen_write_slots[w*SLOT_W+:SLOT_W] = gen_write_slot[w];
  end

  assign owned_count = u_alloc.u_pool.owned_count;

endmodule
