// ============================================================================
// sbr_regs.sv : AXI4-Lite register block and interrupt
// ============================================================================

module sbr_regs
  import sbr_pkg::*;
#(
    parameter sbr_cfg_t CFG          = SBR_CFG,
    parameter type      compl_t      = sbr_pkg::compl_t,
    parameter type      event_rec_t  = sbr_pkg::event_rec_t,
    parameter type      cnt_rd_req_t = sbr_pkg::cnt_rd_req_t,
    parameter type      err_inject_t = sbr_pkg::err_inject_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register is a full word and protection is not checked, so the
    // byte offset and the protection attributes are ignored
    input  logic         [                AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic         [                            2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           s_axil_awvalid,
    output logic                                           s_axil_awready,
    input  logic         [                           31:0] s_axil_wdata,
    input  logic         [                            3:0] s_axil_wstrb,
    input  logic                                           s_axil_wvalid,
    output logic                                           s_axil_wready,
    output logic         [                            1:0] s_axil_bresp,
    output logic                                           s_axil_bvalid,
    input  logic                                           s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register is a full word and protection is not checked, so the
    // byte offset and the protection attributes are ignored
    input  logic         [                AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic         [                            2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           s_axil_arvalid,
    output logic                                           s_axil_arready,
    output logic         [                           31:0] s_axil_rdata,
    output logic         [                            1:0] s_axil_rresp,
    output logic                                           s_axil_rvalid,
    input  logic                                           s_axil_rready,
    output logic                                           irq,
    input  logic                                           init_done,
    input  logic         [                       SLOT_W:0] free_slots,
    output logic                                           grp_status_valid,
    output logic         [                    GROUP_W-1:0] grp_status_group,
    input  logic         [                    QUOTA_W-1:0] grp_status_used,
    input  logic         [                    QUOTA_W-1:0] grp_status_quota,
    input  group_state_e                                   grp_status_state,
    input  logic                                           grp_status_child_order,
    output logic         [                CFG.STREAMS-1:0] ingress_enable,
    output logic         [                           23:0] wrr_weights,
    output err_inject_t                                    err_inject,
    input  logic                                           err_inject_used,
    output logic                                           cmd_push_valid,
    input  logic                                           cmd_push_ready,
    output cmd_words_t                                     cmd_push_words,
    input  logic         [  $clog2(CMD_QUEUE_DEPTH+1)-1:0] cmd_free,
    input  logic                                           compl_valid,
    output logic                                           compl_pop,
    input  compl_t                                         compl_head,
    input  logic         [$clog2(COMPL_QUEUE_DEPTH+1)-1:0] compl_count,
    input  logic                                           compl_pushed,
    input  logic                                           event_valid,
    input  event_rec_t                                     event_head,
    output logic                                           event_pop,
    input  logic                                           event_pushed,
    input  logic                                           event_overflow,
    output logic                                           cnt_rd_valid,
    output cnt_rd_req_t                                    cnt_rd_req,
    input  logic                                           cnt_rd_rsp_valid,
    input  logic         [                           31:0] cnt_rd_rsp_data,
    input  logic                                           ecc_corrected_pulse,
    input  logic                                           ecc_uncorrectable_pulse
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] AddrCfg0 = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] AddrCfg1 = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] AddrCtrl = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] AddrStatus = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] AddrWrrWeights = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] AddrTickDiv = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] AddrIntStatus = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] AddrIntEnable = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] AddrFreeSlots = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] AddrCmd0 = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] AddrCmdPush = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] AddrCmdFree = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] AddrCompl = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] AddrComplCount = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] AddrEvent0 = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] AddrEvent1 = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] AddrEventPop = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] AddrEvent2 = 12'h07C;
  localparam logic [AXIL_ADDR_W-1:0] AddrErrInject = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] AddrCounterGroup = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] AddrGroupCounter = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] AddrGrpStatus = 12'h0A4;
  localparam logic [AXIL_ADDR_W-1:0] AddrDropCount = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] AddrGlobal = 12'h180;

  localparam logic [31:0] IdValue = 32'h5342_5231;
  localparam logic [23:0] WrrReset = 24'h01_02_04;
  localparam int IntBits = 6;
  localparam int CmdRegs = CMD_WORDS;
  localparam int ErrInjectW = 21;

  localparam int IntCompletion = 0;
  localparam int IntEvent = 1;
  localparam int IntCmdOverflow = 2;
  localparam int IntEventOverflow = 3;
  localparam int IntEccCorrected = 4;
  localparam int IntEccUncorrectable = 5;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  localparam int WordW = AXIL_ADDR_W - 2;

  // One ingress enable per stream, all set by reset
  localparam int Streams = CFG.STREAMS;
  localparam logic [Streams-1:0] CtrlReset = '1;

  // The stream-1 counters sit above the others and read 0 at one stream
  // without asking the counters, so a one-stream read keeps its timing
  localparam int GlobalCounters = (Streams > 1) ? GLOBAL_COUNTERS : GC_PACKETS_IN1;

  // ==========================================================================
  // Port enable after reset
  // ==========================================================================

  logic port_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_on_q <= 1'b0;
    end else begin
      port_on_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Write channels
  // ==========================================================================

  logic             aw_held_q;
  logic [WordW-1:0] aw_addr_q;
  logic             w_held_q;
  logic [     31:0] w_data_q;
  logic [      3:0] w_strb_q;
  logic             b_valid_q;
  logic [      1:0] b_resp_q;
  logic             write_go;
  logic             push_refused;

  assign s_axil_awready = port_on_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready = port_on_q && !w_held_q && !b_valid_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;

  // Address and data may come in either order; the write runs once both are held
  assign write_go = aw_held_q && w_held_q && !b_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (write_go) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= push_refused ? RespSlverr : RespOkay;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  logic wr_ctrl;
  logic wr_wrr;
  logic wr_int_status;
  logic wr_int_enable;
  logic wr_cmd_push;
  logic wr_event_pop;
  logic wr_err_inject;
  logic wr_counter_group;
  logic [CmdRegs-1:0] wr_cmd;

  always_comb begin
    wr_ctrl          = write_go && (aw_addr_q == AddrCtrl[AXIL_ADDR_W-1:2]);
    wr_wrr           = write_go && (aw_addr_q == AddrWrrWeights[AXIL_ADDR_W-1:2]);
    wr_int_status    = write_go && (aw_addr_q == AddrIntStatus[AXIL_ADDR_W-1:2]);
    wr_int_enable    = write_go && (aw_addr_q == AddrIntEnable[AXIL_ADDR_W-1:2]);
    wr_cmd_push      = write_go && (aw_addr_q == AddrCmdPush[AXIL_ADDR_W-1:2]);
    wr_event_pop     = write_go && (aw_addr_q == AddrEventPop[AXIL_ADDR_W-1:2]);
    wr_err_inject    = write_go && (aw_addr_q == AddrErrInject[AXIL_ADDR_W-1:2]);
    wr_counter_group = write_go && (aw_addr_q == AddrCounterGroup[AXIL_ADDR_W-1:2]);
    for (int k = 0; k < CmdRegs; k++) begin
      wr_cmd[k] = write_go && (aw_addr_q == AddrCmd0[AXIL_ADDR_W-1:2] + (AXIL_ADDR_W - 2)'(k));
    end
  end

  // ==========================================================================
  // Control and staging registers
  // ==========================================================================

  logic [   Streams-1:0] ctrl_q;
  logic [          23:0] wrr_q;
  logic [   IntBits-1:0] int_enable_q;
  logic [          31:0] cmd_q           [CmdRegs];
  logic [ErrInjectW-1:0] err_inject_q;
  logic [          15:0] counter_group_q;
  logic [          31:0] strobe_mask;

  always_comb begin
    for (int b = 0; b < 32; b++) begin
      strobe_mask[b] = w_strb_q[b/8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q          <= CtrlReset;
      wrr_q           <= WrrReset;
      int_enable_q    <= '0;
      err_inject_q    <= '0;
      counter_group_q <= '0;
      for (int k = 0; k < CmdRegs; k++) begin
        cmd_q[k] <= '0;
      end
    end else begin
      if (wr_ctrl) begin
        ctrl_q <= (ctrl_q & ~strobe_mask[Streams-1:0]) |
            (w_data_q[Streams-1:0] & strobe_mask[Streams-1:0]);
      end
      if (wr_wrr) begin
        wrr_q <= (wrr_q & ~strobe_mask[23:0]) | (w_data_q[23:0] & strobe_mask[23:0]);
      end
      if (wr_int_enable && w_strb_q[0]) begin
        int_enable_q <= w_data_q[IntBits-1:0];
      end
      for (int k = 0; k < CmdRegs; k++) begin
        if (wr_cmd[k]) begin
          cmd_q[k] <= (cmd_q[k] & ~strobe_mask) | (w_data_q & strobe_mask);
        end
      end

      // The accumulator clears the arm bit when it applies the error
      if (wr_err_inject) begin
        err_inject_q <= (err_inject_q & ~strobe_mask[ErrInjectW-1:0]) |
            (w_data_q[ErrInjectW-1:0] & strobe_mask[ErrInjectW-1:0]);
      end else if (err_inject_used) begin
        err_inject_q[0] <= 1'b0;
      end
      if (wr_counter_group) begin
        counter_group_q <= (counter_group_q & ~strobe_mask[15:0]) |
            (w_data_q[15:0] & strobe_mask[15:0]);
      end
    end
  end

  assign ingress_enable = ctrl_q;
  assign wrr_weights    = wrr_q;

  always_comb begin
    err_inject          = '0;
    err_inject.arm      = err_inject_q[0];
    err_inject.two_bits = err_inject_q[1];
    err_inject.bit_a    = err_inject_q[7:2];
    err_inject.bit_b    = err_inject_q[13:8];
    err_inject.lane     = err_inject_q[20:14];
  end

  // ==========================================================================
  // Command push and event pop
  // ==========================================================================

  // Only known opcodes enter the queue
  logic opcode_known;
  logic push_overflow;

  assign opcode_known = (cmd_q[0][3:0] == CMD_CREATE) || (cmd_q[0][3:0] == CMD_MODIFY) ||
      (cmd_q[0][3:0] == CMD_RETIRE) || (cmd_q[0][3:0] == CMD_ABORT) ||
      (cmd_q[0][3:0] == CMD_SET_QUOTA);
  assign push_refused = wr_cmd_push && !(cmd_push_ready && opcode_known);
  assign push_overflow = wr_cmd_push && init_done && !cmd_push_ready;
  assign cmd_push_valid = wr_cmd_push && cmd_push_ready && opcode_known;
  assign event_pop = wr_event_pop && event_valid;

  always_comb begin
    for (int k = 0; k < CmdRegs; k++) begin
      cmd_push_words[32*k+:32] = cmd_q[k];
    end
  end

  // ==========================================================================
  // Interrupt status
  // ==========================================================================

  logic [IntBits-1:0] int_status_q;
  logic [IntBits-1:0] int_set;
  logic [IntBits-1:0] int_clear;

  always_comb begin
    int_set                      = '0;
    int_set[IntCompletion]       = compl_pushed;
    int_set[IntEvent]            = event_pushed;
    int_set[IntCmdOverflow]      = push_overflow;
    int_set[IntEventOverflow]    = event_overflow;
    int_set[IntEccCorrected]     = ecc_corrected_pulse;
    int_set[IntEccUncorrectable] = ecc_uncorrectable_pulse;
    int_clear                    = (wr_int_status && w_strb_q[0]) ? w_data_q[IntBits-1:0] : '0;
  end

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq          <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      irq          <= ((int_status_q & int_enable_q) != '0);
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================

  typedef enum logic [2:0] {
    RD_IDLE    = 3'd0,
    RD_DECODE  = 3'd1,
    RD_COUNTER = 3'd2,
    RD_STATUS  = 3'd3,
    RD_RESPOND = 3'd4
  } rd_state_e;

  rd_state_e               rd_state_q;
  logic        [WordW-1:0] ar_addr_q;
  logic        [     31:0] r_data_q;
  logic        [     31:0] read_value;
  logic                    read_counter;
  cnt_rd_req_t             counter_req;
  logic                    read_compl;
  logic        [WordW-1:0] ar_word;
  logic        [WordW-1:0] drop_index;
  logic        [WordW-1:0] global_index;
  logic        [WordW-1:0] group_index;

  assign s_axil_arready = port_on_q && (rd_state_q == RD_IDLE);
  assign s_axil_rvalid  = (rd_state_q == RD_RESPOND);
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = RespOkay;

  // Counter spaces
  assign ar_word        = ar_addr_q;
  assign group_index    = ar_word - AddrGroupCounter[AXIL_ADDR_W-1:2];
  assign drop_index     = ar_word - AddrDropCount[AXIL_ADDR_W-1:2];
  assign global_index   = ar_word - AddrGlobal[AXIL_ADDR_W-1:2];

  always_comb begin
    read_counter = 1'b0;
    counter_req  = '0;
    // A group out of range reads 0 without asking the counters
    if (32'(group_index) < GROUP_COUNTERS) begin
      read_counter      = (32'(counter_group_q) < CFG.GROUPS);
      counter_req.space = CR_GROUP;
      counter_req.group = counter_group_q[GROUP_W-1:0];
      counter_req.index = 5'(group_index);
    end else if ((32'(drop_index) >= 1) && (32'(drop_index) < DROP_REASONS)) begin
      read_counter      = 1'b1;
      counter_req.space = CR_DROP;
      counter_req.index = 5'(drop_index);
    end else if (32'(global_index) < GlobalCounters) begin
      read_counter      = 1'b1;
      counter_req.space = CR_GLOBAL;
      counter_req.index = 5'(global_index);
    end
  end

  assign read_compl = (ar_word == AddrCompl[AXIL_ADDR_W-1:2]);

  // Group status comes from the allocator's shadow RAM a cycle after the request
  assign grp_status_valid = (rd_state_q == RD_DECODE) &&
      (ar_word == AddrGrpStatus[AXIL_ADDR_W-1:2]) && (32'(counter_group_q) < CFG.GROUPS);
  assign grp_status_group = counter_group_q[GROUP_W-1:0];

  // Plain register values
  always_comb begin
    read_value = '0;
    case (ar_word)
      AddrId[AXIL_ADDR_W-1:2]:           read_value = IdValue;
      AddrCfg0[AXIL_ADDR_W-1:2]:         read_value = {16'(CFG.GROUPS), 16'(CFG.SLOTS)};
      AddrCfg1[AXIL_ADDR_W-1:2]: begin
        read_value = {16'(CFG.STREAM_BITS), 8'(CFG.MAX_WINDOW), 8'(CFG.MAX_CHILDREN)};
      end
      AddrCtrl[AXIL_ADDR_W-1:2]:         read_value = 32'(ctrl_q);
      AddrStatus[AXIL_ADDR_W-1:2]: begin
        read_value = {
          26'd0, 2'(Streams - 1), event_valid, compl_valid, (cmd_free == '0), init_done
        };
      end
      AddrWrrWeights[AXIL_ADDR_W-1:2]:   read_value = {8'h00, wrr_q};
      AddrTickDiv[AXIL_ADDR_W-1:2]:      read_value = 32'(TICK_CYCLES);
      AddrIntStatus[AXIL_ADDR_W-1:2]:    read_value = 32'(int_status_q);
      AddrIntEnable[AXIL_ADDR_W-1:2]:    read_value = 32'(int_enable_q);
      AddrFreeSlots[AXIL_ADDR_W-1:2]:    read_value = 32'(free_slots);
      AddrCmdFree[AXIL_ADDR_W-1:2]:      read_value = 32'(cmd_free);
      AddrCompl[AXIL_ADDR_W-1:2]: begin
        if (compl_valid) begin
          read_value = {compl_head.status, compl_head.opcode, compl_head.tag, compl_head.group};
        end
      end
      AddrComplCount[AXIL_ADDR_W-1:2]:   read_value = 32'(compl_count);
      AddrEvent0[AXIL_ADDR_W-1:2]: begin
        if (event_valid) begin
          read_value = {4'd0, event_head.group, event_head.slot, event_head.code};
        end
      end
      AddrEvent1[AXIL_ADDR_W-1:2]: begin
        if (event_valid) begin
          read_value = event_head.seq;
        end
      end
      AddrEvent2[AXIL_ADDR_W-1:2]: begin
        if (event_valid) begin
          read_value = {15'd0, event_head.mcast, event_head.dest};
        end
      end
      AddrErrInject[AXIL_ADDR_W-1:2]:    read_value = 32'(err_inject_q);
      AddrCounterGroup[AXIL_ADDR_W-1:2]: read_value = 32'(counter_group_q);
      default:                           read_value = '0;
    endcase
    for (int k = 0; k < CmdRegs; k++) begin
      if (ar_word == AddrCmd0[AXIL_ADDR_W-1:2] + (AXIL_ADDR_W - 2)'(k)) begin
        read_value = cmd_q[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
      ar_addr_q  <= '0;
      r_data_q   <= '0;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            ar_addr_q  <= s_axil_araddr[AXIL_ADDR_W-1:2];
            rd_state_q <= RD_DECODE;
          end
        end
        RD_DECODE: begin
          r_data_q <= read_value;
          if (read_counter) begin
            rd_state_q <= RD_COUNTER;
          end else if (grp_status_valid) begin
            rd_state_q <= RD_STATUS;
          end else begin
            rd_state_q <= RD_RESPOND;
          end
        end
        RD_STATUS: begin
          r_data_q <= {
            5'd0,
            grp_status_quota,
            1'b0,
            grp_status_child_order,
            grp_status_state,
            1'b0,
            grp_status_used
          };
          rd_state_q <= RD_RESPOND;
        end
        RD_COUNTER: begin
          if (cnt_rd_rsp_valid) begin
            r_data_q   <= cnt_rd_rsp_data;
            rd_state_q <= RD_RESPOND;
          end
        end
        RD_RESPOND: begin
          if (s_axil_rready) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  // The head is popped in the cycle its word is captured
  assign compl_pop    = (rd_state_q == RD_DECODE) && read_compl && compl_valid;
  assign cnt_rd_valid = (rd_state_q == RD_DECODE) && read_counter;
  assign cnt_rd_req   = counter_req;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_counter_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_rsp_valid |-> (rd_state_q == RD_COUNTER));

  a_push_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push_valid |-> cmd_push_ready);

  a_first_cycle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !port_on_q |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready);
`endif

endmodule
