// ============================================================================
// sbr_result_builder.sv : slot reads, narrowing and result packets
// ============================================================================

module sbr_result_builder
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG         = SBR_CFG,
    parameter type      decision_t  = sbr_pkg::decision_t,
    parameter type      pending_t   = sbr_pkg::pending_t,
    parameter type      copy_req_t  = sbr_pkg::copy_req_t,
    parameter type      pkt_meta_t  = sbr_pkg::pkt_meta_t,
    parameter type      slot_ref_t  = sbr_pkg::slot_ref_t,
    parameter type      buf_addr_t  = sbr_pkg::buf_addr_t,
    parameter type      tuser_out_t = sbr_pkg::tuser_out_t,
    parameter type      beat_tag_t  = sbr_pkg::beat_tag_t,
    parameter type      cnt_evt_t   = sbr_pkg::cnt_evt_t
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      1:0] phase,
    input logic [GEN_W-1:0] slot_gen[CFG.SLOTS],

    // Result read offsets held by the replay reader and by this builder
    input  logic [1:0] rep_offset_held,
    input  logic       rep_offset_want,
    output logic [1:0] bld_offset_held,

    // Releases, decisions, completed results and copy requests
    input  logic                   release_valid,
    input  logic      [SLOT_W-1:0] release_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the accept, overwrite, slot and packet kind of a decision are used
    input  logic                   dec_valid,
    input  decision_t              dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   pend_valid,
    input  pending_t               pend,
    input  logic                   copy_valid,
    output logic                   copy_ready,
    input  copy_req_t              copy_in,
    output logic                   copy_done,

    // Buffer read port
    output logic                                 rd_valid,
    output buf_addr_t                            rd_addr,
    output logic                                 rd_low_only,
    input  logic      [dp_lanes(CFG)*WORD_W-1:0] rd_data,
    input  logic      [       dp_lanes(CFG)-1:0] rd_sbe,
    input  logic      [       dp_lanes(CFG)-1:0] rd_ded,

    // Class grants from egress
    output logic res_backlog,
    output logic cpy_backlog,
    input  logic grant_result,
    input  logic grant_copy,
    output logic read_start,

    // Packet presented in read order, bound to a stream by its first beat
    output logic                                                pkt_valid,
    output logic                                                pkt_skip,
    output beat_tag_t                                           pkt_tag,
    input  logic                                                pkt_drop,
    input  logic       [CFG.STREAMS-1:0]                        stream_busy,
    input  logic       [CFG.STREAMS-1:0]                        beat_pull,
    output logic       [CFG.STREAMS-1:0][  CFG.STREAM_BITS-1:0] beat_data,
    output logic       [CFG.STREAMS-1:0][CFG.STREAM_BITS/8-1:0] beat_keep,
    output logic       [CFG.STREAMS-1:0]                        beat_last,
    output tuser_out_t                                          beat_user  [CFG.STREAMS],
    output beat_tag_t                                           beat_tag   [CFG.STREAMS],

    // Errors
    output logic      poison_valid,
    input  logic      poison_ready,
    output slot_ref_t poison_ref,
    output logic      notify_valid,
    output pkt_meta_t notify,
    input  logic      evt_room,
    output logic      evt_valid,
    output cnt_evt_t  evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Lanes = lanes(CFG);
  localparam int Streams = CFG.STREAMS;
  localparam int DpLanes = dp_lanes(CFG);
  localparam int DpRows = dp_rows(CFG);
  localparam int Rows = rows(CFG);
  localparam int DataW = CFG.STREAM_BITS;
  localparam int KeepW = CFG.STREAM_BITS / 8;
  localparam int ByteW = 8;
  localparam int HalfW = 16;
  localparam int SlotBits = $clog2(CFG.SLOTS);
  localparam int BankBits = $clog2(DpRows);
  localparam int BeatShift = $clog2(KeepW);
  localparam int RowBytesW = BeatShift + 1;
  localparam int Buffers = packet_buffers(CFG);
  localparam int BufW = $clog2(Buffers);
  localparam int WordCountW = $clog2(Rows * Lanes + 1);
  localparam int OpenW = 3;

  localparam logic [1:0] HeldA = 2'b01;
  localparam logic [1:0] HeldB = 2'b10;

  typedef struct packed {
    logic [BufW-1:0]      buf_index;
    logic [ROW_W-1:0]     row;
    logic                 first;
    logic                 last;
    logic                 low_only;
    logic [RowBytesW-1:0] row_bytes;
    dtype_e               dtype;
    logic [SLOT_W-1:0]    slot;
    logic [GEN_W-1:0]     gen;
    logic                 new_result;
    logic                 identity;
    logic                 resend;
  } row_tag_t;

  // Balanced adder tree, so the count costs about one add of delay
  function automatic logic [WordCountW-1:0] count_words(logic [DpLanes-1:0] flags);
    logic [WordCountW-1:0] node[2*DpLanes-1];
    for (int i = 0; i < DpLanes; i++) begin
      node[DpLanes-1+i] = WordCountW'(flags[i]);
    end
    for (int i = DpLanes - 2; i >= 0; i--) begin
      node[i] = node[2*i+1] + node[2*i+2];
    end
    return node[0];
  endfunction

  // ==========================================================================
  // Pending results
  // ==========================================================================

  logic                      any_pending;
  logic                      cand_valid;
  logic                      cand_take;
  logic      [   SLOT_W-1:0] cand_slot;
  logic                      cand_meta_known;
  logic      [    GEN_W-1:0] cand_gen;
  pkt_meta_t                 cand_meta;
  logic      [    GEN_W-1:0] stored_gen;
  pkt_meta_t                 stored_meta;
  logic                      lookup_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The start checks the held copy's generation, and the rows use the rest
  copy_req_t                 copy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [CFG.SLOTS-1:0] result_held;

  sbr_result_pick #(
      .CFG       (CFG),
      .pending_t (pending_t),
      .pkt_meta_t(pkt_meta_t)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_gen       (slot_gen),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .pend_valid     (pend_valid),
      .pend           (pend),
      .any_pending    (any_pending),
      .cand_valid     (cand_valid),
      .cand_take      (cand_take),
      .cand_slot      (cand_slot),
      .cand_meta_known(cand_meta_known),
      .cand_gen       (cand_gen),
      .cand_meta      (cand_meta),
      .lookup_valid   (lookup_valid),
      .lookup_slot    (copy.slot),
      .stored_gen     (stored_gen),
      .stored_meta    (stored_meta),
      .result_held    (result_held)
  );

  // ==========================================================================
  // Read start
  // ==========================================================================

  logic                    buf_free_any;
  logic      [   BufW-1:0] free_index;

  logic                    rd_active;
  logic      [  ROW_W-1:0] rd_row;
  logic      [  ROW_W-1:0] rd_last_row;
  logic      [ SLOT_W-1:0] rd_slot;
  logic      [   BufW-1:0] rd_buf;
  logic                    rd_known;
  logic      [  GEN_W-1:0] rd_gen;
  logic      [  LEN_W-1:0] rd_length;
  dtype_e                  rd_dtype;
  logic                    rd_new_result;
  logic                    rd_resend;
  logic      [GROUP_W-1:0] rd_group;
  logic      [  SEQ_W-1:0] rd_seq;
  logic                    rd_identity;
  logic                    rd_odd;
  logic                    issue_final;
  logic      [  OpenW-1:0] checks_open;

  logic                    room;
  logic                    start_room;
  logic                    port_free;
  logic                    go_copy;
  logic                    go_new;
  logic                    go;
  logic      [ SLOT_W-1:0] go_slot;
  logic      [  GEN_W-1:0] go_gen;
  logic                    go_known;
  pkt_meta_t               go_meta;

  // Egress grants at most one class, so the read order is the packet order
  assign start_room = buf_free_any && room;
  assign port_free  = !rd_active || issue_final;

  sbr_result_start #(
      .CFG       (CFG),
      .copy_req_t(copy_req_t),
      .pkt_meta_t(pkt_meta_t)
  ) u_start (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .slot_gen       (slot_gen),
      .rep_offset_held(rep_offset_held),
      .rep_offset_want(rep_offset_want),
      .bld_offset_held(bld_offset_held),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy_in        (copy_in),
      .copy_done      (copy_done),
      .copy           (copy),
      .any_pending    (any_pending),
      .cand_valid     (cand_valid),
      .cand_take      (cand_take),
      .cand_slot      (cand_slot),
      .cand_meta_known(cand_meta_known),
      .cand_gen       (cand_gen),
      .cand_meta      (cand_meta),
      .lookup_valid   (lookup_valid),
      .res_backlog    (res_backlog),
      .cpy_backlog    (cpy_backlog),
      .grant_result   (grant_result),
      .grant_copy     (grant_copy),
      .read_start     (read_start),
      .buffer_room    (start_room),
      .port_free      (port_free),
      .read_end       (issue_final),
      .go             (go),
      .go_copy        (go_copy),
      .go_new         (go_new),
      .go_slot        (go_slot),
      .go_gen         (go_gen),
      .go_known       (go_known),
      .go_meta        (go_meta)
  );

  // ==========================================================================
  // Row issue
  // ==========================================================================

  // A picked slot's meta comes out of the meta RAM with its first row
  logic                     meta_arrives;
  logic     [    GEN_W-1:0] issue_gen;
  logic     [    LEN_W-1:0] issue_length;
  dtype_e                   issue_dtype;
  logic     [    ROW_W-1:0] issue_last_row;
  logic     [    ROW_W-1:0] start_last_row;
  logic     [    ROW_W-1:0] meta_last_row;
  logic                     start_low_only;
  logic                     meta_low_only;
  logic                     issue_odd;
  logic                     meta_one_row;
  logic     [RowBytesW-1:0] issue_last_bytes;
  logic                     identity_now;
  logic                     issue_identity;
  row_tag_t                 issue_tag;

  assign meta_arrives = rd_active && !rd_known;
  assign issue_gen = meta_arrives ? stored_gen : rd_gen;
  assign issue_length = meta_arrives ? stored_meta.length : rd_length;
  assign issue_dtype = meta_arrives ? stored_meta.dtype : rd_dtype;
  // The meta arrives only with row 0, so a one-row packet is found by a
  // length compare and the row count stays off the path to read_start.
  assign issue_last_row = meta_arrives ? meta_last_row : rd_last_row;
  assign issue_final = rd_active && (meta_arrives ? meta_one_row : (rd_row == rd_last_row));
  assign issue_odd = meta_arrives ? meta_low_only : rd_odd;

  // A copy or re-send must name the chunk whose result the slot holds. The
  // stored identity comes out of the meta RAM with row 0.
  assign identity_now = (stored_gen == rd_gen) && (stored_meta.group == rd_group) &&
      (stored_meta.seq == rd_seq);
  assign issue_identity = rd_new_result || ((rd_row == '0) ? identity_now : rd_identity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active     <= 1'b0;
      rd_row        <= '0;
      rd_last_row   <= '0;
      rd_slot       <= '0;
      rd_buf        <= '0;
      rd_known      <= 1'b0;
      rd_gen        <= '0;
      rd_length     <= '0;
      rd_dtype      <= DT_FP32;
      rd_new_result <= 1'b0;
      rd_resend     <= 1'b0;
      rd_group      <= '0;
      rd_seq        <= '0;
      rd_identity   <= 1'b0;
      rd_odd        <= 1'b0;
    end else if (go) begin
      rd_active     <= 1'b1;
      rd_row        <= '0;
      rd_last_row   <= start_last_row;
      rd_odd        <= start_low_only;
      rd_slot       <= go_slot;
      rd_buf        <= free_index;
      rd_known      <= go_known;
      rd_gen        <= go_gen;
      rd_length     <= go_meta.length;
      rd_dtype      <= go_meta.dtype;
      rd_new_result <= go_new;
      rd_resend     <= go_copy && (copy.meta.kind == PK_UP_RESEND);
      rd_group      <= copy.meta.group;
      rd_seq        <= copy.meta.seq;
    end else if (rd_active) begin
      rd_row      <= rd_row + 1'b1;
      rd_identity <= issue_identity;
      rd_known    <= 1'b1;
      rd_gen      <= issue_gen;
      rd_length   <= issue_length;
      rd_dtype    <= issue_dtype;
      rd_last_row <= issue_last_row;
      rd_odd      <= issue_odd;
      if (issue_final) begin
        rd_active <= 1'b0;
      end
    end
  end

  // The high row of an odd packet's last double row belongs to no element
  assign rd_valid    = rd_active;
  assign rd_addr     = '{slot: rd_slot, row: rd_row};
  assign rd_low_only = issue_final && issue_odd;

  always_comb begin
    issue_tag            = '0;
    issue_tag.buf_index  = rd_buf;
    issue_tag.row        = rd_row;
    issue_tag.first      = (rd_row == '0);
    issue_tag.last       = issue_final;
    issue_tag.low_only   = issue_final && issue_odd;
    issue_tag.row_bytes  = issue_final ? issue_last_bytes : RowBytesW'(KeepW);
    issue_tag.dtype      = issue_dtype;
    issue_tag.slot       = rd_slot;
    issue_tag.gen        = issue_gen;
    issue_tag.new_result = rd_new_result;
    issue_tag.identity   = issue_identity;
    issue_tag.resend     = rd_resend;
  end

  // ==========================================================================
  // Parent's results taken
  // ==========================================================================

  // Set when a decision accepts a downward result into the slot and cleared
  // when one allocates the slot for an upward chunk. Allocations at a root
  // group set it too, which is harmless because root slots take no re-sends.
  logic [CFG.SLOTS-1:0] parent_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parent_taken <= '0;
    end else if (dec_valid && dec.accept && dec.overwrite) begin
      parent_taken[dec.slot[SlotBits-1:0]] <= (dec.meta.kind == PK_DOWN_RESULT);
    end
  end

  // ==========================================================================
  // Row return
  // ==========================================================================

  // Each row's tag steps through the macro and decode cycles of the buffer
  // and meets the row at the buffer's output flops in the check stage.
  logic     macro_valid;
  row_tag_t macro_tag;
  logic     ret_valid;
  row_tag_t ret_tag;
  logic     chk_valid;
  row_tag_t chk_tag;
  logic     chk_gen_match;
  logic     chk_identity_ok;
  logic     chk_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      macro_valid     <= 1'b0;
      macro_tag       <= '0;
      ret_valid       <= 1'b0;
      ret_tag         <= '0;
      chk_valid       <= 1'b0;
      chk_tag         <= '0;
      chk_gen_match   <= 1'b0;
      chk_identity_ok <= 1'b0;
      chk_blocked     <= 1'b0;
    end else begin
      macro_valid <= rd_active;
      ret_valid   <= macro_valid;
      chk_valid   <= ret_valid;
      if (rd_active) begin
        macro_tag <= issue_tag;
      end
      if (macro_valid) begin
        ret_tag <= macro_tag;
      end

      // The slot's generation, its held result and the parent's result flag
      // are sampled as each row comes back. The values taken with the last
      // row decide whether the packet leaves.
      if (ret_valid) begin
        chk_tag <= ret_tag;
        chk_gen_match <= (slot_gen[ret_tag.slot[SlotBits-1:0]] == ret_tag.gen);
        chk_identity_ok <= ret_tag.identity &&
            (ret_tag.new_result || result_held[ret_tag.slot[SlotBits-1:0]]);
        chk_blocked <= ret_tag.resend && parent_taken[ret_tag.slot[SlotBits-1:0]];
      end
    end
  end

  // ==========================================================================
  // Narrow and pack
  // ==========================================================================

  localparam int HalfBeatW = DataW / 2;

  logic [ KeepW-1:0] row_keep;
  logic              half_width;
  logic              byte_width;
  logic [WORD_W-1:0] narrowed   [DpLanes];
  logic [ DataW-1:0] packed_row [Streams];
  logic [ DataW-1:0] row_beat   [Streams];

  assign half_width = is_half(chk_tag.dtype);
  assign byte_width = is_fp8(chk_tag.dtype);

  always_comb begin
    for (int byte_index = 0; byte_index < KeepW; byte_index++) begin
      row_keep[byte_index] = (byte_index < 32'(chk_tag.row_bytes));
    end
  end

  for (genvar lane = 0; lane < DpLanes; lane++) begin : g_lane
    sbr_narrow u_narrow (
        .dtype    (chk_tag.dtype),
        .value_in (rd_data[lane*WORD_W+:WORD_W]),
        .value_out(narrowed[lane])
    );

  end

  // Each stream row of a double row packs as a row of its own
  always_comb begin
    for (int half = 0; half < Streams; half++) begin
      packed_row[half] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (byte_width) begin
          packed_row[half][lane*ByteW+:ByteW] = narrowed[half*Lanes+lane][ByteW-1:0];
        end else if (half_width) begin
          packed_row[half][lane*HalfW+:HalfW] = narrowed[half*Lanes+lane][HalfW-1:0];
        end else if (lane < Lanes / 2) begin
          packed_row[half][lane*WORD_W+:WORD_W] = narrowed[half*Lanes+lane];
        end
      end
    end
  end

  if (Streams == 1) begin : g_one_row
    always_comb begin
      for (int byte_index = 0; byte_index < KeepW; byte_index++) begin
        row_beat[0][byte_index*8+:8] = row_keep[byte_index] ?
            packed_row[0][byte_index*8+:8] : 8'h00;
      end
    end
  end else begin : g_double_row
    // An FP8 double row is one beat, its low row in the low half
    logic [DataW-1:0] low_beat;
    logic [KeepW-1:0] low_beat_keep;
    logic [KeepW-1:0] low_keep;

    // Only the last stream row of a packet is cut short
    assign low_keep = chk_tag.low_only ? row_keep : '1;

    assign low_beat = byte_width ? {packed_row[1][HalfBeatW-1:0], packed_row[0][HalfBeatW-1:0]} :
        packed_row[0];
    assign low_beat_keep = byte_width ? row_keep : low_keep;

    always_comb begin
      for (int byte_index = 0; byte_index < KeepW; byte_index++) begin
        row_beat[0][byte_index*8+:8] = low_beat_keep[byte_index] ?
            low_beat[byte_index*8+:8] : 8'h00;
        row_beat[1][byte_index*8+:8] = row_keep[byte_index] ?
            packed_row[1][byte_index*8+:8] : 8'h00;
      end
    end
  end

  // ==========================================================================
  // Row check
  // ==========================================================================

  logic      [   DpLanes-1:0] used_lanes;
  logic      [   DpLanes-1:0] used_sbe;
  logic      [   DpLanes-1:0] used_ded;
  logic                       ded_hit;
  logic                       acc_ded;
  logic      [WordCountW-1:0] acc_corrected;
  logic      [WordCountW-1:0] acc_uncorrectable;
  logic                       run_ded;
  logic      [WordCountW-1:0] run_corrected;
  logic      [WordCountW-1:0] run_uncorrectable;
  logic                       finish;
  logic                       finish_live;
  logic                       finish_ok;
  pkt_meta_t                  chk_meta;

  // Every word read is counted and spoils the packet, as in the accumulator.
  // The unused high row of an odd packet counts nothing.
  if (Streams == 1) begin : g_all_lanes
    assign used_lanes = '1;
  end else begin : g_low_lanes
    assign used_lanes = {{Lanes{!chk_tag.low_only}}, {Lanes{1'b1}}};
  end

  assign used_sbe = rd_sbe & used_lanes;
  assign used_ded = rd_ded & used_lanes;
  assign ded_hit = |used_ded;
  assign run_ded = ded_hit || (!chk_tag.first && acc_ded);
  assign run_corrected = count_words(used_sbe) + (chk_tag.first ? '0 : acc_corrected);
  assign run_uncorrectable = count_words(used_ded) + (chk_tag.first ? '0 : acc_uncorrectable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_ded           <= 1'b0;
      acc_corrected     <= '0;
      acc_uncorrectable <= '0;
    end else if (chk_valid) begin
      acc_ded           <= run_ded;
      acc_corrected     <= run_corrected;
      acc_uncorrectable <= run_uncorrectable;
    end
  end

  assign finish      = chk_valid && chk_tag.last;
  assign finish_live = chk_gen_match && chk_identity_ok && !chk_blocked;
  assign finish_ok   = finish_live && !run_ded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_open <= '0;
    end else if (go != finish) begin
      checks_open <= go ? checks_open + 1'b1 : checks_open - 1'b1;
    end
  end

  // ==========================================================================
  // Beats
  // ==========================================================================

  // FP8 rows pair into beats, and every other row is a beat of its own
  logic [ Streams-1:0] row_beat_valid;
  logic [BankBits-1:0] row_beat_index[Streams];
  logic [   DataW-1:0] row_beat_data [Streams];

  sbr_result_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_length    (go_meta.length),
      .start_dtype     (go_meta.dtype),
      .start_last_row  (start_last_row),
      .start_low_only  (start_low_only),
      .meta_length     (stored_meta.length),
      .meta_dtype      (stored_meta.dtype),
      .meta_last_row   (meta_last_row),
      .meta_low_only   (meta_low_only),
      .meta_one_row    (meta_one_row),
      .issue_length    (issue_length),
      .issue_dtype     (issue_dtype),
      .issue_last_bytes(issue_last_bytes),
      .row_valid       (chk_valid),
      .row_index       (chk_tag.row),
      .row_last        (chk_tag.last),
      .row_low_only    (chk_tag.low_only),
      .row_dtype       (chk_tag.dtype),
      .row_length      (chk_meta.length),
      .row_data        (row_beat),
      .beat_valid      (row_beat_valid),
      .beat_index      (row_beat_index),
      .beat_data       (row_beat_data)
  );

  // ==========================================================================
  // Packet buffers
  // ==========================================================================

  sbr_result_pool #(
      .CFG        (CFG),
      .pkt_meta_t (pkt_meta_t),
      .tuser_out_t(tuser_out_t),
      .beat_tag_t (beat_tag_t),
      .OpenW      (OpenW)
  ) u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_any        (buf_free_any),
      .free_index      (free_index),
      .claim           (go),
      .claim_slot      (go_slot),
      .claim_new_result(go_new),
      .claim_gen       (go_gen),
      .claim_meta      (go_meta),
      .meta_valid      (meta_arrives),
      .meta_buf        (rd_buf),
      .meta_gen        (stored_gen),
      .meta            (stored_meta),
      .fill_buf        (chk_tag.buf_index),
      .wr_valid        (row_beat_valid),
      .wr_row          (row_beat_index),
      .wr_data         (row_beat_data),
      .finish          (finish),
      .finish_ok       (finish_ok),
      .fill_meta       (chk_meta),
      .reads_open      (checks_open),
      .pkt_valid       (pkt_valid),
      .pkt_skip        (pkt_skip),
      .pkt_tag         (pkt_tag),
      .pkt_drop        (pkt_drop),
      .stream_busy     (stream_busy),
      .beat_pull       (beat_pull),
      .beat_data       (beat_data),
      .beat_keep       (beat_keep),
      .beat_last       (beat_last),
      .beat_user       (beat_user),
      .beat_tag        (beat_tag)
  );

  // ==========================================================================
  // Errors
  // ==========================================================================

  sbr_result_errors #(
      .CFG       (CFG),
      .pkt_meta_t(pkt_meta_t),
      .slot_ref_t(slot_ref_t),
      .cnt_evt_t (cnt_evt_t),
      .OpenW     (OpenW)
  ) u_errors (
      .clk                 (clk),
      .rst_n               (rst_n),
      .finish              (finish),
      .finish_gen_ok       (finish_live),
      .finish_ded          (run_ded),
      .finish_new_result   (chk_tag.new_result),
      .finish_slot         (chk_tag.slot),
      .finish_gen          (chk_tag.gen),
      .finish_meta         (chk_meta),
      .finish_corrected    (run_corrected),
      .finish_uncorrectable(run_uncorrectable),
      .checks_open         (checks_open),
      .room                (room),
      .poison_valid        (poison_valid),
      .poison_ready        (poison_ready),
      .poison_ref          (poison_ref),
      .notify_valid        (notify_valid),
      .notify              (notify),
      .evt_room            (evt_room),
      .evt_valid           (evt_valid),
      .evt                 (evt)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic      [ROW_W-1:0] next_check_row;
  logic                  row_follows;
  buf_addr_t             row_next;

  always_ff @(posedge clk) begin
    if (chk_valid) begin
      next_check_row <= chk_tag.row + 1'b1;
    end
  end

  // Rows of one read follow each other in consecutive cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_follows <= 1'b0;
      row_next    <= '0;
    end else begin
      row_follows  <= rd_valid && !issue_final;
      row_next     <= rd_addr;
      row_next.row <= rd_addr.row + 1'b1;
    end
  end

  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> phase == $past(phase) + 2'd1);

  a_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (2'(rd_addr.row) == phase + RESULT_READ_BANK_A) ||
      (2'(rd_addr.row) == phase + RESULT_READ_BANK_B));

  a_read_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) row_follows |-> rd_addr == row_next);

  a_meta_with_row_0 :
  assert property (@(posedge clk) disable iff (!rst_n) meta_arrives |-> rd_row == '0);

  a_read_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> 32'(rd_addr.row) < DpRows);

  // A long read whose last row issues at phase 0 is still in the return
  // stages while one-row reads start at phases 0 and 1, so three can be open
  a_checks_bound :
  assert property (@(posedge clk) disable iff (!rst_n) checks_open <= OpenW'(3));

  a_check_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid |-> (chk_tag.first ? (chk_tag.row == '0) : (chk_tag.row == next_check_row)));

  a_low_only_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) rd_low_only |-> rd_valid && issue_final);

  if (Streams == 1) begin : g_one_stream_reads
    a_low_only_streams :
    assert property (@(posedge clk) disable iff (!rst_n) !rd_low_only);
  end

  // Offsets of the reads
  logic [1:0] read_offset;

  assign read_offset = (2'(rd_addr.row) == phase + RESULT_READ_BANK_A) ? HeldA : HeldB;

  a_offset_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> bld_offset_held == read_offset);

  a_offset_not_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (read_offset & rep_offset_held) == '0);

  a_new_result_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish && chk_tag.new_result |-> chk_tag.identity && !chk_tag.resend && chk_identity_ok &&
      !chk_blocked);

`endif

endmodule
