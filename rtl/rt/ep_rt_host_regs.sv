module ep_rt_host_regs
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
  import ep_rt_reg_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           op_valid_i,
    input  logic                           op_write_i,
    input  logic      [$bits(RtRegId)-1:0] op_offset_i,
    input  logic      [      AxiDataW-1:0] op_wdata_i,
    input  logic      [    AxiDataW/8-1:0] op_wstrb_i,
    output logic                           op_done_o,
    output logic                           op_error_o,
    output logic      [      AxiDataW-1:0] op_rdata_o,
    input  logic      [$bits(rt_addr_t):0] straps_i,
    input  logic                           init_busy_i,
    input  rt_state_t                      state_i,
    output rt_cfg_t                        cfg_o,
    output logic                           lock_valid_o,
    output logic      [      AxiDataW-1:0] lock_value_o,
    input  logic                           lock_done_i,
    output logic      [   RtLogIndexW-1:0] log_base_o,
    output logic      [    RtLogSizeW-1:0] log_size_o,
    output logic                           log_restart_o,
    output logic                           log_rd_write_o,
    output logic      [   RtLogIndexW-1:0] log_rd_index_o,
    input  logic      [   RtLogIndexW-1:0] log_wr_index_i,
    input  logic      [   RtLogIndexW-1:0] log_rd_index_i,
    input  logic      [RtLogOverflowW-1:0] log_overflow_i,
    output logic                           clear_counters_o,
    input  logic                           count_valid_i,
    input  logic                           count_error_i,
    input  logic                           count_illegal_i,
    input  logic                           count_superseded_i,
    input  logic      [   RtIrqCauses-1:0] cause_i,
    output logic                           irq_o
);

  `include "ep_assert.svh"

  localparam int unsigned OffsetBits = $bits(RtRegId);
  localparam int unsigned StrapBits = $bits(rt_addr_t) + 1;
  localparam int unsigned LogBaseLsb = 4;
  localparam int unsigned LastCommandValidBit = 16;
  localparam int unsigned StatusBitsW = 4;
  localparam logic [AxiDataW-1:0] LockMask = 32'h7fff_fffe;

  // counter order follows the register offsets
  localparam int unsigned CntValid = 0;
  localparam int unsigned CntError = 1;
  localparam int unsigned CntIllegal = 2;
  localparam int unsigned CntSuperseded = 3;
  localparam int unsigned NumCounters = 4;

  // register state
  logic                                          enable_q;
  logic                                          broadcast_q;
  logic                                          dbc_accept_q;
  rt_addr_t                                      address_q;
  logic                                          address_valid_q;
  logic     [   StatusBitsW-1:0]                 status_bits_q;
  logic     [    RespDelayW-1:0]                 resp_delay_q;
  logic     [  RtrtTimeoutW-1:0]                 rtrt_timeout_q;
  logic     [              15:0]                 vector_q;
  logic     [              15:0]                 bit_word_q;
  logic     [TimeW-AxiDataW-1:0]                 sync_tag_hi_q;
  logic     [      AxiDataW-1:0]                 lock_q;
  logic     [   RtLogIndexW-1:0]                 log_base_q;
  logic     [    RtLogSizeW-1:0]                 log_size_q;
  logic     [   RtIrqCauses-1:0]                 irq_status_q;
  logic     [   RtIrqCauses-1:0]                 irq_mask_q;
  logic                                          irq_q;
  logic     [   NumCounters-1:0][RtCounterW-1:0] counter_q;

  // straps
  rt_addr_t                                      live_address;
  logic                                          live_parity;
  logic                                          parity_good;

  assign live_address = straps_i[StrapBits-2:0];
  assign live_parity  = straps_i[StrapBits-1];
  assign parity_good  = ^straps_i;

  // decode
  logic [OffsetBits-1:0] offset;
  logic                  mapped;
  logic                  read_only;
  logic [  AxiDataW-1:0] read_value;

  assign offset = {op_offset_i[OffsetBits-1:2], 2'b00};

  // registers are whole words, so the byte lane bits play no part
  logic unused_offset;
  assign unused_offset = ^op_offset_i[1:0];

  always_comb begin
    unique case (offset)
      RtRegId, RtRegVersion, RtRegStatus, RtRegStraps, RtRegSyncData, RtRegSyncTagLo,
          RtRegSyncTagHi, RtRegLastCommand, RtRegLastStatus, RtRegSelectedWord, RtRegLogWrIndex,
          RtRegLogOverflow, RtRegCntValid, RtRegCntError, RtRegCntIllegal, RtRegCntSuperseded:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  always_comb begin
    mapped     = 1'b1;
    read_value = '0;
    unique case (offset)
      RtRegId:            read_value = RtIdValue;
      RtRegVersion:       read_value = RtVersionValue;
      RtRegCtrl: begin
        read_value[RtCtrlEnableBit]    = enable_q;
        read_value[RtCtrlBroadcastBit] = broadcast_q;
        read_value[RtCtrlDbcAcceptBit] = dbc_accept_q;
      end
      RtRegStatus: begin
        read_value[RtStatusInitBusyBit]  = init_busy_i;
        read_value[RtStatusEnabledBit]   = enable_q;
        read_value[RtStatusMessageBit]   = state_i.message_active;
        read_value[RtStatusShutdownABit] = state_i.shutdown[0];
        read_value[RtStatusShutdownBBit] = state_i.shutdown[1];
        read_value[RtStatusTfInhibitBit] = state_i.tf_inhibit;
      end
      RtRegStraps: begin
        read_value[RtStrapsLiveLsb+:$bits(rt_addr_t)]    = live_address;
        read_value[RtStrapsLiveParityBit]                = live_parity;
        read_value[RtStrapsParityOkBit]                  = parity_good;
        read_value[RtStrapsLatchedLsb+:$bits(rt_addr_t)] = address_q;
        read_value[RtStrapsLatchedValidBit]              = address_valid_q;
      end
      RtRegStatusBits:    read_value = AxiDataW'(status_bits_q);
      RtRegRespDelay:     read_value = AxiDataW'(resp_delay_q);
      RtRegRtrtTimeout:   read_value = AxiDataW'(rtrt_timeout_q);
      RtRegVector:        read_value = AxiDataW'(vector_q);
      RtRegBitWord:       read_value = AxiDataW'(bit_word_q);
      RtRegSyncData:      read_value = AxiDataW'(state_i.sync_data);
      RtRegSyncTagLo:     read_value = state_i.sync_tag[AxiDataW-1:0];
      RtRegSyncTagHi:     read_value = sync_tag_hi_q;
      RtRegLastCommand: begin
        read_value[15:0]                = state_i.last_command;
        read_value[LastCommandValidBit] = state_i.last_command_valid;
      end
      RtRegLastStatus:    read_value = AxiDataW'(state_i.last_status);
      RtRegSelectedWord:  read_value = AxiDataW'(state_i.selected_word);
      RtRegLock:          read_value = lock_q;
      RtRegLogBase:       read_value[LogBaseLsb+:RtLogIndexW] = log_base_q;
      RtRegLogSize:       read_value = AxiDataW'(log_size_q);
      RtRegLogWrIndex:    read_value = AxiDataW'(log_wr_index_i);
      RtRegLogRdIndex:    read_value = AxiDataW'(log_rd_index_i);
      RtRegLogOverflow:   read_value = AxiDataW'(log_overflow_i);
      RtRegIrqStatus:     read_value = AxiDataW'(irq_status_q);
      RtRegIrqMask:       read_value = AxiDataW'(irq_mask_q);
      RtRegCntValid:      read_value = counter_q[CntValid];
      RtRegCntError:      read_value = counter_q[CntError];
      RtRegCntIllegal:    read_value = counter_q[CntIllegal];
      RtRegCntSuperseded: read_value = counter_q[CntSuperseded];
      RtRegCommand:       ;
      default:            mapped = 1'b0;
    endcase
  end

  // range checks on the whole written word
  logic resp_delay_ok;
  logic rtrt_timeout_ok;
  logic log_size_ok;
  logic log_rd_index_ok;
  logic enable_refused;

  assign resp_delay_ok = (op_wdata_i >= AxiDataW'(RespDelayMin)) &&
                         (op_wdata_i <= AxiDataW'(RespDelayMax));
  assign rtrt_timeout_ok = (op_wdata_i >= AxiDataW'(RtrtTimeoutMin)) &&
                           (op_wdata_i <= AxiDataW'(RtrtTimeoutMax));
  assign log_size_ok = (op_wdata_i >= AxiDataW'(RtMinLogSizeLog2)) &&
                       (op_wdata_i <= AxiDataW'(RtMaxLogSizeLog2));
  assign log_rd_index_ok = (op_wdata_i >> log_size_q) == '0;

  // a write that sets ENABLE latches the straps, and is refused when they are unusable
  assign enable_refused = op_wdata_i[RtCtrlEnableBit] && !enable_q &&
                          (init_busy_i || !parity_good || (live_address == rt_addr_t'(BroadcastRt)));

  // operation outcome
  logic write_op;
  logic refused;
  logic lock_op;
  logic apply;

  always_comb begin
    unique case (offset)
      RtRegCtrl:        refused = enable_refused;
      RtRegRespDelay:   refused = !resp_delay_ok;
      RtRegRtrtTimeout: refused = !rtrt_timeout_ok;
      RtRegLogSize:     refused = !log_size_ok;
      RtRegLogRdIndex:  refused = !log_rd_index_ok;
      default:          refused = 1'b0;
    endcase
    if (!mapped || read_only || (op_wstrb_i != '1)) begin
      refused = 1'b1;
    end
  end

  assign write_op = op_valid_i && op_write_i;
  assign lock_op = write_op && !refused && (offset == RtRegLock);
  assign op_done_o = lock_op ? lock_done_i : op_valid_i;
  assign op_error_o = op_valid_i && (op_write_i ? refused : !mapped);
  assign op_rdata_o = read_value;
  assign apply = write_op && !refused && op_done_o;

  // side effects
  assign lock_valid_o = lock_op;
  assign lock_value_o = op_wdata_i & LockMask;
  assign clear_counters_o = apply && (offset == RtRegCommand) &&
                            op_wdata_i[RtCommandClearCountersBit];
  assign log_restart_o = apply && ((offset == RtRegLogBase) || (offset == RtRegLogSize));
  assign log_rd_write_o = apply && (offset == RtRegLogRdIndex);
  assign log_rd_index_o = op_wdata_i[RtLogIndexW-1:0];

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      broadcast_q     <= 1'b0;
      dbc_accept_q    <= 1'b0;
      address_q       <= '0;
      address_valid_q <= 1'b0;
      status_bits_q   <= '0;
      resp_delay_q    <= RespDelayW'(RespDelayReset);
      rtrt_timeout_q  <= RtrtTimeoutW'(RtrtTimeoutReset);
      vector_q        <= '0;
      bit_word_q      <= '0;
      lock_q          <= '0;
      log_base_q      <= RtLogBaseReset;
      log_size_q      <= RtLogSizeReset;
      irq_mask_q      <= '0;
    end else if (apply) begin
      unique case (offset)
        RtRegCtrl: begin
          enable_q     <= op_wdata_i[RtCtrlEnableBit];
          broadcast_q  <= op_wdata_i[RtCtrlBroadcastBit];
          dbc_accept_q <= op_wdata_i[RtCtrlDbcAcceptBit];
          if (op_wdata_i[RtCtrlEnableBit] && !enable_q) begin
            address_q       <= live_address;
            address_valid_q <= 1'b1;
          end
        end
        RtRegStatusBits:  status_bits_q <= op_wdata_i[StatusBitsW-1:0];
        RtRegRespDelay:   resp_delay_q <= op_wdata_i[RespDelayW-1:0];
        RtRegRtrtTimeout: rtrt_timeout_q <= op_wdata_i[RtrtTimeoutW-1:0];
        RtRegVector:      vector_q <= op_wdata_i[15:0];
        RtRegBitWord:     bit_word_q <= op_wdata_i[15:0];
        RtRegLock:        lock_q <= lock_value_o;
        RtRegLogBase:     log_base_q <= op_wdata_i[LogBaseLsb+:RtLogIndexW];
        RtRegLogSize:     log_size_q <= op_wdata_i[RtLogSizeW-1:0];
        RtRegIrqMask:     irq_mask_q <= op_wdata_i[RtIrqCauses-1:0];
        default:          ;
      endcase
    end
  end

  // sync tag high half, taken by a read of the low half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_tag_hi_q <= '0;
    end else if (op_valid_i && !op_write_i && (offset == RtRegSyncTagLo)) begin
      sync_tag_hi_q <= state_i.sync_tag[TimeW-1:AxiDataW];
    end
  end

  // sticky causes; a cause raised while its bit is cleared stays set
  logic irq_clear;

  assign irq_clear = apply && (offset == RtRegIrqStatus);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(irq_clear ? op_wdata_i[RtIrqCauses-1:0] : '0)) | cause_i;
      irq_q        <= |(irq_status_q & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // saturating counters
  logic [NumCounters-1:0] count_inc;

  assign count_inc[CntValid]      = count_valid_i;
  assign count_inc[CntError]      = count_error_i;
  assign count_inc[CntIllegal]    = count_illegal_i;
  assign count_inc[CntSuperseded] = count_superseded_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else if (clear_counters_o) begin
      // an end in the clear cycle counts after the clear
      for (int i = 0; i < NumCounters; i++) begin
        counter_q[i] <= RtCounterW'(count_inc[i]);
      end
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (count_inc[i] && (counter_q[i] != '1)) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // configuration seen by the bus side
  always_comb begin
    cfg_o                  = '0;
    cfg_o.enable           = enable_q;
    cfg_o.broadcast_enable = broadcast_q;
    cfg_o.dbc_accept       = dbc_accept_q;
    cfg_o.address          = address_q;
    cfg_o.terminal_flag    = status_bits_q[RtBitsTerminalFlagBit];
    cfg_o.subsystem_flag   = status_bits_q[RtBitsSubsystemFlagBit];
    cfg_o.busy             = status_bits_q[RtBitsBusyBit];
    cfg_o.service_request  = status_bits_q[RtBitsServiceRequestBit];
    cfg_o.resp_delay       = resp_delay_q;
    cfg_o.rtrt_timeout     = rtrt_timeout_q;
    cfg_o.vector_word      = vector_q;
    cfg_o.bit_word         = bit_word_q;
  end

  assign log_base_o = log_base_q;
  assign log_size_o = log_size_q;

  // assertions
  `EP_ASSERT(LockReqHeld_A, lock_valid_o && !lock_done_i |=> lock_valid_o && $stable(lock_value_o))
  `EP_ASSERT(LockDoneExpected_A, lock_done_i |-> lock_valid_o)
  `EP_ASSERT(RespDelayRange_A,
             resp_delay_q >= RespDelayW'(RespDelayMin) && resp_delay_q <= RespDelayW'(RespDelayMax))
  `EP_ASSERT(RtrtTimeoutRange_A, rtrt_timeout_q >= RtrtTimeoutW'(RtrtTimeoutMin))
  `EP_ASSERT(
      LogSizeRange_A,
      log_size_q >= RtLogSizeW'(RtMinLogSizeLog2) && log_size_q <= RtLogSizeW'(RtMaxLogSizeLog2))
  `EP_ASSERT(EnableAfterInit_A, $rose(enable_q) |-> !$past(init_busy_i))
  `EP_ASSERT(EnableWithAddress_A,
             enable_q |-> address_valid_q && address_q != rt_addr_t'(BroadcastRt))
  `EP_ASSERT(LockEdgeBitsClear_A, lock_q[0] == 1'b0 && lock_q[AxiDataW-1] == 1'b0)
  `EP_ASSERT_KNOWN(DoneKnown_A, op_done_o)
  `EP_COVER(EnableRefused_C, op_error_o && (offset == RtRegCtrl))
  `EP_COVER(LockHeld_C, lock_valid_o && !lock_done_i)
  `EP_COVER(CauseMeetsClear_C, irq_clear && (cause_i & op_wdata_i[RtIrqCauses-1:0]) != '0)

endmodule
