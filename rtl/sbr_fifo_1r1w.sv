// ============================================================================
// sbr_fifo_1r1w.sv : show-ahead FIFO held in a 1R1W RAM
// ============================================================================

module sbr_fifo_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 8,
    localparam int PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ WIDTH-1:0] wdata,
    output logic              full,
    input  logic              pop,
    output logic [ WIDTH-1:0] rdata,
    output logic              empty,
    output logic [CountW-1:0] count
);

  logic             do_push;
  logic             do_pop;
  logic [ PtrW-1:0] rd_ptr;
  logic [ PtrW-1:0] wr_ptr;
  logic [ PtrW-1:0] rd_ptr_next;
  logic             ram_read;
  logic [WIDTH-1:0] ram_data;
  logic             bypass_load;
  logic             bypass_valid;
  logic [WIDTH-1:0] bypass_data;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign do_push     = push && !full;
  assign do_pop      = pop && !empty;
  assign rd_ptr_next = do_pop ? next_ptr(rd_ptr) : rd_ptr;

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      rd_ptr <= rd_ptr_next;
      count  <= count + CountW'(do_push) - CountW'(do_pop);
    end
  end

  assign full = (32'(count) == DEPTH);
  assign empty = (count == '0);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // The RAM output holds the head. A pop reads the next entry a cycle ahead,
  // so the head is shown in the cycle after the pop as from a flop array.
  assign ram_read = do_pop && (32'(count) > 1);

  sbr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_next),
      .rd_data(ram_data),
      .wr_en  (do_push),
      .wr_addr(wr_ptr),
      .wr_data(wdata)
  );

  // An entry pushed while it becomes the head cannot be read from the RAM
  // in time, so it is kept in the bypass register until the next pop.
  assign bypass_load = do_push && (count == CountW'(do_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid <= 1'b0;
    end else if (bypass_load) begin
      bypass_valid <= 1'b1;
    end else if (do_pop) begin
      bypass_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass_load) begin
      bypass_data <= wdata;
    end
  end

  assign rdata = bypass_valid ? bypass_data : ram_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_bypass_only_head :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_valid |-> !empty);

  a_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read && do_push |-> rd_ptr_next != wr_ptr);
`endif

endmodule
