module ep_host_regs
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_reg_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           op_valid_i,
    input  logic                                           op_write_i,
    input  logic          [$bits(RegId)-1:0]               op_offset_i,
    input  logic          [    AxiDataW-1:0]               op_wdata_i,
    output logic                                           op_done_o,
    output logic                                           op_error_o,
    output logic          [    AxiDataW-1:0]               op_rdata_o,
    output sched_cfg_t                                     sched_cfg_o,
    output timing_t                                        timing_o,
    output policy_table_t                                  policies_o,
    output health_cfg_t                                    health_cfg_o,
    output log_cfg_t                                       log_cfg_o,
    input  logic                                           frame_running_i,
    input  offset_t                                        frame_now_i,
    input  logic          [ MinorIndexW-1:0]               minor_index_i,
    input  logic                                           retry_busy_i,
    input  logic          [  AperCountW-1:0]               aper_count_i,
    input  logic                                           health_clear_busy_i,
    input  logic          [    NumBuses-1:0][  NumRts-1:0] demoted_i,
    input  logic          [             3:0][AxiDataW-1:0] health_snapshot_i,
    output logic                                           push_valid_o,
    output desc_index_t                                    push_index_o,
    input  logic                                           push_ready_i,
    output logic                                           flush_o,
    output logic                                           health_req_o,
    output logic                                           health_restore_o,
    output rt_addr_t                                       health_rt_o,
    output logic                                           health_bus_o,
    input  logic                                           health_ack_i,
    output logic                                           commit_req_o,
    output ram_addr_t                                      commit_addr_o,
    output ram_data_t                                      commit_data_o,
    input  logic                                           commit_gnt_i,
    output logic                                           toggle_write_o,
    output desc_index_t                                    toggle_index_o,
    output logic                                           toggle_value_o,
    output logic                                           log_restart_o,
    output logic                                           log_rd_write_o,
    output logic          [   LogIndexW-1:0]               log_rd_index_o,
    input  logic          [   LogIndexW-1:0]               log_wr_index_i,
    input  logic          [   LogIndexW-1:0]               log_rd_index_i,
    input  logic          [LogOverflowW-1:0]               log_overflow_i,
    output logic                                           clear_counters_o,
    input  logic                                           count_completed_i,
    input  logic                                           count_failed_i,
    input  logic                                           count_skipped_i,
    input  logic                                           count_late_i,
    input  logic                                           count_overrun_i
);

  `include "ep_assert.svh"

  localparam int unsigned OffsetBits = $bits(RegId);
  localparam int unsigned RespMaxLsb = 16;
  localparam int unsigned RestoreMLsb = 8;
  localparam int unsigned FrameTimeLsb = 8;
  localparam int unsigned HealthBusBit = 8;
  localparam int unsigned LogBaseLsb = 4;
  localparam int unsigned PolicyAlternateBit = 4;
  localparam int unsigned PolicyTriggerLsb = 8;
  localparam int unsigned MaxMinorCount = 2 ** MinorIndexW;

  // counter order follows the register offsets
  localparam int unsigned CntCompleted = 0;
  localparam int unsigned CntFailed = 1;
  localparam int unsigned CntSkipped = 2;
  localparam int unsigned CntLate = 3;
  localparam int unsigned CntOverrun = 4;
  localparam int unsigned NumCounters = 5;

  // register state
  sched_cfg_t                                     sched_cfg_q;
  timing_t                                        timing_q;
  policy_table_t                                  policies_q;
  health_cfg_t                                    health_cfg_q;
  log_cfg_t                                       log_cfg_q;
  logic          [    AxiDataW-1:0]               commit_lo_q;
  logic          [    AxiDataW-1:0]               commit_hi_q;
  rt_addr_t                                       select_rt_q;
  logic                                           select_bus_q;
  logic          [ NumCounters-1:0][CounterW-1:0] counter_q;

  // decode
  logic          [  OffsetBits-1:0]               offset;
  logic                                           is_policy;
  logic          [PolicyIndexW-1:0]               policy_sel;
  logic                                           is_counter;
  logic          [  OffsetBits-1:0]               counter_sel;
  logic                                           is_snapshot;
  logic          [             1:0]               snapshot_sel;
  logic                                           mapped;
  logic                                           read_only;
  logic          [    AxiDataW-1:0]               read_value;

  assign offset = {op_offset_i[OffsetBits-1:2], 2'b00};

  // registers are whole words, so the byte lane bits play no part
  logic unused_offset;
  assign unused_offset = ^op_offset_i[1:0];

  assign is_policy = (offset >= RegPolicyBase) &&
                     (offset < RegPolicyBase + OffsetBits'(4 * NumPolicies));
  assign policy_sel = offset[2+:PolicyIndexW];
  assign is_counter = (offset >= RegCntCompleted) && (offset <= RegCntOverrun);
  assign counter_sel = (offset - RegCntCompleted) >> 2;
  assign is_snapshot = (offset >= RegHealthSnap0) && (offset <= RegHealthSnap3);
  assign snapshot_sel = offset[3:2] - RegHealthSnap0[3:2];

  always_comb begin
    unique case (offset)
      RegId, RegVersion, RegStatus, RegLogWrIndex, RegLogOverflow, RegFrameStatus, RegAperStatus,
          RegDemotedA, RegDemotedB:
      read_only = 1'b1;
      default: read_only = is_counter || is_snapshot;
    endcase
  end

  always_comb begin
    mapped     = 1'b1;
    read_value = '0;
    unique case (offset)
      RegId:            read_value = IdValue;
      RegVersion:       read_value = VersionValue;
      RegCtrl: begin
        read_value[CtrlEnableBit]     = sched_cfg_q.enable;
        read_value[CtrlAperEnableBit] = sched_cfg_q.aper_enable;
      end
      RegStatus: begin
        read_value[StatusClearBusyBit]  = health_clear_busy_i;
        read_value[StatusRunningBit]    = frame_running_i;
        read_value[StatusMessageBit]    = retry_busy_i;
        read_value[StatusCommitBusyBit] = commit_req_o;
      end
      RegCommand:       ;
      RegStartTimeLo:   read_value = sched_cfg_q.start_time[AxiDataW-1:0];
      RegStartTimeHi:   read_value = sched_cfg_q.start_time[TimeW-1:AxiDataW];
      RegMinorPeriod:   read_value = AxiDataW'(sched_cfg_q.minor_period);
      RegMinorCount:    read_value = AxiDataW'(sched_cfg_q.minor_count);
      RegGap:           read_value = AxiDataW'(timing_q.gap);
      RegTimeout:       read_value = AxiDataW'(timing_q.timeout);
      RegRespWindow: begin
        read_value[RespTimeW-1:0]         = timing_q.resp_min;
        read_value[RespMaxLsb+:RespTimeW] = timing_q.resp_max;
      end
      RegFailsafe:      read_value = AxiDataW'(timing_q.failsafe);
      RegHealthCfg: begin
        read_value[ThresholdW-1:0]          = health_cfg_q.demote_n;
        read_value[RestoreMLsb+:ThresholdW] = health_cfg_q.restore_m;
      end
      RegLogBase:       read_value[LogBaseLsb+:$bits(log_cfg_q.base)] = log_cfg_q.base;
      RegLogSize:       read_value = AxiDataW'(log_cfg_q.size_log2);
      RegLogWrIndex:    read_value = AxiDataW'(log_wr_index_i);
      RegLogRdIndex:    read_value = AxiDataW'(log_rd_index_i);
      RegLogOverflow:   read_value = AxiDataW'(log_overflow_i);
      // the frame time counts from reset, so it reads 0 until frames run
      RegFrameStatus: begin
        if (frame_running_i) begin
          read_value[MinorIndexW-1:0]       = minor_index_i;
          read_value[FrameTimeLsb+:OffsetW] = frame_now_i;
        end
      end
      RegAperPush:      ;
      RegAperStatus:    read_value = AxiDataW'(aper_count_i);
      RegCommitLo:      read_value = commit_lo_q;
      RegCommitHi:      read_value = commit_hi_q;
      RegCommitIndex:   ;
      RegHealthSelect: begin
        read_value[$bits(rt_addr_t)-1:0] = select_rt_q;
        read_value[HealthBusBit]         = select_bus_q;
      end
      RegHealthRestore: ;
      RegDemotedA:      read_value = AxiDataW'(demoted_i[0]);
      RegDemotedB:      read_value = AxiDataW'(demoted_i[1]);
      default: begin
        mapped = is_policy || is_counter || is_snapshot;
        if (is_policy) begin
          read_value[RetryCountW-1:0] = policies_q[policy_sel].retries;
          read_value[PolicyAlternateBit] = policies_q[policy_sel].alternate_first;
          read_value[PolicyTriggerLsb+:$bits(policies_q[0].triggers)] =
              policies_q[policy_sel].triggers;
        end else if (is_counter) begin
          for (int i = 0; i < NumCounters; i++) begin
            if (counter_sel == OffsetBits'(i)) begin
              read_value = counter_q[i];
            end
          end
        end else if (is_snapshot) begin
          read_value = health_snapshot_i[snapshot_sel];
        end
      end
    endcase
  end

  // operation outcome
  logic write_op;
  logic refused;
  logic health_op;
  logic commit_op;
  logic apply;

  assign write_op = op_valid_i && op_write_i;
  assign refused    = !mapped || read_only ||
                      ((offset == RegCtrl) && op_wdata_i[CtrlEnableBit] && health_clear_busy_i) ||
                      ((offset == RegAperPush) && !push_ready_i);
  assign health_op = write_op && ((offset == RegHealthSelect) || (offset == RegHealthRestore));
  assign commit_op = write_op && (offset == RegCommitIndex);

  always_comb begin
    if (health_op) begin
      op_done_o = health_ack_i;
    end else if (commit_op) begin
      op_done_o = commit_gnt_i;
    end else begin
      op_done_o = op_valid_i;
    end
  end

  assign op_error_o = op_valid_i && (op_write_i ? refused : !mapped);
  assign op_rdata_o = read_value;
  assign apply = write_op && !refused && op_done_o;

  // side effects
  assign push_valid_o = write_op && (offset == RegAperPush) && push_ready_i;
  assign push_index_o = op_wdata_i[DescIndexW-1:0];
  assign flush_o = apply && (offset == RegCommand) && op_wdata_i[CommandFlushBit];
  assign clear_counters_o = apply && (offset == RegCommand) && op_wdata_i[CommandClearCountersBit];
  assign log_restart_o = apply && ((offset == RegLogBase) || (offset == RegLogSize));
  assign log_rd_write_o = apply && (offset == RegLogRdIndex);
  assign log_rd_index_o = op_wdata_i[LogIndexW-1:0];

  assign health_req_o = health_op;
  assign health_restore_o = (offset == RegHealthRestore);
  assign health_rt_o = op_wdata_i[$bits(rt_addr_t)-1:0];
  assign health_bus_o = op_wdata_i[HealthBusBit];

  assign commit_req_o = commit_op;
  assign commit_addr_o = ram_addr_t'(DescRowBase) + ram_addr_t'({op_wdata_i[DescIndexW-1:0], 1'b0});
  assign commit_data_o = {commit_hi_q, commit_lo_q};
  assign toggle_write_o = commit_op && commit_gnt_i;
  assign toggle_index_o = op_wdata_i[DescIndexW-1:0];
  assign toggle_value_o = commit_hi_q[AxiDataW-1];

  // clamped write values
  logic [       GapW-1:0] gap_value;
  logic [  FailsafeW-1:0] failsafe_value;
  logic [MinorCountW-1:0] minor_count_value;
  logic [   LogSizeW-1:0] log_size_value;

  always_comb begin
    gap_value = op_wdata_i[GapW-1:0];
    if (gap_value < GapW'(MinGap)) begin
      gap_value = GapW'(MinGap);
    end

    failsafe_value = op_wdata_i[FailsafeW-1:0];
    if (failsafe_value < FailsafeW'(MinFailsafe)) begin
      failsafe_value = FailsafeW'(MinFailsafe);
    end

    minor_count_value = op_wdata_i[MinorCountW-1:0];
    if (minor_count_value == '0) begin
      minor_count_value = MinorCountW'(1);
    end else if (minor_count_value > MinorCountW'(MaxMinorCount)) begin
      minor_count_value = MinorCountW'(MaxMinorCount);
    end

    log_size_value = op_wdata_i[LogSizeW-1:0];
    if (log_size_value < LogSizeW'(MinLogSizeLog2)) begin
      log_size_value = LogSizeW'(MinLogSizeLog2);
    end else if (log_size_value > LogSizeW'(MaxLogSizeLog2)) begin
      log_size_value = LogSizeW'(MaxLogSizeLog2);
    end
  end

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_cfg_q.enable       <= 1'b0;
      sched_cfg_q.aper_enable  <= 1'b0;
      sched_cfg_q.start_time   <= '0;
      sched_cfg_q.minor_period <= MinorPeriodReset;
      sched_cfg_q.minor_count  <= MinorCountReset;
      timing_q.gap             <= GapReset;
      timing_q.timeout         <= TimeoutReset;
      timing_q.resp_min        <= RespMinReset;
      timing_q.resp_max        <= RespMaxReset;
      timing_q.failsafe        <= FailsafeReset;
      health_cfg_q.demote_n    <= DemoteNReset;
      health_cfg_q.restore_m   <= RestoreMReset;
      log_cfg_q.base           <= LogBaseReset;
      log_cfg_q.size_log2      <= LogSizeReset;
      policies_q               <= '0;
      commit_lo_q              <= '0;
      commit_hi_q              <= '0;
      select_rt_q              <= '0;
      select_bus_q             <= 1'b0;
    end else if (apply) begin
      unique case (offset)
        RegCtrl: begin
          sched_cfg_q.enable      <= op_wdata_i[CtrlEnableBit];
          sched_cfg_q.aper_enable <= op_wdata_i[CtrlAperEnableBit];
        end
        RegStartTimeLo: sched_cfg_q.start_time[AxiDataW-1:0] <= op_wdata_i;
        RegStartTimeHi: sched_cfg_q.start_time[TimeW-1:AxiDataW] <= op_wdata_i;
        RegMinorPeriod: sched_cfg_q.minor_period <= op_wdata_i[OffsetW-1:0];
        RegMinorCount: sched_cfg_q.minor_count <= minor_count_value;
        RegGap: timing_q.gap <= gap_value;
        RegTimeout: timing_q.timeout <= op_wdata_i[TimeoutW-1:0];
        RegRespWindow: begin
          timing_q.resp_min <= op_wdata_i[RespTimeW-1:0];
          timing_q.resp_max <= op_wdata_i[RespMaxLsb+:RespTimeW];
        end
        RegFailsafe: timing_q.failsafe <= failsafe_value;
        RegHealthCfg: begin
          health_cfg_q.demote_n  <= op_wdata_i[ThresholdW-1:0];
          health_cfg_q.restore_m <= op_wdata_i[RestoreMLsb+:ThresholdW];
        end
        RegLogBase: log_cfg_q.base <= op_wdata_i[LogBaseLsb+:$bits(log_cfg_q.base)];
        RegLogSize: log_cfg_q.size_log2 <= log_size_value;
        RegCommitLo: commit_lo_q <= op_wdata_i;
        RegCommitHi: commit_hi_q <= op_wdata_i;
        RegHealthSelect: begin
          select_rt_q  <= op_wdata_i[$bits(rt_addr_t)-1:0];
          select_bus_q <= op_wdata_i[HealthBusBit];
        end
        default: begin
          if (is_policy) begin
            policies_q[policy_sel].retries <= op_wdata_i[RetryCountW-1:0];
            policies_q[policy_sel].alternate_first <= op_wdata_i[PolicyAlternateBit];
            policies_q[policy_sel].triggers <= op_wdata_i[PolicyTriggerLsb+:$bits(
                policies_q[0].triggers
            )];
          end
        end
      endcase
    end
  end

  // saturating counters
  logic [NumCounters-1:0] count_inc;

  assign count_inc[CntCompleted] = count_completed_i;
  assign count_inc[CntFailed]    = count_failed_i;
  assign count_inc[CntSkipped]   = count_skipped_i;
  assign count_inc[CntLate]      = count_late_i;
  assign count_inc[CntOverrun]   = count_overrun_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else if (clear_counters_o) begin
      // an event in the clear cycle counts after the clear
      for (int i = 0; i < NumCounters; i++) begin
        counter_q[i] <= CounterW'(count_inc[i]);
      end
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (count_inc[i] && (counter_q[i] != '1)) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  assign sched_cfg_o  = sched_cfg_q;
  assign timing_o     = timing_q;
  assign policies_o   = policies_q;
  assign health_cfg_o = health_cfg_q;
  assign log_cfg_o    = log_cfg_q;

  // assertions
  `EP_ASSERT(HealthReqHeld_A, health_req_o && !health_ack_i |=> health_req_o && $stable
                              ({health_restore_o, health_rt_o, health_bus_o}))
  `EP_ASSERT(HealthAckExpected_A, health_ack_i |-> health_req_o)
  `EP_ASSERT(CommitReqHeld_A, commit_req_o && !commit_gnt_i |=> commit_req_o && $stable
                              ({commit_addr_o, commit_data_o}))
  `EP_ASSERT(GapMin_A, timing_q.gap >= GapW'(MinGap))
  `EP_ASSERT(FailsafeMin_A, timing_q.failsafe >= FailsafeW'(MinFailsafe))
  `EP_ASSERT(MinorCountRange_A,
             sched_cfg_q.minor_count >= 1 && sched_cfg_q.minor_count <= MinorCountW'(MaxMinorCount))
  `EP_ASSERT(EnableAfterClear_A, $rose(sched_cfg_q.enable) |-> !$past(health_clear_busy_i))
  `EP_ASSERT_KNOWN(DoneKnown_A, op_done_o)
  `EP_COVER(EnableRefused_C, op_error_o && (offset == RegCtrl))
  `EP_COVER(PushRefused_C, op_error_o && (offset == RegAperPush))

endmodule
