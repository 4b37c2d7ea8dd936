// ============================================================================
// sbr_counters_tb.sv : counters with flat event fields per source
// ============================================================================

module sbr_counters_tb
  import sbr_pkg::*;
#(
    parameter int Sources = evt_sources(SBR_CFG)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            init_done,
    input  logic [Sources-1:0]              evt_valid,
    output logic [Sources-1:0]              evt_room,
    input  logic [Sources-1:0]              evt_stream,
    input  logic [Sources-1:0][        2:0] evt_kind,
    input  logic [Sources-1:0]              evt_group_valid,
    input  logic [Sources-1:0][GROUP_W-1:0] evt_group,
    input  logic [Sources-1:0][        4:0] evt_reason,
    input  logic [Sources-1:0][        7:0] evt_fault,
    input  logic [Sources-1:0]              evt_retransmit,
    input  logic                            park_event,
    input  logic                            replay_event,
    input  logic                            clear_valid,
    input  logic [GROUP_W-1:0]              clear_group,
    input  logic                            free_valid,
    input  logic [GROUP_W-1:0]              free_group,
    input  logic                            rd_valid,
    input  logic [        1:0]              rd_space,
    input  logic [GROUP_W-1:0]              rd_group,
    input  logic [        4:0]              rd_index,
    output logic                            rd_rsp_valid,
    output logic [       31:0]              rd_rsp_data,
    output logic                            ecc_corrected_pulse,
    output logic                            ecc_uncorrectable_pulse
);

  cnt_evt_t    evt[Sources];
  cnt_rd_req_t rd_req;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      evt[s]             = '0;
      evt[s].stream      = evt_stream[s];
      evt[s].kind        = cnt_kind_e'(evt_kind[s]);
      evt[s].group_valid = evt_group_valid[s];
      evt[s].group       = evt_group[s];
      evt[s].reason      = drop_e'(evt_reason[s]);
      evt[s].fault       = event_code_e'(evt_fault[s]);
      evt[s].retransmit  = evt_retransmit[s];
    end
    rd_req       = '0;
    rd_req.space = cnt_space_e'(rd_space);
    rd_req.group = rd_group;
    rd_req.index = rd_index;
  end

  sbr_counters u_counters (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .evt_valid              (evt_valid),
      .evt_room               (evt_room),
      .evt                    (evt),
      .park_event             (park_event),
      .replay_event           (replay_event),
      .clear_valid            (clear_valid),
      .clear_group            (clear_group),
      .free_valid             (free_valid),
      .free_group             (free_group),
      .rd_valid               (rd_valid),
      .rd_req                 (rd_req),
      .rd_rsp_valid           (rd_rsp_valid),
      .rd_rsp_data            (rd_rsp_data),
      .ecc_corrected_pulse    (ecc_corrected_pulse),
      .ecc_uncorrectable_pulse(ecc_uncorrectable_pulse)
  );

endmodule
