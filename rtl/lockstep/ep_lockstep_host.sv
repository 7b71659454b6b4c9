module ep_lockstep_host
  import ep_common_pkg::*;
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned StateWords = StateWordsDefault
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // simulation only, left open where rst_ni is itself the raw reset
`ifndef SYNTHESIS
    input  logic                             raw_rst_ni = 1'b1,
`endif
    input  logic                             s_axi_awvalid_i,
    output logic                             s_axi_awready_o,
    input  logic        [      AxiAddrW-1:0] s_axi_awaddr_i,
    input  logic        [               2:0] s_axi_awprot_i,
    input  logic                             s_axi_wvalid_i,
    output logic                             s_axi_wready_o,
    input  logic        [      AxiDataW-1:0] s_axi_wdata_i,
    input  logic        [    AxiDataW/8-1:0] s_axi_wstrb_i,
    output logic                             s_axi_bvalid_o,
    input  logic                             s_axi_bready_i,
    output logic        [               1:0] s_axi_bresp_o,
    input  logic                             s_axi_arvalid_i,
    output logic                             s_axi_arready_o,
    input  logic        [      AxiAddrW-1:0] s_axi_araddr_i,
    input  logic        [               2:0] s_axi_arprot_i,
    output logic                             s_axi_rvalid_o,
    input  logic                             s_axi_rready_i,
    output logic        [      AxiDataW-1:0] s_axi_rdata_o,
    output logic        [               1:0] s_axi_rresp_o,
    input  time_t                            time_i,
    output region_t                          regions_o          [NumRegions],
    output logic                             enable_o,
    output logic                             start_o,
    output logic        [     IntervalW-1:0] interval_o,
    output logic        [RollbackLimitW-1:0] max_rollbacks_o,
    output logic        [    ResetHoldW-1:0] reset_hold_o,
    output logic        [  HaltTimeoutW-1:0] halt_timeout_o,
    output logic                             ckpt_req_o,
    input  logic                             ckpt_taken_i,
    output logic                             selftest_go_o,
    output logic        [   CompareBitW-1:0] selftest_bit_o,
    output logic                             selftest_real_o,
    input  logic                             selftest_busy_i,
    input  logic                             selftest_done_i,
    input  logic                             selftest_passed_i,
    input  logic                             selftest_reported_i,
    input  group_e                           selftest_group_i,
    input  logic        [   CompareBitW-1:0] selftest_seen_i,
    input  phase_e                           phase_i,
    input  logic                             fatal_i,
    input  cause_e                           fatal_cause_i,
    input  logic                             slot_valid_i,
    input  logic        [          SeqW-1:0] commit_seq_i,
    input  logic                             quiet_i,
    input  logic        [   StoreCountW-1:0] count_i,
    output state_addr_t                      window_index_o,
    input  data_t                            window_data_i,
    input  logic                             event_valid_i,
    input  event_t                           event_i,
    output logic                             irq_o
);

  `include "ep_assert.svh"

  // register fields
  localparam int unsigned StatusPhaseLsb = 0;
  localparam int unsigned StatusFatalBit = 4;
  localparam int unsigned StatusSlotBit = 5;
  localparam int unsigned StatusQuietBit = 6;
  localparam int unsigned StatusSelftestBit = 7;
  localparam int unsigned StatusCountLsb = 8;
  localparam int unsigned StatusCauseLsb = 16;
  localparam int unsigned SelftestBitLsb = 0;
  localparam int unsigned SelftestRealBit = 8;
  localparam int unsigned SelftestGoBit = 31;
  localparam int unsigned SelftestDoneBit = 0;
  localparam int unsigned SelftestPassedBit = 1;
  localparam int unsigned SelftestReportedBit = 2;
  localparam int unsigned SelftestGroupLsb = 8;
  localparam int unsigned SelftestSeenLsb = 16;
  localparam int unsigned MismatchBitLsb = 0;
  localparam int unsigned MismatchGroupLsb = 8;
  localparam int unsigned MismatchValidBit = 31;

  // window sizes in bytes
  localparam int unsigned RegionBytes = 8;
  localparam int unsigned CounterBytes = 4;
  localparam int unsigned LogEntryBytes = 16;
  localparam int unsigned SlotWords = 1 << StateAddrW;

  // a slot word is answered this many clocks after its index is presented,
  // which covers a window port with one or two register stages
  localparam int unsigned WindowLatency = 2;

  localparam logic [ResetHoldW-1:0] ResetHoldFloor = 1;
  localparam int unsigned LogCountW = LogIndexW + 1;
  localparam int unsigned LogOverflowW = 16;

  // axi slave, with its ram window refused
  logic                  op_write;
  logic [  AxiAddrW-1:0] op_addr;
  logic [  AxiDataW-1:0] op_wdata;
  logic [AxiDataW/8-1:0] op_wstrb;
  logic                  reg_valid;
  logic                  reg_done;
  logic                  reg_error;
  logic [  AxiDataW-1:0] reg_rdata;
  logic                  ram_valid;

  ep_host_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
`ifndef SYNTHESIS
      .raw_rst_ni     (raw_rst_ni),
`endif
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .op_write_o     (op_write),
      .op_addr_o      (op_addr),
      .op_wdata_o     (op_wdata),
      .op_wstrb_o     (op_wstrb),
      .reg_valid_o    (reg_valid),
      .reg_done_i     (reg_done),
      .reg_error_i    (reg_error),
      .reg_rdata_i    (reg_rdata),
      .ram_valid_o    (ram_valid),
      .ram_done_i     (1'b1),
      .ram_error_i    (1'b1),
      .ram_rdata_i    ('0)
  );

  // registers are written whole, so strobes, protection and byte lanes are unused
  logic unused_bus;
  assign unused_bus = ^{s_axi_awprot_i, s_axi_arprot_i, op_wstrb, op_addr[AxiAddrW-1:RegAddrW],
                        op_addr[1:0], ram_valid};

  // decode
  logic [RegAddrW-1:0] offset;
  logic [RegAddrW-1:0] region_offset;
  logic [RegAddrW-1:0] counter_offset;
  logic [RegAddrW-1:0] log_offset;
  logic [RegAddrW-1:0] slot_offset;
  logic                in_region;
  logic                in_counter;
  logic                in_log;
  logic                in_slot;

  assign offset = {op_addr[RegAddrW-1:2], 2'b00};
  assign region_offset = offset - RegRegionFirst;
  assign counter_offset = offset - RegCounterFirst;
  assign log_offset = offset - RegLogFirst;
  assign slot_offset = offset - RegSlotFirst;
  assign in_region = (offset >= RegRegionFirst) &&
                     (region_offset < RegAddrW'(NumRegions * RegionBytes));
  assign in_counter = (offset >= RegCounterFirst) &&
                      (counter_offset < RegAddrW'(NumCounters * CounterBytes));
  assign in_log = (offset >= RegLogFirst) && (log_offset < RegAddrW'(LogDepth * LogEntryBytes));
  assign in_slot = (offset >= RegSlotFirst) && (slot_offset < RegAddrW'(SlotWords * 4));

  logic        [$clog2(NumRegions)-1:0] region_index;
  logic                                 region_mask;
  logic        [  $bits(counter_e)-1:0] counter_index;
  logic        [         LogIndexW-1:0] log_entry;
  logic        [                   1:0] log_word;
  state_addr_t                          slot_word;

  assign region_index = region_offset[3+:$clog2(NumRegions)];
  assign region_mask = region_offset[2];
  assign counter_index = counter_offset[2+:$bits(counter_e)];
  assign log_entry = log_offset[4+:LogIndexW];
  assign log_word = log_offset[3:2];
  assign slot_word = slot_offset[2+:StateAddrW];

  // register state
  region_t                                    regions_q         [NumRegions];
  logic                                       enable_q;
  logic                                       start_q;
  logic                                       ckpt_req_q;
  logic    [     IntervalW-1:0]               interval_q;
  logic    [RollbackLimitW-1:0]               max_rollbacks_q;
  logic    [    ResetHoldW-1:0]               reset_hold_q;
  logic    [  HaltTimeoutW-1:0]               halt_timeout_q;
  logic    [   CompareBitW-1:0]               selftest_bit_q;
  logic                                       selftest_real_q;
  logic                                       selftest_go_q;
  logic                                       selftest_launch_q;
  logic                                       result_done_q;
  logic                                       result_passed_q;
  logic                                       result_reported_q;
  group_e                                     result_group_q;
  logic    [   CompareBitW-1:0]               result_seen_q;
  logic    [  NumIrqCauses-1:0]               irq_status_q;
  logic    [  NumIrqCauses-1:0]               irq_mask_q;
  logic                                       irq_q;
  logic                                       mismatch_valid_q;
  group_e                                     mismatch_group_q;
  logic    [   CompareBitW-1:0]               mismatch_bit_q;
  logic    [   NumCounters-1:0][CounterW-1:0] counter_q;

  // log
  logic    [     LogCountW-1:0]               log_wr_index;
  logic    [     LogCountW-1:0]               log_rd_index;
  logic    [  LogOverflowW-1:0]               log_overflow;
  data_t                                      log_read_data;

  // self-test runs from the go write until the comparator reports its end
  logic                                       selftest_running;

  assign selftest_running = selftest_launch_q || selftest_busy_i || selftest_done_i;

  // single registers
  logic  single_mapped;
  data_t single_value;

  always_comb begin
    single_mapped = 1'b1;
    single_value  = '0;
    unique case (offset)
      RegId:           single_value = IdValue;
      RegVersion:      single_value = VersionValue;
      RegControl:      single_value[ControlEnableBit] = enable_q;
      RegCommand:      ;
      RegStatus: begin
        single_value[StatusPhaseLsb+:$bits(phase_e)] = phase_i;
        single_value[StatusFatalBit]                 = fatal_i;
        single_value[StatusSlotBit]                  = slot_valid_i;
        single_value[StatusQuietBit]                 = quiet_i;
        single_value[StatusSelftestBit]              = selftest_running;
        single_value[StatusCountLsb+:StoreCountW]    = count_i;
        single_value[StatusCauseLsb+:$bits(cause_e)] = fatal_cause_i;
      end
      RegCkptInterval: single_value = DataW'(interval_q);
      RegMaxRollbacks: single_value = DataW'(max_rollbacks_q);
      RegResetHold:    single_value = DataW'(reset_hold_q);
      RegHaltTimeout:  single_value = DataW'(halt_timeout_q);
      RegSelftest: begin
        single_value[SelftestBitLsb+:CompareBitW] = selftest_bit_q;
        single_value[SelftestRealBit]             = selftest_real_q;
        single_value[SelftestGoBit]               = selftest_running;
      end
      RegSelftestStatus: begin
        single_value[SelftestDoneBit]                  = result_done_q;
        single_value[SelftestPassedBit]                = result_passed_q;
        single_value[SelftestReportedBit]              = result_reported_q;
        single_value[SelftestGroupLsb+:$bits(group_e)] = result_group_q;
        single_value[SelftestSeenLsb+:CompareBitW]     = result_seen_q;
      end
      RegIrqStatus:    single_value = DataW'(irq_status_q);
      RegIrqMask:      single_value = DataW'(irq_mask_q);
      RegLastMismatch: begin
        single_value[MismatchBitLsb+:CompareBitW]      = mismatch_bit_q;
        single_value[MismatchGroupLsb+:$bits(group_e)] = mismatch_group_q;
        single_value[MismatchValidBit]                 = mismatch_valid_q;
      end
      RegCommitSeq:    single_value = commit_seq_i;
      RegLogWrIndex:   single_value = DataW'(log_wr_index);
      RegLogRdIndex:   single_value = DataW'(log_rd_index);
      RegLogOverflow:  single_value = DataW'(log_overflow);
      default:         single_mapped = 1'b0;
    endcase
  end

  // windows; the counter view is padded to a power of two so that no index
  // reads past the last counter
  logic  [2**$bits(counter_e)-1:0][CounterW-1:0] counter_view;
  data_t                                         slot_value;
  data_t                                         read_value;
  logic                                          mapped;

  assign slot_value = (slot_valid_i && (slot_word < StateAddrW'(StateWords))) ? window_data_i : '0;
  assign counter_view = $bits(counter_view)'(counter_q);
  assign mapped = single_mapped || in_region || in_counter || in_log || in_slot;

  always_comb begin
    if (in_region) begin
      read_value = region_mask ? regions_q[region_index].mask : regions_q[region_index].base;
    end else if (in_counter) begin
      read_value = counter_view[counter_index];
    end else if (in_log) begin
      read_value = log_read_data;
    end else if (in_slot) begin
      read_value = slot_value;
    end else begin
      read_value = single_value;
    end
  end

  // slot word reads wait for the window port
  logic [$clog2(WindowLatency+1)-1:0] window_age_q;
  logic                               window_read;
  logic                               window_ready;

  assign window_read  = reg_valid && !op_write && in_slot;
  assign window_ready = window_age_q == ($clog2(WindowLatency + 1))'(WindowLatency);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_age_q <= '0;
    end else if (!window_read || window_ready) begin
      window_age_q <= '0;
    end else begin
      window_age_q <= window_age_q + 1'b1;
    end
  end

  assign window_index_o = slot_word;

  // operation outcome
  logic enable_set;
  logic enable_accept;
  logic write_refused;
  logic apply;

  assign enable_set = (offset == RegControl) && op_wdata[ControlEnableBit] && !enable_q;
  assign enable_accept = ((phase_i == PHASE_DISABLED) || (phase_i == PHASE_FATAL)) && quiet_i;
  assign write_refused = !mapped || in_log || in_slot || (enable_set && !enable_accept);

  assign reg_done = reg_valid && (op_write || !in_slot || window_ready);
  assign reg_error = op_write ? write_refused : !mapped;
  assign reg_rdata = read_value;
  assign apply = reg_valid && op_write && !write_refused;

  // stored values
  logic [IntervalW-1:0] interval_written;
  logic [IntervalW-1:0] interval_stored;
  logic [ResetHoldW-1:0] reset_hold_stored;
  logic [HaltTimeoutW-1:0] halt_timeout_stored;

  assign interval_written = op_wdata[IntervalW-1:0];
  assign interval_stored = ((interval_written != '0) &&
                            (interval_written < IntervalW'(IntervalFloor))) ?
      IntervalW'(IntervalFloor) : interval_written;
  assign reset_hold_stored = (op_wdata[ResetHoldW-1:0] == '0) ? ResetHoldFloor :
      op_wdata[ResetHoldW-1:0];
  assign halt_timeout_stored = (op_wdata[HaltTimeoutW-1:0] < HaltTimeoutFloor) ?
      HaltTimeoutFloor : op_wdata[HaltTimeoutW-1:0];

  // configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q      <= IntervalReset;
      max_rollbacks_q <= RollbackLimitReset;
      reset_hold_q    <= ResetHoldReset;
      halt_timeout_q  <= HaltTimeoutReset;
      irq_mask_q      <= '0;
    end else if (apply) begin
      unique case (offset)
        RegCkptInterval: interval_q <= interval_stored;
        RegMaxRollbacks: max_rollbacks_q <= op_wdata[RollbackLimitW-1:0];
        RegResetHold:    reset_hold_q <= reset_hold_stored;
        RegHaltTimeout:  halt_timeout_q <= halt_timeout_stored;
        RegIrqMask:      irq_mask_q <= op_wdata[NumIrqCauses-1:0];
        default:         ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRegions; r++) begin
        regions_q[r] <= '0;
      end
    end else if (apply && in_region) begin
      if (region_mask) begin
        regions_q[region_index].mask <= op_wdata;
      end else begin
        regions_q[region_index].base <= op_wdata;
      end
    end
  end

  // enable and start
  logic fatal_entry;
  logic start;

  assign fatal_entry = event_valid_i && (event_i.kind == EVENT_FATAL);
  assign start = apply && enable_set;

  // an accepted set in the clock of a fatal entry wins, because the
  // controller is then in the fatal phase and takes the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      start_q  <= 1'b0;
    end else begin
      start_q <= start;
      if (start) begin
        enable_q <= 1'b1;
      end else if (fatal_entry || (apply && (offset == RegControl) &&
                                   !op_wdata[ControlEnableBit])) begin
        enable_q <= 1'b0;
      end
    end
  end

  // command
  logic clear_counters;
  logic ckpt_request;

  assign clear_counters = apply && (offset == RegCommand) && op_wdata[CommandClearBit];
  assign ckpt_request   = apply && (offset == RegCommand) && op_wdata[CommandCheckpointBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_req_q <= 1'b0;
    end else if (ckpt_request) begin
      ckpt_req_q <= 1'b1;
    end else if (ckpt_taken_i) begin
      ckpt_req_q <= 1'b0;
    end
  end

  // self-test control; the register is frozen while a test runs
  logic selftest_write;
  logic selftest_start;

  assign selftest_write = apply && (offset == RegSelftest) && !selftest_running;
  assign selftest_start = selftest_write && op_wdata[SelftestGoBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selftest_bit_q    <= '0;
      selftest_real_q   <= 1'b0;
      selftest_go_q     <= 1'b0;
      selftest_launch_q <= 1'b0;
    end else begin
      selftest_go_q <= selftest_start;
      if (selftest_write) begin
        selftest_bit_q  <= op_wdata[SelftestBitLsb+:CompareBitW];
        selftest_real_q <= op_wdata[SelftestRealBit];
      end
      if (selftest_start) begin
        selftest_launch_q <= 1'b1;
      end else if (selftest_busy_i || selftest_done_i) begin
        selftest_launch_q <= 1'b0;
      end
    end
  end

  // self-test result, cleared when the next test starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_done_q     <= 1'b0;
      result_passed_q   <= 1'b0;
      result_reported_q <= 1'b0;
      result_group_q    <= GROUP_FETCH;
      result_seen_q     <= '0;
    end else if (selftest_done_i) begin
      result_done_q     <= 1'b1;
      result_passed_q   <= selftest_passed_i;
      result_reported_q <= selftest_reported_i;
      result_group_q    <= selftest_group_i;
      result_seen_q     <= selftest_seen_i;
    end else if (selftest_start) begin
      result_done_q     <= 1'b0;
      result_passed_q   <= 1'b0;
      result_reported_q <= 1'b0;
      result_group_q    <= GROUP_FETCH;
      result_seen_q     <= '0;
    end
  end

  // event decode
  event_e kind;
  logic   rollback;
  logic   mismatch_rollback;

  assign kind = event_valid_i ? event_i.kind : EVENT_NONE;
  assign rollback = kind == EVENT_ROLLBACK;
  assign mismatch_rollback = rollback &&
                             ((event_i.cause == CAUSE_MISMATCH) || (event_i.cause == CAUSE_SELFTEST));

  // last mismatch that caused a rollback
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_valid_q <= 1'b0;
      mismatch_group_q <= GROUP_FETCH;
      mismatch_bit_q   <= '0;
    end else if (mismatch_rollback) begin
      mismatch_valid_q <= 1'b1;
      mismatch_group_q <= event_i.group;
      mismatch_bit_q   <= event_i.bit_index;
    end
  end

  // saturating counters; the clear wins over an event in its clock, and a
  // self-test in mismatch mode counts in its group rather than as a self-test
  logic [NumCounters-1:0] count_event;

  always_comb begin
    count_event = '0;
    count_event[COUNT_CHECKPOINTS] = kind == EVENT_CHECKPOINT;
    count_event[COUNT_ROLLBACKS] = rollback;
    count_event[COUNT_MISMATCH_FETCH] = mismatch_rollback && (event_i.group == GROUP_FETCH);
    count_event[COUNT_MISMATCH_DATA] = mismatch_rollback && (event_i.group == GROUP_DATA);
    count_event[COUNT_MISMATCH_STATE] = mismatch_rollback && (event_i.group == GROUP_STATE);
    count_event[COUNT_MISMATCH_CONTROL] = mismatch_rollback && (event_i.group == GROUP_CONTROL);
    count_event[COUNT_ALERTS]             = rollback && ((event_i.cause == CAUSE_ALERT_A) ||
                                                         (event_i.cause == CAUSE_ALERT_B));
    count_event[COUNT_HALT_TIMEOUTS] = rollback && (event_i.cause == CAUSE_HALT_TIMEOUT);
    count_event[COUNT_SLOT_CORRECTED] = kind == EVENT_SLOT_FIXED;
    count_event[COUNT_SLOT_UNCORRECTABLE] = (kind == EVENT_FATAL) &&
                                            (event_i.cause == CAUSE_SLOT_ERROR);
    count_event[COUNT_PARITY_ERRORS] = rollback && (event_i.cause == CAUSE_PARITY);
    count_event[COUNT_DRAIN_ERRORS] = kind == EVENT_DRAIN_ERROR;
    count_event[COUNT_SELFTESTS] = selftest_done_i && selftest_passed_i && !selftest_real_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else if (clear_counters) begin
      counter_q <= '0;
    end else begin
      for (int k = 0; k < NumCounters; k++) begin
        if (count_event[k] && (counter_q[k] != '1)) begin
          counter_q[k] <= counter_q[k] + 1'b1;
        end
      end
    end
  end

  // event log
  event_t selftest_event;
  logic   log_written;
  logic   log_dropped;

  always_comb begin
    selftest_event       = '0;
    selftest_event.kind  = EVENT_SELFTEST;
    selftest_event.pass  = selftest_passed_i;
    selftest_event.value = 32'(selftest_bit_q);
  end

  ep_lockstep_host_log #(
      .OverflowW(LogOverflowW)
  ) u_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .event_valid_i   (event_valid_i),
      .event_i         (event_i),
      .selftest_valid_i(selftest_done_i),
      .selftest_i      (selftest_event),
      .rd_write_i      (apply && (offset == RegLogRdIndex)),
      .rd_index_i      (op_wdata[LogCountW-1:0]),
      .clear_overflow_i(clear_counters),
      .wr_index_o      (log_wr_index),
      .rd_index_o      (log_rd_index),
      .overflow_o      (log_overflow),
      .written_o       (log_written),
      .dropped_o       (log_dropped),
      .read_entry_i    (log_entry),
      .read_word_i     (log_word),
      .read_data_o     (log_read_data)
  );

  // interrupt causes; a cause raised in the clock of its clear stays set
  logic [NumIrqCauses-1:0] cause;
  logic [NumIrqCauses-1:0] irq_clear;

  always_comb begin
    cause                      = '0;
    cause[IrqCheckpointBit]    = kind == EVENT_CHECKPOINT;
    cause[IrqRollbackBit]      = rollback;
    cause[IrqFatalBit]         = fatal_entry;
    cause[IrqDrainErrorBit]    = kind == EVENT_DRAIN_ERROR;
    cause[IrqSlotFixedBit] = kind == EVENT_SLOT_FIXED;
    cause[IrqLogBit]           = log_written;
    cause[IrqOverflowBit]      = log_dropped;
    cause[IrqSelftestBit]      = selftest_done_i;
  end

  assign irq_clear = (apply && (offset == RegIrqStatus)) ? op_wdata[NumIrqCauses-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | cause;
      irq_q        <= |(irq_status_q & irq_mask_q);
    end
  end

  // outputs
  assign regions_o       = regions_q;
  assign enable_o        = enable_q;
  assign start_o         = start_q;
  assign interval_o      = interval_q;
  assign max_rollbacks_o = max_rollbacks_q;
  assign reset_hold_o    = reset_hold_q;
  assign halt_timeout_o  = halt_timeout_q;
  assign ckpt_req_o      = ckpt_req_q;
  assign selftest_go_o   = selftest_go_q;
  assign selftest_bit_o  = selftest_bit_q;
  assign selftest_real_o = selftest_real_q;
  assign irq_o           = irq_q;

  // assertions
  `EP_ASSERT_KNOWN(ReadDataKnown_A, (reg_done && !op_write) ? reg_rdata : '0)
  `EP_ASSERT_KNOWN(DoneKnown_A, {reg_done, reg_error})
  `EP_ASSERT_KNOWN(InputsKnown_A, {event_valid_i, selftest_done_i, ckpt_taken_i, phase_i, quiet_i})
  `EP_ASSERT(IrqFollows_A, 1'b1 |=> irq_o == $past(|(irq_status_q & irq_mask_q)))
  `EP_ASSERT(StartWhenStopped_A,
             start_o |-> ((phase_i == PHASE_DISABLED) || (phase_i == PHASE_FATAL)) && quiet_i)
  `EP_ASSERT(StartOneClock_A, start_o |=> !start_o)
  `EP_ASSERT(StartEnables_A, start_o |-> enable_o)
  `EP_ASSERT(FatalClearsEnable_A, fatal_entry && !start |=> !enable_o)
  `EP_ASSERT(CkptReqHeld_A, ckpt_req_o && !ckpt_taken_i |=> ckpt_req_o)
  `EP_ASSERT(GoWhenIdle_A, selftest_go_o |-> $past(!selftest_running))
  `EP_ASSERT(GoOneClock_A, selftest_go_o |=> !selftest_go_o)
  `EP_ASSERT(IntervalStored_A, (interval_q == '0) || (interval_q >= IntervalW'(IntervalFloor)))
  `EP_ASSERT(ResetHoldStored_A, reset_hold_q != '0)
  `EP_ASSERT(HaltTimeoutStored_A, halt_timeout_q >= HaltTimeoutFloor)
  `EP_ASSERT(WindowIndexHeld_A, window_read && !reg_done |=> $stable(window_index_o))

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter_check
    `EP_ASSERT(CounterNoWrap_A, !clear_counters |=> counter_q[k] >= $past(counter_q[k]))
  end

  `EP_COVER(EnableRefused_C, reg_valid && op_write && enable_set && !enable_accept)
  `EP_COVER(StartFromFatal_C, start && (phase_i == PHASE_FATAL))
  `EP_COVER(ClearMeetsEvent_C, clear_counters && (count_event != '0))
  `EP_COVER(SelftestMeetsEvent_C, selftest_done_i && event_valid_i)
  `EP_COVER(SelftestWriteIgnored_C, apply && (offset == RegSelftest) && selftest_running)
  `EP_COVER(SlotRead_C, window_read && window_ready)
  `EP_COVER(IrqClearMeetsCause_C, (irq_clear & cause) != '0)
  `EP_COVER(CkptRequestMeetsTaken_C, ckpt_request && ckpt_taken_i)

endmodule
