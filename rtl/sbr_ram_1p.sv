// ============================================================================
// sbr_ram_1p.sv : one-port synchronous RAM wrapper
// ============================================================================

module sbr_ram_1p #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    // Offers the 256x256 macro to the mapping; behavioral builds ignore it
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit WIDE_MACRO = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int AddrW      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef SBR_ASAP7_MACROS

  sbr_macro_1p #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .WIDE_MACRO(WIDE_MACRO)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

`else

  // Behavioral array
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH));
`endif

endmodule
