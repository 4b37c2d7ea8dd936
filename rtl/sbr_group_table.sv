// ============================================================================
// sbr_group_table.sv : stage G, group configuration and group state
// ============================================================================

module sbr_group_table
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type op_t = sbr_pkg::op_t,
    parameter type g2a_t = sbr_pkg::g2a_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       op_valid,
    input  op_t                        op,
    output logic                       g2a_valid,
    output g2a_t                       g2a,
    input  logic         [GROUP_W-1:0] grp_rd_group,
    output group_state_e               grp_rd_state,
    output logic                       grp_rd_ptr,
    input  logic                       grp_wr_valid,
    input  logic         [GROUP_W-1:0] grp_wr_group,
    input  group_state_e               grp_wr_state,
    input  logic                       grp_wr_ptr,
    input  logic                       newest_wr_valid,
    input  logic         [GROUP_W-1:0] newest_wr_group,
    input  logic                       newest_wr_all,
    input  logic         [  POS_W-1:0] newest_wr_pos,
    input  logic                       newest_wr_set,
    input  logic         [  SEQ_W-1:0] newest_wr_seq,
    // Builds with fewer groups read only the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [GROUP_W-1:0] status_group,
    /* verilator lint_on UNUSEDSIGNAL */
    output group_state_e               status_state,
    output logic                       status_child_order
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int GroupBits = $clog2(CFG.GROUPS);
  localparam int PosBits = $clog2(CFG.MAX_WINDOW);
  localparam int CfgW = $bits(group_cfg_t);

  typedef struct packed {
    group_cfg_t cfg1;
    group_cfg_t cfg0;
  } cfg_row_t;

  // ==========================================================================
  // Group state
  // ==========================================================================

  group_state_e [CFG.GROUPS-1:0] state_q;
  logic         [CFG.GROUPS-1:0] ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {CFG.GROUPS{GS_FREE}};
      ptr_q   <= '0;
    end else if (grp_wr_valid) begin
      state_q[grp_wr_group[GroupBits-1:0]] <= grp_wr_state;
      ptr_q[grp_wr_group[GroupBits-1:0]]   <= grp_wr_ptr;
    end
  end

  assign grp_rd_state = state_q[grp_rd_group[GroupBits-1:0]];
  assign grp_rd_ptr   = ptr_q[grp_rd_group[GroupBits-1:0]];

  // ==========================================================================
  // Newest allocated chunk of each window position
  // ==========================================================================

  // One bank per position, so that all positions of the group are read with
  // the configuration and the position is chosen once the window is known.
  // Stage A writes a bank when it decides, up to four cycles after this
  // stage read it for the op behind, so stage A lays those writes over it.
  typedef struct packed {
    logic             live;
    logic [SEQ_W-1:0] seq;
  } newest_t;

  newest_t [CFG.MAX_WINDOW-1:0] newest_read;

  for (genvar p = 0; p < CFG.MAX_WINDOW; p++) begin : g_newest
    sbr_ram_1r1w #(
        .WIDTH($bits(newest_t)),
        .DEPTH(CFG.GROUPS)
    ) u_newest_ram (
        .clk    (clk),
        .rd_en  (op_valid),
        .rd_addr(op.group[GroupBits-1:0]),
        .rd_data(newest_read[p]),
        .wr_en  (newest_wr_valid && (newest_wr_all || (32'(newest_wr_pos) == p))),
        .wr_addr(newest_wr_group[GroupBits-1:0]),
        .wr_data({newest_wr_set, newest_wr_seq})
    );
  end

  // ==========================================================================
  // Read cycle
  // ==========================================================================

  logic busy_q;
  op_t  op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      op_q   <= '0;
    end else begin
      busy_q <= op_valid;
      if (op_valid) begin
        op_q <= op;
      end
    end
  end

  // ==========================================================================
  // Write cycle
  // ==========================================================================

  logic         [GroupBits-1:0] own_group;
  group_state_e                 own_state;
  logic                         own_ptr;
  logic                         is_create;
  logic                         is_modify;
  logic                         write_row;
  cfg_row_t                     row_ram;
  cfg_row_t                     row_read;
  cfg_row_t                     row_next;

  // Stage A writes the group state in its read cycle, which is this stage's
  // decide cycle for the op one behind, so that write is taken here as it
  // is made. Older writes are already in the flops.
  assign own_group = op_q.group[GroupBits-1:0];
  assign own_state = (grp_wr_valid && (grp_wr_group[GroupBits-1:0] == own_group)) ?
      grp_wr_state : state_q[own_group];
  assign own_ptr = (grp_wr_valid && (grp_wr_group[GroupBits-1:0] == own_group)) ?
      grp_wr_ptr : ptr_q[own_group];

  // Row written by the op one cycle ahead, which the RAM read missed
  logic                     last_write;
  logic     [GroupBits-1:0] last_group;
  cfg_row_t                 last_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write <= 1'b0;
      last_group <= '0;
      last_row   <= '0;
    end else begin
      last_write <= write_row;
      last_group <= own_group;
      last_row   <= row_next;
    end
  end

  assign row_read = (last_write && (last_group == own_group)) ? last_row : row_ram;

  // A create never overwrites a live group and a modify only the pending copy
  assign is_create = (op_q.kind == OK_CMD) && (op_q.cmd.cmd == CO_CREATE);
  assign is_modify = (op_q.kind == OK_CMD) && (op_q.cmd.cmd == CO_MODIFY);
  assign write_row = busy_q && ((is_create && (own_state == GS_FREE)) ||
                                (is_modify && (own_state == GS_ACTIVE)));

  always_comb begin
    row_next = row_read;
    if (is_create) begin
      row_next.cfg0 = op_q.cmd.cfg;
    end else if (own_ptr) begin
      row_next.cfg0 = op_q.cmd.cfg;
    end else begin
      row_next.cfg1 = op_q.cmd.cfg;
    end
  end

  // Newest chunk at the header's window position
  logic    [ WLOG_W-1:0] own_window_log2;
  logic    [PosBits-1:0] own_pos;
  newest_t               newest_pick;

  assign own_window_log2 = own_ptr ? row_read.cfg1.window_log2 : row_read.cfg0.window_log2;

  always_comb begin
    for (int i = 0; i < PosBits; i++) begin
      own_pos[i] = op_q.hdr.seq[i] && (i < 32'(own_window_log2));
    end
  end

  assign newest_pick = newest_read[own_pos];

  // ==========================================================================
  // Software view of one group
  // ==========================================================================

  // The child-order bit of both copies is kept in flops beside the RAM, so
  // the status read never takes a RAM cycle from the ops
  logic [          1:0] order_q      [CFG.GROUPS];
  logic                 written_copy;
  logic [GroupBits-1:0] status_index;

  assign written_copy = !is_create && !own_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < CFG.GROUPS; g++) begin
        order_q[g] <= '0;
      end
    end else if (write_row) begin
      order_q[own_group][written_copy] <= op_q.cmd.cfg.child_order;
    end
  end

  assign status_index       = status_group[GroupBits-1:0];
  assign status_state       = state_q[status_index];
  assign status_child_order = order_q[status_index][ptr_q[status_index]];

  // Config RAM
  sbr_ram_1r1w #(
      .WIDTH(2 * CfgW),
      .DEPTH(CFG.GROUPS)
  ) u_cfg_ram (
      .clk    (clk),
      .rd_en  (op_valid),
      .rd_addr(op.group[GroupBits-1:0]),
      .rd_data(row_ram),
      .wr_en  (write_row),
      .wr_addr(own_group),
      .wr_data(row_next)
  );

  // Output to stage A
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2a_valid <= 1'b0;
      g2a       <= '0;
    end else begin
      g2a_valid <= busy_q;
      if (busy_q) begin
        g2a.op <= op_q;
        g2a.cfg0 <= write_row ? row_next.cfg0 : row_read.cfg0;
        g2a.cfg1 <= write_row ? row_next.cfg1 : row_read.cfg1;
        g2a.newest_valid <= newest_pick.live;
        g2a.newest_seq <= newest_pick.seq;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Direct form of the configuration rows
  cfg_row_t                  shadow_row   [CFG.GROUPS];
  logic     [CFG.GROUPS-1:0] shadow_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (write_row) begin
      shadow_known[own_group] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_row) begin
      shadow_row[own_group] <= row_next;
    end
  end

  a_row_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && shadow_known[own_group] |-> row_read == shadow_row[own_group]);

  a_op_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && (op.kind inside {OK_HDR, OK_ACK, OK_RELEASE, OK_CMD, OK_WALK}) |->
      32'(op.group) < CFG.GROUPS);

  a_wr_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_wr_valid |-> 32'(grp_wr_group) < CFG.GROUPS);

  a_newest_wr_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      newest_wr_valid |-> 32'(newest_wr_group) < CFG.GROUPS);

  a_rd_group :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(grp_rd_group) < CFG.GROUPS);

  a_g2a_known :
  assert property (@(posedge clk) disable iff (!rst_n) g2a_valid |-> !$isunknown(g2a.op));
`endif

endmodule
