// ============================================================================
// sbr_park_dir.sv : parking directory, drain FIFO and drainer
// ============================================================================

module sbr_park_dir
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    localparam int SlotBits = $clog2(CFG.SLOTS),
    localparam int GroupBits = $clog2(CFG.GROUPS),
    localparam int ChildBits = (CFG.MAX_CHILDREN > 1) ? $clog2(CFG.MAX_CHILDREN) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Directory cycle
    input  logic                         op_read,
    input  logic        [  SlotBits-1:0] op_read_slot,
    input  logic                         ops_near,
    // Decide cycle
    input  logic                         dec_existing,
    input  logic                         dec_alloc,
    input  logic                         dec_ordered,
    input  logic                         dec_open_park,
    input  logic                         dec_replay,
    input  logic                         dec_release,
    input  logic        [  SlotBits-1:0] dec_slot,
    input  logic        [ GroupBits-1:0] dec_group,
    input  logic        [ ChildBits-1:0] dec_child,
    input  red_op_e                      dec_opcode,
    input  dtype_e                       dec_dtype,
    input  logic        [     LEN_W-1:0] dec_length,
    input  logic        [     SEQ_W-1:0] dec_seq,
    input  logic        [CHILDREN_W-1:0] dec_children,
    input  logic                         park_room,
    input  logic        [  SlotBits-1:0] park_head,
    output co_verdict_e                  verdict,
    output drop_e                        verdict_drop,
    output logic                         fold_overwrite,
    output logic                         fold_complete,
    output logic                         fold_replay_next,
    output logic                         park_take,
    output logic        [  SlotBits-1:0] replay_slot,
    output logic                         release_drains,
    // Row read gap, left by op issue
    output logic                         gap_valid,
    input  logic                         gap_ready,
    // Drainer releases, taken by stage A in cycles without an op
    output logic                         drain_valid,
    output logic                         drain_entry,
    output logic        [  SlotBits-1:0] drain_slot,
    output logic        [ GroupBits-1:0] drain_group,
    input  logic                         drain_issue
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int Children = CFG.MAX_CHILDREN;
  localparam int CursorW = $clog2(Children + 1);
  localparam int ParkedW = 1 << CursorW;

  typedef struct packed {
    logic [Children-1:0][SlotBits-1:0] park_slot;
    logic [Children-1:0]               parked;
    logic [SEQ_W-1:0]                  seq;
    logic [LEN_W-1:0]                  length;
    dtype_e                            dtype;
    red_op_e                           opcode;
    logic [CursorW-1:0]                count;
    logic [CursorW-1:0]                cursor;
    logic                              ordered;
  } dir_row_t;

  typedef struct packed {
    logic [SlotBits-1:0]  slot;
    logic [GroupBits-1:0] group;
  } drain_req_t;

  // ==========================================================================
  // Decide cycle: verdict on the row read in the directory cycle
  // ==========================================================================

  dir_row_t                 row;
  dir_row_t                 row_next;
  logic     [ChildBits-1:0] child;
  logic     [  CursorW-1:0] child_wide;
  logic     [  CursorW-1:0] child_next;
  logic     [  CursorW-1:0] cursor_next;
  logic     [  ParkedW-1:0] parked_wide;
  logic                     row_live;
  logic                     mismatch;
  logic                     duplicate;
  logic                     fold;
  logic                     park;
  logic                     replay_ok;
  logic                     dir_write;

  assign child = dec_child;
  assign child_wide = CursorW'(child);
  assign child_next = child_wide + 1'b1;
  assign cursor_next = row.cursor + 1'b1;
  assign parked_wide = ParkedW'(row.parked);

  assign row_live = row.ordered && (row.cursor < row.count);
  assign mismatch = (row.opcode != dec_opcode) || (row.dtype != dec_dtype) ||
      (row.length != dec_length);
  assign duplicate = (child_wide < row.cursor) || row.parked[child];

  always_comb begin
    verdict          = CV_NONE;
    verdict_drop     = DROP_NONE;
    fold_overwrite   = 1'b0;
    fold_complete    = 1'b0;
    fold_replay_next = 1'b0;
    fold             = 1'b0;
    park             = 1'b0;
    replay_ok        = 1'b0;
    if (dec_existing && row_live && (row.seq == dec_seq)) begin
      if (mismatch) begin
        verdict      = CV_DROP;
        verdict_drop = DROP_MISMATCH;
      end else if (duplicate) begin
        verdict      = CV_DROP;
        verdict_drop = DROP_DUPLICATE;
      end else if (child_wide == row.cursor) begin
        verdict          = CV_FOLD;
        fold             = 1'b1;
        fold_overwrite   = (child == '0);
        fold_complete    = (child_next == row.count);
        fold_replay_next = parked_wide[child_next];
      end else if (park_room) begin
        verdict = CV_PARK;
        park    = 1'b1;
      end else begin
        verdict      = CV_DROP;
        verdict_drop = DROP_NO_SLOT;
      end
    end else if (dec_replay) begin
      if (row_live && row.parked[row.cursor[ChildBits-1:0]]) begin
        verdict          = CV_REPLAY;
        replay_ok        = 1'b1;
        fold_complete    = (cursor_next == row.count);
        fold_replay_next = parked_wide[cursor_next];
      end else begin
        verdict = CV_DROP;
      end
    end
  end

  assign park_take      = park;
  assign replay_slot    = row.park_slot[row.cursor[ChildBits-1:0]];
  assign release_drains = dec_release && row.ordered && (row.parked != '0);

  // Row write-back, whole for a new chunk
  always_comb begin
    row_next = row;
    if (dec_alloc) begin
      row_next.ordered       = dec_ordered;
      row_next.cursor        = (dec_ordered && (child == '0)) ? CursorW'(1) : '0;
      row_next.count         = CursorW'(dec_children);
      row_next.opcode        = dec_opcode;
      row_next.dtype         = dec_dtype;
      row_next.length        = dec_length;
      row_next.seq           = dec_seq;
      row_next.parked        = '0;
      row_next.park_slot     = {Children{park_head}};
      row_next.parked[child] = dec_open_park;
    end else if (fold) begin
      row_next.cursor = child_next;
    end else if (park) begin
      row_next.parked[child]    = 1'b1;
      row_next.park_slot[child] = park_head;
    end else if (replay_ok) begin
      row_next.parked[row.cursor[ChildBits-1:0]] = 1'b0;
      row_next.cursor = cursor_next;
    end
  end

  assign dir_write = dec_alloc || fold || park || replay_ok;

  // ==========================================================================
  // Drain FIFO
  // ==========================================================================

  localparam int FifoCountW = $clog2(CFG.SLOTS + 1);

  drain_req_t                  fifo_in;
  drain_req_t                  fifo_head;
  logic                        fifo_full;
  logic                        fifo_empty;
  logic                        fifo_pop;
  logic       [FifoCountW-1:0] fifo_count;

  assign fifo_in.slot  = dec_slot;
  assign fifo_in.group = dec_group;

  sbr_fifo_1r1w #(
      .WIDTH($bits(drain_req_t)),
      .DEPTH(CFG.SLOTS)
  ) u_drain_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (release_drains),
      .wdata(fifo_in),
      .full (fifo_full),
      .pop  (fifo_pop),
      .rdata(fifo_head),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // ==========================================================================
  // Drainer
  // ==========================================================================

  logic                                     current_valid;
  drain_req_t                               current;
  logic                                     row_loaded;
  logic                                     row_reading;
  logic                                     drain_read;
  logic                                     gap_granted;
  logic       [ Children-1:0]               left;
  logic       [ Children-1:0][SlotBits-1:0] left_slot;
  logic       [ChildBits-1:0]               pick;

  assign fifo_pop   = !current_valid && !fifo_empty;

  // The row is read once, in a cycle that no op spends on the directory.
  // Under a full op stream no such cycle comes by itself, so op issue is
  // asked to leave one issue slot empty, which gives two cycles without an
  // op at the read cycle and one free directory cycle after them.
  assign drain_read = current_valid && !row_loaded && !row_reading && !ops_near;
  assign gap_valid  = current_valid && !row_loaded && !row_reading && !gap_granted;

  always_comb begin
    pick = '0;
    for (int i = Children - 1; i >= 0; i--) begin
      if (left[i]) begin
        pick = ChildBits'(i);
      end
    end
  end

  assign drain_valid = current_valid && row_loaded;
  assign drain_entry = (left != '0);
  assign drain_slot  = drain_entry ? left_slot[pick] : current.slot;
  assign drain_group = current.group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current       <= '0;
      row_loaded    <= 1'b0;
      row_reading   <= 1'b0;
      gap_granted   <= 1'b0;
      left          <= '0;
    end else begin
      row_reading <= drain_read;
      if (drain_read) begin
        gap_granted <= 1'b0;
      end else if (gap_valid && gap_ready) begin
        gap_granted <= 1'b1;
      end
      if (fifo_pop) begin
        current_valid <= 1'b1;
        current       <= fifo_head;
        row_loaded    <= 1'b0;
      end
      if (row_reading) begin
        row_loaded <= 1'b1;
        left       <= row.parked;
      end
      if (drain_valid && drain_issue) begin
        if (drain_entry) begin
          left[pick] <= 1'b0;
        end else begin
          current_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_reading) begin
      left_slot <= row.park_slot;
    end
  end

  // ==========================================================================
  // Directory RAM
  // ==========================================================================

  logic                dir_en;
  logic [SlotBits-1:0] dir_addr;

  always_comb begin
    dir_en   = dir_write || op_read || drain_read;
    dir_addr = current.slot;
    if (dir_write) begin
      dir_addr = dec_slot;
    end else if (op_read) begin
      dir_addr = op_read_slot;
    end
  end

  sbr_ram_1p #(
      .WIDTH($bits(dir_row_t)),
      .DEPTH(CFG.SLOTS)
  ) u_dir_ram (
      .clk  (clk),
      .en   (dir_en),
      .we   (dir_write),
      .addr (dir_addr),
      .wdata(row_next),
      .rdata(row)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Drain bound of one chunk, from the FIFO pop to its own release. Op issue
  // grants a gap within GapWait cycles, the read follows the grant within
  // four, and each release waits at most one op.
  localparam int GapWait = 16;
  localparam int ChunkDrainBound = 1 + GapWait + 6 + 2 * (Children + 1);

  logic        [CFG.SLOTS-1:0] in_drain;
  int unsigned                 drain_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_age <= 0;
    end else if (fifo_pop || !current_valid) begin
      drain_age <= 0;
    end else begin
      drain_age <= drain_age + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_drain <= '0;
    end else begin
      if (release_drains) begin
        in_drain[dec_slot] <= 1'b1;
      end
      if (drain_valid && drain_issue && !drain_entry) begin
        in_drain[current.slot] <= 1'b0;
      end
    end
  end

  a_one_dir_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({dir_write, op_read, drain_read}));

  a_drain_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) release_drains |-> !fifo_full);

  a_drain_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_drains |-> !in_drain[dec_slot]);

  a_drain_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(current_valid) == $countones(
      in_drain
  ));

  a_park_child_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (park || (dec_alloc && dec_open_park)) |-> 32'(dec_child) < Children);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_alloc |-> (dec_children != '0) && (32'(dec_children) <= Children));

  a_row_read_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) row_reading |-> !dir_write);

  a_gap_read :
  assert property (@(posedge clk) disable iff (!rst_n) gap_valid && gap_ready |-> ##[1:5] row_reading);

  a_chunk_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drain_age <= ChunkDrainBound);

  a_drain_known :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !$isunknown(
      {drain_entry, drain_slot}
  ));
`endif

endmodule
