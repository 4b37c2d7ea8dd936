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
    input logic                      dec_accept,
    input logic                      dec_overwrite,
    input logic                      dec_complete,
    input logic                      dec_replay,
    input logic [        SLOT_W-1:0] dec_slot,
    input logic [         ROW_W-1:0] dec_last_row,
    input logic [        SLOT_W-1:0] dec_park_slot,
    input logic [       GROUP_W-1:0] dec_group,
    input logic [$bits(dtype_e)-1:0] dec_dtype,

    // Payload rows
    input  logic                       row_valid,
    output logic                       row_ready,
    input  logic [CFG.STREAM_BITS-1:0] row_data,
    input  logic                       row_last,

    // Result reads and the builder's offsets
    input  logic                                 res_rd_valid,
    input  logic [                   SLOT_W-1:0] res_rd_slot,
    input  logic [                    ROW_W-1:0] res_rd_row,
    output logic [CFG.STREAM_BITS/16*WORD_W-1:0] res_rd_data,
    input  logic [                          1:0] bld_offset_held,
    output logic [                          1:0] rep_offset_held,
    output logic                                 rep_offset_want,

    // Outcomes
    output logic              rend_valid,
    input  logic              rend_ready,
    output logic              rend_park_valid,
    output logic [SLOT_W-1:0] rend_slot,
    output logic              pend_valid,
    output logic [SLOT_W-1:0] pend_slot,
    output logic              poison_valid,
    output logic              rep_rd_valid,
    output logic              packet_retire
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

  decision_t               dec;
  replay_end_t             rend;
  pending_t                pend;
  slot_ref_t               poison_ref;
  logic                    evt_valid;
  cnt_evt_t                evt;
  logic        [GEN_W-1:0] slot_gen   [CFG.SLOTS];

  always_comb begin
    dec            = '0;
    dec.accept     = dec_accept;
    dec.overwrite  = dec_overwrite;
    dec.complete   = dec_complete;
    dec.slot       = dec_slot;
    dec.opcode     = RED_SUM;
    dec.dtype      = dtype_e'(dec_dtype);
    dec.last_row   = dec_last_row;
    dec.meta.group = dec_group;
    dec.replay     = dec_replay;
    dec.park_valid = dec_replay && dec_accept;
    dec.park_slot  = dec_park_slot;
  end

  for (genvar s = 0; s < CFG.SLOTS; s++) begin : g_gen
    assign slot_gen[s] = '0;
  end

  logic                                      rmw_rd_valid;
  buf_addr_t                                 rmw_rd_addr;
  logic      [CFG.STREAM_BITS/16*WORD_W-1:0] rmw_rd_data;
  logic      [       CFG.STREAM_BITS/16-1:0] rmw_rd_sbe;
  logic      [       CFG.STREAM_BITS/16-1:0] rmw_rd_ded;
  logic                                      rmw_wr_valid;
  buf_addr_t                                 rmw_wr_addr;
  logic      [CFG.STREAM_BITS/16*WORD_W-1:0] rmw_wr_data;
  logic      [       CFG.STREAM_BITS/16-1:0] rmw_wr_poison;
  buf_addr_t                                 rep_rd_addr;
  logic      [CFG.STREAM_BITS/16*WORD_W-1:0] rep_rd_data;
  logic      [       CFG.STREAM_BITS/16-1:0] rep_rd_sbe;
  logic      [       CFG.STREAM_BITS/16-1:0] rep_rd_ded;
  buf_addr_t                                 res_rd_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [       CFG.STREAM_BITS/16-1:0] res_rd_sbe;
  logic      [       CFG.STREAM_BITS/16-1:0] res_rd_ded;
  logic                                      inject_used;
  // The one-stream buffer has no unused high rows
  logic                                      rmw_low_only;
  logic                                      rep_low_only;
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_rd_addr = '{slot: res_rd_slot, row: res_rd_row};

  // One row port
  logic                       port_valid [1];
  logic                       port_ready [1];
  logic [CFG.STREAM_BITS-1:0] port_data  [1];
  logic                       port_last  [1];
  logic                       port_zero  [1];
  logic                       port_retire[1];

  assign port_valid[0] = row_valid;
  assign port_data[0]  = row_data;
  assign port_last[0]  = row_last;
  assign port_zero[0]  = 1'b0;
  assign row_ready     = port_ready[0];
  assign packet_retire = port_retire[0];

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
      .row_whole      (port_zero),
      .packet_retire  (port_retire),
      .dec_valid      (dec_valid && core_rst_n),
      .dec            (dec),
      .slot_gen       (slot_gen),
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
      .evt_valid      (evt_valid),
      .evt            (evt)
  );

  sbr_agg_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .phase          (phase),
      .rmw_rd_valid   (rmw_rd_valid),
      .rmw_rd_addr    (rmw_rd_addr),
      .rmw_rd_data    (rmw_rd_data),
      .rmw_rd_sbe     (rmw_rd_sbe),
      .rmw_rd_ded     (rmw_rd_ded),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_addr    (rmw_wr_addr),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_poison  (rmw_wr_poison),
      .res_rd_valid   (res_rd_valid),
      .res_rd_addr    (res_rd_addr),
      .res_rd_data    (res_rd_data),
      .res_rd_sbe     (res_rd_sbe),
      .res_rd_ded     (res_rd_ded),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_data    (rep_rd_data),
      .rep_rd_sbe     (rep_rd_sbe),
      .rep_rd_ded     (rep_rd_ded),
      .err_inject     ('0),
      .err_inject_used(inject_used)
  );

  assign rend_park_valid = rend.park_valid;
  assign rend_slot       = rend.slot;
  assign pend_slot       = pend.slot;

endmodule
