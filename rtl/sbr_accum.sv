// ============================================================================
// sbr_accum.sv : read-modify-write accumulator with forwarding
// ============================================================================

module sbr_accum
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG          = SBR_CFG,
    parameter type      decision_t   = sbr_pkg::decision_t,
    parameter type      pending_t    = sbr_pkg::pending_t,
    parameter type      slot_ref_t   = sbr_pkg::slot_ref_t,
    parameter type      buf_addr_t   = sbr_pkg::buf_addr_t,
    parameter type      cnt_evt_t    = sbr_pkg::cnt_evt_t,
    parameter type      replay_end_t = sbr_pkg::replay_end_t
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] phase,

    // Payload rows of every stream
    input  logic                    row_valid     [CFG.STREAMS],
    output logic                    row_ready     [CFG.STREAMS],
    input  logic [dp_bits(CFG)-1:0] row_data      [CFG.STREAMS],
    input  logic                    row_last      [CFG.STREAMS],
    input  logic                    row_pad       [CFG.STREAMS],
    input  logic                    row_frame_err [CFG.STREAMS],
    input  logic                    row_high      [CFG.STREAMS],
    input  logic                    row_entry_last[CFG.STREAMS],
    input  logic                    row_whole     [CFG.STREAMS],
    output logic                    packet_retire [CFG.STREAMS],

    // Header decisions
    input logic                       dec_valid,
    input decision_t                  dec,
    input logic      [     GEN_W-1:0] slot_gen       [ CFG.SLOTS],
    input logic      [GEN_WRITES-1:0] gen_write_valid,
    input logic      [    SLOT_W-1:0] gen_write_slot [GEN_WRITES],

    // Buffer read-modify-write
    output logic                                 rmw_rd_valid,
    output buf_addr_t                            rmw_rd_addr,
    output logic                                 rmw_rd_low_only,
    input  logic      [dp_lanes(CFG)*WORD_W-1:0] rmw_rd_data,
    input  logic      [       dp_lanes(CFG)-1:0] rmw_rd_sbe,
    input  logic      [       dp_lanes(CFG)-1:0] rmw_rd_ded,
    output logic                                 rmw_wr_valid,
    output buf_addr_t                            rmw_wr_addr,
    output logic      [dp_lanes(CFG)*WORD_W-1:0] rmw_wr_data,
    output logic      [       dp_lanes(CFG)-1:0] rmw_wr_poison,

    // Buffer parking reads
    output logic                                 rep_rd_valid,
    output buf_addr_t                            rep_rd_addr,
    output logic                                 rep_rd_low_only,
    input  logic      [dp_lanes(CFG)*WORD_W-1:0] rep_rd_data,
    input  logic      [       dp_lanes(CFG)-1:0] rep_rd_sbe,
    input  logic      [       dp_lanes(CFG)-1:0] rep_rd_ded,

    // Result read offsets held by the replay reader and the builder
    output logic [1:0] rep_offset_held,
    output logic       rep_offset_want,
    input  logic [1:0] bld_offset_held,

    // Replay ends to op issue
    output logic        rend_valid,
    input  logic        rend_ready,
    output replay_end_t rend,

    // Completions, poison and events
    output logic      pend_valid,
    output pending_t  pend,
    output logic      poison_valid,
    input  logic      poison_ready,
    output slot_ref_t poison_ref,
    input  logic      evt_room,
    output logic      evt_valid,
    output cnt_evt_t  evt
);

  logic                        take_issue;
  logic    [     STREAM_W-1:0] take_stream;
  logic    [ dp_bits(CFG)-1:0] take_data;
  logic                        take_high;
  logic                        i_valid;
  logic                        m_valid;
  logic                        d_valid;
  red_op_e                     d_opcode;
  dtype_e                      d_dtype;
  logic                        d_overwrite;
  logic                        d_forward;
  logic                        d_pad;
  logic                        d_replay;
  logic                        d_park_late;
  logic                        lanes_valid;

  logic    [dp_lanes(CFG)-1:0] x_park_sbe;
  logic    [dp_lanes(CFG)-1:0] x_park_ded;

  // ==========================================================================
  // Control
  // ==========================================================================

  sbr_accum_ctrl #(
      .CFG         (CFG),
      .decision_t  (decision_t),
      .pending_t   (pending_t),
      .slot_ref_t  (slot_ref_t),
      .buf_addr_t  (buf_addr_t),
      .cnt_evt_t   (cnt_evt_t),
      .replay_end_t(replay_end_t)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_last       (row_last),
      .row_pad        (row_pad),
      .row_frame_err  (row_frame_err),
      .row_high       (row_high),
      .row_entry_last (row_entry_last),
      .row_whole      (row_whole),
      .packet_retire  (packet_retire),
      .dec_valid      (dec_valid),
      .dec            (dec),
      .slot_gen       (slot_gen),
      .gen_write_valid(gen_write_valid),
      .gen_write_slot (gen_write_slot),
      .rmw_rd_valid   (rmw_rd_valid),
      .rmw_rd_addr    (rmw_rd_addr),
      .rmw_rd_low_only(rmw_rd_low_only),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_addr    (rmw_wr_addr),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_low_only(rep_rd_low_only),
      .rep_offset_held(rep_offset_held),
      .rep_offset_want(rep_offset_want),
      .bld_offset_held(bld_offset_held),
      .rend_valid     (rend_valid),
      .rend_ready     (rend_ready),
      .rend           (rend),
      .take_issue     (take_issue),
      .take_stream    (take_stream),
      .take_high      (take_high),
      .i_valid        (i_valid),
      .m_valid        (m_valid),
      .d_valid        (d_valid),
      .d_opcode       (d_opcode),
      .d_dtype        (d_dtype),
      .d_overwrite    (d_overwrite),
      .d_forward      (d_forward),
      .d_pad          (d_pad),
      .d_replay       (d_replay),
      .d_park_late    (d_park_late),
      .x_sbe          (rmw_rd_sbe),
      .x_ded          (rmw_rd_ded),
      .x_park_sbe     (x_park_sbe),
      .x_park_ded     (x_park_ded),
      .w_poison       (rmw_wr_poison),
      .pend_valid     (pend_valid),
      .pend           (pend),
      .poison_valid   (poison_valid),
      .poison_ready   (poison_ready),
      .poison_ref     (poison_ref),
      .evt_room       (evt_room),
      .evt_valid      (evt_valid),
      .evt            (evt)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================

  if (CFG.STREAMS == 1) begin : g_one_port
    /* verilator lint_off UNUSEDSIGNAL */
    logic stream_unused;
    assign stream_unused = take_stream[0];
    /* verilator lint_on UNUSEDSIGNAL */
    assign take_data = row_data[0];
  end else begin : g_port_mux
    assign take_data = row_data[take_stream];
  end

  sbr_accum_lanes #(
      .CFG(CFG)
  ) u_lanes (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_issue (take_issue),
      .take_high  (take_high),
      .row_data   (take_data),
      .i_valid    (i_valid),
      .m_valid    (m_valid),
      .d_valid    (d_valid),
      .d_opcode   (d_opcode),
      .d_dtype    (d_dtype),
      .d_overwrite(d_overwrite),
      .d_forward  (d_forward),
      .d_pad      (d_pad),
      .d_replay   (d_replay),
      .d_park_late(d_park_late),
      .rd_data    (rmw_rd_data),
      .rd_ded     (rmw_rd_ded),
      .park_data  (rep_rd_data),
      .park_sbe   (rep_rd_sbe),
      .park_ded   (rep_rd_ded),
      .x_park_sbe (x_park_sbe),
      .x_park_ded (x_park_ded),
      .w_valid    (lanes_valid),
      .w_data     (rmw_wr_data),
      .w_poison   (rmw_wr_poison)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_lanes_match_control :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_valid == rmw_wr_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
