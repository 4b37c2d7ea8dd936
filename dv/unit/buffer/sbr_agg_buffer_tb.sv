// ============================================================================
// sbr_agg_buffer_tb.sv : aggregation buffer with flat port fields
// ============================================================================

module sbr_agg_buffer_tb
  import sbr_pkg::*;
#(
    localparam int Lanes = dp_lanes(SBR_CFG),
    localparam int SumW  = Lanes * WORD_W
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [       1:0] phase,
    input  logic              rmw_rd_valid,
    input  logic [SLOT_W-1:0] rmw_rd_slot,
    input  logic [ ROW_W-1:0] rmw_rd_row,
    input  logic              rmw_rd_low_only,
    output logic [  SumW-1:0] rmw_rd_data,
    output logic [ Lanes-1:0] rmw_rd_sbe,
    output logic [ Lanes-1:0] rmw_rd_ded,
    input  logic              rmw_wr_valid,
    input  logic [SLOT_W-1:0] rmw_wr_slot,
    input  logic [ ROW_W-1:0] rmw_wr_row,
    input  logic [  SumW-1:0] rmw_wr_data,
    input  logic [ Lanes-1:0] rmw_wr_poison,
    input  logic              res_rd_valid,
    input  logic [SLOT_W-1:0] res_rd_slot,
    input  logic [ ROW_W-1:0] res_rd_row,
    input  logic              res_rd_low_only,
    output logic [  SumW-1:0] res_rd_data,
    output logic [ Lanes-1:0] res_rd_sbe,
    output logic [ Lanes-1:0] res_rd_ded,
    input  logic              rep_rd_valid,
    input  logic [SLOT_W-1:0] rep_rd_slot,
    input  logic [ ROW_W-1:0] rep_rd_row,
    input  logic              rep_rd_low_only,
    output logic [  SumW-1:0] rep_rd_data,
    output logic [ Lanes-1:0] rep_rd_sbe,
    output logic [ Lanes-1:0] rep_rd_ded,
    input  logic              inject_arm,
    input  logic              inject_two_bits,
    input  logic [       5:0] inject_bit_a,
    input  logic [       5:0] inject_bit_b,
    input  logic [       6:0] inject_lane,
    output logic              inject_used
);

  buf_addr_t   rmw_rd_addr;
  buf_addr_t   rmw_wr_addr;
  buf_addr_t   res_rd_addr;
  buf_addr_t   rep_rd_addr;
  err_inject_t err_inject;

  assign rmw_rd_addr = '{slot: rmw_rd_slot, row: rmw_rd_row};
  assign rmw_wr_addr = '{slot: rmw_wr_slot, row: rmw_wr_row};
  assign res_rd_addr = '{slot: res_rd_slot, row: res_rd_row};
  assign rep_rd_addr = '{slot: rep_rd_slot, row: rep_rd_row};
  assign err_inject = '{
          arm: inject_arm,
          two_bits: inject_two_bits,
          bit_a: inject_bit_a,
          bit_b: inject_bit_b,
          lane: inject_lane
      };

  sbr_agg_buffer #(
      .CFG(SBR_CFG)
  ) u_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .rmw_rd_valid   (rmw_rd_valid),
      .rmw_rd_addr    (rmw_rd_addr),
      .rmw_rd_low_only(rmw_rd_low_only),
      .rmw_rd_data    (rmw_rd_data),
      .rmw_rd_sbe     (rmw_rd_sbe),
      .rmw_rd_ded     (rmw_rd_ded),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_addr    (rmw_wr_addr),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_poison  (rmw_wr_poison),
      .res_rd_valid   (res_rd_valid),
      .res_rd_addr    (res_rd_addr),
      .res_rd_low_only(res_rd_low_only),
      .res_rd_data    (res_rd_data),
      .res_rd_sbe     (res_rd_sbe),
      .res_rd_ded     (res_rd_ded),
      .rep_rd_valid   (rep_rd_valid),
      .rep_rd_addr    (rep_rd_addr),
      .rep_rd_low_only(rep_rd_low_only),
      .rep_rd_data    (rep_rd_data),
      .rep_rd_sbe     (rep_rd_sbe),
      .rep_rd_ded     (rep_rd_ded),
      .err_inject     (err_inject),
      .err_inject_used(inject_used)
  );

endmodule
