// ============================================================================
// sbr_accum_tb.sv : accumulator and buffer with flat decision fields
// ============================================================================

module sbr_accum_tb
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input  logic       clk,
    input  logic       rst_n,
    output logic [1:0] phase,

    // Decisions
    input logic                      dec_valid,
    input logic [      STREAM_W-1:0] dec_stream,
    input logic                      dec_accept,
    input logic                      dec_overwrite,
    input logic                      dec_complete,
    input logic                      dec_replay,
    input logic [        SLOT_W-1:0] dec_slot,
    input logic [         GEN_W-1:0] dec_gen,
    input logic [         ROW_W-1:0] dec_last_row,
    input logic [        SLOT_W-1:0] dec_park_slot,
    input logic [       GROUP_W-1:0] dec_group,
    input logic [$bits(dtype_e)-1:0] dec_dtype,

    // Slot generations
    input logic              gen_set_valid,
    input logic [SLOT_W-1:0] gen_set_slot,
    input logic [ GEN_W-1:0] gen_set_value,

    // Row ports, stream 1 in the high bit or word
    input  logic [CFG.STREAMS-1:0]                   row_valid,
    output logic [CFG.STREAMS-1:0]                   row_ready,
    input  logic [CFG.STREAMS-1:0][dp_bits(CFG)-1:0] row_data,
    input  logic [CFG.STREAMS-1:0]                   row_last,
    input  logic [CFG.STREAMS-1:0]                   row_whole,
    output logic [CFG.STREAMS-1:0]                   packet_retire,

    // Result reads and the builder's offsets
    input  logic                            res_rd_valid,
    input  logic [              SLOT_W-1:0] res_rd_slot,
    input  logic [               ROW_W-1:0] res_rd_row,
    output logic [dp_lanes(CFG)*WORD_W-1:0] res_rd_data,
    output logic [       dp_lanes(CFG)-1:0] res_rd_ded,
    input  logic [                     1:0] bld_offset_held,
    output logic [                     1:0] rep_offset_held,
    output logic                            rep_offset_want,

    // Poison preset in the two-stream buffer model
    input logic                     preset_valid,
    input logic [       SLOT_W-1:0] preset_slot,
    input logic [        ROW_W-1:0] preset_row,
    input logic [dp_lanes(CFG)-1:0] preset_poison,

    // Outcomes
    output logic              rend_valid,
    input  logic              rend_ready,
    output logic              rend_park_valid,
    output logic [SLOT_W-1:0] rend_slot,
    output logic              pend_valid,
    output logic [SLOT_W-1:0] pend_slot,
    output logic              poison_valid,
    output logic              rep_rd_valid,
    output logic              rmw_low_only,
    output logic              rep_low_only
);

  // Held in reset until the bench first drives it low, so no assertion sees
  // the random state of time zero
  logic reset_seen;
  logic core_rst_n;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign core_rst_n = rst_n && reset_seen;

  // ==========================================================================
  // Decision and generations
  // ==========================================================================

  localparam int SlotBits = $clog2(CFG.SLOTS);

  decision_t               dec;
  replay_end_t             rend;
  pending_t                pend;
  slot_ref_t               poison_ref;
  logic                    evt_valid;
  cnt_evt_t                evt;
  logic        [GEN_W-1:0] slot_gen   [CFG.SLOTS];

  always_comb begin
    dec            = '0;
    dec.stream     = dec_replay ? '0 : dec_stream;
    dec.accept     = dec_accept;
    dec.overwrite  = dec_overwrite;
    dec.complete   = dec_complete;
    dec.slot       = dec_slot;
    dec.gen        = dec_gen;
    dec.opcode     = RED_SUM;
    dec.dtype      = dtype_e'(dec_dtype);
    dec.last_row   = dec_last_row;
    dec.meta.group = dec_group;
    dec.replay     = dec_replay;
    dec.park_valid = dec_replay && dec_accept;
    dec.park_slot  = dec_park_slot;
  end

  logic [GEN_WRITES-1:0] gen_write_valid;
  logic [    SLOT_W-1:0] gen_write_slot  [GEN_WRITES];

  assign gen_write_valid   = GEN_WRITES'(gen_set_valid);
  assign gen_write_slot[0] = gen_set_slot;
  assign gen_write_slot[1] = '0;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int s = 0; s < CFG.SLOTS; s++) begin
        slot_gen[s] <= '0;
      end
    end else if (gen_set_valid) begin
      slot_gen[gen_set_slot[SlotBits-1:0]] <= gen_set_value;
    end
  end

  // ==========================================================================
  // Row ports
  // ==========================================================================

  logic                    port_valid [CFG.STREAMS];
  logic                    port_ready [CFG.STREAMS];
  logic [dp_bits(CFG)-1:0] port_data  [CFG.STREAMS];
  logic                    port_last  [CFG.STREAMS];
  logic                    port_whole [CFG.STREAMS];
  logic                    port_zero  [CFG.STREAMS];
  logic                    port_retire[CFG.STREAMS];

  for (genvar s = 0; s < CFG.STREAMS; s++) begin : g_port
    assign port_valid[s]    = row_valid[s];
    assign port_data[s]     = row_data[s];
    assign port_last[s]     = row_last[s];
    assign port_whole[s]    = row_whole[s];
    assign port_zero[s]     = 1'b0;
    assign row_ready[s]     = port_ready[s];
    assign packet_retire[s] = port_retire[s];
  end

  // ==========================================================================
  // Accumulator
  // ==========================================================================

  logic                                 rmw_rd_valid;
  buf_addr_t                            rmw_rd_addr;
  logic      [dp_lanes(CFG)*WORD_W-1:0] rmw_rd_data;
  logic      [       dp_lanes(CFG)-1:0] rmw_rd_sbe;
  logic      [       dp_lanes(CFG)-1:0] rmw_rd_ded;
  logic                                 rmw_wr_valid;
  buf_addr_t                            rmw_wr_addr;
  logic      [dp_lanes(CFG)*WORD_W-1:0] rmw_wr_data;
  logic      [       dp_lanes(CFG)-1:0] rmw_wr_poison;
  buf_addr_t                            rep_rd_addr;
  logic      [dp_lanes(CFG)*WORD_W-1:0] rep_rd_data;
  logic      [       dp_lanes(CFG)-1:0] rep_rd_sbe;
  logic      [       dp_lanes(CFG)-1:0] rep_rd_ded;
  buf_addr_t                            res_rd_addr;

  assign res_rd_addr = '{slot: res_rd_slot, row: res_rd_row};

  sbr_accum #(
      .CFG(CFG)
  ) u_accum (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .phase          (phase),
      .row_valid      (port_valid),
      .row_ready      (port_ready),
      .row_data       (port_data),
      .row_last       (port_last),
      .row_pad        (port_zero),
      .row_frame_err  (port_zero),
      .row_high       (port_zero),
      .row_entry_last (port_last),
      .row_whole      (port_whole),
      .packet_retire  (port_retire),
      .dec_valid      (dec_valid && core_rst_n),
      .dec            (dec),
      .slot_gen       (slot_gen),
      .gen_write_valid(gen_write_valid),
      .gen_write_slot (gen_write_slot),
      .rmw_rd_valid   (rmw_rd_valid),
      .rmw_rd_addr    (rmw_rd_addr),
      .rmw_rd_low_only(rmw_low_only),
      .rmw_rd_data    (rmw_rd_data),
      .rmw_rd_sbe     (rmw_rd_sbe),
      .rmw_rd_ded     (rmw_rd_ded),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_addr    (rmw_wr_addr),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_poison  (rmw_wr_poison),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_low_only(rep_low_only),
      .rep_rd_data    (rep_rd_data),
      .rep_rd_sbe     (rep_rd_sbe),
      .rep_rd_ded     (rep_rd_ded),
      .rep_offset_held(rep_offset_held),
      .rep_offset_want(rep_offset_want),
      .bld_offset_held(bld_offset_held),
      .rend_valid     (rend_valid),
      .rend_ready     (rend_ready),
      .rend           (rend),
      .pend_valid     (pend_valid),
      .pend           (pend),
      .poison_valid   (poison_valid),
      .poison_ready   (1'b1),
      .poison_ref     (poison_ref),
      .evt_room       (1'b1),
      .evt_valid      (evt_valid),
      .evt            (evt)
  );

  // ==========================================================================
  // Buffer
  // ==========================================================================

  // The release buffer at one stream; double rows go to a behavioral model
  // until the buffer takes them
  if (CFG.STREAMS == 1) begin : g_buffer
    /* verilator lint_off UNUSEDSIGNAL */
    logic [dp_lanes(CFG)-1:0] res_rd_sbe;
    logic                     inject_used;
    /* verilator lint_on UNUSEDSIGNAL */

    sbr_agg_buffer #(
        .CFG(CFG)
    ) u_buffer (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .phase          (phase),
        .rmw_rd_valid   (rmw_rd_valid),
        .rmw_rd_addr    (rmw_rd_addr),
        .rmw_rd_low_only(rmw_low_only),
        .rmw_rd_data    (rmw_rd_data),
        .rmw_rd_sbe     (rmw_rd_sbe),
        .rmw_rd_ded     (rmw_rd_ded),
        .rmw_wr_valid   (rmw_wr_valid),
        .rmw_wr_addr    (rmw_wr_addr),
        .rmw_wr_data    (rmw_wr_data),
        .rmw_wr_poison  (rmw_wr_poison),
        .res_rd_valid   (res_rd_valid),
        .res_rd_addr    (res_rd_addr),
        .res_rd_low_only(1'b0),
        .res_rd_data    (res_rd_data),
        .res_rd_sbe     (res_rd_sbe),
        .res_rd_ded     (res_rd_ded),
        .rep_rd_valid   (rep_rd_valid),
        .rep_rd_addr    (rep_rd_addr),
        .rep_rd_low_only(rep_low_only),
        .rep_rd_data    (rep_rd_data),
        .rep_rd_sbe     (rep_rd_sbe),
        .rep_rd_ded     (rep_rd_ded),
        .err_inject     ('0),
        .err_inject_used(inject_used)
    );
  end else begin : g_buffer_model
    sbr_accum_buffer_model #(
        .CFG(CFG)
    ) u_buffer (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .phase          (phase),
        .rmw_rd_valid   (rmw_rd_valid),
        .rmw_rd_addr    (rmw_rd_addr),
        .rmw_rd_low_only(rmw_low_only),
        .rmw_rd_data    (rmw_rd_data),
        .rmw_rd_sbe     (rmw_rd_sbe),
        .rmw_rd_ded     (rmw_rd_ded),
        .rmw_wr_valid   (rmw_wr_valid),
        .rmw_wr_addr    (rmw_wr_addr),
        .rmw_wr_data    (rmw_wr_data),
        .rmw_wr_poison  (rmw_wr_poison),
        .rep_rd_valid   (rep_rd_valid),
        .rep_rd_addr    (rep_rd_addr),
        .rep_rd_low_only(rep_low_only),
        .rep_rd_data    (rep_rd_data),
        .rep_rd_sbe     (rep_rd_sbe),
        .rep_rd_ded     (rep_rd_ded),
        .res_rd_valid   (res_rd_valid),
        .res_rd_addr    (res_rd_addr),
        .res_rd_data    (res_rd_data),
        .res_rd_ded     (res_rd_ded),
        .preset_valid   (preset_valid),
        .preset_addr    ('{slot: preset_slot, row: preset_row}),
        .preset_poison  (preset_poison)
    );
  end

  assign rend_park_valid = rend.park_valid;
  assign rend_slot       = rend.slot;
  assign pend_slot       = pend.slot;

endmodule
