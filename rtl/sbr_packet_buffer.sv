// ============================================================================
// sbr_packet_buffer.sv : one checked result packet for egress
// ============================================================================

module sbr_packet_buffer
  import sbr_pkg::*;
#(
    parameter  sbr_cfg_t CFG         = SBR_CFG,
    parameter  type      pkt_meta_t  = sbr_pkg::pkt_meta_t,
    parameter  type      tuser_out_t = sbr_pkg::tuser_out_t,
    parameter  type      beat_tag_t  = sbr_pkg::beat_tag_t,
    localparam int       Banks       = CFG.STREAMS,
    localparam int       BankBits    = $clog2(rows(CFG) / CFG.STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // Claim by a starting read
    input logic                   claim,
    input logic      [SLOT_W-1:0] claim_slot,
    input logic                   claim_new_result,
    input logic      [ GEN_W-1:0] claim_gen,
    input pkt_meta_t              claim_meta,

    // Meta read from the meta RAM, the cycle after the claim
    input logic                  meta_valid,
    input logic      [GEN_W-1:0] meta_gen,
    input pkt_meta_t             meta,

    // Narrowed beats, one write port per bank, and the check after the last
    input  logic      [          Banks-1:0] wr_valid,
    input  logic      [       BankBits-1:0] wr_row   [Banks],
    input  logic      [CFG.STREAM_BITS-1:0] wr_data  [Banks],
    input  logic                            finish,
    input  logic                            finish_ok,
    output logic                            free,
    output logic                            ready,
    output pkt_meta_t                       held_meta,

    // Beats to the stream that owns the packet
    output logic       [  CFG.STREAM_BITS-1:0] beat_data,
    output logic       [CFG.STREAM_BITS/8-1:0] beat_keep,
    output logic                               beat_last,
    output logic                               beat_skip,
    output tuser_out_t                         beat_user,
    output beat_tag_t                          beat_tag,
    input  logic                               beat_accept
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int DataW = CFG.STREAM_BITS;
  localparam int KeepW = CFG.STREAM_BITS / 8;
  localparam int Rows = rows(CFG);
  localparam int BeatW = $clog2(Rows + 1);
  localparam int BeatShift = $clog2(KeepW);

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_READY = 2'd2
  } buf_state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  buf_state_e              state;
  logic       [SLOT_W-1:0] slot;
  logic       [ GEN_W-1:0] gen;
  logic                    new_result;
  pkt_meta_t               held;
  logic       [ BeatW-1:0] beat;
  logic                    kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= BUF_FREE;
      slot       <= '0;
      gen        <= '0;
      new_result <= 1'b0;
      held       <= '0;
      beat       <= '0;
      kept       <= 1'b0;
    end else begin
      unique case (state)
        BUF_FREE: begin
          if (claim) begin
            state      <= BUF_FILL;
            slot       <= claim_slot;
            gen        <= claim_gen;
            new_result <= claim_new_result;
            held       <= claim_meta;
          end
        end
        BUF_FILL: begin
          if (meta_valid) begin
            gen  <= meta_gen;
            held <= meta;
          end
          if (finish) begin
            state <= BUF_READY;
            kept  <= finish_ok;
          end
        end
        BUF_READY: begin
          if (beat_accept) begin
            if (beat_last || beat_skip) begin
              state <= BUF_FREE;
              beat  <= '0;
            end else begin
              beat <= beat + 1'b1;
            end
          end
        end
        default: begin
          state <= BUF_FREE;
        end
      endcase
    end
  end

  // A failed read keeps its buffer until egress passes its place in the
  // packet order, because the order was fixed when the read started.
  assign free      = (state == BUF_FREE);
  assign ready     = (state == BUF_READY);
  assign beat_skip = ready && !kept;
  assign held_meta = held;

  // ==========================================================================
  // Row store
  // ==========================================================================

  // The row of next cycle's beat is read in every ready cycle. The stream
  // then never waits on the RAM and needs no output hold. Payload beat j
  // sits in bank j mod Banks.
  localparam int RowBits = $clog2(Rows);

  logic [  BeatW-1:0] next_beat;
  logic [RowBits-1:0] read_row;
  logic [  DataW-1:0] row_data;
  logic [  DataW-1:0] bank_data [Banks];
  logic               read_en;

  assign next_beat = beat + BeatW'(beat_accept);
  assign read_row  = (next_beat == '0) ? '0 : RowBits'(next_beat - 1'b1);
  assign read_en   = ready && kept;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    sbr_ram_1r1w #(
        .WIDTH(DataW),
        .DEPTH(Rows / Banks)
    ) u_rows (
        .clk    (clk),
        .rd_en  (read_en),
        .rd_addr(BankBits'(read_row >> (Banks - 1))),
        .rd_data(bank_data[bank]),
        .wr_en  (wr_valid[bank]),
        .wr_addr(wr_row[bank]),
        .wr_data(wr_data[bank])
    );
  end

  if (Banks == 1) begin : g_one_bank
    assign row_data = bank_data[0];
  end else begin : g_two_banks
    logic read_odd;

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_odd <= read_row[0];
      end
    end

    assign row_data = read_odd ? bank_data[1] : bank_data[0];
  end

  // ==========================================================================
  // Beat
  // ==========================================================================

  logic [  LEN_W-1:0] length_less_one;
  logic [  BeatW-1:0] last_beat;
  logic [BeatShift:0] last_bytes;
  logic [  KeepW-1:0] last_keep;

  assign length_less_one = held.length - 1'b1;
  assign last_beat       = BeatW'(length_less_one >> BeatShift) + 1'b1;
  assign last_bytes      = (BeatShift + 1)'(length_less_one[BeatShift-1:0]) + 1'b1;

  always_comb begin
    for (int byte_index = 0; byte_index < KeepW; byte_index++) begin
      last_keep[byte_index] = (byte_index < 32'(last_bytes));
    end
  end

  assign beat_last = (beat == last_beat);
  assign beat_data = (beat == '0) ? DataW'(make_hdr(held)) : row_data;
  assign beat_keep = (beat == last_beat) && (beat != '0) ? last_keep : '1;
  assign beat_user = make_tuser(held);

  always_comb begin
    beat_tag            = '0;
    beat_tag.slot       = slot;
    beat_tag.gen        = gen;
    beat_tag.new_result = new_result;
    beat_tag.group      = held.group;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == BUF_FREE) || (state == BUF_FILL) || (state == BUF_READY));

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> state == BUF_FREE);

  a_fill_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((wr_valid != '0) || finish || meta_valid) |-> state == BUF_FILL);

  a_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_accept |-> state == BUF_READY);

  a_beat_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state != BUF_READY |-> beat == '0);

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) state == BUF_READY |-> beat <= last_beat);

  a_skip_whole :
  assert property (@(posedge clk) disable iff (!rst_n) beat_skip |-> beat == '0);

  a_length_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == BUF_READY |-> (held.length != '0) && (32'(held.length) <= Rows * KeepW));
`endif

endmodule
