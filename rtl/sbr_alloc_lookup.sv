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
    input  logic                 drain_second,
    input  logic [ SlotBits-1:0] drain_second_slot,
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
    output logic                        dec_drain_second,
    output logic         [SlotBits-1:0] dec_drain_second_slot,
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
    output logic                        newest_valid,
    output logic         [   SEQ_W-1:0] newest_age
);

  // ==========================================================================
  // Read cycle
  // ==========================================================================

  // The drainer takes the read cycle when no op enters
  assign drain_issue = drain_valid && !g2a_valid && init_done;

  sbr_pkg::op_t                op;
  logic         [ GROUP_W-1:0] read_group;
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

  // Every write of the group state is made in a read cycle, so the flops
  // already hold the write of the op one cycle ahead
  assign state_now = grp_rd_state;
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

  // Command checks
  logic    args_ok;
  status_e cmd_status_now;

  assign args_ok = (op.cmd.cfg.children != '0) &&
      (32'(op.cmd.cfg.children) <= CFG.MAX_CHILDREN) &&
      (32'(op.cmd.cfg.window_log2) <= PosBits);

  always_comb begin
    cmd_status_now = ST_OK;
    unique case (op.cmd.cmd)
      CO_CREATE: begin
        if (state_now != GS_FREE) begin
          cmd_status_now = ST_BAD_STATE;
        end else if (!args_ok) begin
          cmd_status_now = ST_BAD_ARG;
        end
      end
      CO_MODIFY: begin
        if (state_now != GS_ACTIVE) begin
          cmd_status_now = ST_BAD_STATE;
        end else if (!args_ok || (op.cmd.cfg.epoch == cfg_active.epoch)) begin
          cmd_status_now = ST_BAD_ARG;
        end
      end
      CO_RETIRE: begin
        if (state_now != GS_ACTIVE) begin
          cmd_status_now = ST_BAD_STATE;
        end
      end
      CO_ABORT: begin
        if (state_now inside {GS_FREE, GS_ABORTING}) begin
          cmd_status_now = ST_BAD_STATE;
        end
      end
      CO_QUOTA: begin
        if (state_now == GS_FREE) begin
          cmd_status_now = ST_BAD_STATE;
        end
      end
      default: begin
        cmd_status_now = ST_OK;
      end
    endcase
  end

  // Group state write, in the read cycle so that the next op in this stage
  // and the group table's decision on the op one behind both see it
  always_comb begin
    grp_wr_valid = g2a_valid && (op.kind == OK_CMD) && (cmd_status_now == ST_OK) &&
        (op.cmd.cmd != CO_QUOTA);
    grp_wr_group = op.group;
    grp_wr_state = state_now;
    grp_wr_ptr = ptr_now;
    unique case (op.cmd.cmd)
      CO_CREATE: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = 1'b0;
      end
      CO_MODIFY, CO_RETIRE: grp_wr_state = GS_DRAINING;
      CO_ABORT: grp_wr_state = GS_ABORTING;
      CO_FLIP: begin
        grp_wr_state = GS_ACTIVE;
        grp_wr_ptr   = !ptr_now;
      end
      CO_FREE: begin
        grp_wr_state = GS_FREE;
        grp_wr_ptr   = 1'b0;
      end
      default: grp_wr_state = state_now;
    endcase
  end

  // Age behind the newest chunk that the group table saw
  logic [SEQ_W-1:0] table_age;

  assign table_age = g2a.newest_seq - op.hdr.seq;

  // Registered for the directory cycle
  logic                        dir_op;
  logic                        dir_drain;
  logic                        dir_drain_entry;
  logic         [SlotBits-1:0] dir_drain_slot;
  logic                        dir_drain_second;
  logic         [SlotBits-1:0] dir_drain_second_slot;
  sbr_pkg::op_t                dir_op_q;
  logic         [ GROUP_W-1:0] dir_group;
  group_cfg_t                  dir_cfg;
  group_state_e                dir_state;
  status_e                     dir_cmd_status;
  logic                        dir_copy;
  logic         [   LAP_W-1:0] dir_lap;
  logic         [MapAddrW-1:0] dir_map_addr;
  drop_e                       dir_hdr_drop;
  logic                        dir_table_valid;
  logic         [   SEQ_W-1:0] dir_table_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_op                <= 1'b0;
      dir_drain             <= 1'b0;
      dir_drain_entry       <= 1'b0;
      dir_drain_slot        <= '0;
      dir_drain_second      <= 1'b0;
      dir_drain_second_slot <= '0;
      dir_op_q              <= '0;
      dir_group             <= '0;
      dir_cfg               <= '0;
      dir_state             <= GS_FREE;
      dir_cmd_status        <= ST_OK;
      dir_copy              <= 1'b0;
      dir_lap               <= '0;
      dir_map_addr          <= '0;
      dir_hdr_drop          <= DROP_NONE;
      dir_table_valid       <= 1'b0;
      dir_table_age         <= '0;
    end else begin
      dir_op    <= g2a_valid;
      dir_drain <= drain_issue;
      if (g2a_valid || drain_issue) begin
        dir_group <= read_group;
        dir_state <= state_now;
      end
      if (drain_issue) begin
        dir_drain_entry       <= drain_entry;
        dir_drain_slot        <= drain_slot;
        dir_drain_second      <= drain_entry && drain_second;
        dir_drain_second_slot <= drain_second_slot;
      end
      // Loaded in every cycle, so that the op valid, which also selects the
      // group state read for the command checks, drives no wide enable
      dir_op_q        <= op;
      dir_cfg         <= cfg_active;
      dir_cmd_status  <= cmd_status_now;
      dir_copy        <= copy_sel;
      dir_lap         <= lap;
      dir_map_addr    <= map_addr;
      dir_hdr_drop    <= hdr_drop;
      dir_table_valid <= g2a.newest_valid;
      dir_table_age   <= table_age;
    end
  end

  // ==========================================================================
  // Directory cycle
  // ==========================================================================

  // Map row with the write of the op two cycles ahead, made in the read cycle
  map_row_t                map_rdata;
  logic     [MapAddrW-1:0] map_addr_q;
  logic                    map_last_valid;
  logic     [MapAddrW-1:0] map_last_addr;
  map_row_t                map_last_row;
  map_row_t                dir_row;
  logic     [SlotBits-1:0] dir_own_slot;
  logic                    dir_map_near;

  assign dir_row = (map_last_valid && (map_last_addr == dir_map_addr)) ? map_last_row : map_rdata;
  assign dir_own_slot = dir_copy ? dir_row.copy1.slot : dir_row.copy0.slot;

  // The op one cycle ahead writes its row as this op leaves the directory
  // cycle, so only the address match is taken here
  assign dir_map_near = dec_op && (map_addr_q == dir_map_addr);

  // Directory row of the chunk: the owned copy for a header, the reference
  // for a release or replay
  assign op_dir_read = dir_op && (dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_REPLAY});
  assign op_dir_slot = (dir_op_q.kind == OK_HDR) ? dir_own_slot :
      dir_op_q.target.slot[SlotBits-1:0];

  assign usage_read = (dir_op && (dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_CMD, OK_WALK,
                                                         OK_PREL})) ||
      (dir_drain && dir_drain_entry);
  assign usage_read_group = dir_group[GroupBits-1:0];

  // Generation of the referenced slot. The only writes that can meet it
  // here are the drainer's in the decide cycle, on parked slots.
  logic [SlotBits-1:0] dir_ref_slot;
  logic                dir_gen_match;

  assign dir_ref_slot = dir_op_q.target.slot[SlotBits-1:0];
  assign dir_gen_match = (slot_gen[dir_ref_slot] == dir_op_q.target.gen) &&
      !(dec_drain && dec_drain_entry && (dec_drain_slot == dir_ref_slot)) &&
      !(dec_drain && dec_drain_second && (dec_drain_second_slot == dir_ref_slot));

  // ==========================================================================
  // Newest chunk at the window position
  // ==========================================================================

  // The group table read the age window four cycles before the decide cycle,
  // so the stage A writes of those four cycles are laid over it, the
  // youngest first. The three older writes are kept in a per-cycle history
  // and picked here. The youngest is the op one cycle ahead, whose write is
  // known only as this op leaves, so its match and age are taken here and
  // chosen in the decide cycle.
  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic               all;
    logic [POS_W-1:0]   pos;
    logic               set;
    logic [SEQ_W-1:0]   seq;
  } newest_write_t;

  localparam int History = 3;

  newest_write_t             history          [History];
  logic                      hist_hit         [History];
  logic          [SEQ_W-1:0] hist_age         [History];
  logic                      dir_newest_valid;
  logic          [SEQ_W-1:0] dir_newest_age;
  logic                      dir_near_group;
  logic                      dir_near_pos;
  logic          [SEQ_W-1:0] dir_near_age;

  always_comb begin
    for (int i = 0; i < History; i++) begin
      hist_hit[i] = history[i].valid && (history[i].group == dir_op_q.group) &&
          (history[i].all || (history[i].pos == POS_W'(dir_map_addr[PosBits-1:0])));
      hist_age[i] = history[i].seq - dir_op_q.hdr.seq;
    end
  end

  always_comb begin
    dir_newest_valid = dir_table_valid;
    dir_newest_age   = dir_table_age;
    for (int i = History - 1; i >= 0; i--) begin
      if (hist_hit[i]) begin
        dir_newest_valid = history[i].set;
        dir_newest_age   = hist_age[i];
      end
    end
  end

  assign dir_near_group = (group_q == dir_op_q.group);
  assign dir_near_pos   = (map_pos_q == dir_map_addr[PosBits-1:0]);
  assign dir_near_age   = op_q.hdr.seq - dir_op_q.hdr.seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '{default: '0};
    end else begin
      history[0].valid <= newest_wr_valid && !sweeping;
      history[0].group <= newest_wr_group;
      history[0].all   <= newest_wr_all;
      history[0].pos   <= newest_wr_pos;
      history[0].set   <= newest_wr_set;
      history[0].seq   <= newest_wr_seq;
      for (int i = 1; i < History; i++) begin
        history[i] <= history[i-1];
      end
    end
  end

  // ==========================================================================
  // Registered for the decide cycle
  // ==========================================================================

  map_row_t             row_q;
  logic                 map_near_q;
  logic                 newest_valid_q;
  logic     [SEQ_W-1:0] newest_age_q;
  logic                 near_group_q;
  logic                 near_pos_q;
  logic     [SEQ_W-1:0] near_age_q;

  assign map_pos_q = map_addr_q[PosBits-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_op                <= 1'b0;
      dec_drain             <= 1'b0;
      dec_drain_entry       <= 1'b0;
      dec_drain_slot        <= '0;
      dec_drain_second      <= 1'b0;
      dec_drain_second_slot <= '0;
      op_q                  <= '0;
      group_q               <= '0;
      cfg_q                 <= '0;
      state_q               <= GS_FREE;
      copy_q                <= 1'b0;
      lap_q                 <= '0;
      map_addr_q            <= '0;
      row_q                 <= '0;
      map_near_q            <= 1'b0;
      hdr_drop_q            <= DROP_NONE;
      ref_gen_match_q       <= 1'b0;
      cmd_status            <= ST_OK;
      newest_valid_q        <= 1'b0;
      newest_age_q          <= '0;
      near_group_q          <= 1'b0;
      near_pos_q            <= 1'b0;
      near_age_q            <= '0;
    end else begin
      dec_op    <= dir_op;
      dec_drain <= dir_drain;
      if (dir_op || dir_drain) begin
        group_q <= dir_group;
        state_q <= dir_state;
      end
      if (dir_drain) begin
        dec_drain_entry       <= dir_drain_entry;
        dec_drain_slot        <= dir_drain_slot;
        dec_drain_second      <= dir_drain_second;
        dec_drain_second_slot <= dir_drain_second_slot;
      end
      if (dir_op) begin
        op_q            <= dir_op_q;
        cfg_q           <= dir_cfg;
        copy_q          <= dir_copy;
        lap_q           <= dir_lap;
        map_addr_q      <= dir_map_addr;
        row_q           <= dir_row;
        map_near_q      <= dir_map_near;
        hdr_drop_q      <= dir_hdr_drop;
        ref_gen_match_q <= dir_gen_match;
        cmd_status      <= dir_cmd_status;
        newest_valid_q  <= dir_newest_valid;
        newest_age_q    <= dir_newest_age;
        near_group_q    <= dir_near_group;
        near_pos_q      <= dir_near_pos;
        near_age_q      <= dir_near_age;
      end
    end
  end

  // ==========================================================================
  // Decide cycle
  // ==========================================================================

  // Writes of the op one cycle ahead, made in the previous cycle
  logic near_newest;

  assign row = (map_last_valid && map_near_q) ? map_last_row : row_q;

  assign near_newest = history[0].valid && near_group_q && (history[0].all || near_pos_q);
  assign newest_valid = near_newest ? history[0].set : newest_valid_q;
  assign newest_age = near_newest ? near_age_q : newest_age_q;

  // ==========================================================================
  // Window map RAM
  // ==========================================================================

  // Written in the decide cycle. The register of the last write serves as
  // the forward from two cycles ahead in the directory cycle and from one
  // cycle ahead in the decide cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_last_valid <= 1'b0;
      map_last_addr  <= '0;
      map_last_row   <= '0;
    end else begin
      map_last_valid <= map_write;
      if (map_write) begin
        map_last_addr <= map_addr_q;
        map_last_row  <= row_next;
      end
    end
  end

  logic                    map_we;
  logic     [MapAddrW-1:0] map_wr_addr;
  map_row_t                map_wdata;

  always_comb begin
    map_we      = map_write;
    map_wr_addr = map_addr_q;
    map_wdata   = row_next;
    if (sweeping) begin
      map_we      = (32'(sweep_index) < MapRows);
      map_wr_addr = MapAddrW'(sweep_index);
      map_wdata   = '0;
    end
  end

  sbr_ram_1r1w #(
      .WIDTH($bits(map_row_t)),
      .DEPTH(MapRows)
  ) u_map_ram (
      .clk    (clk),
      .rd_en  (map_read),
      .rd_addr(map_addr),
      .rd_data(map_rdata),
      .wr_en  (map_we),
      .wr_addr(map_wr_addr),
      .wr_data(map_wdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Direct form of the window map and the age window, written as the RAMs
  // are
  map_row_t           shadow_map        [   MapRows];
  logic     [SEQ_W:0] shadow_newest     [CFG.GROUPS] [CFG.MAX_WINDOW];
  logic     [SEQ_W:0] dec_shadow_newest;

  always_ff @(posedge clk) begin
    if (map_we) begin
      shadow_map[map_wr_addr] <= map_wdata;
    end
    if (newest_wr_valid) begin
      for (int p = 0; p < CFG.MAX_WINDOW; p++) begin
        if (newest_wr_all || (32'(newest_wr_pos) == p)) begin
          shadow_newest[newest_wr_group[GroupBits-1:0]][p] <= {newest_wr_set, newest_wr_seq};
        end
      end
    end
  end

  assign dec_shadow_newest = shadow_newest[op_q.group[GroupBits-1:0]][map_pos_q];

  a_one_in_decide :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_op && dec_drain));

  a_drain_two_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_drain && dec_drain_second |-> dec_drain_entry && (dec_drain_second_slot != dec_drain_slot));

  // The directory cycle sees every write but that of the op in decide
  a_map_dir_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_op && (dir_op_q.kind inside {OK_HDR, OK_RELEASE, OK_WALK}) |->
      dir_row == shadow_map[dir_map_addr]);

  a_map_decide_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_op && (op_q.kind inside {OK_HDR, OK_RELEASE, OK_WALK}) |->
      row == shadow_map[map_addr_q]);

  a_newest_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_op && (op_q.kind == OK_HDR) |->
      (newest_valid == dec_shadow_newest[SEQ_W]) &&
      (!newest_valid || (newest_age == dec_shadow_newest[SEQ_W-1:0] - op_q.hdr.seq)));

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
