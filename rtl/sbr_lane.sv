// ============================================================================
// sbr_lane.sv : one accumulator lane, sum, min and max
// ============================================================================

module sbr_lane
  import sbr_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  red_op_e              opcode,
    input  dtype_e               dtype,
    input  logic                 overwrite,
    input  logic    [WORD_W-1:0] stored,
    input  logic    [WORD_W-1:0] operand,
    input  logic                 poison_in,
    output logic                 out_valid,
    output logic    [WORD_W-1:0] result,
    output logic                 poison_out
);

  localparam int Stages = 4;
  localparam int HalfW = WORD_W / 2;
  localparam int ByteW = 8;
  localparam int Copies = WORD_W / ByteW;
  localparam logic [WORD_W-1:0] QuietNan = 32'h7FC0_0000;
  localparam logic [WORD_W-1:0] SignBit = 32'h8000_0000;

  // ==========================================================================
  // Floating-point sum
  // ==========================================================================

  logic              is_int;
  logic              use_adder;
  logic              adder_valid;
  logic [WORD_W-1:0] adder_result;

  assign is_int    = (dtype == DT_INT32);
  assign use_adder = !overwrite && (opcode == RED_SUM) && !is_int;

  sbr_fp32_add u_adder (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && use_adder),
      .a        (stored),
      .b        (operand),
      .out_valid(adder_valid),
      .result   (adder_result)
  );

  // ==========================================================================
  // Integer sum, min and max
  // ==========================================================================

  // Order keys: signed integers and non-NaN floats both become unsigned
  // compares, and -0 sorts below +0. The compare is split in halves, because
  // one 32-bit chain, as synthesis maps it in the full set of lanes, is too
  // slow for the forwarding loop.
  logic [WORD_W-1:0] key_stored;
  logic [WORD_W-1:0] key_operand;
  logic              upper_below;
  logic              upper_equal;
  logic              lower_below;
  logic              operand_below;
  logic              either_nan;
  logic [WORD_W-1:0] int_sum;
  logic [WORD_W-1:0] side_value;

  function automatic logic [WORD_W-1:0] order_key(logic [WORD_W-1:0] value, logic integer_type);
    if (integer_type || !value[31]) begin
      return value ^ SignBit;
    end
    return ~value;
  endfunction

  function automatic logic is_nan(logic [30:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != '0);
  endfunction

  assign key_stored    = order_key(stored, is_int);
  assign key_operand   = order_key(operand, is_int);
  assign upper_below   = key_operand[WORD_W-1:HalfW] < key_stored[WORD_W-1:HalfW];
  assign upper_equal   = key_operand[WORD_W-1:HalfW] == key_stored[WORD_W-1:HalfW];
  assign lower_below   = key_operand[HalfW-1:0] < key_stored[HalfW-1:0];
  assign operand_below = upper_below || (upper_equal && lower_below);
  assign either_nan    = !is_int && (is_nan(stored[30:0]) || is_nan(operand[30:0]));
  assign int_sum       = stored + operand;

  always_comb begin
    if (overwrite) begin
      side_value = (!is_int && is_nan(operand[30:0])) ? QuietNan : operand;
    end else if (opcode == RED_SUM) begin
      side_value = int_sum;
    end else if (either_nan) begin
      side_value = QuietNan;
    end else if (opcode == RED_MIN) begin
      side_value = operand_below ? operand : stored;
    end else begin
      side_value = operand_below ? stored : operand;
    end
  end

  // ==========================================================================
  // Delay match
  // ==========================================================================

  logic [Stages-1:0] valid_pipe;
  logic [Stages-1:0] poison_pipe;
  logic [Stages-2:0] adder_pipe;
  logic [Copies-1:0] adder_select;
  logic [      31:0] side_pipe    [Stages];

  // The valid and type-select flops are equal in every lane and are kept, because
  // Yosys would otherwise merge them into one flop that drives all lanes.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Stages-2:0], in_valid};
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (in_valid) begin
      adder_pipe[0] <= use_adder;
    end
    for (int i = 1; i < Stages - 1; i++) begin
      if (valid_pipe[i-1]) begin
        adder_pipe[i] <= adder_pipe[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_pipe <= '0;
    end else begin
      poison_pipe <= {poison_pipe[Stages-2:0], in_valid && poison_in};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      side_pipe[0] <= side_value;
    end
    for (int i = 1; i < Stages; i++) begin
      if (valid_pipe[i-1]) begin
        side_pipe[i] <= side_pipe[i-1];
      end
    end
  end

  // The type select follows the stage 4 registers, so a forwarded result
  // reaches the next stage 1 through one extra 2:1 mux. Its select is held in
  // one copy per byte, because a single flop driving all 32 bits is too slow
  // for the forwarding loop. These copies are the stage 4 type select, so the
  // adder_pipe chain ends at stage 3.
  assign out_valid  = valid_pipe[Stages-1];
  assign poison_out = poison_pipe[Stages-1];

  for (genvar copy = 0; copy < Copies; copy++) begin : g_select
    (* keep *)
    always_ff @(posedge clk) begin
      if (valid_pipe[Stages-2]) begin
        adder_select[copy] <= adder_pipe[Stages-2];
      end
    end

    assign result[copy*ByteW+:ByteW] = adder_select[copy] ? adder_result[copy*ByteW+:ByteW]
        : side_pipe[Stages-1][copy*ByteW+:ByteW];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_opcode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> opcode inside {RED_SUM, RED_MIN, RED_MAX});

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {opcode, dtype, overwrite, stored, operand, poison_in}
  ));

  a_adder_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      adder_valid |-> out_valid && adder_select[0]);

  a_adder_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && adder_select[0] |-> adder_valid);

  a_select_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> adder_select == {Copies{adder_select[0]}});

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(result));
`endif

endmodule
