// ============================================================================
// sbr_alloc_pool.sv : free slots, generations, used counts and quotas
// ============================================================================

module sbr_alloc_pool
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG,
    parameter type usage_t = logic,
    localparam int SlotBits = $clog2(CFG.SLOTS),
    localparam int GroupBits = $clog2(CFG.GROUPS),
    localparam int MapRows = CFG.GROUPS * CFG.MAX_WINDOW,
    localparam int SweepW = $clog2(((MapRows > CFG.SLOTS) ? MapRows : CFG.SLOTS) + 1),
    localparam int FreeCountW = $clog2(CFG.SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Initialization sweep
    input logic              sweeping,
    input logic [SweepW-1:0] sweep_index,

    // Slots taken and released in the decide cycle
    input  logic                count_up,
    input  logic                alloc,
    input  logic                open_park,
    input  logic                release_exec,
    input  logic                release_drains,
    input  logic                prel_exec,
    input  logic                drain_release,
    input  logic                drain_second_release,
    input  logic                dec_drain,
    input  logic                dec_drain_entry,
    input  logic [SlotBits-1:0] dec_drain_slot,
    input  logic [SlotBits-1:0] dec_drain_second_slot,
    input  logic [SlotBits-1:0] ref_slot,
    input  logic [   GEN_W-1:0] ref_gen,
    output logic                head_valid,
    output logic [SlotBits-1:0] head_slot,
    output logic                second_valid,
    output logic [SlotBits-1:0] second_slot,
    output logic [    SLOT_W:0] free_slots,

    // Generations, and the slots whose generation changes at the next edge
    output logic [     GEN_W-1:0] slot_gen       [ CFG.SLOTS],
    output logic [     GEN_W-1:0] gen_head_next,
    output logic [     GEN_W-1:0] gen_second_next,
    output logic [GEN_WRITES-1:0] gen_write_valid,
    output logic [    SLOT_W-1:0] gen_write_slot [GEN_WRITES],

    // Used counts and quotas
    input  logic                   usage_read,
    input  logic   [GroupBits-1:0] usage_read_group,
    input  logic   [  GROUP_W-1:0] group_q,
    input  logic                   usage_write,
    input  usage_t                 usage_next,
    output usage_t                 usage,
    input  logic                   status_rd_valid,
    input  logic   [GroupBits-1:0] status_rd_group,
    output logic   [  QUOTA_W-1:0] status_rd_used,
    output logic   [  QUOTA_W-1:0] status_rd_quota,

    // Ownership checks
    input logic                init_done,
    input logic                park_take,
    input logic                is_prel,
    input logic                ref_op,
    input logic                ref_gen_match_q,
    input logic                replay_take,
    input logic [SlotBits-1:0] replay_slot
);

  // ==========================================================================
  // Free list, quarantine and generations
  // ==========================================================================

  logic [FreeCountW-1:0] available;
  logic                  to_free;
  logic [  SlotBits-1:0] to_free_slot;

  // A chunk with parked entries goes to the drainer instead
  assign to_free = (release_exec && !release_drains) || prel_exec || dec_drain;
  assign to_free_slot = dec_drain ? dec_drain_slot : ref_slot;

  sbr_free_list #(
      .CFG(CFG)
  ) u_free_list (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fill_valid          (sweeping && (32'(sweep_index) < CFG.SLOTS)),
      .fill_slot           (SlotBits'(sweep_index)),
      .release_valid       (to_free),
      .release_slot        (to_free_slot),
      .release_second_valid(drain_second_release),
      .release_second_slot (dec_drain_second_slot),
      .pop                 (count_up),
      .pop_second          (alloc && open_park),
      .head_valid          (head_valid),
      .head_slot           (head_slot),
      .second_valid        (second_valid),
      .second_slot         (second_slot),
      .available           (available)
  );

  assign free_slots = (SLOT_W + 1)'(available);

  // New generations come from registered values only: the free-list heads
  // for an allocation or park, the reference for a release, whose
  // generation matched the slot's in the directory cycle, and the drainer's
  // parked slots. The drainer's second slot shares the write of the opening
  // park's second head, because a drainer step has no op.
  logic                gen_bump;
  logic [SlotBits-1:0] gen_slot;
  logic [   GEN_W-1:0] gen_next;
  logic                gen_second_bump;
  logic [SlotBits-1:0] gen_second_slot;
  logic [   GEN_W-1:0] gen_second_value;

  assign gen_bump = count_up || release_exec || prel_exec || drain_release;
  assign gen_head_next = slot_gen[head_slot] + 1'b1;
  assign gen_second_next = slot_gen[second_slot] + 1'b1;
  assign gen_second_bump = (alloc && open_park) || drain_second_release;
  assign gen_second_slot = drain_second_release ? dec_drain_second_slot : second_slot;
  assign gen_second_value = drain_second_release ? slot_gen[dec_drain_second_slot] + 1'b1 :
      gen_second_next;

  always_comb begin
    gen_slot = ref_slot;
    gen_next = ref_gen + 1'b1;
    if (count_up) begin
      gen_slot = head_slot;
      gen_next = gen_head_next;
    end else if (drain_release) begin
      gen_slot = dec_drain_slot;
      gen_next = slot_gen[dec_drain_slot] + 1'b1;
    end
  end

  assign gen_write_valid   = {gen_second_bump, gen_bump};
  assign gen_write_slot[0] = SLOT_W'(gen_slot);
  assign gen_write_slot[1] = SLOT_W'(gen_second_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.SLOTS; i++) begin
        slot_gen[i] <= '0;
      end
    end else begin
      if (gen_bump) begin
        slot_gen[gen_slot] <= gen_next;
      end
      if (gen_second_bump) begin
        slot_gen[gen_second_slot] <= gen_second_value;
      end
    end
  end

  // ==========================================================================
  // Used counts and quotas
  // ==========================================================================

  // The count written in the cycle of the read is taken from its register
  usage_t               usage_rdata;
  logic                 usage_fwd_valid;
  logic   [GROUP_W-1:0] usage_fwd_group;
  usage_t               usage_fwd;

  assign usage = (usage_fwd_valid && (usage_fwd_group == group_q)) ? usage_fwd : usage_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usage_fwd_valid <= 1'b0;
      usage_fwd_group <= '0;
      usage_fwd       <= '0;
    end else begin
      usage_fwd_valid <= usage_write;
      usage_fwd_group <= group_q;
      usage_fwd       <= usage_next;
    end
  end

  // Read in the directory cycle, written in the decide cycle
  logic                   usage_we;
  logic   [GroupBits-1:0] usage_wr_addr;
  usage_t                 usage_wdata;

  always_comb begin
    usage_we      = usage_write;
    usage_wr_addr = group_q[GroupBits-1:0];
    usage_wdata   = usage_next;
    if (sweeping) begin
      usage_we      = (32'(sweep_index) < CFG.GROUPS);
      usage_wr_addr = GroupBits'(sweep_index);
      usage_wdata   = '0;
    end
  end

  sbr_ram_1r1w #(
      .WIDTH($bits(usage_t)),
      .DEPTH(CFG.GROUPS)
  ) u_usage_ram (
      .clk    (clk),
      .rd_en  (usage_read),
      .rd_addr(usage_read_group),
      .rd_data(usage_rdata),
      .wr_en  (usage_we),
      .wr_addr(usage_wr_addr),
      .wr_data(usage_wdata)
  );

  // Shadow copy for software reads, so the op port is never borrowed
  usage_t status_usage;

  sbr_ram_1r1w #(
      .WIDTH($bits(usage_t)),
      .DEPTH(CFG.GROUPS)
  ) u_status_ram (
      .clk    (clk),
      .rd_en  (status_rd_valid),
      .rd_addr(status_rd_group),
      .rd_data(status_usage),
      .wr_en  (usage_we),
      .wr_addr(usage_wr_addr),
      .wr_data(usage_wdata)
  );

  assign status_rd_used  = status_usage.used;
  assign status_rd_quota = status_usage.quota;

`ifndef SYNTHESIS
  // Direct form of the used counts and quotas, for the forward
  usage_t shadow_usage [CFG.GROUPS];
  logic   usage_read_q;

  always_ff @(posedge clk) begin
    if (usage_we) begin
      shadow_usage[usage_wr_addr] <= usage_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usage_read_q <= 1'b0;
    end else begin
      usage_read_q <= usage_read;
    end
  end

  a_usage_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      usage_read_q |-> usage == shadow_usage[group_q[GroupBits-1:0]]);
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Ownership shadow: every slot is free or quarantined, owned by a map copy,
  // parked in a directory entry, held by an accepted replay until its
  // parking release, or a chunk slot waiting for the drainer
  typedef enum logic [2:0] {
    SH_FREE,
    SH_OWNED,
    SH_PARKED,
    SH_REPLAY,
    SH_DRAIN
  } shadow_e;

  shadow_e     shadow        [CFG.SLOTS];
  int unsigned owned_count;
  int unsigned parked_count;
  int unsigned replay_count;
  int unsigned drain_count;
  int unsigned free_count;
  int          used_total;
  logic        chunk_drained;

  assign chunk_drained = dec_drain && !dec_drain_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.SLOTS; i++) begin
        shadow[i] <= SH_FREE;
      end
      owned_count  <= 0;
      parked_count <= 0;
      replay_count <= 0;
      drain_count  <= 0;
      free_count   <= CFG.SLOTS;
      used_total   <= 0;
    end else begin
      if (alloc) begin
        shadow[head_slot] <= SH_OWNED;
      end
      if (alloc && open_park) begin
        shadow[second_slot] <= SH_PARKED;
      end
      if (park_take) begin
        shadow[head_slot] <= SH_PARKED;
      end
      if (release_exec) begin
        shadow[ref_slot] <= release_drains ? SH_DRAIN : SH_FREE;
      end
      if (replay_take) begin
        shadow[replay_slot] <= SH_REPLAY;
      end
      if (prel_exec) begin
        shadow[ref_slot] <= SH_FREE;
      end
      if (dec_drain) begin
        shadow[dec_drain_slot] <= SH_FREE;
      end
      if (drain_second_release) begin
        shadow[dec_drain_second_slot] <= SH_FREE;
      end
      owned_count <= owned_count + 32'(alloc) - 32'(release_exec);
      parked_count <= parked_count + 32'(alloc && open_park) + 32'(park_take) -
          32'(replay_take) - 32'(drain_release) - 32'(drain_second_release);
      replay_count <= replay_count + 32'(replay_take) - 32'(prel_exec);
      drain_count <= drain_count + 32'(release_exec && release_drains) - 32'(chunk_drained);
      free_count <= free_count + 32'(to_free) + 32'(drain_second_release) - 32'(count_up) -
          32'(alloc && open_park);
      if (usage_write && !sweeping) begin
        used_total <= used_total + int'(usage_next.used) - int'(usage.used);
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> shadow[head_slot] == SH_FREE);

  a_open_park_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && open_park |-> shadow[second_slot] == SH_FREE);

  a_park_free :
  assert property (@(posedge clk) disable iff (!rst_n) park_take |-> shadow[head_slot] == SH_FREE);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_exec |-> shadow[ref_slot] == SH_OWNED);

  a_replay_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_take |-> (shadow[replay_slot] == SH_PARKED) && (shadow[ref_slot] == SH_OWNED));

  // Every parking slot is released once: by its replay's release or the drainer
  a_prel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_prel |-> ref_gen_match_q && (shadow[ref_slot] == SH_REPLAY));

  // The generation compare of the directory cycle takes only the drainer's
  // write. It must agree with the generation as it stands once the op one
  // cycle ahead has written it.
  a_ref_gen_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_op |-> ref_gen_match_q == (slot_gen[ref_slot] == ref_gen));

  a_drain_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_release |-> shadow[dec_drain_slot] == SH_PARKED);

  a_drain_second_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_second_release |-> drain_release && (dec_drain_second_slot != dec_drain_slot) &&
      (shadow[dec_drain_second_slot] == SH_PARKED));

  a_drain_second_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_second_release |-> !(alloc || park_take || release_exec || prel_exec));

  a_drain_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_drained |-> shadow[dec_drain_slot] == SH_DRAIN);

  a_slot_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> (32'(available) == free_count) &&
      (free_count + owned_count + parked_count + replay_count + drain_count == CFG.SLOTS));

  a_used_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> used_total == int'(owned_count + parked_count + replay_count));
`endif

endmodule
