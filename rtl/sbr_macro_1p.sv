// ============================================================================
// sbr_macro_1p.sv : one-port RAM tiled onto ASAP7 fakeram macros
// ============================================================================

module sbr_macro_1p #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    parameter  bit WIDE_MACRO = 1'b0,
    localparam int AddrW      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  // Arrays up to this size stay in flops, as the flow refuses larger memories
  localparam int FlopBitsMax = 4096;

  // Candidates, in order of preference on equal cost
  localparam int Kinds = 8;
  localparam int KindDepth[Kinds] = '{2048, 256, 256, 64, 64, 64, 64, 256};
  localparam int KindWidth[Kinds] = '{39, 34, 32, 256, 28, 25, 21, 256};

  // Footprint in um2 including a 2 um placement halo on every side
  localparam int KindCost[Kinds] = '{4151, 595, 569, 1892, 186, 171, 145, 3278};

  // The 256x256 macro is offered only where the caller asks for it. It is the
  // smallest fit for every buffer bank, and the one-stream banks keep the
  // macros their layouts were signed off with.
  localparam bit KindWide[Kinds] = '{0, 0, 0, 0, 0, 0, 0, 1};

  function automatic int cheapest_kind();
    int best;
    int best_cost;
    best = 0;
    best_cost = 0;
    for (int kind = 0; kind < Kinds; kind++) begin
      int cost;
      cost = ((DEPTH + KindDepth[kind] - 1) / KindDepth[kind]) *
          ((WIDTH + KindWidth[kind] - 1) / KindWidth[kind]) * KindCost[kind];
      if ((WIDE_MACRO || !KindWide[kind]) && (kind == 0 || cost < best_cost)) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit UseFlops = (WIDTH * DEPTH <= FlopBitsMax);
  localparam int Kind = cheapest_kind();
  localparam int MacroDepth = KindDepth[Kind];
  localparam int MacroWidth = KindWidth[Kind];
  localparam int MacroAddrW = $clog2(MacroDepth);
  localparam int Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int PaddedW = Columns * MacroWidth;

  if (UseFlops) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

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

  end else begin : g_macros

    // ========================================================================
    // Macro array
    // ========================================================================

    logic [MacroAddrW-1:0] macro_addr;
    logic [     BankW-1:0] bank;
    logic [   PaddedW-1:0] macro_wdata;

    // Padding columns above WIDTH are written with zeros and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PaddedW-1:0] bank_rdata  [Banks];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (AddrW > MacroAddrW) begin : g_split
      assign macro_addr = addr[MacroAddrW-1:0];
      assign bank       = BankW'(addr[AddrW-1:MacroAddrW]);
    end else begin : g_single
      assign macro_addr = MacroAddrW'(addr);
      assign bank       = '0;
    end

    assign macro_wdata = PaddedW'(wdata);

    // Read mux
    if (Banks > 1) begin : g_read_mux
      logic [BankW-1:0] read_bank;

      // Select follows the macro access, so the output holds with the macros
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_bank <= bank;
        end
      end

      assign rdata = bank_rdata[read_bank][WIDTH-1:0];
    end else begin : g_no_mux
      assign rdata = bank_rdata[0][WIDTH-1:0];
    end

    // Tiles
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic ce;

      assign ce = en && (bank == BankW'(b));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = macro_wdata[c*MacroWidth+:MacroWidth];
        assign bank_rdata[b][c*MacroWidth+:MacroWidth] = rd;

        case (Kind)
          0: begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial assert (WIDTH > 0 && DEPTH > 0);
`endif

endmodule
