// ============================================================================
// sbr_cover_lane.sv : special operand cover points of one lane
// ============================================================================

module sbr_cover_lane
  import sbr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input red_op_e              opcode,
    input dtype_e               dtype,
    input logic                 overwrite,
    input logic    [WORD_W-1:0] stored,
    input logic    [WORD_W-1:0] operand
);

  // Operand classes after widening
  logic float_in;
  logic nan_in;
  logic infinity_in;
  logic negative_zero_in;

  assign float_in         = in_valid && (dtype != DT_INT32);
  assign nan_in           = float_in && (operand[30:23] == 8'hFF) && (operand[22:0] != '0);
  assign infinity_in      = float_in && (operand[30:0] == 31'h7F80_0000);
  assign negative_zero_in = float_in && (operand == 32'h8000_0000);

  c_nan_fp32           : cover property (@(posedge clk) disable iff (!rst_n) nan_in && (dtype == DT_FP32));
  c_nan_bf16           : cover property (@(posedge clk) disable iff (!rst_n) nan_in && (dtype == DT_BF16));
  c_nan_fp16           : cover property (@(posedge clk) disable iff (!rst_n) nan_in && (dtype == DT_FP16));
  c_infinity_fp32      : cover property (@(posedge clk) disable iff (!rst_n) infinity_in && (dtype == DT_FP32));
  c_infinity_bf16      : cover property (@(posedge clk) disable iff (!rst_n) infinity_in && (dtype == DT_BF16));
  c_infinity_fp16      : cover property (@(posedge clk) disable iff (!rst_n) infinity_in && (dtype == DT_FP16));
  c_negative_zero_fp32 : cover property (@(posedge clk) disable iff (!rst_n) negative_zero_in && (dtype == DT_FP32));
  c_negative_zero_bf16 : cover property (@(posedge clk) disable iff (!rst_n) negative_zero_in && (dtype == DT_BF16));
  c_negative_zero_fp16 : cover property (@(posedge clk) disable iff (!rst_n) negative_zero_in && (dtype == DT_FP16));

  // FP8 inputs, classed by the exponent that exact widening gives them
  logic fp8_e4m3_in;
  logic fp8_e5m2_in;
  logic e4m3_subnormal_in;
  logic e5m2_subnormal_in;

  assign fp8_e4m3_in       = in_valid && (dtype == DT_FP8_E4M3);
  assign fp8_e5m2_in       = in_valid && (dtype == DT_FP8_E5M2);
  assign e4m3_subnormal_in = fp8_e4m3_in && (operand[30:23] inside {[8'd118 : 8'd120]});
  assign e5m2_subnormal_in = fp8_e5m2_in && (operand[30:23] inside {[8'd111 : 8'd112]});

  c_sum_e4m3           : cover property (@(posedge clk) disable iff (!rst_n) fp8_e4m3_in && !overwrite && (opcode == RED_SUM));
  c_min_e4m3           : cover property (@(posedge clk) disable iff (!rst_n) fp8_e4m3_in && !overwrite && (opcode == RED_MIN));
  c_max_e4m3           : cover property (@(posedge clk) disable iff (!rst_n) fp8_e4m3_in && !overwrite && (opcode == RED_MAX));
  c_sum_e5m2           : cover property (@(posedge clk) disable iff (!rst_n) fp8_e5m2_in && !overwrite && (opcode == RED_SUM));
  c_min_e5m2           : cover property (@(posedge clk) disable iff (!rst_n) fp8_e5m2_in && !overwrite && (opcode == RED_MIN));
  c_max_e5m2           : cover property (@(posedge clk) disable iff (!rst_n) fp8_e5m2_in && !overwrite && (opcode == RED_MAX));
  c_subnormal_e4m3     : cover property (@(posedge clk) disable iff (!rst_n) e4m3_subnormal_in);
  c_subnormal_e5m2     : cover property (@(posedge clk) disable iff (!rst_n) e5m2_subnormal_in);
  c_nan_e4m3           : cover property (@(posedge clk) disable iff (!rst_n) nan_in && fp8_e4m3_in);
  c_nan_e5m2           : cover property (@(posedge clk) disable iff (!rst_n) nan_in && fp8_e5m2_in);
  c_infinity_e5m2      : cover property (@(posedge clk) disable iff (!rst_n) infinity_in && fp8_e5m2_in);

  // Infinities of opposite sign meet in a sum
  c_infinity_difference : cover property (@(posedge clk) disable iff (!rst_n)
      infinity_in && !overwrite && (opcode == RED_SUM) && (stored[30:0] == 31'h7F80_0000) &&
      (stored[31] != operand[31]));

  // INT32 sum wraps
  logic        int_add;
  logic [31:0] int_sum;

  assign int_add = in_valid && (dtype == DT_INT32) && (opcode == RED_SUM) && !overwrite;
  assign int_sum = stored + operand;

  c_int32_overflow_positive : cover property (@(posedge clk) disable iff (!rst_n)
      int_add && !stored[31] && !operand[31] && int_sum[31]);
  c_int32_overflow_negative : cover property (@(posedge clk) disable iff (!rst_n)
      int_add && stored[31] && operand[31] && !int_sum[31]);

endmodule

bind sbr_lane sbr_cover_lane u_cover_lane (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .opcode   (opcode),
    .dtype    (dtype),
    .overwrite(overwrite),
    .stored   (stored),
    .operand  (operand)
);
