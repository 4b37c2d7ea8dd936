// ============================================================================
// sbr_cover_narrow.sv : FP8 narrowing and packing cover points
// ============================================================================

module sbr_cover_narrow
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              row_valid,
    input dtype_e                            dtype,
    input logic                              row_high,
    input logic                              row_last,
    input logic   [   CFG.STREAM_BITS/8-1:0] row_keep,
    input logic   [dp_lanes(CFG)*WORD_W-1:0] row_in,
    input logic   [              WORD_W-1:0] row_out  [dp_lanes(CFG)]
);

  localparam int Lanes = dp_lanes(CFG);

  // Lane classes of the bytes that leave, one lane per kept byte
  logic [Lanes-1:0] e4m3_overflow;
  logic [Lanes-1:0] e5m2_overflow;
  logic [Lanes-1:0] e4m3_subnormal;
  logic [Lanes-1:0] e5m2_subnormal;
  logic [Lanes-1:0] e4m3_nan;
  logic [Lanes-1:0] e5m2_nan;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [7:0] code;
      logic       kept;
      logic       finite;
      code = row_out[lane][7:0];
      kept = row_valid && row_keep[lane];
      finite = (row_in[lane*WORD_W+23+:8] != 8'hFF);
      e4m3_overflow[lane] = kept && (dtype == DT_FP8_E4M3) && finite && (code == 8'h7F);
      e5m2_overflow[lane] = kept && (dtype == DT_FP8_E5M2) && finite && (code[6:0] == 7'h7C);
      e4m3_subnormal[lane] = kept && (dtype == DT_FP8_E4M3) && (code[6:3] == '0) && (code[2:0] != '0);
      e5m2_subnormal[lane] = kept && (dtype == DT_FP8_E5M2) && (code[6:2] == '0) && (code[1:0] != '0);
      e4m3_nan[lane] = kept && (dtype == DT_FP8_E4M3) && (code == 8'h7F);
      e5m2_nan[lane] = kept && (dtype == DT_FP8_E5M2) && (code == 8'h7E);
    end
  end

  c_narrow_e4m3 :
  cover property (@(posedge clk) disable iff (!rst_n) row_valid && (dtype == DT_FP8_E4M3));
  c_narrow_e5m2 :
  cover property (@(posedge clk) disable iff (!rst_n) row_valid && (dtype == DT_FP8_E5M2));
  c_e4m3_overflow_nan :
  cover property (@(posedge clk) disable iff (!rst_n) |e4m3_overflow);
  c_e5m2_overflow_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) |e5m2_overflow);
  c_e4m3_subnormal_out :
  cover property (@(posedge clk) disable iff (!rst_n) |e4m3_subnormal);
  c_e5m2_subnormal_out :
  cover property (@(posedge clk) disable iff (!rst_n) |e5m2_subnormal);
  c_e4m3_nan_out :
  cover property (@(posedge clk) disable iff (!rst_n) |e4m3_nan);
  c_e5m2_nan_out :
  cover property (@(posedge clk) disable iff (!rst_n) |e5m2_nan);

  // An even last row leaves its beat with the high half empty
  logic odd_last_row;

  assign odd_last_row = row_valid && is_fp8(dtype) && row_last && !row_high;

  c_odd_last_row :
  cover property (@(posedge clk) disable iff (!rst_n) odd_last_row);

endmodule

bind sbr_result_builder sbr_cover_narrow #(
    .CFG(CFG)
) u_cover_narrow (
    .clk      (clk),
    .rst_n    (rst_n),
    .row_valid(chk_valid),
    .dtype    (chk_tag.dtype),
    .row_high (chk_tag.row[0]),
    .row_last (chk_tag.last),
    .row_keep (row_keep),
    .row_in   (rd_data),
    .row_out  (narrowed)
);
