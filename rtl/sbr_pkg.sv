// ============================================================================
// sbr_pkg.sv : configuration, header, op and interface types
// ============================================================================

`ifndef SBR_SLOTS
`define SBR_SLOTS 1024
`endif
`ifndef SBR_GROUPS
`define SBR_GROUPS 1024
`endif
`ifndef SBR_MAX_CHILDREN
`define SBR_MAX_CHILDREN 64
`endif
`ifndef SBR_STREAM_BITS
`define SBR_STREAM_BITS 1024
`endif
`ifndef SBR_MAX_WINDOW
`define SBR_MAX_WINDOW 16
`endif
`ifndef SBR_STREAMS
`define SBR_STREAMS 1
`endif

package sbr_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned SLOTS;
    int unsigned GROUPS;
    int unsigned MAX_CHILDREN;
    int unsigned STREAM_BITS;
    int unsigned MAX_WINDOW;
    int unsigned STREAMS;
  } sbr_cfg_t;

  localparam sbr_cfg_t SBR_CFG = '{
      SLOTS: `SBR_SLOTS,
      GROUPS: `SBR_GROUPS,
      MAX_CHILDREN: `SBR_MAX_CHILDREN,
      STREAM_BITS: `SBR_STREAM_BITS,
      MAX_WINDOW: `SBR_MAX_WINDOW,
      STREAMS: `SBR_STREAMS
  };

  // Field widths at the largest build; smaller builds use the low bits
  localparam int SLOT_W = 10;
  localparam int GROUP_W = 10;
  localparam int CHILD_W = 6;
  localparam int CHILDREN_W = 7;
  localparam int SEQ_W = 32;
  localparam int EPOCH_W = 16;
  localparam int GEN_W = 8;
  // Slot generations written per cycle, each reported with its slot
  localparam int GEN_WRITES = 2;
  localparam int LAP_W = 4;
  localparam int ROW_W = 4;
  localparam int POS_W = 4;
  localparam int STREAM_W = 1;
  localparam int MAX_STREAMS = 2;
  localparam int WLOG_W = 3;
  localparam int PORT_W = 8;
  localparam int MCG_W = 16;
  localparam int DEST_W = 16;
  localparam int LEN_W = 11;
  localparam int TIMEOUT_W = 16;
  localparam int TICK_W = 17;
  localparam int QUOTA_W = 11;
  localparam int TAG_W = 8;
  localparam int BARRIER_W = 32;
  localparam int BITMAP_W = 64;
  localparam int HDR_BITS = 128;
  localparam int HDR_GROUP_W = 16;
  localparam int HDR_CHILD_W = 8;
  localparam int TUSER_IN_W = PORT_W + LEN_W;
  localparam int TUSER_OUT_W = 1 + DEST_W + LEN_W;
  localparam int WORD_W = 32;
  localparam int CHECK_W = 7;
  localparam int CODE_W = WORD_W + CHECK_W;
  localparam int MAX_PAYLOAD_BYTES = 1024;
  localparam int MAX_FP8_PAYLOAD_BYTES = 512;
  localparam int HDR_VERSION = 1;
  localparam int TICK_CYCLES = 256;
  localparam int QUARANTINE_CYCLES = 16;
  localparam int CMD_CONTEXTS = 16;
  localparam int CMD_PARK_DEPTH = 8;
  localparam int CMD_QUEUE_DEPTH = 16;
  localparam int COMPL_QUEUE_DEPTH = 32;
  localparam int EVENT_QUEUE_DEPTH = 32;
  localparam int CMD_WORDS = 5;
  localparam int PACKET_CREDITS = 32;
  localparam int ROW_CREDITS = 16;
  // Child-order replays hold decision-queue entries of their own, because a
  // replay takes no ingress credit
  localparam int REPLAY_CREDITS = 4;
  localparam int DEC_QUEUE_DEPTH = PACKET_CREDITS + REPLAY_CREDITS;
  localparam int HDR_WAIT_LIMIT = 8;
  localparam int EVT_SOURCES = 6;
  localparam int AXIL_ADDR_W = 12;

  // Aggregation buffer schedule, seen at the buffer's ports. A read returns
  // its decoded word from the buffer's output flops BUF_READ_LATENCY cycles
  // after its request, an RMW write follows its read by RMW_LOOP cycles, and
  // the banks are offsets from the phase counter.
  localparam int BUF_READ_LATENCY = 3;
  localparam int RMW_LOOP = 7;
  localparam logic [1:0] RMW_WRITE_BANK = 2'd1;
  localparam logic [1:0] RESULT_READ_BANK_A = 2'd2;
  localparam logic [1:0] RESULT_READ_BANK_B = 2'd3;

  function automatic int lanes(sbr_cfg_t cfg);
    return cfg.STREAM_BITS / 16;
  endfunction

  function automatic int rows(sbr_cfg_t cfg);
    return 8192 / cfg.STREAM_BITS;
  endfunction

  function automatic int beat_bytes(sbr_cfg_t cfg);
    return cfg.STREAM_BITS / 8;
  endfunction

  // Datapath rows. At two streams a datapath row is a double row, rows 2k
  // and 2k + 1 of one packet, and a slot holds half as many of them.
  function automatic int dp_bits(sbr_cfg_t cfg);
    return cfg.STREAM_BITS * cfg.STREAMS;
  endfunction

  function automatic int dp_lanes(sbr_cfg_t cfg);
    return lanes(cfg) * cfg.STREAMS;
  endfunction

  function automatic int dp_rows(sbr_cfg_t cfg);
    return rows(cfg) / cfg.STREAMS;
  endfunction

  // Result packet buffers in the builder's pool
  function automatic int packet_buffers(sbr_cfg_t cfg);
    return (cfg.STREAMS > 1) ? 5 : 3;
  endfunction

  // Counter event sources: one ingress and one egress source per stream
  function automatic int evt_sources(sbr_cfg_t cfg);
    return EVT_SOURCES + 2 * (cfg.STREAMS - 1);
  endfunction

  function automatic int map_rows(sbr_cfg_t cfg);
    return cfg.GROUPS * cfg.MAX_WINDOW;
  endfunction

  function automatic int init_cycles(sbr_cfg_t cfg);
    return ((map_rows(cfg) > cfg.SLOTS) ? map_rows(cfg) : cfg.SLOTS) + 16;
  endfunction

  // ==========================================================================
  // SECDED (39,32) parity-check columns
  // ==========================================================================

  // Every weight-3 column except 0000111, 0111000 and 1001001, which leaves
  // 13 or 14 data bits on each check bit.
  localparam logic [CHECK_W-1:0] SECDED_COLUMN[WORD_W] = '{
      7'b0001011,
      7'b0001101,
      7'b0001110,
      7'b0010011,
      7'b0010101,
      7'b0010110,
      7'b0011001,
      7'b0011010,
      7'b0011100,
      7'b0100011,
      7'b0100101,
      7'b0100110,
      7'b0101001,
      7'b0101010,
      7'b0101100,
      7'b0110001,
      7'b0110010,
      7'b0110100,
      7'b1000011,
      7'b1000101,
      7'b1000110,
      7'b1001010,
      7'b1001100,
      7'b1010001,
      7'b1010010,
      7'b1010100,
      7'b1011000,
      7'b1100001,
      7'b1100010,
      7'b1100100,
      7'b1101000,
      7'b1110000
  };

  // ==========================================================================
  // Header codes
  // ==========================================================================

  localparam logic [3:0] HDR_OPC_SUM = 4'd0;
  localparam logic [3:0] HDR_OPC_MIN = 4'd1;
  localparam logic [3:0] HDR_OPC_MAX = 4'd2;

  localparam logic [3:0] HDR_DT_FP32 = 4'd0;
  localparam logic [3:0] HDR_DT_BF16 = 4'd1;
  localparam logic [3:0] HDR_DT_FP16 = 4'd2;
  localparam logic [3:0] HDR_DT_INT32 = 4'd3;
  localparam logic [3:0] HDR_DT_FP8_E4M3 = 4'd4;
  localparam logic [3:0] HDR_DT_FP8_E5M2 = 4'd5;

  typedef struct packed {
    logic [31:0]            reserved;
    logic [7:0]             status;
    logic [HDR_CHILD_W-1:0] child;
    logic [SEQ_W-1:0]       seq;
    logic [EPOCH_W-1:0]     epoch;
    logic [HDR_GROUP_W-1:0] group;
    logic                   flag_reserved;
    logic                   notify;
    logic                   retransmit;
    logic                   result;
    logic [3:0]             dtype;
    logic [3:0]             opcode;
    logic [3:0]             version;
  } hdr_t;

  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic [LEN_W-1:0]  length;
  } tuser_in_t;

  typedef struct packed {
    logic              mcast;
    logic [DEST_W-1:0] dest;
    logic [LEN_W-1:0]  length;
  } tuser_out_t;

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [1:0] {
    RED_SUM = 2'd0,
    RED_MIN = 2'd1,
    RED_MAX = 2'd2
  } red_op_e;

  typedef enum logic [2:0] {
    DT_FP32     = 3'd0,
    DT_BF16     = 3'd1,
    DT_FP16     = 3'd2,
    DT_INT32    = 3'd3,
    DT_FP8_E4M3 = 3'd4,
    DT_FP8_E5M2 = 3'd5
  } dtype_e;

  typedef enum logic [4:0] {
    DROP_NONE              = 5'd0,
    DROP_BAD_VERSION       = 5'd1,
    DROP_BAD_OPCODE        = 5'd2,
    DROP_BAD_DTYPE         = 5'd3,
    DROP_BAD_LENGTH        = 5'd4,
    DROP_BAD_FLAGS         = 5'd5,
    DROP_GROUP_RANGE       = 5'd6,
    DROP_GROUP_FREE        = 5'd7,
    DROP_BAD_CHILD         = 5'd8,
    DROP_STALE_EPOCH       = 5'd9,
    DROP_NO_SLOT           = 5'd10,
    DROP_DRAINING          = 5'd11,
    DROP_GROUP_ABORTING    = 5'd12,
    DROP_DUPLICATE         = 5'd13,
    DROP_STALE_CHUNK       = 5'd14,
    DROP_RESULT_AT_ROOT    = 5'd15,
    DROP_RESULT_UNEXPECTED = 5'd16,
    DROP_MISMATCH          = 5'd17,
    DROP_RETRANSMIT        = 5'd18
  } drop_e;

  localparam int DROP_REASONS = 19;

  typedef enum logic [2:0] {
    SS_FREE        = 3'd0,
    SS_ACCUM       = 3'd1,
    SS_COMPLETING  = 3'd2,
    SS_WAIT_PARENT = 3'd3,
    SS_HOLD        = 3'd4,
    SS_RELEASING   = 3'd5
  } slot_state_e;

  typedef enum logic [1:0] {
    CP_UNUSED   = 2'd0,
    CP_OWNED    = 2'd1,
    CP_RELEASED = 2'd2
  } copy_state_e;

  // Values match the notification reason a late notification carries
  typedef enum logic [2:0] {
    MARK_NONE    = 3'd0,
    MARK_TIMEOUT = 3'd1,
    MARK_POISON  = 3'd2,
    MARK_FRAMING = 3'd3,
    MARK_EXPIRED = 3'd4,
    MARK_STALE   = 3'd6
  } release_mark_e;

  typedef enum logic [1:0] {
    GS_FREE     = 2'd0,
    GS_ACTIVE   = 2'd1,
    GS_DRAINING = 2'd2,
    GS_ABORTING = 2'd3
  } group_state_e;

  typedef enum logic [3:0] {
    OK_NOP     = 4'd0,
    OK_HDR     = 4'd1,
    OK_ACK     = 4'd2,
    OK_RELEASE = 4'd3,
    OK_SENT    = 4'd4,
    OK_POISON  = 4'd5,
    OK_EXPIRE  = 4'd6,
    OK_CMD     = 4'd7,
    OK_WALK    = 4'd8,
    OK_REPLAY  = 4'd9,
    OK_PREL    = 4'd10
  } op_kind_e;

  // Stage A's verdict on an op of a child-order floating-point sum chunk.
  // CV_NONE leaves the op to the normal rules of the tracker.
  typedef enum logic [2:0] {
    CV_NONE      = 3'd0,
    CV_FOLD      = 3'd1,
    CV_PARK      = 3'd2,
    CV_OPEN_PARK = 3'd3,
    CV_REPLAY    = 3'd4,
    CV_DROP      = 3'd5
  } co_verdict_e;

  // Software command opcodes (CMD0[3:0])
  typedef enum logic [3:0] {
    CMD_NONE      = 4'd0,
    CMD_CREATE    = 4'd1,
    CMD_MODIFY    = 4'd2,
    CMD_RETIRE    = 4'd3,
    CMD_ABORT     = 4'd4,
    CMD_SET_QUOTA = 4'd5
  } cmd_e;

  // Command ops issued into the slot-op pipeline
  typedef enum logic [2:0] {
    CO_CREATE = 3'd0,
    CO_MODIFY = 3'd1,
    CO_RETIRE = 3'd2,
    CO_ABORT  = 3'd3,
    CO_QUOTA  = 3'd4,
    CO_FLIP   = 3'd5,
    CO_FREE   = 3'd6
  } cmd_op_e;

  typedef enum logic {
    WALK_ABORT = 1'b0,
    WALK_CLEAR = 1'b1
  } walk_e;

  typedef enum logic [3:0] {
    ST_OK        = 4'd0,
    ST_ABORTED   = 4'd1,
    ST_BUSY      = 4'd2,
    ST_BAD_GROUP = 4'd3,
    ST_BAD_STATE = 4'd4,
    ST_BAD_ARG   = 4'd5
  } status_e;

  typedef enum logic [7:0] {
    NT_NONE     = 8'd0,
    NT_TIMEOUT  = 8'd1,
    NT_POISON   = 8'd2,
    NT_FRAMING  = 8'd3,
    NT_EXPIRED  = 8'd4,
    NT_ECC_COPY = 8'd5,
    NT_STALE    = 8'd6
  } notify_e;

  typedef enum logic [2:0] {
    PK_UP_PARTIAL  = 3'd0,
    PK_UP_RESEND   = 3'd1,
    PK_DOWN_RESULT = 3'd2,
    PK_COPY        = 3'd3,
    PK_NOTIFY      = 3'd4
  } pkt_kind_e;

  typedef enum logic [7:0] {
    EV_NONE              = 8'd0,
    EV_ECC_CORRECTED     = 8'd1,
    EV_ECC_UNCORRECTABLE = 8'd2,
    EV_FRAMING           = 8'd3,
    EV_TIMEOUT           = 8'd4,
    EV_EXPIRED           = 8'd5,
    EV_POISON_ABORT      = 8'd6,
    EV_COPY_DROPPED      = 8'd7,
    EV_NOTIFY_DROPPED    = 8'd8
  } event_code_e;

  // Counter event kinds
  typedef enum logic [2:0] {
    CE_NONE       = 3'd0,
    CE_PACKET_IN  = 3'd1,
    CE_ACCEPTED   = 3'd2,
    CE_DROP       = 3'd3,
    CE_ERROR      = 3'd5,
    CE_PACKET_OUT = 3'd6
  } cnt_kind_e;

  // ==========================================================================
  // Group configuration (one copy)
  // ==========================================================================

  typedef struct packed {
    logic [EPOCH_W-1:0]    epoch;
    logic [CHILDREN_W-1:0] children;
    logic [WLOG_W-1:0]     window_log2;
    logic                  is_root;
    logic [PORT_W-1:0]     parent_port;
    logic [CHILD_W-1:0]    up_child;
    logic [MCG_W-1:0]      mcast_group;
    logic [TIMEOUT_W-1:0]  acc_timeout;
    logic [TIMEOUT_W-1:0]  wait_timeout;
    logic [TIMEOUT_W-1:0]  resend_interval;
    logic                  child_order;
  } group_cfg_t;

  // ==========================================================================
  // Ingress header request
  // ==========================================================================

  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic [GROUP_W-1:0]     group;
    logic [EPOCH_W-1:0]     epoch;
    logic [SEQ_W-1:0]       seq;
    logic [HDR_CHILD_W-1:0] child;
    red_op_e                opcode;
    dtype_e                 dtype;
    logic                   result;
    logic                   retransmit;
    logic [PORT_W-1:0]      src_port;
    logic [LEN_W-1:0]       length;
    logic [ROW_W-1:0]       last_row;
  } hdr_req_t;

  // ==========================================================================
  // Slot-op pipeline
  // ==========================================================================

  // Reference to an owned slot (ACK, RELEASE, SENT, POISON, EXPIRE)
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   gen;
    logic [CHILD_W-1:0] child;
    release_mark_e      mark;
    notify_e            reason;
  } slot_ref_t;

  typedef struct packed {
    cmd_op_e            cmd;
    logic [TAG_W-1:0]   tag;
    group_cfg_t         cfg;
    logic [QUOTA_W-1:0] quota;
    walk_e              walk;
    logic [POS_W-1:0]   pos;
    logic               copy;
    logic               last;
  } cmd_req_t;

  typedef struct packed {
    op_kind_e           kind;
    logic [GROUP_W-1:0] group;
    hdr_req_t           hdr;
    slot_ref_t          target;
    cmd_req_t           cmd;
  } op_t;

  // Stage G to stage A
  typedef struct packed {
    op_t              op;
    group_cfg_t       cfg0;
    group_cfg_t       cfg1;
    logic             newest_valid;
    logic [SEQ_W-1:0] newest_seq;
  } g2a_t;

  // Stage A to stage T
  typedef struct packed {
    op_t               op;
    group_cfg_t        cfg;
    drop_e             drop;
    logic              slot_valid;
    logic              alloc_new;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic              ack_valid;
    logic [SLOT_W-1:0] ack_slot;
    logic [GEN_W-1:0]  ack_gen;
    release_mark_e     late_mark;
    // Child-order verdict. For a fold or replay, overwrite marks the fold of
    // child 0, complete the fold that moved the cursor to the child count, and
    // replay_next a parked next child. park_* names the parking slot that a
    // park took or that an accepted replay owns until its release.
    co_verdict_e       co_verdict;
    logic              co_overwrite;
    logic              co_complete;
    logic              co_replay_next;
    logic              park_valid;
    logic [SLOT_W-1:0] park_slot;
    logic [GEN_W-1:0]  park_gen;
  } a2t_t;

  // Command op response from stage A
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    cmd_op_e            cmd;
    logic [TAG_W-1:0]   tag;
    status_e            status;
    logic               used_zero;
    walk_e              walk;
    logic               walk_last;
    logic               is_walk;
  } cmd_rsp_t;

  // ==========================================================================
  // Packets leaving the engine
  // ==========================================================================

  typedef struct packed {
    pkt_kind_e              kind;
    logic [GROUP_W-1:0]     group;
    logic [EPOCH_W-1:0]     epoch;
    logic [SEQ_W-1:0]       seq;
    red_op_e                opcode;
    dtype_e                 dtype;
    logic [LEN_W-1:0]       length;
    logic                   mcast;
    logic [DEST_W-1:0]      dest;
    logic [HDR_CHILD_W-1:0] child;
    notify_e                status;
  } pkt_meta_t;

  // Header decision for one ingress header, in header order
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic                accept;
    logic                overwrite;
    logic                complete;
    logic [SLOT_W-1:0]   slot;
    logic [GEN_W-1:0]    gen;
    red_op_e             opcode;
    dtype_e              dtype;
    logic [ROW_W-1:0]    last_row;
    pkt_meta_t           meta;
    // A park writes its rows into slot, its parking slot, and names its
    // chunk in park_slot and park_gen, so a framing error aborts the chunk.
    // A replay takes no ingress rows: it reads park_slot and folds each row
    // into slot. park_valid says the replay owns park_slot, which the
    // accumulator releases once, whatever becomes of the replay.
    logic                park;
    logic                replay;
    logic                park_valid;
    logic [SLOT_W-1:0]   park_slot;
    logic [GEN_W-1:0]    park_gen;
  } decision_t;

  // End of one replay decision in the accumulator: the release of its
  // parking slot when it owned one, and the return of its replay credit
  typedef struct packed {
    logic               park_valid;
    logic [GROUP_W-1:0] group;
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   gen;
  } replay_end_t;

  // Replay request of one chunk slot
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   gen;
  } replay_req_t;

  // Result pending after its last row is written
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    pkt_meta_t         meta;
  } pending_t;

  // Copy or re-send request
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    pkt_meta_t         meta;
  } copy_req_t;

  // Deadline shadow write from the tracker
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic              armed;
    logic [TICK_W-1:0] deadline;
  } deadline_wr_t;

  // Sideband of a builder beat
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [GEN_W-1:0]   gen;
    logic               new_result;
    logic [GROUP_W-1:0] group;
  } beat_tag_t;

  // ==========================================================================
  // Buffer access
  // ==========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
  } buf_addr_t;

  typedef struct packed {
    logic       arm;
    logic       two_bits;
    logic [5:0] bit_a;
    logic [5:0] bit_b;
    logic [6:0] lane;
  } err_inject_t;

  // ==========================================================================
  // Counters and events
  // ==========================================================================

  // A retransmitted header counts in GRP_RETRANSMITS as well as by its kind,
  // in one event, so a header op never needs a second event cycle
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    cnt_kind_e           kind;
    logic                group_valid;
    logic [GROUP_W-1:0]  group;
    drop_e               reason;
    event_code_e         fault;
    logic                retransmit;
    logic [SLOT_W-1:0]   slot;
    logic [SEQ_W-1:0]    seq;
    logic                mcast;
    logic [DEST_W-1:0]   dest;
  } cnt_evt_t;

  typedef struct packed {
    event_code_e        code;
    logic [SLOT_W-1:0]  slot;
    logic [GROUP_W-1:0] group;
    logic [SEQ_W-1:0]   seq;
    logic               mcast;
    logic [DEST_W-1:0]  dest;
  } event_rec_t;

  typedef enum logic [1:0] {
    CR_GROUP  = 2'd0,
    CR_DROP   = 2'd1,
    CR_GLOBAL = 2'd2
  } cnt_space_e;

  typedef struct packed {
    cnt_space_e         space;
    logic [GROUP_W-1:0] group;
    logic [4:0]         index;
  } cnt_rd_req_t;

  // Global counter indices (CR_GLOBAL)
  localparam int GC_ECC_CORRECTED = 0;
  localparam int GC_ECC_UNCORRECTABLE = 1;
  localparam int GC_FRAMING = 2;
  localparam int GC_COPY_DROPS = 3;
  localparam int GC_NOTIFY_DROPS = 4;
  localparam int GC_PACKETS_IN = 5;
  localparam int GC_PACKETS_OUT = 6;
  localparam int GC_PARKS = 7;
  localparam int GC_REPLAYS = 8;
  // Packets of stream 1, which stay 0 at one stream
  localparam int GC_PACKETS_IN1 = 9;
  localparam int GC_PACKETS_OUT1 = 10;
  localparam int GLOBAL_COUNTERS = 11;

  // Per-group counter indices (CR_GROUP)
  localparam int PC_PACKETS = 0;
  localparam int PC_DROPS = 1;
  localparam int PC_RETRANSMITS = 2;
  localparam int PC_ERRORS = 3;
  localparam int GROUP_COUNTERS = 4;

  // ==========================================================================
  // Commands
  // ==========================================================================

  typedef struct packed {
    logic [HDR_GROUP_W-1:0] group;
    logic [TAG_W-1:0]       tag;
    cmd_e                   opcode;
    status_e                status;
  } compl_t;

  typedef logic [CMD_WORDS*32-1:0] cmd_words_t;

  localparam int CMD_PARK_COUNT_W = $clog2(CMD_PARK_DEPTH + 1);

  // Command as the engine keeps it
  typedef struct packed {
    cmd_e                 opcode;
    logic [TAG_W-1:0]     tag;
    logic [GROUP_W-1:0]   group;
    group_cfg_t           cfg;
    logic [QUOTA_W-1:0]   quota;
    logic [BARRIER_W-1:0] barrier;
  } cmd_entry_t;

  typedef struct packed {
    logic                           bad_group;
    logic [HDR_GROUP_W-GROUP_W-1:0] group_high;
    cmd_entry_t                     cmd;
  } cmd_queue_entry_t;

  // Command context
  typedef enum logic [2:0] {
    CX_FREE      = 3'd0,
    CX_ISSUE     = 3'd1,
    CX_WAIT_RSP  = 3'd2,
    CX_WAIT_IDLE = 3'd3,
    CX_WALK_Q    = 3'd4,
    CX_WALK      = 3'd5,
    CX_WAIT_ZERO = 3'd6,
    CX_DONE      = 3'd7
  } cmd_phase_e;

  typedef struct packed {
    cmd_phase_e                  phase;
    cmd_entry_t                  cmd;
    cmd_op_e                     co;
    walk_e                       walk;
    status_e                     status;
    logic                        idle_seen;
    logic                        abort_pending;
    logic [TAG_W-1:0]            abort_tag;
    logic [BARRIER_W-1:0]        abort_barrier;
    logic                        barrier_met;
    logic                        victim_valid;
    cmd_e                        victim_opcode;
    logic [TAG_W-1:0]            victim_tag;
    logic [CMD_PARK_COUNT_W-1:0] doomed;
  } cmd_ctx_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic hdr_t make_hdr(pkt_meta_t meta);
    hdr_t hdr;
    hdr            = '0;
    hdr.version    = 4'(HDR_VERSION);
    hdr.opcode     = {2'b00, meta.opcode};
    hdr.dtype      = {1'b0, meta.dtype};
    hdr.result     = (meta.kind == PK_DOWN_RESULT) || (meta.kind == PK_COPY);
    hdr.retransmit = (meta.kind == PK_UP_RESEND) || (meta.kind == PK_COPY);
    hdr.notify     = (meta.kind == PK_NOTIFY);
    hdr.group      = HDR_GROUP_W'(meta.group);
    hdr.epoch      = meta.epoch;
    hdr.seq        = meta.seq;
    hdr.child      = meta.child;
    hdr.status     = meta.status;
    return hdr;
  endfunction

  function automatic logic is_fp8(dtype_e dtype);
    return (dtype == DT_FP8_E4M3) || (dtype == DT_FP8_E5M2);
  endfunction

  function automatic logic is_half(dtype_e dtype);
    return (dtype == DT_BF16) || (dtype == DT_FP16);
  endfunction

  // A chunk that a child-order group folds in child order
  function automatic logic is_ordered_sum(red_op_e opcode, dtype_e dtype);
    return (opcode == RED_SUM) && (dtype != DT_INT32);
  endfunction

  // Last row of a packet: ceil(length / beat bytes) - 1, or for FP8
  // ceil(length / lanes) - 1
  function automatic logic [ROW_W-1:0] last_row_of(sbr_cfg_t cfg, dtype_e dtype,
                                                   logic [LEN_W-1:0] length);
    logic [LEN_W-1:0] length_less_one;
    length_less_one = length - 1'b1;
    if (is_fp8(dtype)) begin
      return ROW_W'(length_less_one >> $clog2(lanes(cfg)));
    end
    return ROW_W'(length_less_one >> $clog2(beat_bytes(cfg)));
  endfunction

  // Last datapath row of a packet whose last stream row is last_row
  function automatic logic [ROW_W-1:0] dp_last_row(sbr_cfg_t cfg, logic [ROW_W-1:0] last_row);
    return (cfg.STREAMS > 1) ? (last_row >> 1) : last_row;
  endfunction

  function automatic tuser_out_t make_tuser(pkt_meta_t meta);
    tuser_out_t tuser;
    tuser.mcast  = meta.mcast;
    tuser.dest   = meta.dest;
    tuser.length = (meta.kind == PK_NOTIFY) ? '0 : meta.length;
    return tuser;
  endfunction

  // Deadline compare on a wrapping tick counter one bit wider than any timeout
  function automatic logic tick_reached(logic [TICK_W-1:0] now, logic [TICK_W-1:0] deadline);
    logic [TICK_W-1:0] diff;
    diff = now - deadline;
    return ~diff[TICK_W-1];
  endfunction

endpackage
