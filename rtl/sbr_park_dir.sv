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
    // Decide cycle
    input  logic                         dec_existing,
    input  logic                         dec_alloc,
    input  logic                         dec_ordered,
    input  logic                         dec_open_park,
    input  logic                         dec_replay,
    input  logic                         dec_release,
    input  logic        [  SlotBits-1:0] dec_row_slot,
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
    // Empty issue slots asked of op issue
    output logic                         gap_valid,
    input  logic                         gap_ready,
    // Drainer steps, taken by stage A in read cycles without an op
    output logic                         drain_valid,
    output logic                         drain_entry,
    output logic        [  SlotBits-1:0] drain_slot,
    output logic                         drain_second,
    output logic        [  SlotBits-1:0] drain_second_slot,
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

  // Whether the row comes from the RAM or from the write of the op one cycle
  // ahead is known late, so the verdict and the write-back are worked out
  // for both and selected at the end.
  typedef struct packed {
    dir_row_t            next;
    logic [SlotBits-1:0] replay_slot;
    co_verdict_e         verdict;
    drop_e               drop;
    logic                overwrite;
    logic                complete;
    logic                replay_next;
    logic                park;
    logic                write;
    logic                drains;
  } dir_result_t;

  dir_row_t                    ram_row;
  dir_row_t                    written_row_q;
  logic                        forward;
  dir_row_t                    candidate_row [2];
  dir_result_t                 candidate     [2];
  dir_result_t                 result;
  logic        [ChildBits-1:0] child;
  logic        [  CursorW-1:0] child_wide;
  logic        [  CursorW-1:0] child_next;

  assign child = dec_child;
  assign child_wide = CursorW'(child);
  assign child_next = child_wide + 1'b1;

  assign candidate_row[0] = ram_row;
  assign candidate_row[1] = written_row_q;

  for (genvar c = 0; c < 2; c++) begin : g_candidate
    dir_row_t                  row;
    dir_result_t               out;
    logic        [CursorW-1:0] cursor_next;
    logic        [ParkedW-1:0] parked_wide;
    logic                      row_live;
    logic                      mismatch;
    logic                      duplicate;
    logic                      fold;
    logic                      replay_ok;

    assign row = candidate_row[c];
    assign cursor_next = row.cursor + 1'b1;
    assign parked_wide = ParkedW'(row.parked);

    assign row_live = row.ordered && (row.cursor < row.count);
    assign mismatch = (row.opcode != dec_opcode) || (row.dtype != dec_dtype) ||
        (row.length != dec_length);
    assign duplicate = (child_wide < row.cursor) || row.parked[child];

    always_comb begin
      out             = '0;
      out.verdict     = CV_NONE;
      out.drop        = DROP_NONE;
      out.replay_slot = row.park_slot[row.cursor[ChildBits-1:0]];
      out.drains      = dec_release && row.ordered && (row.parked != '0);
      fold            = 1'b0;
      replay_ok       = 1'b0;
      if (dec_existing && row_live && (row.seq == dec_seq)) begin
        if (mismatch) begin
          out.verdict = CV_DROP;
          out.drop    = DROP_MISMATCH;
        end else if (duplicate) begin
          out.verdict = CV_DROP;
          out.drop    = DROP_DUPLICATE;
        end else if (child_wide == row.cursor) begin
          out.verdict     = CV_FOLD;
          fold            = 1'b1;
          out.overwrite   = (child == '0);
          out.complete    = (child_next == row.count);
          out.replay_next = parked_wide[child_next];
        end else if (park_room) begin
          out.verdict = CV_PARK;
          out.park    = 1'b1;
        end else begin
          out.verdict = CV_DROP;
          out.drop    = DROP_NO_SLOT;
        end
      end else if (dec_replay) begin
        if (row_live && row.parked[row.cursor[ChildBits-1:0]]) begin
          out.verdict     = CV_REPLAY;
          replay_ok       = 1'b1;
          out.complete    = (cursor_next == row.count);
          out.replay_next = parked_wide[cursor_next];
        end else begin
          out.verdict = CV_DROP;
        end
      end

      // Row write-back, whole for a new chunk
      out.next = row;
      if (dec_alloc) begin
        out.next.ordered       = dec_ordered;
        out.next.cursor        = (dec_ordered && (child == '0)) ? CursorW'(1) : '0;
        out.next.count         = CursorW'(dec_children);
        out.next.opcode        = dec_opcode;
        out.next.dtype         = dec_dtype;
        out.next.length        = dec_length;
        out.next.seq           = dec_seq;
        out.next.parked        = '0;
        out.next.park_slot     = {Children{park_head}};
        out.next.parked[child] = dec_open_park;
      end else if (fold) begin
        out.next.cursor = child_next;
      end else if (out.park) begin
        out.next.parked[child]    = 1'b1;
        out.next.park_slot[child] = park_head;
      end else if (replay_ok) begin
        out.next.parked[row.cursor[ChildBits-1:0]] = 1'b0;
        out.next.cursor = cursor_next;
      end
      out.write = dec_alloc || fold || out.park || replay_ok;
    end

    assign candidate[c] = out;
  end

  assign result           = forward ? candidate[1] : candidate[0];

  assign verdict          = result.verdict;
  assign verdict_drop     = result.drop;
  assign fold_overwrite   = result.overwrite;
  assign fold_complete    = result.complete;
  assign fold_replay_next = result.replay_next;
  assign park_take        = result.park;
  assign replay_slot      = result.replay_slot;
  assign release_drains   = result.drains;

  dir_row_t row_next;
  logic     dir_write;
  logic     park;

  assign row_next  = result.next;
  assign dir_write = result.write;
  assign park      = result.park;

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
  logic       [ Children-1:0]               left;
  logic       [ Children-1:0][SlotBits-1:0] left_slot;
  logic       [  CursorW-1:0]               left_count;
  logic       [ Children-1:0]               left_rest;
  logic       [ChildBits-1:0]               pick;
  logic       [ChildBits-1:0]               pick_second;
  logic                                     step;
  logic                                     chunk_done;

  // First two parked entries of the row
  always_comb begin
    logic below;
    below = 1'b0;
    for (int i = 0; i < Children; i++) begin
      left_rest[i] = left[i] && below;
      below = below || left[i];
    end
  end

  always_comb begin
    pick        = '0;
    pick_second = '0;
    for (int i = Children - 1; i >= 0; i--) begin
      if (left[i]) begin
        pick = ChildBits'(i);
      end
      if (left_rest[i]) begin
        pick_second = ChildBits'(i);
      end
    end
  end

  assign drain_valid       = current_valid && row_loaded;
  assign drain_entry       = (left != '0);
  assign drain_slot        = drain_entry ? left_slot[pick] : current.slot;
  assign drain_second      = (32'(left_count) >= 2);
  assign drain_second_slot = left_slot[pick_second];
  assign drain_group       = current.group;

  assign step              = drain_valid && drain_issue;
  assign chunk_done        = step && !drain_entry;

  // The next chunk is taken in the step that frees the last one. That step
  // had no op in its read cycle, so the directory read port is free for the
  // new row in the next cycle.
  assign fifo_pop          = !fifo_empty && (!current_valid || chunk_done);
  assign drain_read        = current_valid && !row_loaded && !row_reading && !op_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current       <= '0;
      row_loaded    <= 1'b0;
      row_reading   <= 1'b0;
      left          <= '0;
      left_count    <= '0;
    end else begin
      row_reading <= drain_read;
      if (row_reading) begin
        row_loaded <= 1'b1;
        left       <= ram_row.parked;
        left_count <= CursorW'($countones(ram_row.parked));
      end
      if (step && drain_entry) begin
        left[pick] <= 1'b0;
        if (drain_second) begin
          left[pick_second] <= 1'b0;
        end
        left_count <= left_count - (drain_second ? CursorW'(2) : CursorW'(1));
      end
      if (chunk_done) begin
        current_valid <= 1'b0;
      end
      if (fifo_pop) begin
        current_valid <= 1'b1;
        current       <= fifo_head;
        row_loaded    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_reading) begin
      left_slot <= ram_row.park_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Empty issue slots
  // --------------------------------------------------------------------------

  // A granted gap leaves stage A's read cycle free three cycles later and
  // the directory read port free the cycle after that. The drainer asks for
  // gaps only once two cycles in a row found no room, so at one op every two
  // cycles it takes the cycles the ops leave and costs them nothing. It then
  // keeps as many gaps in flight as it has steps left.
  logic [2:0] gap_flight;
  logic       blocked;
  logic       blocked_q;
  logic       gap_mode;
  logic       drainer_idle;
  logic [2:0] in_flight;
  int         steps_left;

  assign blocked = (drain_valid && !drain_issue) ||
      (current_valid && !row_loaded && !row_reading && op_read);
  assign drainer_idle = !current_valid && fifo_empty;
  assign in_flight = 3'(gap_flight[0]) + 3'(gap_flight[1]) + 3'(gap_flight[2]);

  // Row read and first step of a chunk not yet read, then one step per two
  // parked slots and the chunk slot itself
  always_comb begin
    steps_left = 0;
    if (current_valid) begin
      steps_left = row_loaded ? ((32'(left_count) + 1) >> 1) + 1 : 2;
    end
    if (!fifo_empty) begin
      steps_left = steps_left + (current_valid ? 1 : 2);
    end
  end

  assign gap_valid = (gap_mode || (blocked && blocked_q)) && (steps_left > 32'(in_flight));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_flight <= '0;
      blocked_q  <= 1'b0;
      gap_mode   <= 1'b0;
    end else begin
      gap_flight <= {gap_flight[1:0], gap_valid && gap_ready};
      blocked_q  <= blocked;
      if (drainer_idle) begin
        gap_mode <= 1'b0;
      end else if (blocked && blocked_q) begin
        gap_mode <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Directory RAM
  // ==========================================================================

  // A row read in the cycle of a write to it comes from the RAM as it was,
  // so the row written by the op one cycle ahead is taken from its register.
  // That op may also have given the chunk its slot after the read address
  // was taken from the map. Its row is written whole, so the forward is
  // matched against the chunk slot of the decide cycle (dec_row_slot) and
  // covers both. The drainer writes no row, and its read never meets a write
  // to its chunk, which has no owner left, so it takes the RAM row.
  logic                rd_en;
  logic [SlotBits-1:0] rd_addr;
  logic                read_q;
  logic [SlotBits-1:0] read_slot_q;
  logic                written_q;
  logic [SlotBits-1:0] written_slot_q;
  logic [SlotBits-1:0] row_slot;

  assign rd_en   = op_read || drain_read;
  assign rd_addr = op_read ? op_read_slot : current.slot;

  sbr_ram_1r1w #(
      .WIDTH($bits(dir_row_t)),
      .DEPTH(CFG.SLOTS)
  ) u_dir_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_row),
      .wr_en  (dir_write),
      .wr_addr(dec_slot),
      .wr_data(row_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q         <= 1'b0;
      read_slot_q    <= '0;
      written_q      <= 1'b0;
      written_slot_q <= '0;
    end else begin
      read_q    <= rd_en;
      written_q <= dir_write;
      if (rd_en) begin
        read_slot_q <= rd_addr;
      end
      if (dir_write) begin
        written_slot_q <= dec_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dir_write) begin
      written_row_q <= row_next;
    end
  end

  assign row_slot = row_reading ? read_slot_q : dec_row_slot;
  assign forward  = written_q && (written_slot_q == row_slot);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Drain bound of one chunk, from its FIFO pop to the release of its slot.
  // Op issue grants a requested gap within GapWait cycles. The row is read
  // at most two cycles of detection, one wait and four cycles of pipeline
  // after the pop, and every later step follows within one wait, because
  // the gaps in flight never fall behind the steps left. A step releases
  // two entries, so a chunk takes half its entries, rounded up, plus one.
  localparam int GapWait = 8;
  localparam int RowReadBound = 2 + GapWait + 4;
  localparam int ChunkSteps = (Children + 1) / 2 + 1;
  localparam int ChunkDrainBound = RowReadBound + ChunkSteps * (GapWait + 1);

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
      if (chunk_done) begin
        in_drain[current.slot] <= 1'b0;
      end
      if (release_drains) begin
        in_drain[dec_slot] <= 1'b1;
      end
    end
  end

  // Directory shadow, written with the RAM and read as it stands, for the
  // direct form of the forwarded row
  dir_row_t                 shadow_row     [CFG.SLOTS];
  logic     [CFG.SLOTS-1:0] shadow_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_written <= '0;
    end else if (dir_write) begin
      shadow_written[dec_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dir_write) begin
      shadow_row[dec_slot] <= row_next;
    end
  end

  // Read cycle and directory cycle of a granted gap
  logic gap_dir_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_dir_cycle <= 1'b0;
    end else begin
      gap_dir_cycle <= gap_flight[2];
    end
  end

  a_one_dir_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_read && drain_read));

  // Every row that a decision or the drainer takes matches the RAM as it
  // stands
  dir_row_t row;
  logic     row_taken;

  assign row = forward ? written_row_q : ram_row;

  assign row_taken = row_reading || dec_existing || dec_replay || dec_release;

  a_dir_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_taken && shadow_written[row_slot] |-> row == shadow_row[row_slot]);

  a_drain_row_direct :
  assert property (@(posedge clk) disable iff (!rst_n) row_reading |-> !forward);

  a_dir_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_taken |-> read_q && ((read_slot_q == row_slot) || forward));

  a_drain_row_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid && !row_loaded |-> !(dir_write && (dec_slot == current.slot)));

  a_drain_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) release_drains |-> !fifo_full);

  a_drain_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_drains |-> !in_drain[dec_slot]);

  a_drain_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(current_valid) == $countones(
      in_drain
  ));

  a_left_count :
  assert property (@(posedge clk) disable iff (!rst_n) row_loaded |-> 32'(left_count) == $countones(
      left
  ));

  a_park_child_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (park || (dec_alloc && dec_open_park)) |-> 32'(dec_child) < Children);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_alloc |-> (dec_children != '0) && (32'(dec_children) <= Children));

  // Op issue leaves the slot of a granted gap empty
  a_gap_step :
  assert property (@(posedge clk) disable iff (!rst_n) gap_flight[2] && drain_valid |-> drain_issue);

  a_gap_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap_dir_cycle && current_valid && !row_loaded && !row_reading |-> drain_read);

  a_chunk_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drain_age <= ChunkDrainBound);

  a_drain_known :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !$isunknown(
      {drain_entry, drain_slot, drain_second}
  ));

  // The second entry of a step is another parked child of the row, above the
  // first, and never the same slot
  a_drain_second_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && drain_second |-> drain_entry && left[pick_second] && (pick_second > pick));

  a_drain_second_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && drain_second |-> drain_second_slot != drain_slot);

  a_drain_second_known :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid && drain_second |-> !$isunknown(
      drain_second_slot
  ));
`endif

endmodule
