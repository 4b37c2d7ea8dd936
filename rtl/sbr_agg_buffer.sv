// ============================================================================
// sbr_agg_buffer.sv : four-bank SECDED aggregation buffer
// ============================================================================

module sbr_agg_buffer
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG          = SBR_CFG,
    parameter type      buf_addr_t   = sbr_pkg::buf_addr_t,
    parameter type      err_inject_t = sbr_pkg::err_inject_t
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

    // Result builder read
    input  logic                                 res_rd_valid,
    input  buf_addr_t                            res_rd_addr,
    input  logic                                 res_rd_low_only,
    output logic      [dp_lanes(CFG)*WORD_W-1:0] res_rd_data,
    output logic      [       dp_lanes(CFG)-1:0] res_rd_sbe,
    output logic      [       dp_lanes(CFG)-1:0] res_rd_ded,

    // Replay reader
    input  logic                                 rep_rd_valid,
    input  buf_addr_t                            rep_rd_addr,
    input  logic                                 rep_rd_low_only,
    output logic      [dp_lanes(CFG)*WORD_W-1:0] rep_rd_data,
    output logic      [       dp_lanes(CFG)-1:0] rep_rd_sbe,
    output logic      [       dp_lanes(CFG)-1:0] rep_rd_ded,

    // Error injection
    input  err_inject_t err_inject,
    output logic        err_inject_used
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // One word is one datapath row, a double row at two streams
  localparam int Lanes = dp_lanes(CFG);
  localparam int RowLanes = lanes(CFG);
  localparam int Rows = dp_rows(CFG);
  localparam int Banks = 4;
  localparam int BankDepth = CFG.SLOTS * Rows / Banks;
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int RowBits = $clog2(Rows);
  localparam int BankAddrW = $clog2(BankDepth);
  localparam int CodeRowW = Lanes * CODE_W;
  localparam int SumW = Lanes * WORD_W;
  localparam int BitSelW = 6;

  // Lanes whose flags a low-only read keeps
  localparam logic [Lanes-1:0] LowLanes = {Lanes{1'b1}} >> (Lanes - RowLanes);

  typedef logic [1:0] bank_t;

  // Datapath row r of slot s sits in bank r mod 4 at word s * Rows/4 + r / 4
  // (four datapath rows per slot leave the slot number alone)
  function automatic logic [BankAddrW-1:0] bank_addr(buf_addr_t addr);
    return BankAddrW'({addr.slot[SlotBits-1:0], addr.row[RowBits-1:0]} >> 2);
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
  // Write encode and error injection
  // ==========================================================================

  logic                inject_go;
  logic [  CODE_W-1:0] inject_bits;
  logic [CodeRowW-1:0] wr_row;

  assign inject_go = rmw_wr_valid && err_inject.arm;
  assign err_inject_used = inject_go;

  // Equal bit numbers flip once; a number above 38 selects nothing
  always_comb begin
    for (int b = 0; b < CODE_W; b++) begin
      inject_bits[b] = (err_inject.bit_a == BitSelW'(b)) ||
          (err_inject.two_bits && (err_inject.bit_b == BitSelW'(b)));
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_encode
    logic [ WORD_W-1:0] data;
    logic [CHECK_W-1:0] check;
    logic               hit;

    assign data = rmw_wr_data[lane*WORD_W+:WORD_W];

    sbr_secded_enc u_enc (
        .data  (data),
        .poison(rmw_wr_poison[lane]),
        .check (check)
    );

    // Lanes past the reach of the lane field are never hit
    assign hit = inject_go && (32'(err_inject.lane) == lane);
    assign wr_row[lane*CODE_W+:CODE_W] = {check, data} ^ (hit ? inject_bits : '0);
  end

  // ==========================================================================
  // Bank requests
  // ==========================================================================

  bank_t                rmw_rd_bank;
  bank_t                rmw_wr_bank;
  bank_t                res_rd_bank;
  bank_t                rep_rd_bank;
  logic  [   Banks-1:0] bank_rmw_rd;
  logic  [   Banks-1:0] bank_res_rd;
  logic  [   Banks-1:0] bank_rep_rd;
  logic  [   Banks-1:0] bank_wr;
  logic  [   Banks-1:0] macro_en;
  logic  [   Banks-1:0] macro_we;
  logic  [CodeRowW-1:0] bank_rdata  [Banks];

  assign rmw_rd_bank = rmw_rd_addr.row[1:0];
  assign rmw_wr_bank = rmw_wr_addr.row[1:0];
  assign res_rd_bank = res_rd_addr.row[1:0];
  assign rep_rd_bank = rep_rd_addr.row[1:0];

  for (genvar b = 0; b < Banks; b++) begin : g_request
    assign bank_rmw_rd[b] = rmw_rd_valid && (rmw_rd_bank == bank_t'(b));
    assign bank_res_rd[b] = res_rd_valid && (res_rd_bank == bank_t'(b));
    assign bank_rep_rd[b] = rep_rd_valid && (rep_rd_bank == bank_t'(b));
    assign bank_wr[b]     = rmw_wr_valid && (rmw_wr_bank == bank_t'(b));
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Every macro pin is driven straight from a flop of its bank. The macro
  // clock arrives well after the port clock, so a port that reached a pin
  // through logic would fail setup on reads and hold on writes.
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic                 access;
    logic [BankAddrW-1:0] next_addr;
    logic                 en_n;
    logic                 we_n;
    logic                 en;
    logic                 we;
    logic [BankAddrW-1:0] addr;
    logic [ CodeRowW-1:0] wdata;

    assign access = bank_rmw_rd[b] || bank_res_rd[b] || bank_rep_rd[b] || bank_wr[b];

    always_comb begin
      if (bank_wr[b]) begin
        next_addr = bank_addr(rmw_wr_addr);
      end else if (bank_res_rd[b]) begin
        next_addr = bank_addr(res_rd_addr);
      end else if (bank_rep_rd[b]) begin
        next_addr = bank_addr(rep_rd_addr);
      end else begin
        next_addr = bank_addr(rmw_rd_addr);
      end
    end

    // The ASAP7 reset flop has only an inverted output, so the enables are
    // stored active low and that output drives the pins with no inverter.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        en_n <= 1'b1;
        we_n <= 1'b1;
      end else begin
        en_n <= !access;
        we_n <= !bank_wr[b];
      end
    end

    assign en = !en_n;
    assign we = !we_n;

    // Address and row are read by the macro only with en, so they need no reset
    always_ff @(posedge clk) begin
      if (access) begin
        addr <= next_addr;
      end
      if (bank_wr[b]) begin
        wdata <= wr_row;
      end
    end

    assign macro_en[b] = en;
    assign macro_we[b] = we;

    // At two streams a bank is 1,024 words of 4,992 bits at full size, which
    // only the 256x256 macro holds without doubling the macro area
    sbr_ram_1p #(
        .WIDTH     (CodeRowW),
        .DEPTH     (BankDepth),
        .WIDE_MACRO(CFG.STREAMS > 1)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Read return
  // ==========================================================================

  // Bank and low-only flag of each read at the macro and at its return
  logic  rmw_macro_valid;
  logic  res_macro_valid;
  logic  rep_macro_valid;
  bank_t rmw_macro_bank;
  bank_t res_macro_bank;
  bank_t rep_macro_bank;
  logic  rmw_macro_low;
  logic  res_macro_low;
  logic  rep_macro_low;
  logic  rmw_return_valid;
  logic  res_return_valid;
  logic  rep_return_valid;
  bank_t rmw_return_bank;
  bank_t res_return_bank;
  bank_t rep_return_bank;
  logic  rmw_return_low;
  logic  res_return_low;
  logic  rep_return_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_macro_valid  <= 1'b0;
      res_macro_valid  <= 1'b0;
      rep_macro_valid  <= 1'b0;
      rmw_macro_bank   <= '0;
      res_macro_bank   <= '0;
      rep_macro_bank   <= '0;
      rmw_return_valid <= 1'b0;
      res_return_valid <= 1'b0;
      rep_return_valid <= 1'b0;
      rmw_return_bank  <= '0;
      res_return_bank  <= '0;
      rep_return_bank  <= '0;
      rmw_macro_low    <= 1'b0;
      res_macro_low    <= 1'b0;
      rep_macro_low    <= 1'b0;
      rmw_return_low   <= 1'b0;
      res_return_low   <= 1'b0;
      rep_return_low   <= 1'b0;
    end else begin
      rmw_macro_valid  <= rmw_rd_valid;
      res_macro_valid  <= res_rd_valid;
      rep_macro_valid  <= rep_rd_valid;
      rmw_return_valid <= rmw_macro_valid;
      res_return_valid <= res_macro_valid;
      rep_return_valid <= rep_macro_valid;
      if (rmw_rd_valid) begin
        rmw_macro_bank <= rmw_rd_bank;
        rmw_macro_low  <= rmw_rd_low_only;
      end
      if (res_rd_valid) begin
        res_macro_bank <= res_rd_bank;
        res_macro_low  <= res_rd_low_only;
      end
      if (rep_rd_valid) begin
        rep_macro_bank <= rep_rd_bank;
        rep_macro_low  <= rep_rd_low_only;
      end
      if (rmw_macro_valid) begin
        rmw_return_bank <= rmw_macro_bank;
        rmw_return_low  <= rmw_macro_low;
      end
      if (res_macro_valid) begin
        res_return_bank <= res_macro_bank;
        res_return_low  <= res_macro_low;
      end
      if (rep_macro_valid) begin
        rep_return_bank <= rep_macro_bank;
        rep_return_low  <= rep_macro_low;
      end
    end
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================

  logic [CodeRowW-1:0] rmw_row;
  logic [CodeRowW-1:0] res_row;
  logic [CodeRowW-1:0] rep_row;
  logic [    SumW-1:0] rmw_word;
  logic [    SumW-1:0] res_word;
  logic [    SumW-1:0] rep_word;
  logic [   Lanes-1:0] rmw_single;
  logic [   Lanes-1:0] rmw_double;
  logic [   Lanes-1:0] res_single;
  logic [   Lanes-1:0] res_double;
  logic [   Lanes-1:0] rep_single;
  logic [   Lanes-1:0] rep_double;

  assign rmw_row = bank_rdata[rmw_return_bank];
  assign res_row = bank_rdata[res_return_bank];
  assign rep_row = bank_rdata[rep_return_bank];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_decode
    sbr_secded_dec u_rmw_dec (
        .data_in     (rmw_row[lane*CODE_W+:WORD_W]),
        .check_in    (rmw_row[lane*CODE_W+WORD_W+:CHECK_W]),
        .data_out    (rmw_word[lane*WORD_W+:WORD_W]),
        .single_error(rmw_single[lane]),
        .double_error(rmw_double[lane])
    );

    sbr_secded_dec u_res_dec (
        .data_in     (res_row[lane*CODE_W+:WORD_W]),
        .check_in    (res_row[lane*CODE_W+WORD_W+:CHECK_W]),
        .data_out    (res_word[lane*WORD_W+:WORD_W]),
        .single_error(res_single[lane]),
        .double_error(res_double[lane])
    );

    sbr_secded_dec u_rep_dec (
        .data_in     (rep_row[lane*CODE_W+:WORD_W]),
        .check_in    (rep_row[lane*CODE_W+WORD_W+:CHECK_W]),
        .data_out    (rep_word[lane*WORD_W+:WORD_W]),
        .single_error(rep_single[lane]),
        .double_error(rep_double[lane])
    );
  end

  // ==========================================================================
  // Output flops
  // ==========================================================================

  // Flag masks: every lane of a returned read, or its low row alone. The
  // high row of a low-only read belongs to no element of the chunk, so its
  // check bits are never reported.
  logic [Lanes-1:0] rmw_flag_mask;
  logic [Lanes-1:0] res_flag_mask;
  logic [Lanes-1:0] rep_flag_mask;

  assign rmw_flag_mask = !rmw_return_valid ? '0 : rmw_return_low ? LowLanes : '1;
  assign res_flag_mask = !res_return_valid ? '0 : res_return_low ? LowLanes : '1;
  assign rep_flag_mask = !rep_return_valid ? '0 : rep_return_low ? LowLanes : '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_rd_sbe <= '0;
      rmw_rd_ded <= '0;
      res_rd_sbe <= '0;
      res_rd_ded <= '0;
      rep_rd_sbe <= '0;
      rep_rd_ded <= '0;
    end else begin
      rmw_rd_sbe <= rmw_single & rmw_flag_mask;
      rmw_rd_ded <= rmw_double & rmw_flag_mask;
      res_rd_sbe <= res_single & res_flag_mask;
      res_rd_ded <= res_double & res_flag_mask;
      rep_rd_sbe <= rep_single & rep_flag_mask;
      rep_rd_ded <= rep_double & rep_flag_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_return_valid) begin
      rmw_rd_data <= rmw_word;
    end
    if (res_return_valid) begin
      res_rd_data <= res_word;
    end
    if (rep_return_valid) begin
      rep_rd_data <= rep_word;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [Banks-1:0] bank_reads;
  logic [Banks-1:0] macro_rmw_rd;
  logic [Banks-1:0] macro_res_rd;
  logic [Banks-1:0] macro_rep_rd;
  logic [Banks-1:0] macro_reads;

  assign bank_reads = bank_rmw_rd | bank_res_rd | bank_rep_rd;

  // Read requests as they reach the macros, beside the real en and we
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      macro_rmw_rd <= '0;
      macro_res_rd <= '0;
      macro_rep_rd <= '0;
    end else begin
      macro_rmw_rd <= bank_rmw_rd;
      macro_res_rd <= bank_res_rd;
      macro_rep_rd <= bank_rep_rd;
    end
  end

  assign macro_reads = macro_rmw_rd | macro_res_rd | macro_rep_rd;

  /* verilator lint_off SYNCASYNCNET */
  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> phase == $past(phase) + 2'd1);

  // Port requests
  a_no_read_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_reads & bank_wr) == '0);

  a_no_read_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_rmw_rd & bank_res_rd) == '0 && (bank_rmw_rd & bank_rep_rd) == '0 &&
      (bank_res_rd & bank_rep_rd) == '0);

  a_rmw_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_rd_valid |-> rmw_rd_bank == phase);

  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_wr_valid |-> rmw_wr_bank == phase + RMW_WRITE_BANK);

  a_res_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_rd_valid |-> res_rd_bank == phase + RESULT_READ_BANK_A ||
      res_rd_bank == phase + RESULT_READ_BANK_B);

  a_rep_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_rd_valid |-> rep_rd_bank == phase + RESULT_READ_BANK_A ||
      rep_rd_bank == phase + RESULT_READ_BANK_B);

  a_rep_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_rd_valid |-> 32'(rep_rd_addr.slot) < CFG.SLOTS && 32'(rep_rd_addr.row) < Rows);

  a_rmw_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_rd_valid |-> 32'(rmw_rd_addr.slot) < CFG.SLOTS && 32'(rmw_rd_addr.row) < Rows);

  a_res_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_rd_valid |-> 32'(res_rd_addr.slot) < CFG.SLOTS && 32'(res_rd_addr.row) < Rows);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_wr_valid |-> 32'(rmw_wr_addr.slot) < CFG.SLOTS && 32'(rmw_wr_addr.row) < Rows);

  // Macro pins, where the phase has moved on by one
  a_macro_enable :
  assert property (@(posedge clk) disable iff (!rst_n) macro_en == (macro_reads | macro_we));

  a_macro_no_read_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) (macro_reads & macro_we) == '0);

  a_macro_no_read_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      (macro_rmw_rd & macro_res_rd) == '0 && (macro_rmw_rd & macro_rep_rd) == '0 &&
      (macro_res_rd & macro_rep_rd) == '0);

  a_macro_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(macro_we));

  for (genvar b = 0; b < Banks; b++) begin : g_macro_check
    a_macro_write_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_we[b] |-> bank_t'(b) == phase + RMW_WRITE_BANK - 2'd1);

    a_macro_rmw_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_rmw_rd[b] |-> bank_t'(b) == phase - 2'd1);

    a_macro_res_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_res_rd[b] |-> bank_t'(b) == phase + RESULT_READ_BANK_A - 2'd1 ||
        bank_t'(b) == phase + RESULT_READ_BANK_B - 2'd1);

    a_macro_rep_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_rep_rd[b] |-> bank_t'(b) == phase + RESULT_READ_BANK_A - 2'd1 ||
        bank_t'(b) == phase + RESULT_READ_BANK_B - 2'd1);
  end

  // Edges since reset, so that no $past reaches back across a short reset
  logic [RMW_LOOP-1:0] past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[RMW_LOOP-2:0], 1'b1};
    end
  end

  // Double rows: a write lands on the word its read took RMW_LOOP cycles
  // before, so it meets bank phase + RMW_WRITE_BANK with every row of a slot
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[RMW_LOOP-1] && rmw_wr_valid |-> $past(
      rmw_rd_valid, RMW_LOOP
  ) && rmw_wr_addr == $past(
      rmw_rd_addr, RMW_LOOP
  ));

  // Low-only reads exist at two streams only, and report nothing on the high row
  if (CFG.STREAMS == 1) begin : g_whole_reads
    a_no_low_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rmw_rd_valid && rmw_rd_low_only) && !(res_rd_valid && res_rd_low_only) &&
        !(rep_rd_valid && rep_rd_low_only));
  end

  a_rmw_low_only_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_return_valid && rmw_return_low |=> ((rmw_rd_sbe | rmw_rd_ded) & ~LowLanes) == '0);

  a_res_low_only_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_return_valid && res_return_low |=> ((res_rd_sbe | res_rd_ded) & ~LowLanes) == '0);

  a_rep_low_only_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_return_valid && rep_return_low |=> ((rep_rd_sbe | rep_rd_ded) & ~LowLanes) == '0);

  // Error injection
  a_inject_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) err_inject_used |-> rmw_wr_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
