// ============================================================================
// sbr_widen.sv : 16-bit and FP8 operands widened to FP32
// ============================================================================

module sbr_widen
  import sbr_pkg::*;
(
    input  dtype_e              dtype,
    input  logic   [WORD_W-1:0] value_in,
    output logic   [WORD_W-1:0] value_out
);

  localparam int HalfFracW = 10;
  localparam int CountW = 4;
  localparam logic [7:0] HalfToSingleBias = 8'd112;
  localparam logic [7:0] E4m3ToSingleBias = 8'd120;
  localparam logic [31:0] QuietNan = 32'h7FC0_0000;

  // ==========================================================================
  // BF16
  // ==========================================================================

  logic [31:0] from_bf16;

  always_comb begin
    if ((value_in[14:7] == 8'hFF) && (value_in[6:0] != '0)) begin
      from_bf16 = QuietNan;
    end else begin
      from_bf16 = {value_in[15:0], 16'h0000};
    end
  end

  // ==========================================================================
  // FP16
  // ==========================================================================

  logic                 half_sign;
  logic [          4:0] half_exp;
  logic [HalfFracW-1:0] half_frac;

  assign {half_sign, half_exp, half_frac} = value_in[15:0];

  // Subnormal normalization
  logic [   CountW-1:0] lead_zeros;
  logic [HalfFracW-1:0] sub_frac;
  logic [          7:0] sub_exp;

  always_comb begin
    lead_zeros = '0;
    for (int i = 0; i < HalfFracW; i++) begin
      if (half_frac[i]) begin
        lead_zeros = CountW'(HalfFracW - 1 - i);
      end
    end
  end

  assign sub_frac = HalfFracW'({half_frac, 1'b0} << lead_zeros);
  assign sub_exp  = HalfToSingleBias - 8'(lead_zeros);

  logic [31:0] from_fp16;

  always_comb begin
    if (half_exp == '1) begin
      from_fp16 = (half_frac == '0) ? {half_sign, 8'hFF, 23'h0} : QuietNan;
    end else if (half_exp != '0) begin
      from_fp16 = {half_sign, 8'(half_exp) + HalfToSingleBias, half_frac, 13'h0};
    end else if (half_frac != '0) begin
      from_fp16 = {half_sign, sub_exp, sub_frac, 13'h0};
    end else begin
      from_fp16 = {half_sign, 31'h0};
    end
  end

  // ==========================================================================
  // FP8 E4M3
  // ==========================================================================

  logic       e4m3_sign;
  logic [3:0] e4m3_exp;
  logic [2:0] e4m3_frac;

  assign {e4m3_sign, e4m3_exp, e4m3_frac} = value_in[7:0];

  // Subnormal normalization
  logic [1:0] e4m3_lead_zeros;
  logic [2:0] e4m3_sub_frac;
  logic [7:0] e4m3_sub_exp;

  always_comb begin
    if (e4m3_frac[2]) begin
      e4m3_lead_zeros = 2'd0;
    end else if (e4m3_frac[1]) begin
      e4m3_lead_zeros = 2'd1;
    end else begin
      e4m3_lead_zeros = 2'd2;
    end
  end

  assign e4m3_sub_frac = 3'({e4m3_frac, 1'b0} << e4m3_lead_zeros);
  assign e4m3_sub_exp  = E4m3ToSingleBias - 8'(e4m3_lead_zeros);

  // E4M3 has no infinity, and S.1111.111 is its only NaN
  logic [31:0] from_e4m3;

  always_comb begin
    if ((e4m3_exp == '1) && (e4m3_frac == '1)) begin
      from_e4m3 = QuietNan;
    end else if (e4m3_exp != '0) begin
      from_e4m3 = {e4m3_sign, 8'(e4m3_exp) + E4m3ToSingleBias, e4m3_frac, 20'h0};
    end else if (e4m3_frac != '0) begin
      from_e4m3 = {e4m3_sign, e4m3_sub_exp, e4m3_sub_frac, 20'h0};
    end else begin
      from_e4m3 = {e4m3_sign, 31'h0};
    end
  end

  // ==========================================================================
  // FP8 E5M2
  // ==========================================================================

  logic       e5m2_sign;
  logic [4:0] e5m2_exp;
  logic [1:0] e5m2_frac;

  assign {e5m2_sign, e5m2_exp, e5m2_frac} = value_in[7:0];

  // Subnormal normalization, bias as FP16
  logic [1:0] e5m2_sub_frac;
  logic [7:0] e5m2_sub_exp;

  assign e5m2_sub_frac = e5m2_frac[1] ? {e5m2_frac[0], 1'b0} : 2'b00;
  assign e5m2_sub_exp  = e5m2_frac[1] ? HalfToSingleBias : HalfToSingleBias - 8'd1;

  logic [31:0] from_e5m2;

  always_comb begin
    if (e5m2_exp == '1) begin
      from_e5m2 = (e5m2_frac == '0) ? {e5m2_sign, 8'hFF, 23'h0} : QuietNan;
    end else if (e5m2_exp != '0) begin
      from_e5m2 = {e5m2_sign, 8'(e5m2_exp) + HalfToSingleBias, e5m2_frac, 21'h0};
    end else if (e5m2_frac != '0) begin
      from_e5m2 = {e5m2_sign, e5m2_sub_exp, e5m2_sub_frac, 21'h0};
    end else begin
      from_e5m2 = {e5m2_sign, 31'h0};
    end
  end

  // ==========================================================================
  // Select
  // ==========================================================================

  always_comb begin
    case (dtype)
      DT_BF16: value_out = from_bf16;
      DT_FP16: value_out = from_fp16;
      DT_FP8_E4M3: value_out = from_e4m3;
      DT_FP8_E5M2: value_out = from_e5m2;
      default: value_out = value_in;
    endcase
  end

endmodule
