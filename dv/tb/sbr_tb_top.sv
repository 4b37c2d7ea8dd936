// ============================================================================
// sbr_tb_top.sv : sbr_top with one AXI4-Stream bus per stream
// ============================================================================

module sbr_tb_top
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic clk,
    input logic rst_n,

    // Ingress stream 0
    input  logic [  CFG.STREAM_BITS-1:0] s0_axis_tdata,
    input  logic [CFG.STREAM_BITS/8-1:0] s0_axis_tkeep,
    input  logic                         s0_axis_tvalid,
    output logic                         s0_axis_tready,
    input  logic                         s0_axis_tlast,
    input  logic [       TUSER_IN_W-1:0] s0_axis_tuser,

    // Ingress stream 1
    input  logic [  CFG.STREAM_BITS-1:0] s1_axis_tdata,
    input  logic [CFG.STREAM_BITS/8-1:0] s1_axis_tkeep,
    input  logic                         s1_axis_tvalid,
    output logic                         s1_axis_tready,
    input  logic                         s1_axis_tlast,
    input  logic [       TUSER_IN_W-1:0] s1_axis_tuser,

    // Egress stream 0
    output logic [  CFG.STREAM_BITS-1:0] m0_axis_tdata,
    output logic [CFG.STREAM_BITS/8-1:0] m0_axis_tkeep,
    output logic                         m0_axis_tvalid,
    input  logic                         m0_axis_tready,
    output logic                         m0_axis_tlast,
    output logic [      TUSER_OUT_W-1:0] m0_axis_tuser,

    // Egress stream 1
    output logic [  CFG.STREAM_BITS-1:0] m1_axis_tdata,
    output logic [CFG.STREAM_BITS/8-1:0] m1_axis_tkeep,
    output logic                         m1_axis_tvalid,
    input  logic                         m1_axis_tready,
    output logic                         m1_axis_tlast,
    output logic [      TUSER_OUT_W-1:0] m1_axis_tuser,

    // Control port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic irq
);

  // ==========================================================================
  // Per-stream vectors
  // ==========================================================================

  localparam int Streams = CFG.STREAMS;
  localparam int DataW = CFG.STREAM_BITS;
  localparam int KeepW = CFG.STREAM_BITS / 8;

  logic [Streams-1:0][      DataW-1:0] s_tdata;
  logic [Streams-1:0][      KeepW-1:0] s_tkeep;
  logic [Streams-1:0]                  s_tvalid;
  logic [Streams-1:0]                  s_tready;
  logic [Streams-1:0]                  s_tlast;
  logic [Streams-1:0][ TUSER_IN_W-1:0] s_tuser;
  logic [Streams-1:0][      DataW-1:0] m_tdata;
  logic [Streams-1:0][      KeepW-1:0] m_tkeep;
  logic [Streams-1:0]                  m_tvalid;
  logic [Streams-1:0]                  m_tready;
  logic [Streams-1:0]                  m_tlast;
  logic [Streams-1:0][TUSER_OUT_W-1:0] m_tuser;

  // Stream 0
  assign s_tdata[0]     = s0_axis_tdata;
  assign s_tkeep[0]     = s0_axis_tkeep;
  assign s_tvalid[0]    = s0_axis_tvalid;
  assign s_tlast[0]     = s0_axis_tlast;
  assign s_tuser[0]     = s0_axis_tuser;
  assign s0_axis_tready = s_tready[0];
  assign m0_axis_tdata  = m_tdata[0];
  assign m0_axis_tkeep  = m_tkeep[0];
  assign m0_axis_tvalid = m_tvalid[0];
  assign m0_axis_tlast  = m_tlast[0];
  assign m0_axis_tuser  = m_tuser[0];
  assign m_tready[0]    = m0_axis_tready;

  // Stream 1
  // A one-stream build has no second stream, so its buses stay idle: nothing is
  // taken on s1 and nothing is sent on m1.
  if (Streams > 1) begin : g_second
    assign s_tdata[1]     = s1_axis_tdata;
    assign s_tkeep[1]     = s1_axis_tkeep;
    assign s_tvalid[1]    = s1_axis_tvalid;
    assign s_tlast[1]     = s1_axis_tlast;
    assign s_tuser[1]     = s1_axis_tuser;
    assign s1_axis_tready = s_tready[1];
    assign m1_axis_tdata  = m_tdata[1];
    assign m1_axis_tkeep  = m_tkeep[1];
    assign m1_axis_tvalid = m_tvalid[1];
    assign m1_axis_tlast  = m_tlast[1];
    assign m1_axis_tuser  = m_tuser[1];
    assign m_tready[1]    = m1_axis_tready;
  end else begin : g_single
    assign s1_axis_tready = 1'b0;
    assign m1_axis_tdata  = '0;
    assign m1_axis_tkeep  = '0;
    assign m1_axis_tvalid = 1'b0;
    assign m1_axis_tlast  = 1'b0;
    assign m1_axis_tuser  = '0;
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  sbr_top #(
      .CFG(CFG)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  (s_tdata),
      .s_axis_tkeep  (s_tkeep),
      .s_axis_tvalid (s_tvalid),
      .s_axis_tready (s_tready),
      .s_axis_tlast  (s_tlast),
      .s_axis_tuser  (s_tuser),
      .m_axis_tdata  (m_tdata),
      .m_axis_tkeep  (m_tkeep),
      .m_axis_tvalid (m_tvalid),
      .m_axis_tready (m_tready),
      .m_axis_tlast  (m_tlast),
      .m_axis_tuser  (m_tuser),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

endmodule
