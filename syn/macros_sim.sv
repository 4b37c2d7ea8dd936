// ============================================================================
// macros_sim.sv : simulation models of the ASAP7 fake macros
// ============================================================================

// The models carry the platform's macro names, so no module matches the file
/* verilator lint_off DECLFILENAME */

// ============================================================================
// One-port RAM core
// ============================================================================

// Read data changes only on a read and holds through writes and idle
// cycles. A write does not pass its data through to rd_out.
module sbr_sim_fakeram #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 32,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Bit cells hold 0 or 1, never X. Words that were never written, or that
  // a write under unknown control may have hit, get arbitrary known bits,
  // because logic that ignores such a word still passes an X in it to the
  // outputs under gate-level X pessimism.
  function automatic logic [WIDTH-1:0] arbitrary_word();
    return WIDTH'({((WIDTH + 31) / 32) {$urandom}});
  endfunction

  initial foreach (mem[word]) mem[word] = arbitrary_word();

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      // Unknown control: the read data is lost and so is every word it may have hit
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int word = 0; word < DEPTH; word++) begin
          mem[word] <= arbitrary_word();
        end
      end
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// ============================================================================
// 1R1W register file core
// ============================================================================

// A read and a write of one address in the same cycle return the old word.
module sbr_sim_fakeregfile #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 64,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Arbitrary known bits, as in the one-port core
  function automatic logic [WIDTH-1:0] arbitrary_word();
    return WIDTH'({((WIDTH + 31) / 32) {$urandom}});
  endfunction

  initial foreach (mem[word]) mem[word] = arbitrary_word();

  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= arbitrary_word();
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

// ============================================================================
// fakeram7 one-port macros
// ============================================================================

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(64),
      .WIDTH(25)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  sbr_sim_fakeram #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

// ============================================================================
// fakeregfile 1R1W macros
// ============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  sbr_sim_fakeregfile #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_core (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  sbr_sim_fakeregfile #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_core (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  sbr_sim_fakeregfile #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_core (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
