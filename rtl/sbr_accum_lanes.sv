// ============================================================================
// sbr_accum_lanes.sv : accumulator operand, forwarding and lane datapath
// ============================================================================

module sbr_accum_lanes
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG = SBR_CFG
) (
    input logic clk,
    input logic rst_n,

    // Row taken for issue
    input logic                    take_issue,
    input logic                    take_high,
    input logic [dp_bits(CFG)-1:0] row_data,

    // Issue and macro stages
    input logic i_valid,
    input logic m_valid,

    // Decode stage
    input logic    d_valid,
    input red_op_e d_opcode,
    input dtype_e  d_dtype,
    input logic    d_overwrite,
    input logic    d_forward,
    input logic    d_pad,
    input logic    d_replay,
    input logic    d_park_late,

    // Lane input stage, from the buffer's output flops
    input logic [dp_lanes(CFG)*WORD_W-1:0] rd_data,
    input logic [       dp_lanes(CFG)-1:0] rd_ded,

    // Parked words, from the buffer's output flops one or two cycles early
    input  logic [dp_lanes(CFG)*WORD_W-1:0] park_data,
    input  logic [       dp_lanes(CFG)-1:0] park_sbe,
    input  logic [       dp_lanes(CFG)-1:0] park_ded,
    output logic [       dp_lanes(CFG)-1:0] x_park_sbe,
    output logic [       dp_lanes(CFG)-1:0] x_park_ded,

    // Lane output, written to the buffer
    output logic                            w_valid,
    output logic [dp_lanes(CFG)*WORD_W-1:0] w_data,
    output logic [       dp_lanes(CFG)-1:0] w_poison
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int Lanes = dp_lanes(CFG);
  localparam int DataW = dp_bits(CFG);
  localparam int RowLanes = lanes(CFG);
  localparam int WideLanes = RowLanes / 2;
  localparam int HalfW = 16;
  localparam int ByteW = 8;
  localparam int CopyLanes = 2;
  localparam int Copies = (Lanes + CopyLanes - 1) / CopyLanes;

  // Upper lanes of a 32-bit type carry no element, but the whole row is
  // written. An overwrite stores zero there and an accumulate combines with
  // the identity of the operation, so the word and its poison are kept.
  function automatic logic [WORD_W-1:0] idle_operand(red_op_e opcode, dtype_e dtype,
                                                     logic overwrite);
    logic is_int;
    is_int = (dtype == DT_INT32);
    if (overwrite) begin
      return '0;
    end
    case (opcode)
      RED_MIN: return is_int ? 32'h7FFF_FFFF : 32'h7F80_0000;
      RED_MAX: return is_int ? 32'h8000_0000 : 32'hFF80_0000;
      default: return is_int ? 32'h0000_0000 : 32'h8000_0000;
    endcase
  endfunction

  // ==========================================================================
  // Row data through issue, macro and decode
  // ==========================================================================

  logic [DataW-1:0] data_i;
  logic [DataW-1:0] data_m;
  logic [DataW-1:0] data_d;

  always_ff @(posedge clk) begin
    if (take_issue) begin
      data_i <= take_high ? DataW'(row_data[DataW-1:DataW/2]) : row_data;
    end
    if (i_valid) begin
      data_m <= data_i;
    end
    if (m_valid) begin
      data_d <= data_m;
    end
  end

  // ==========================================================================
  // Operand widening
  // ==========================================================================

  // An FP8 lane reads its own byte of the low half, where the take moved a high row
  logic              half_type;
  logic              byte_type;
  logic [WORD_W-1:0] idle_value;
  logic [WORD_W-1:0] operand_d  [Lanes];
  logic [WORD_W-1:0] operand_x  [Lanes];

  assign half_type  = is_half(d_dtype);
  assign byte_type  = is_fp8(d_dtype);
  assign idle_value = idle_operand(d_opcode, d_dtype, d_overwrite);

  // At two streams lanes RowLanes and up hold the high row of a double row,
  // whose 32-bit elements sit in the high half of the entry
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_operand
    localparam int RowLane = lane % RowLanes;
    localparam int WordBase = (lane / RowLanes) * CFG.STREAM_BITS + RowLane * WORD_W;

    logic [WORD_W-1:0] raw;

    if (RowLane < WideLanes) begin : g_wide
      always_comb begin
        if (byte_type) begin
          raw = WORD_W'(data_d[lane*ByteW+:ByteW]);
        end else if (half_type) begin
          raw = WORD_W'(data_d[lane*HalfW+:HalfW]);
        end else begin
          raw = data_d[WordBase+:WORD_W];
        end
      end
    end else begin : g_upper
      always_comb begin
        if (byte_type) begin
          raw = WORD_W'(data_d[lane*ByteW+:ByteW]);
        end else if (half_type) begin
          raw = WORD_W'(data_d[lane*HalfW+:HalfW]);
        end else begin
          raw = idle_value;
        end
      end
    end

    sbr_widen u_widen (
        .dtype    (d_dtype),
        .value_in (raw),
        .value_out(operand_d[lane])
    );
  end

  // ==========================================================================
  // Parked words
  // ==========================================================================

  // A parking read at offset A returns two cycles before its row's X stage
  // and one at offset B three, so the word waits one or two cycles here and
  // replaces the widened operand on the way into X. The widening and the
  // adder keep their own stages.
  typedef struct packed {
    logic [Lanes-1:0][WORD_W-1:0] data;
    logic [Lanes-1:0]             sbe;
    logic [Lanes-1:0]             ded;
  } parked_t;

  parked_t park_early;
  parked_t park_late;
  parked_t park_pick;

  always_ff @(posedge clk) begin
    park_early <= '{data: park_data, sbe: park_sbe, ded: park_ded};
    park_late  <= park_early;
  end

  assign park_pick = d_park_late ? park_late : park_early;

  always_ff @(posedge clk) begin
    if (d_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        operand_x[lane] <= d_replay ? park_pick.data[lane] : operand_d[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_park_sbe <= '0;
      x_park_ded <= '0;
    end else begin
      x_park_sbe <= (d_valid && d_replay) ? park_pick.sbe : '0;
      x_park_ded <= (d_valid && d_replay) ? park_pick.ded : '0;
    end
  end

  // ==========================================================================
  // Lane control copies
  // ==========================================================================

  // Every group of CopyLanes lanes takes its controls from its own registers.
  // The keep attribute stops synthesis from merging the equal copies back
  // into one register that drives every lane.
  typedef struct packed {
    logic    valid;
    red_op_e opcode;
    dtype_e  dtype;
    logic    overwrite;
    logic    forward;
    logic    pad;
  } lane_ctl_t;

  lane_ctl_t lane_ctl[Copies];

  for (genvar copy = 0; copy < Copies; copy++) begin : g_control
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_ctl[copy] <= '{
            valid: 1'b0,
            opcode: RED_SUM,
            dtype: DT_FP32,
            overwrite: 1'b0,
            forward: 1'b0,
            pad: 1'b0
        };
      end else begin
        lane_ctl[copy].valid <= d_valid;
        if (d_valid) begin
          lane_ctl[copy].opcode    <= d_opcode;
          lane_ctl[copy].dtype     <= d_dtype;
          lane_ctl[copy].overwrite <= d_overwrite;
          lane_ctl[copy].forward   <= d_forward;
          lane_ctl[copy].pad       <= d_pad;
        end
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [ Lanes-1:0] lane_valid;
  logic [WORD_W-1:0] lane_result[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int Copy = lane / CopyLanes;

    lane_ctl_t              ctl;
    logic      [WORD_W-1:0] stored;
    logic                   poison_in;

    assign ctl = lane_ctl[Copy];

    // The op four cycles ahead on this row has not written yet; its sum and
    // poison come straight from the lane output.
    assign stored = ctl.forward ? lane_result[lane] : rd_data[lane*WORD_W+:WORD_W];
    assign poison_in = ctl.pad || x_park_ded[lane] ||
        (!ctl.overwrite && (ctl.forward ? w_poison[lane] : rd_ded[lane]));

    sbr_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (ctl.valid),
        .opcode    (ctl.opcode),
        .dtype     (ctl.dtype),
        .overwrite (ctl.overwrite),
        .stored    (stored),
        .operand   (operand_x[lane]),
        .poison_in (poison_in),
        .out_valid (lane_valid[lane]),
        .result    (lane_result[lane]),
        .poison_out(w_poison[lane])
    );

    assign w_data[lane*WORD_W+:WORD_W] = lane_result[lane];
  end

  assign w_valid = lane_valid[0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid == '0 || lane_valid == '1);

  a_forward_from_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctl[0].valid && lane_ctl[0].forward |-> w_valid);

  a_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) lane_ctl.and() with (item == lane_ctl[0]));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
