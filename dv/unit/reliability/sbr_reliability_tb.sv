// ============================================================================
// sbr_reliability_tb.sv : reliability unit with flat request fields
// ============================================================================

module sbr_reliability_tb
  import sbr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    output logic               init_done,
    output logic [ TICK_W-1:0] now_tick,
    input  logic               dl_wr_valid,
    input  logic [ SLOT_W-1:0] dl_slot,
    input  logic [  GEN_W-1:0] dl_gen,
    input  logic               dl_armed,
    input  logic [ TICK_W-1:0] dl_deadline,
    output logic               expire_valid,
    input  logic               expire_ready,
    output logic [ SLOT_W-1:0] expire_slot,
    output logic [  GEN_W-1:0] expire_gen,
    input  logic               copy_req_valid,
    input  logic [ SLOT_W-1:0] copy_req_slot,
    input  logic [GROUP_W-1:0] copy_req_group,
    input  logic [  SEQ_W-1:0] copy_req_seq,
    input  logic               notify_req_valid,
    input  logic [GROUP_W-1:0] notify_req_group,
    input  logic [  SEQ_W-1:0] notify_req_seq,
    input  logic               bld_notify_valid,
    input  logic [GROUP_W-1:0] bld_notify_group,
    input  logic [  SEQ_W-1:0] bld_notify_seq,
    output logic               copy_valid,
    input  logic               copy_ready,
    output logic [ SLOT_W-1:0] copy_slot,
    input  logic               copy_done,
    output logic               notify_valid,
    input  logic               notify_ready,
    input  logic               notify_credit,
    output logic               evt_valid,
    output logic [        7:0] evt_fault,
    output logic [GROUP_W-1:0] evt_group,
    output logic [  SEQ_W-1:0] evt_seq
);

  deadline_wr_t dl_wr;
  slot_ref_t    expire_ref;
  copy_req_t    copy_req;
  copy_req_t    copy;
  pkt_meta_t    notify_req;
  pkt_meta_t    bld_notify;
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_meta_t    notify;
  cnt_evt_t     evt;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    dl_wr               = '0;
    dl_wr.slot          = dl_slot;
    dl_wr.gen           = dl_gen;
    dl_wr.armed         = dl_armed;
    dl_wr.deadline      = dl_deadline;
    copy_req            = '0;
    copy_req.slot       = copy_req_slot;
    copy_req.meta.group = copy_req_group;
    copy_req.meta.seq   = copy_req_seq;
    notify_req          = '0;
    notify_req.group    = notify_req_group;
    notify_req.seq      = notify_req_seq;
    bld_notify          = '0;
    bld_notify.group    = bld_notify_group;
    bld_notify.seq      = bld_notify_seq;
  end

  assign expire_slot = expire_ref.slot;
  assign expire_gen  = expire_ref.gen;
  assign copy_slot   = copy.slot;
  assign evt_fault   = 8'(evt.fault);
  assign evt_group   = evt.group;
  assign evt_seq     = evt.seq;

  sbr_reliability u_reliability (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .now_tick        (now_tick),
      .dl_wr_valid     (dl_wr_valid),
      .dl_wr           (dl_wr),
      .expire_valid    (expire_valid),
      .expire_ready    (expire_ready),
      .expire_ref      (expire_ref),
      .copy_req_valid  (copy_req_valid),
      .copy_req        (copy_req),
      .notify_req_valid(notify_req_valid),
      .notify_req      (notify_req),
      .bld_notify_valid(bld_notify_valid),
      .bld_notify      (bld_notify),
      .copy_valid      (copy_valid),
      .copy_ready      (copy_ready),
      .copy            (copy),
      .copy_done       (copy_done),
      .notify_valid    (notify_valid),
      .notify_ready    (notify_ready),
      .notify          (notify),
      .notify_credit   (notify_credit),
      .evt_valid       (evt_valid),
      .evt             (evt)
  );

endmodule
