// ============================================================================
// sbr_egress_stream.sv : output stage of one egress stream
// ============================================================================

module sbr_egress_stream
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG       = SBR_CFG,
    parameter type      side_t    = logic,
    parameter type      cnt_evt_t = sbr_pkg::cnt_evt_t,
    parameter int       STREAM    = 0
) (
    input logic clk,
    input logic rst_n,

    // Beat pulled from the builder or the notification head
    input  logic                        pull,
    input  logic  [CFG.STREAM_BITS-1:0] pull_data,
    input  side_t                       pull_side,
    output logic                        skid_valid,

    // Stream
    output logic  [CFG.STREAM_BITS-1:0] m_axis_tdata,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output side_t                       out_side,

    // Beats taken
    output logic     packet_done,
    output logic     notice_taken,
    output logic     evt_valid,
    output cnt_evt_t evt
);

  // ==========================================================================
  // Main and skid registers
  // ==========================================================================

  // m_axis is the main register. A beat pulled while m_axis stalls waits in
  // the skid register, and no beat is pulled while the skid holds one.
  localparam int DataW = CFG.STREAM_BITS;

  side_t             skid_side;
  logic  [DataW-1:0] skid_data;
  logic              main_free;
  logic              main_load;
  logic              skid_load;

  assign main_free = !m_axis_tvalid || m_axis_tready;
  assign main_load = main_free && (skid_valid || pull);
  assign skid_load = !main_free && pull;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      out_side      <= '0;
      skid_valid    <= 1'b0;
      skid_side     <= '0;
    end else begin
      if (main_load) begin
        m_axis_tvalid <= 1'b1;
        out_side      <= skid_valid ? skid_side : pull_side;
      end else if (m_axis_tready) begin
        m_axis_tvalid <= 1'b0;
      end

      if (skid_load) begin
        skid_valid <= 1'b1;
        skid_side  <= pull_side;
      end else if (main_free) begin
        skid_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (main_load) begin
      m_axis_tdata <= skid_valid ? skid_data : pull_data;
    end
    if (skid_load) begin
      skid_data <= pull_data;
    end
  end

  assign packet_done  = m_axis_tvalid && m_axis_tready && out_side.last;
  assign notice_taken = m_axis_tvalid && m_axis_tready && out_side.notice;

  // ==========================================================================
  // Counter event
  // ==========================================================================

  cnt_evt_t packet_out_evt;

  always_comb begin
    packet_out_evt             = '0;
    packet_out_evt.stream      = STREAM_W'(STREAM);
    packet_out_evt.kind        = CE_PACKET_OUT;
    packet_out_evt.group_valid = 1'b1;
    packet_out_evt.group       = out_side.group;
    packet_out_evt.reason      = DROP_NONE;
    packet_out_evt.fault       = EV_NONE;
    packet_out_evt.slot        = out_side.slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt       <= '0;
    end else begin
      evt_valid <= packet_done;
      evt       <= packet_out_evt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int BundleW = 1 + DataW + $bits(side_t);

  logic               stalled;
  logic [BundleW-1:0] bundle;

  assign stalled = m_axis_tvalid && !m_axis_tready;
  assign bundle  = {m_axis_tvalid, m_axis_tdata, out_side};

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(bundle));

  a_no_pull_past_skid :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> !pull);

  // Full rate: a cycle with m_axis_tready high leaves the skid empty, so a
  // beat can be pulled in every cycle that m_axis takes one.
  a_skid_empty_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tready |=> !skid_valid);
`endif

endmodule
