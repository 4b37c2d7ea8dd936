// ============================================================================
// sbr_accum_buffer_model.sv : behavioral double-row buffer for accumulator benches
// ============================================================================

module sbr_accum_buffer_model
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG        = SBR_CFG,
    parameter type      buf_addr_t = sbr_pkg::buf_addr_t
) (
    input  logic       clk,
    input  logic       rst_n,
    output logic [1:0] phase,

    // Accumulator read and write
    input  logic                                 rmw_rd_valid,
    input  buf_addr_t                            rmw_rd_addr,
    input  logic                                 rmw_rd_low_only,
    output logic      [dp_lanes(CFG)*WORD_W-1:0] rmw_rd_data,
    output logic      [       dp_lanes(CFG)-1:0] rmw_rd_sbe,
    output logic      [       dp_lanes(CFG)-1:0] rmw_rd_ded,
    input  logic                                 rmw_wr_valid,
    input  buf_addr_t                            rmw_wr_addr,
    input  logic      [dp_lanes(CFG)*WORD_W-1:0] rmw_wr_data,
    input  logic      [       dp_lanes(CFG)-1:0] rmw_wr_poison,

    // Parking reads
    input  logic                                 rep_rd_valid,
    input  buf_addr_t                            rep_rd_addr,
    input  logic                                 rep_rd_low_only,
    output logic      [dp_lanes(CFG)*WORD_W-1:0] rep_rd_data,
    output logic      [       dp_lanes(CFG)-1:0] rep_rd_sbe,
    output logic      [       dp_lanes(CFG)-1:0] rep_rd_ded,

    // Result reads, on any bank
    input  logic                                 res_rd_valid,
    input  buf_addr_t                            res_rd_addr,
    output logic      [dp_lanes(CFG)*WORD_W-1:0] res_rd_data,
    output logic      [       dp_lanes(CFG)-1:0] res_rd_ded,

    // Poison preset, outside the bank schedule
    input logic                          preset_valid,
    input buf_addr_t                     preset_addr,
    input logic      [dp_lanes(CFG)-1:0] preset_poison
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Lanes = dp_lanes(CFG);
  localparam int RowLanes = lanes(CFG);
  localparam int Rows = dp_rows(CFG);
  localparam int Words = CFG.SLOTS * Rows;
  localparam int SumW = Lanes * WORD_W;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
    logic              low_only;
  } access_t;

  function automatic int word_of(logic [SLOT_W-1:0] slot, logic [ROW_W-1:0] row);
    return int'(slot) * Rows + int'(row);
  endfunction

  // ==========================================================================
  // Phase
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 2'd1;
    end
  end

  // ==========================================================================
  // Storage, one cycle behind the port as at the macro
  // ==========================================================================

  logic      [ SumW-1:0] data           [Words];
  logic      [Lanes-1:0] poison         [Words];
  access_t               rmw_q;
  access_t               rep_q;
  access_t               res_q;
  logic      [ SumW-1:0] res_word;
  logic      [Lanes-1:0] res_flags;
  logic                  write_q;
  buf_addr_t             write_addr_q;
  logic      [ SumW-1:0] write_data_q;
  logic      [Lanes-1:0] write_poison_q;
  logic      [ SumW-1:0] rmw_word;
  logic      [Lanes-1:0] rmw_flags;
  logic      [ SumW-1:0] rep_word;
  logic      [Lanes-1:0] rep_flags;

  // High lanes of a low-only read report no error
  function automatic logic [Lanes-1:0] used_flags(logic [Lanes-1:0] flags, logic low_only);
    logic [Lanes-1:0] mask;
    mask = '1;
    if (low_only) begin
      mask = Lanes'({RowLanes{1'b1}});
    end
    return flags & mask;
  endfunction

  always_ff @(posedge clk) begin
    rmw_q          <= '{rmw_rd_valid, rmw_rd_addr.slot, rmw_rd_addr.row, rmw_rd_low_only};
    rep_q          <= '{rep_rd_valid, rep_rd_addr.slot, rep_rd_addr.row, rep_rd_low_only};
    res_q          <= '{res_rd_valid, res_rd_addr.slot, res_rd_addr.row, 1'b0};
    write_q        <= rmw_wr_valid;
    write_addr_q   <= rmw_wr_addr;
    write_data_q   <= rmw_wr_data;
    write_poison_q <= rmw_wr_poison;

    // macro read, then the decode register
    if (rmw_q.valid) begin
      rmw_word  <= data[word_of(rmw_q.slot, rmw_q.row)];
      rmw_flags <= used_flags(poison[word_of(rmw_q.slot, rmw_q.row)], rmw_q.low_only);
    end
    if (rep_q.valid) begin
      rep_word  <= data[word_of(rep_q.slot, rep_q.row)];
      rep_flags <= used_flags(poison[word_of(rep_q.slot, rep_q.row)], rep_q.low_only);
    end
    if (res_q.valid) begin
      res_word  <= data[word_of(res_q.slot, res_q.row)];
      res_flags <= poison[word_of(res_q.slot, res_q.row)];
    end
    rmw_rd_data <= rmw_word;
    res_rd_data <= res_word;
    res_rd_ded  <= res_flags;
    rmw_rd_ded  <= rmw_flags;
    rep_rd_data <= rep_word;
    rep_rd_ded  <= rep_flags;

    if (write_q) begin
      data[word_of(write_addr_q.slot, write_addr_q.row)]   <= write_data_q;
      poison[word_of(write_addr_q.slot, write_addr_q.row)] <= write_poison_q;
    end
    if (preset_valid) begin
      poison[word_of(preset_addr.slot, preset_addr.row)] <= preset_poison;
    end
  end

  assign rmw_rd_sbe = '0;
  assign rep_rd_sbe = '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_low_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_rd_low_only |-> rmw_rd_valid);

  a_no_bank_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_rd_valid && rep_rd_valid |-> rmw_rd_addr.row[1:0] != rep_rd_addr.row[1:0]);

endmodule
