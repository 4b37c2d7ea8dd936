// ============================================================================
// sbr_reliability_events.sv : drop events need a request
// ============================================================================

module sbr_reliability_events
  import sbr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         dl_wr_valid,
    input deadline_wr_t dl_wr,
    input logic         expire_ready,
    input logic         copy_req_valid,
    input copy_req_t    copy_req,
    input logic         notify_req_valid,
    input pkt_meta_t    notify_req,
    input logic         bld_notify_valid,
    input pkt_meta_t    bld_notify,
    input logic         copy_ready,
    input logic         copy_done,
    input logic         notify_ready
);

  logic              init_done;
  logic [TICK_W-1:0] now_tick;
  logic              expire_valid;
  slot_ref_t         expire_ref;
  logic              copy_valid;
  copy_req_t         copy;
  logic              notify_valid;
  pkt_meta_t         notify;
  logic              evt_valid;
  cnt_evt_t          evt;

  sbr_reliability u_dut (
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
      .evt_valid       (evt_valid),
      .evt             (evt)
  );

  // --------------------------------------------------------------------------
  // Reset and request history
  // --------------------------------------------------------------------------
  logic started;
  logic requested;

  initial begin
    started   = 1'b0;
    requested = 1'b0;
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      requested <= 1'b0;
    end else if (copy_req_valid || notify_req_valid || bld_notify_valid) begin
      requested <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      assert (!evt_valid || requested);
      cover (evt_valid);
    end
  end

endmodule
