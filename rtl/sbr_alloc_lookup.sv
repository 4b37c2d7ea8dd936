// ============================================================================
// sbr_alloc_lookup.sv : stage A read and directory cycles, window map
// ============================================================================

module sbr_alloc_lookup
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type g2a_t = sbr_pkg::g2a_t,
    parameter type map_row_t = logic,
    localparam int SlotBits = $clog2(CFG.SLOTS),
    localparam int GroupBits = $clog2(CFG.GROUPS),
    localparam int PosBits = $clog2(CFG.MAX_WINDOW),
    localparam int MapRows = CFG.GROUPS * CFG.MAX_WINDOW,
    localparam int MapAddrW = GroupBits + PosBits,
    localparam int SweepW = $clog2(((MapRows > CFG.SLOTS) ? MapRows : CFG.SLOTS) + 1)
) (
    input logic clk,
    input logic rst_n,

    // Initialization sweep
    input logic              init_done,
    input logic              sweeping,
    input logic [SweepW-1:0] sweep_index,

    // Op and group state
    input  logic                       g2a_valid,
    input  g2a_t                       g2a,
    output logic         [GROUP_W-1:0] grp_rd_group,
    input  group_state_e               grp_rd_state,
    input  logic                       grp_rd_ptr,
    output logic                       grp_wr_valid,
    output logic         [GROUP_W-1:0] grp_wr_group,
    output group_state_e               grp_wr_state,
    output logic                       grp_wr_ptr,

    // Drainer releases
    input  logic                 drain_valid,
    input  logic                 drain_entry,
    input  logic [ SlotBits-1:0] drain_slot,
    input  logic [GroupBits-1:0] drain_group,
    output logic                 drain_issue,

    // Directory and used-count reads
    output logic                 op_dir_read,
    output logic [ SlotBits-1:0] op_dir_slot,
    output logic                 usage_read,
    output logic [GroupBits-1:0] usage_read_group,
    input  logic [    GEN_W-1:0] slot_gen        [CFG.SLOTS],

    // Writes of the decide cycle
    input logic                   newest_wr_valid,
    input logic     [GROUP_W-1:0] newest_wr_group,
    input logic                   newest_wr_all,
    input logic     [  POS_W-1:0] newest_wr_pos,
    input logic                   newest_wr_set,
    input logic     [  SEQ_W-1:0] newest_wr_seq,
    input logic                   map_write,
    input map_row_t               row_next,

    // Registered for the decide cycle
    output logic                        dec_op,
    output logic                        dec_drain,
    output logic                        dec_drain_entry,
    output logic         [SlotBits-1:0] dec_drain_slot,
    output sbr_pkg::op_t                op_q,
    output logic         [ GROUP_W-1:0] group_q,
    output group_cfg_t                  cfg_q,
    output group_state_e                state_q,
    output logic                        copy_q,
    output logic         [   LAP_W-1:0] lap_q,
    output logic         [ PosBits-1:0] map_pos_q,
    output map_row_t                    row,
    output drop_e                       hdr_drop_q,
    output logic                        ref_gen_match_q,
    output status_e                     cmd_status,
    output logic                        newest_valid_q,
    output logic                        fwd_hit_q      [2],
    output logic         [   SEQ_W-1:0] fwd_age_q      [2],
    output logic         [   SEQ_W-1:0] table_age_q
);

  // ==========================================================================
  // Read cycle
  // ==========================================================================

  // The drainer takes the read cycle when no op enters
  assign drain_issue = drain_valid && !g2a_valid && init_done;

  sbr_pkg::op_t                op;
  logic         [ GROUP_W-1:0] read_group;
  logic                        state_fwd;
  group_state_e                state_now;
  logic                        ptr_now;
  group_cfg_t                  cfg_active;
  logic         [         2:0] window_log2;
  logic         [ PosBits-1:0] pos_mask;
  logic         [ PosBits-1:0] map_pos;
  logic                        copy_sel;
  logic         [   LAP_W-1:0] lap;
  logic         [MapAddrW-1:0] map_addr;
  logic                        map_read;
  drop_e                       hdr_drop;

  assign op = g2a.op;
  assign read_group = g2a_valid ? op.group : GROUP_W'(drain_group);
  assign grp_rd_group = read_group;

  // A drainer release can follow an op by one cycle, so it takes the group
  // state that the op writes in this cycle. Ops are two cycles apart and
  // read the table after the write.
  assign state_fwd = drain_issue && grp_wr_valid && (grp_wr_group == read_group);
  assign state_now = state_fwd ? grp_wr_state : grp_rd_state;
  assign ptr_now = grp_rd_ptr;

  assign cfg_active = ptr_now ? g2a.cfg1 : g2a.cfg0;
  assign window_log2 = cfg_active.window_log2;

  // Window position, copy and lap of the chunk, or the walked row
  always_comb begin
    pos_mask = '0;
    for (int i = 0; i < PosBits; i++) begin
      pos_mask[i] = (i < 32'(window_log2));
    end
  end

  assign map_pos = (op.kind == OK_WALK) ? op.cmd.pos[PosBits-1:0] :
      (op.hdr.seq[PosBits-1:0] & pos_mask);
  assign copy_sel = (op.kind == OK_WALK) ? op.cmd.copy : op.hdr.seq[{2'b00, window_log2}];
  assign lap = LAP_W'(op.hdr.seq >> ({1'b0, window_log2} + 4'd1));
  assign map_addr = {op.group[GroupBits-1:0], map_pos};

  assign map_read = g2a_valid && (op.kind inside {OK_HDR, OK_RELEASE, OK_WALK});

  // Header checks that need no map or count
  always_comb begin
    hdr_drop = DROP_NONE;
    if (state_now == GS_FREE) begin
      hdr_drop = DROP_GROUP_FREE;
    end else if (state_now == GS_ABORTING) begin
      hdr_drop = DROP_GROUP_ABORTING;
    end else if (op.hdr.epoch != cfg_active.epoch) begin
      hdr_drop = DROP_STALE_EPOCH;
    end else if (!op.hdr.result && (op.hdr.child >= HDR_CHILD_W'(cfg_active.children))) begin
      hdr_drop = DROP_BAD_CHILD;
    end else if (op.hdr.result && cfg_active.is_root) begin
      hdr_drop = DROP_RESULT_AT_ROOT;
    end
  end

  // Age behind the newest chunk that the group table saw
  logic [SEQ_W-1:0] table_age;

  assign table_age = g2a.newest_seq - op.hdr.seq;

  // Registered for the directory cycle
  logic                        dir_op;
  logic                        dir_drain;
  logic                        dir_drain_entry;
  logic         [SlotBits-1:0] dir_drain_slot;
  sbr_pkg::op_t                dir_op_q;
  logic         [ GROUP_W-1:0] dir_group;
  group_cfg_t                  dir_cfg;
  group_state_e                dir_state;
  logic                        dir_ptr;
  logic                        dir_copy;
  logic         [   LAP_W-1:0] dir_lap;
  logic         [MapAddrW-1:0] dir_map_addr;
  drop_e                       dir_hdr_drop;
  logic                        dir_table_valid;
  logic         [   SEQ_W-1:0] dir_table_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_op          <= 1'b0;
      dir_drain       <= 1'b0;
      dir_drain_entry <= 1'b0;
      dir_drain_slot  <= '0;
      dir_op_q        <= '0;
      dir_group       <= '0;
      dir_cfg         <= '0;
      dir_state       <= GS_FREE;
      dir_ptr         <= 1'b0;
      dir_copy        <= 1'b0;
      dir_lap         <= '0;
      dir_map_addr    <= '0;
      dir_hdr_drop    <= DROP_NONE;
      dir_table_valid <= 1'b0;
      dir_table_age   <= '0;
    end else begin
      dir_op    <= g2a_valid;
      dir_drain <= drain_issue;
      if (g2a_valid || drain_issue) begin
        dir_group <= read_group;
        dir_state <= state_now;
        dir_ptr   <= ptr_now;
      end
      if (drain_issue) begin
        dir_drain_entry <= drain_entry;
        dir_drain_slot  <= drain_slot;
      end
      if (g2a_valid) begin
        dir_op_q        <= op;
        dir_cfg         <= cfg_active;
        dir_copy        <= copy_sel;
        dir_lap         <= lap;
        dir_map_addr    <= map_addr;
        dir_hdr_drop    <= hdr_drop;
        dir_table_valid <= g2a.newest_valid;
        dir_table_age   <= table_age;
      end
    end
  end

  // ==========================================================================
  // Directory cycle
  // ==========================================================================

  // Map row, taking the write of the op ahead that has not reached the RAM
  map_row_t                map_rdata;
  logic                    map_wb_valid;
  logic     [MapAddrW-1:0] map_wb_addr;
  map_row_t                map_wb_data;
  map_row_t                dir_row;
  logic     [SlotBits-1:0] dir_own_slot;

  assign dir_row = (map_wb_valid && (map_wb_addr == dir_map_addr)) ? map_wb_data : map_rdata;
  assign dir_own_slot = dir_copy ? dir_row.copy1.slot : dir_row.copy0.slot;

  // Directory row of the chunk: the owned copy for a header, the reference
  // for a release or replay
  assign op_dir_read = dir_op && (dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_REPLAY});
  assign op_dir_slot = (dir_op_q.kind == OK_HDR) ? dir_own_slot :
      dir_op_q.target.slot[SlotBits-1:0];

  assign usage_read = (dir_op && (dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_CMD, OK_WALK,
                                                         OK_PREL})) ||
      (dir_drain && dir_drain_entry);
  assign usage_read_group = dir_group[GroupBits-1:0];

  // Generation of the referenced slot. The only write that can meet it here
  // is the drainer's in the decide cycle, on a parked slot.
  logic [SlotBits-1:0] dir_ref_slot;
  logic                dir_gen_match;

  assign dir_ref_slot = dir_op_q.target.slot[SlotBits-1:0];
  assign dir_gen_match = (slot_gen[dir_ref_slot] == dir_op_q.target.gen) &&
      !(dec_drain && dec_drain_entry && (dec_drain_slot == dir_ref_slot));

  // Command checks
  logic    args_ok;
  status_e dir_cmd_status;

  assign args_ok = (dir_op_q.cmd.cfg.children != '0) &&
      (32'(dir_op_q.cmd.cfg.children) <= CFG.MAX_CHILDREN) &&
      (32'(dir_op_q.cmd.cfg.window_log2) <= PosBits);

  always_comb begin
    dir_cmd_status = ST_OK;
    unique case (dir_op_q.cmd.cmd)
      CO_CREATE: begin
        if (dir_state != GS_FREE) begin
          dir_cmd_status = ST_BAD_STATE;
        end else if (!args_ok) begin
          dir_cmd_status = ST_BAD_ARG;
        end
      end
      CO_MODIFY: begin
        if (dir_state != GS_ACTIVE) begin
          dir_cmd_status = ST_BAD_STATE;
        end else if (!args_ok || (dir_op_q.cmd.cfg.epoch == dir_cfg.epoch)) begin
          dir_cmd_status = ST_BAD_ARG;
        end
      end
      CO_RETIRE: begin
        if (dir_state != GS_ACTIVE) begin
          dir_cmd_status = ST_BAD_STATE;
        end
      end
      CO_ABORT: begin
        if (dir_state inside {GS_FREE, GS_ABORTING}) begin
          dir_cmd_status = ST_BAD_STATE;
        end
      end
      CO_QUOTA: begin
        if (dir_state == GS_FREE) begin
          dir_cmd_status = ST_BAD_STATE;
        end
      end
      default: begin
        dir_cmd_status = ST_OK;
      end
    endcase
  end

  // Group state write, in the directory cycle so that the group table sees
  // it before it decides on the next command
  always_comb begin
    grp_wr_valid = dir_op && (dir_op_q.kind == OK_CMD) && (dir_cmd_status == ST_OK) &&
        (dir_op_q.cmd.cmd != CO_QUOTA);
    grp_wr_group = dir_op_q.group;
    grp_wr_state = dir_state;
    grp_wr_ptr = dir_ptr;
    unique case (dir_op_q.cmd.cmd)
      CO_CREATE: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = 1'b0;
      end
      CO_MODIFY, CO_RETIRE: grp_wr_state = GS_DRAINING;
      CO_ABORT: grp_wr_state = GS_ABORTING;
      CO_FLIP: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = !dir_ptr;
      end
      CO_FREE: begin
        grp_wr_state = GS_FREE;
        grp_wr_ptr   = 1'b0;
      end
      default: grp_wr_state = dir_state;
    endcase
  end

  // Newest chunk at the window position. The group table read it three
  // cycles ago, so the last two writes of stage A are laid over it. Ages are
  // taken for each and chosen in the decide cycle, so the match logic does
  // not sit in front of the carry chain.
  logic               fwd_valid        [2];
  logic [GROUP_W-1:0] fwd_group        [2];
  logic               fwd_all          [2];
  logic [  POS_W-1:0] fwd_pos          [2];
  logic               fwd_set          [2];
  logic [  SEQ_W-1:0] fwd_seq          [2];
  logic               dir_fwd_hit      [2];
  logic [  SEQ_W-1:0] dir_fwd_age      [2];
  logic               dir_newest_valid;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      dir_fwd_hit[i] = fwd_valid[i] && (fwd_group[i] == dir_op_q.group) &&
          (fwd_all[i] || (fwd_pos[i] == POS_W'(dir_map_addr[PosBits-1:0])));
      dir_fwd_age[i] = fwd_seq[i] - dir_op_q.hdr.seq;
    end
  end

  assign dir_newest_valid = dir_fwd_hit[0] ? fwd_set[0] :
      dir_fwd_hit[1] ? fwd_set[1] : dir_table_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= '{default: 1'b0};
      fwd_group <= '{default: '0};
      fwd_all   <= '{default: 1'b0};
      fwd_pos   <= '{default: '0};
      fwd_set   <= '{default: 1'b0};
      fwd_seq   <= '{default: '0};
    end else if (newest_wr_valid && !sweeping) begin
      fwd_valid[0] <= 1'b1;
      fwd_group[0] <= newest_wr_group;
      fwd_all[0]   <= newest_wr_all;
      fwd_pos[0]   <= newest_wr_pos;
      fwd_set[0]   <= newest_wr_set;
      fwd_seq[0]   <= newest_wr_seq;
      fwd_valid[1] <= fwd_valid[0];
      fwd_group[1] <= fwd_group[0];
      fwd_all[1]   <= fwd_all[0];
      fwd_pos[1]   <= fwd_pos[0];
      fwd_set[1]   <= fwd_set[0];
      fwd_seq[1]   <= fwd_seq[0];
    end
  end

  // Registered for the decide cycle
  logic [MapAddrW-1:0] map_addr_q;

  assign map_pos_q = map_addr_q[PosBits-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_op          <= 1'b0;
      dec_drain       <= 1'b0;
      dec_drain_entry <= 1'b0;
      dec_drain_slot  <= '0;
      op_q            <= '0;
      group_q         <= '0;
      cfg_q           <= '0;
      state_q         <= GS_FREE;
      copy_q          <= 1'b0;
      lap_q           <= '0;
      map_addr_q      <= '0;
      row             <= '0;
      hdr_drop_q      <= DROP_NONE;
      ref_gen_match_q <= 1'b0;
      cmd_status      <= ST_OK;
      newest_valid_q  <= 1'b0;
      fwd_hit_q       <= '{default: 1'b0};
      fwd_age_q       <= '{default: '0};
      table_age_q     <= '0;
    end else begin
      dec_op    <= dir_op;
      dec_drain <= dir_drain;
      if (dir_op || dir_drain) begin
        group_q <= dir_group;
        state_q <= dir_state;
      end
      if (dir_drain) begin
        dec_drain_entry <= dir_drain_entry;
        dec_drain_slot  <= dir_drain_slot;
      end
      if (dir_op) begin
        op_q            <= dir_op_q;
        cfg_q           <= dir_cfg;
        copy_q          <= dir_copy;
        lap_q           <= dir_lap;
        map_addr_q      <= dir_map_addr;
        row             <= dir_row;
        hdr_drop_q      <= dir_hdr_drop;
        ref_gen_match_q <= dir_gen_match;
        cmd_status      <= dir_cmd_status;
        newest_valid_q  <= dir_newest_valid;
        fwd_hit_q       <= dir_fwd_hit;
        fwd_age_q       <= dir_fwd_age;
        table_age_q     <= dir_table_age;
      end
    end
  end

  // ==========================================================================
  // Window map RAM
  // ==========================================================================

  // Write-back of the decide cycle, held until a cycle without a map read
  logic map_wb_write;

  assign map_wb_write = map_wb_valid && !map_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_wb_valid <= 1'b0;
      map_wb_addr  <= '0;
      map_wb_data  <= '0;
    end else if (map_write) begin
      map_wb_valid <= 1'b1;
      map_wb_addr  <= map_addr_q;
      map_wb_data  <= row_next;
    end else if (map_wb_write) begin
      map_wb_valid <= 1'b0;
    end
  end

  logic                    map_en;
  logic                    map_we;
  logic     [MapAddrW-1:0] map_ram_addr;
  map_row_t                map_wdata;

  always_comb begin
    map_en       = map_read || map_wb_write || sweeping;
    map_we       = map_wb_write || sweeping;
    map_ram_addr = map_read ? map_addr : map_wb_addr;
    map_wdata    = map_wb_data;
    if (sweeping) begin
      map_ram_addr = MapAddrW'(sweep_index);
      map_wdata    = '0;
    end
  end

  sbr_ram_1p #(
      .WIDTH($bits(map_row_t)),
      .DEPTH(MapRows)
  ) u_map_ram (
      .clk  (clk),
      .en   (map_en && (!sweeping || (32'(sweep_index) < MapRows))),
      .we   (map_we),
      .addr (map_ram_addr),
      .wdata(map_wdata),
      .rdata(map_rdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_in_decide :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_op && dec_drain));

  a_one_map_write :
  assert property (@(posedge clk) disable iff (!rst_n) map_write |-> !map_wb_valid);

  a_ref_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      g2a_valid && (op.kind inside {OK_RELEASE, OK_REPLAY, OK_PREL}) |->
      32'(op.target.slot) < CFG.SLOTS);

  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      g2a_valid && (op.kind inside {OK_HDR, OK_RELEASE, OK_CMD, OK_WALK, OK_REPLAY, OK_PREL}) |->
      32'(op.group) < CFG.GROUPS);
`endif

endmodule
