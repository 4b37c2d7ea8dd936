// ============================================================================
// sbr_narrow.sv : FP32 results rounded to BF16, FP16 or FP8
// ============================================================================

module sbr_narrow
  import sbr_pkg::*;
(
    input  dtype_e              dtype,
    input  logic   [WORD_W-1:0] value_in,
    output logic   [WORD_W-1:0] value_out
);

  localparam logic [15:0] Bf16QuietNan = 16'h7FC0;
  localparam logic [15:0] Fp16QuietNan = 16'h7E00;
  localparam logic [14:0] Fp16Inf = 15'h7C00;
  localparam logic [7:0] HalfToSingleBias = 8'd112;
  localparam logic [7:0] HalfOverflowExp = 8'd143;
  localparam logic [7:0] HalfMinNormalExp = 8'd113;
  localparam int SubShiftW = 4;
  localparam int SubFrameW = 24 + 15;

  logic        sign;
  logic [ 7:0] exp;
  logic [22:0] frac;
  logic        is_nan;

  assign {sign, exp, frac} = value_in;
  assign is_nan            = (exp == 8'hFF) && (frac != '0);

  // ==========================================================================
  // BF16
  // ==========================================================================

  // A carry out of the fraction moves into the exponent, which turns the
  // largest finite values into infinity as round to nearest even requires.
  logic        bf16_round_up;
  logic [14:0] bf16_magnitude;
  logic [15:0] to_bf16;

  assign bf16_round_up  = value_in[15] && ((value_in[14:0] != '0) || value_in[16]);
  assign bf16_magnitude = value_in[30:16] + 15'(bf16_round_up);
  assign to_bf16        = is_nan ? Bf16QuietNan : {sign, bf16_magnitude};

  // ==========================================================================
  // FP16
  // ==========================================================================

  // Normal range
  logic [14:0] normal_base;
  logic        normal_round_up;

  assign normal_base     = {5'(exp - HalfToSingleBias), frac[22:13]};
  assign normal_round_up = frac[12] && ((frac[11:0] != '0) || frac[13]);

  // Subnormal range. The significand moves right by 112 - exp, and a shift
  // of 11 or more leaves only sticky bits.
  logic [          7:0] sub_distance;
  logic [SubShiftW-1:0] sub_shift;
  logic [SubFrameW-1:0] sub_frame;
  logic [         14:0] sub_base;
  logic                 sub_round_up;

  assign sub_distance = HalfToSingleBias - exp;
  assign sub_shift = (sub_distance[7:SubShiftW] != '0) ? '1 : sub_distance[SubShiftW-1:0];
  assign sub_frame = {exp != '0, frac, 15'h0} >> sub_shift;
  assign sub_base = {5'h00, sub_frame[SubFrameW-1-:10]};
  assign sub_round_up = sub_frame[SubFrameW-11]
      && ((sub_frame[SubFrameW-12:0] != '0) || sub_frame[SubFrameW-10]);

  // Shared increment
  logic        is_normal;
  logic [14:0] fp16_magnitude;
  logic [15:0] to_fp16;

  assign is_normal = (exp >= HalfMinNormalExp);
  assign fp16_magnitude = (is_normal ? normal_base : sub_base)
      + 15'(is_normal ? normal_round_up : sub_round_up);

  always_comb begin
    if (is_nan) begin
      to_fp16 = Fp16QuietNan;
    end else if (exp >= HalfOverflowExp) begin
      to_fp16 = {sign, Fp16Inf};
    end else begin
      to_fp16 = {sign, fp16_magnitude};
    end
  end

  // ==========================================================================
  // FP8
  // ==========================================================================

  // Only the few subnormal shifts that can round to a nonzero byte exist, one
  // per exponent, so synthesis cannot share one variable shifter with the FP16
  // path behind the type select. Overflow is decided beside the increment.
  localparam logic [7:0] E4m3ToSingleBias = 8'd120;
  localparam logic [7:0] E4m3MinNormalExp = 8'd121;
  localparam logic [7:0] E4m3TopExp = 8'd135;
  localparam logic [7:0] E5m2ToSingleBias = 8'd112;
  localparam logic [7:0] E5m2MinNormalExp = 8'd113;
  localparam logic [7:0] E5m2TopExp = 8'd142;
  localparam logic [7:0] E4m3Nan = 8'h7F;
  localparam logic [7:0] E5m2Nan = 8'h7E;
  localparam logic [6:0] E5m2Inf = 7'h7C;
  localparam int E4m3SubSteps = 4;
  localparam int E5m2SubSteps = 3;
  localparam int SignificandW = 24;
  localparam int E4m3FrameW = SignificandW + E4m3SubSteps;
  localparam int E5m2FrameW = SignificandW + E5m2SubSteps;

  // E4M3 normal range
  logic [6:0] e4m3_normal_base;
  logic       e4m3_normal_round_up;

  assign e4m3_normal_base     = {4'(exp - E4m3ToSingleBias), frac[22:20]};
  assign e4m3_normal_round_up = frac[19] && ((frac[18:0] != '0) || frac[20]);

  // E4M3 subnormal range
  logic [E4m3FrameW-1:0] e4m3_sub_frame;
  logic [           6:0] e4m3_sub_base;
  logic                  e4m3_sub_round_up;

  always_comb begin
    e4m3_sub_frame = '0;
    for (int step = 0; step < E4m3SubSteps; step++) begin
      if (exp == E4m3ToSingleBias - 8'(step)) begin
        e4m3_sub_frame = {1'b1, frac, 4'h0} >> step;
      end
    end
  end

  assign e4m3_sub_base = {4'h0, e4m3_sub_frame[E4m3FrameW-1-:3]};
  assign e4m3_sub_round_up = e4m3_sub_frame[E4m3FrameW-4]
      && ((e4m3_sub_frame[E4m3FrameW-5:0] != '0) || e4m3_sub_frame[E4m3FrameW-3]);

  // E4M3 result. Infinities land in the overflow case.
  logic       e4m3_is_normal;
  logic       e4m3_overflow;
  logic [6:0] e4m3_magnitude;
  logic [7:0] to_e4m3;

  assign e4m3_is_normal = (exp >= E4m3MinNormalExp);
  assign e4m3_overflow = (exp > E4m3TopExp) || ((exp == E4m3TopExp)
      && ((frac[22:20] == 3'b111) || ((frac[22:20] == 3'b110) && e4m3_normal_round_up)));
  assign e4m3_magnitude = (e4m3_is_normal ? e4m3_normal_base : e4m3_sub_base)
      + 7'(e4m3_is_normal ? e4m3_normal_round_up : e4m3_sub_round_up);
  assign to_e4m3 = (is_nan || e4m3_overflow) ? E4m3Nan : {sign, e4m3_magnitude};

  // E5M2 normal range
  logic [6:0] e5m2_normal_base;
  logic       e5m2_normal_round_up;

  assign e5m2_normal_base     = {5'(exp - E5m2ToSingleBias), frac[22:21]};
  assign e5m2_normal_round_up = frac[20] && ((frac[19:0] != '0) || frac[21]);

  // E5M2 subnormal range
  logic [E5m2FrameW-1:0] e5m2_sub_frame;
  logic [           6:0] e5m2_sub_base;
  logic                  e5m2_sub_round_up;

  always_comb begin
    e5m2_sub_frame = '0;
    for (int step = 0; step < E5m2SubSteps; step++) begin
      if (exp == E5m2ToSingleBias - 8'(step)) begin
        e5m2_sub_frame = {1'b1, frac, 3'h0} >> step;
      end
    end
  end

  assign e5m2_sub_base = {5'h00, e5m2_sub_frame[E5m2FrameW-1-:2]};
  assign e5m2_sub_round_up = e5m2_sub_frame[E5m2FrameW-3]
      && ((e5m2_sub_frame[E5m2FrameW-4:0] != '0) || e5m2_sub_frame[E5m2FrameW-2]);

  // E5M2 result
  logic       e5m2_is_normal;
  logic       e5m2_overflow;
  logic [6:0] e5m2_magnitude;
  logic [7:0] to_e5m2;

  assign e5m2_is_normal = (exp >= E5m2MinNormalExp);
  assign e5m2_overflow = (exp > E5m2TopExp)
      || ((exp == E5m2TopExp) && (frac[22:21] == 2'b11) && e5m2_normal_round_up);
  assign e5m2_magnitude = (e5m2_is_normal ? e5m2_normal_base : e5m2_sub_base)
      + 7'(e5m2_is_normal ? e5m2_normal_round_up : e5m2_sub_round_up);

  always_comb begin
    if (is_nan) begin
      to_e5m2 = E5m2Nan;
    end else if (e5m2_overflow) begin
      to_e5m2 = {sign, E5m2Inf};
    end else begin
      to_e5m2 = {sign, e5m2_magnitude};
    end
  end

  // ==========================================================================
  // Select
  // ==========================================================================

  always_comb begin
    case (dtype)
      DT_BF16: value_out = {16'h0000, to_bf16};
      DT_FP16: value_out = {16'h0000, to_fp16};
      DT_FP8_E4M3: value_out = WORD_W'(to_e4m3);
      DT_FP8_E5M2: value_out = WORD_W'(to_e5m2);
      default: value_out = value_in;
    endcase
  end

endmodule
