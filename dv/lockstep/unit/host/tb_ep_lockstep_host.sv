module tb_ep_lockstep_host;
  import ep_common_pkg::AxiAddrW;
  import ep_lockstep_pkg::*;

  localparam int unsigned StateWords = 40;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // host bus
  logic                             s_axi_awvalid = 1'b0;
  logic                             s_axi_awready;
  logic        [      AxiAddrW-1:0] s_axi_awaddr = '0;
  logic                             s_axi_wvalid = 1'b0;
  logic                             s_axi_wready;
  logic        [              31:0] s_axi_wdata = '0;
  logic                             s_axi_bvalid;
  logic        [               1:0] s_axi_bresp;
  logic                             s_axi_arvalid = 1'b0;
  logic                             s_axi_arready;
  logic        [      AxiAddrW-1:0] s_axi_araddr = '0;
  logic                             s_axi_rvalid;
  logic        [              31:0] s_axi_rdata;
  logic        [               1:0] s_axi_rresp;

  // block side
  time_t                            time_count = 64'h1_0000_0000;
  region_t                          regions                      [NumRegions];
  logic                             enable;
  logic                             start;
  logic        [     IntervalW-1:0] interval;
  logic        [RollbackLimitW-1:0] max_rollbacks;
  logic        [    ResetHoldW-1:0] reset_hold;
  logic        [  HaltTimeoutW-1:0] halt_timeout;
  logic                             ckpt_req;
  logic                             ckpt_taken = 1'b0;
  logic                             selftest_go;
  logic        [   CompareBitW-1:0] selftest_bit;
  logic                             selftest_real;
  logic                             selftest_busy = 1'b0;
  logic                             selftest_done = 1'b0;
  logic                             selftest_passed = 1'b0;
  phase_e                           phase = PHASE_DISABLED;
  logic                             quiet = 1'b1;
  logic                             slot_valid = 1'b0;
  state_addr_t                      window_index;
  data_t                            window_data = '0;
  logic                             event_valid = 1'b0;
  event_t                           event_word = '0;
  logic                             irq;
  int                               errors = 0;
  int                               start_pulses = 0;

  always @(posedge clk) time_count <= time_count + 1;
  always @(posedge clk) window_data <= 32'ha000 + 32'(window_index);
  always @(posedge clk) if (start && rst_n) start_pulses++;

  ep_lockstep_host #(
      .StateWords(StateWords)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axi_awvalid_i    (s_axi_awvalid),
      .s_axi_awready_o    (s_axi_awready),
      .s_axi_awaddr_i     (s_axi_awaddr),
      .s_axi_awprot_i     (3'b000),
      .s_axi_wvalid_i     (s_axi_wvalid),
      .s_axi_wready_o     (s_axi_wready),
      .s_axi_wdata_i      (s_axi_wdata),
      .s_axi_wstrb_i      (4'hf),
      .s_axi_bvalid_o     (s_axi_bvalid),
      .s_axi_bready_i     (1'b1),
      .s_axi_bresp_o      (s_axi_bresp),
      .s_axi_arvalid_i    (s_axi_arvalid),
      .s_axi_arready_o    (s_axi_arready),
      .s_axi_araddr_i     (s_axi_araddr),
      .s_axi_arprot_i     (3'b000),
      .s_axi_rvalid_o     (s_axi_rvalid),
      .s_axi_rready_i     (1'b1),
      .s_axi_rdata_o      (s_axi_rdata),
      .s_axi_rresp_o      (s_axi_rresp),
      .time_i             (time_count),
      .regions_o          (regions),
      .enable_o           (enable),
      .start_o            (start),
      .interval_o         (interval),
      .max_rollbacks_o    (max_rollbacks),
      .reset_hold_o       (reset_hold),
      .halt_timeout_o     (halt_timeout),
      .ckpt_req_o         (ckpt_req),
      .ckpt_taken_i       (ckpt_taken),
      .selftest_go_o      (selftest_go),
      .selftest_bit_o     (selftest_bit),
      .selftest_real_o    (selftest_real),
      .selftest_busy_i    (selftest_busy),
      .selftest_done_i    (selftest_done),
      .selftest_passed_i  (selftest_passed),
      .selftest_reported_i(selftest_passed),
      .selftest_group_i   (GROUP_DATA),
      .selftest_seen_i    (8'd40),
      .phase_i            (phase),
      .fatal_i            (phase == PHASE_FATAL),
      .fatal_cause_i      (phase == PHASE_FATAL ? CAUSE_ROLLBACK_LIMIT : CAUSE_NONE),
      .slot_valid_i       (slot_valid),
      .commit_seq_i       (32'd7),
      .quiet_i            (quiet),
      .count_i            (6'd3),
      .window_index_o     (window_index),
      .window_data_i      (window_data),
      .event_valid_i      (event_valid),
      .event_i            (event_word),
      .irq_o              (irq)
  );


  // reference for the random part: counters, log and interrupt causes from
  // the specification's tables, applied in the clock the unit takes a write
  logic                               model_on = 1'b0;
  logic [NumCounters-1:0][31:0]       model_count;
  logic [            4:0]             model_wr;
  logic [            4:0]             model_rd;
  logic [           15:0]             model_overflow;
  logic [            7:0]             model_irq;
  logic [   LogDepth-1:0][ 3:0][31:0] model_log;

  function automatic logic [31:0] info_word(input event_t source);
    return 32'(source.kind) | 32'(source.cause) << 4 | 32'(source.group) << 8 |
        32'(source.bit_index) << 10 | 32'(source.device_repeat) << 18 |
        32'(source.abandoned) << 19 | 32'(source.no_slot) << 20 | 32'(source.pass) << 21;
  endfunction

  task automatic model_append(input event_t source);
    if (5'(model_wr - model_rd) < 5'd16) begin
      model_log[model_wr[3:0]] = {
        source.value, info_word(source), time_count[63:32], time_count[31:0]
      };
      model_wr = model_wr + 1'b1;
      model_irq[IrqLogBit] = 1'b1;
    end else begin
      if (model_overflow != 16'hffff) model_overflow = model_overflow + 1'b1;
      model_irq[IrqOverflowBit] = 1'b1;
    end
  endtask

  task automatic model_count_up(input int k);
    if (model_count[k] != 32'hffff_ffff) model_count[k] = model_count[k] + 1;
  endtask

  logic [7:0] model_mask = '0;
  logic       model_irq_out = 1'b0;

  // the unit's state of this clock against the reference, then one step
  always @(posedge clk) begin
    if (model_on) begin
      logic   [NumIrqCauses-1:0] clear_bits;
      logic                      clear_counts;
      event_t                    test_end;
      check("irq_o", 32'(irq), 32'(model_irq_out));
      check("IRQ_STATUS state", 32'(u_dut.irq_status_q), 32'(model_irq));
      check("LOG_WR_INDEX state", 32'(u_dut.log_wr_index), 32'(model_wr));
      check("LOG_RD_INDEX state", 32'(u_dut.log_rd_index), 32'(model_rd));
      check("LOG_OVERFLOW state", 32'(u_dut.log_overflow), 32'(model_overflow));
      for (int k = 0; k < NumCounters; k++) begin
        check($sformatf("counter %0d state", k), u_dut.counter_q[k], model_count[k]);
      end
      model_irq_out = |(model_irq & model_mask);
      if (u_dut.apply && (u_dut.offset == RegIrqMask)) model_mask = u_dut.op_wdata[7:0];
      clear_bits   = '0;
      clear_counts = 1'b0;
      if (u_dut.apply && (u_dut.offset == RegIrqStatus)) clear_bits = u_dut.op_wdata[7:0];
      if (u_dut.apply && (u_dut.offset == RegCommand)) clear_counts = u_dut.op_wdata[1];
      model_irq = model_irq & ~clear_bits;
      if (event_valid) begin
        unique case (event_word.kind)
          EVENT_CHECKPOINT: begin
            model_count_up(COUNT_CHECKPOINTS);
            model_irq[IrqCheckpointBit] = 1'b1;
          end
          EVENT_ROLLBACK: begin
            model_count_up(COUNT_ROLLBACKS);
            model_irq[IrqRollbackBit] = 1'b1;
            if (event_word.cause inside {CAUSE_MISMATCH, CAUSE_SELFTEST})
              model_count_up(COUNT_MISMATCH_FETCH + int'(event_word.group));
            if (event_word.cause inside {CAUSE_ALERT_A, CAUSE_ALERT_B})
              model_count_up(COUNT_ALERTS);
            if (event_word.cause == CAUSE_HALT_TIMEOUT) model_count_up(COUNT_HALT_TIMEOUTS);
            if (event_word.cause == CAUSE_PARITY) model_count_up(COUNT_PARITY_ERRORS);
          end
          EVENT_FATAL: begin
            model_irq[IrqFatalBit] = 1'b1;
            if (event_word.cause == CAUSE_SLOT_ERROR) model_count_up(COUNT_SLOT_UNCORRECTABLE);
          end
          EVENT_DRAIN_ERROR: begin
            model_count_up(COUNT_DRAIN_ERRORS);
            model_irq[IrqDrainErrorBit] = 1'b1;
          end
          EVENT_SLOT_FIXED: begin
            model_count_up(COUNT_SLOT_CORRECTED);
            model_irq[IrqSlotFixedBit] = 1'b1;
          end
          default: ;
        endcase
        model_append(event_word);
      end
      if (selftest_done) begin
        test_end                  = '0;
        test_end.kind             = EVENT_SELFTEST;
        test_end.pass             = selftest_passed;
        test_end.value            = 32'(selftest_bit);
        model_irq[IrqSelftestBit] = 1'b1;
        if (selftest_passed && !selftest_real) model_count_up(COUNT_SELFTESTS);
        model_append(test_end);
      end
      if (clear_counts) begin
        model_count    = '0;
        model_overflow = '0;
      end
      if (u_dut.apply && (u_dut.offset == RegLogRdIndex)) model_rd = u_dut.op_wdata[4:0];
    end
  end

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) begin
      $error("%s: got 0x%08x, expected 0x%08x", what, got, want);
      errors++;
    end
  endtask

  task automatic write(input logic [AxiAddrW-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = addr;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = data;
    do @(posedge clk); while (!s_axi_awready);
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    while (!s_axi_bvalid) @(negedge clk);
    resp = s_axi_bresp;
  endtask

  task automatic read(input logic [AxiAddrW-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    @(negedge clk);
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = addr;
    do @(posedge clk); while (!s_axi_arready);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    while (!s_axi_rvalid) @(negedge clk);
    data = s_axi_rdata;
    resp = s_axi_rresp;
  endtask

  task automatic expect_read(input string what, input logic [AxiAddrW-1:0] addr,
                             input logic [31:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    check({what, " response"}, 32'(resp), 32'(Okay));
    check(what, data, want);
  endtask

  task automatic expect_write(input string what, input logic [AxiAddrW-1:0] addr,
                              input logic [31:0] data, input logic [1:0] want);
    logic [1:0] resp;
    write(addr, data, resp);
    check({what, " response"}, 32'(resp), 32'(want));
  endtask

  task automatic expect_read_error(input string what, input logic [AxiAddrW-1:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    check(what, 32'(resp), 32'(Slverr));
  endtask

  // one event in the next clock
  task automatic send(input event_e kind, input cause_e cause, input group_e group,
                      input logic [7:0] bit_index, input logic [31:0] value);
    @(negedge clk);
    event_valid          = 1'b1;
    event_word           = '0;
    event_word.kind      = kind;
    event_word.cause     = cause;
    event_word.group     = group;
    event_word.bit_index = bit_index;
    event_word.value     = value;
    @(negedge clk);
    event_valid = 1'b0;
  endtask

  function automatic logic [AxiAddrW-1:0] counter(input counter_e k);
    return AxiAddrW'(RegCounterFirst) + AxiAddrW'(4 * int'(k));
  endfunction

  function automatic logic [AxiAddrW-1:0] log_word(input int entry, input int word);
    return AxiAddrW'(RegLogFirst) + AxiAddrW'(16 * entry + 4 * word);
  endfunction

  initial begin
    logic  [31:0] data;
    logic  [ 1:0] resp;
    time_t        stamp;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // reset values
    expect_read("ID", AxiAddrW'(RegId), IdValue);
    expect_read("VERSION", AxiAddrW'(RegVersion), VersionValue);
    expect_read("CKPT_INTERVAL reset", AxiAddrW'(RegCkptInterval), 32'd4096);
    expect_read("MAX_ROLLBACKS reset", AxiAddrW'(RegMaxRollbacks), 32'd3);
    expect_read("RESET_HOLD reset", AxiAddrW'(RegResetHold), 32'd4);
    expect_read("HALT_TIMEOUT reset", AxiAddrW'(RegHaltTimeout), 32'd1024);
    expect_read("STATUS reset", AxiAddrW'(RegStatus), 32'h0000_0340);
    expect_read("COMMIT_SEQ", AxiAddrW'(RegCommitSeq), 32'd7);

    // stored values
    expect_write("interval 1", AxiAddrW'(RegCkptInterval), 32'd1, Okay);
    expect_read("interval 1 stored", AxiAddrW'(RegCkptInterval), 32'd256);
    expect_write("interval 255", AxiAddrW'(RegCkptInterval), 32'h0100_00ff, Okay);
    expect_read("interval 255 stored", AxiAddrW'(RegCkptInterval), 32'd256);
    expect_write("interval 0", AxiAddrW'(RegCkptInterval), 32'd0, Okay);
    expect_read("interval 0 stored", AxiAddrW'(RegCkptInterval), 32'd0);
    expect_write("interval 300", AxiAddrW'(RegCkptInterval), 32'd300, Okay);
    check("interval port", 32'(interval), 32'd300);
    expect_write("reset hold 0", AxiAddrW'(RegResetHold), 32'd0, Okay);
    expect_read("reset hold 0 stored", AxiAddrW'(RegResetHold), 32'd1);
    expect_write("halt timeout 15", AxiAddrW'(RegHaltTimeout), 32'd15, Okay);
    expect_read("halt timeout 15 stored", AxiAddrW'(RegHaltTimeout), 32'd16);
    expect_write("halt timeout 17", AxiAddrW'(RegHaltTimeout), 32'd17, Okay);
    check("halt timeout port", 32'(halt_timeout), 32'd17);
    expect_write("max rollbacks", AxiAddrW'(RegMaxRollbacks), 32'h1ff, Okay);
    check("max rollbacks port", 32'(max_rollbacks), 32'hff);
    expect_write("region 2 mask", AxiAddrW'(RegRegionFirst) + 15'h14, 32'hffff_0000, Okay);
    expect_write("region 2 base", AxiAddrW'(RegRegionFirst) + 15'h10, 32'h8000_0000, Okay);
    expect_read("region 2 mask", AxiAddrW'(RegRegionFirst) + 15'h14, 32'hffff_0000);
    check("region 2 base port", regions[2].base, 32'h8000_0000);
    check("region 1 mask port", regions[1].mask, 32'h0);

    // refused and ignored accesses
    expect_read_error("hole 0x048", 15'h048);
    expect_read_error("hole 0x0a0", 15'h0a0);
    expect_read_error("counter 13", 15'h0f4);
    expect_read_error("past the map", 15'h300);
    expect_read_error("outside the window", 15'h1000);
    expect_read_error("ram window", 15'h4000);
    expect_write("log window write", log_word(0, 0), 32'd1, Slverr);
    expect_write("slot window write", AxiAddrW'(RegSlotFirst), 32'd1, Slverr);
    expect_write("ram window write", 15'h4000, 32'd1, Slverr);
    expect_write("read-only write", AxiAddrW'(RegId), 32'd1, Okay);
    expect_read("ID after write", AxiAddrW'(RegId), IdValue);
    expect_read("COMMAND reads 0", AxiAddrW'(RegCommand), 32'd0);

    // enable rules
    phase = PHASE_RUN;
    expect_write("enable while running", AxiAddrW'(RegControl), 32'd1, Slverr);
    phase = PHASE_DISABLED;
    quiet = 1'b0;
    expect_write("enable with ports busy", AxiAddrW'(RegControl), 32'd1, Slverr);
    check("no start", 32'(start_pulses), 32'd0);
    quiet = 1'b1;
    expect_write("enable", AxiAddrW'(RegControl), 32'd1, Okay);
    @(posedge clk);
    #1 phase = PHASE_RUN;
    check("one start", 32'(start_pulses), 32'd1);
    check("enable port", 32'(enable), 32'd1);
    expect_write("enable again", AxiAddrW'(RegControl), 32'd1, Okay);
    check("still one start", 32'(start_pulses), 32'd1);
    phase = PHASE_FATAL;
    send(EVENT_FATAL, CAUSE_ROLLBACK_LIMIT, GROUP_FETCH, 8'd0, 32'd0);
    expect_read("enable cleared by fatal", AxiAddrW'(RegControl), 32'd0);
    expect_read("fatal status", AxiAddrW'(RegStatus), 32'h0007_035e);
    expect_write("enable from fatal", AxiAddrW'(RegControl), 32'd1, Okay);
    @(posedge clk);
    #1 phase = PHASE_RUN;
    check("second start", 32'(start_pulses), 32'd2);
    expect_write("disable", AxiAddrW'(RegControl), 32'd0, Okay);
    check("enable port cleared", 32'(enable), 32'd0);

    // counters, last mismatch and interrupt
    expect_write("irq mask", AxiAddrW'(RegIrqMask), 32'h2, Okay);
    expect_write("irq clear all", AxiAddrW'(RegIrqStatus), 32'hff, Okay);
    check("irq low", 32'(irq), 32'd0);
    send(EVENT_ROLLBACK, CAUSE_MISMATCH, GROUP_STATE, 8'd110, 32'd0);
    @(posedge clk);
    #1 check("irq high", 32'(irq), 32'd1);
    expect_read("rollbacks", counter(COUNT_ROLLBACKS), 32'd1);
    expect_read("state mismatches", counter(COUNT_MISMATCH_STATE), 32'd1);
    expect_read("last mismatch", AxiAddrW'(RegLastMismatch), 32'h8000_026e);
    send(EVENT_ROLLBACK, CAUSE_ALERT_B, GROUP_FETCH, 8'd0, 32'd0);
    send(EVENT_ROLLBACK, CAUSE_PARITY, GROUP_FETCH, 8'd0, 32'd0);
    send(EVENT_SLOT_FIXED, CAUSE_NONE, GROUP_FETCH, 8'd0, 32'd3);
    send(EVENT_FATAL, CAUSE_SLOT_ERROR, GROUP_FETCH, 8'd0, 32'd0);
    send(EVENT_DRAIN_ERROR, CAUSE_NONE, GROUP_FETCH, 8'd0, 32'h40);
    send(EVENT_CHECKPOINT, CAUSE_NONE, GROUP_FETCH, 8'd0, 32'd8);
    expect_read("rollbacks", counter(COUNT_ROLLBACKS), 32'd3);
    expect_read("alerts", counter(COUNT_ALERTS), 32'd1);
    expect_read("parity", counter(COUNT_PARITY_ERRORS), 32'd1);
    expect_read("slot corrected", counter(COUNT_SLOT_CORRECTED), 32'd1);
    expect_read("slot uncorrectable", counter(COUNT_SLOT_UNCORRECTABLE), 32'd1);
    expect_read("drain errors", counter(COUNT_DRAIN_ERRORS), 32'd1);
    expect_read("checkpoints", counter(COUNT_CHECKPOINTS), 32'd1);
    expect_read("irq status", AxiAddrW'(RegIrqStatus), 32'h3f);
    expect_write("irq clear rollback", AxiAddrW'(RegIrqStatus), 32'h2, Okay);
    repeat (2) @(posedge clk);
    #1 check("irq low after clear", 32'(irq), 32'd0);
    expect_read("irq status after clear", AxiAddrW'(RegIrqStatus), 32'h3d);

    // a counter clear meets a counted event
    fork
      expect_write("clear", AxiAddrW'(RegCommand), 32'h2, Okay);
      begin
        @(negedge clk);
        while (!u_dut.reg_valid) @(negedge clk);
        event_valid     = 1'b1;
        event_word      = '0;
        event_word.kind = EVENT_CHECKPOINT;
        @(negedge clk);
        event_valid = 1'b0;
      end
    join
    expect_read("checkpoints after clear", counter(COUNT_CHECKPOINTS), 32'd0);
    expect_read("rollbacks after clear", counter(COUNT_ROLLBACKS), 32'd0);

    // pending checkpoint request
    expect_write("checkpoint request", AxiAddrW'(RegCommand), 32'h1, Okay);
    repeat (5) @(posedge clk);
    check("request pending", 32'(ckpt_req), 32'd1);
    @(negedge clk) ckpt_taken = 1'b1;
    @(negedge clk) ckpt_taken = 1'b0;
    check("request taken", 32'(ckpt_req), 32'd0);

    // the log holds the nine entries above, the clear's checkpoint among them
    expect_read("log write index", AxiAddrW'(RegLogWrIndex), 32'd9);
    expect_read("entry 0 kind", log_word(0, 2), 32'(EVENT_FATAL) | 32'(CAUSE_ROLLBACK_LIMIT) << 4);
    expect_read("entry 1 word 2", log_word(1, 2),
                32'(EVENT_ROLLBACK) | 32'(CAUSE_MISMATCH) << 4 | 32'd2 << 8 | 32'd110 << 10);
    expect_read("entry 6 value", log_word(6, 3), 32'h40);
    read(log_word(7, 0), stamp[31:0], resp);
    read(log_word(7, 1), stamp[63:32], resp);
    check("entry 7 time high", stamp[63:32], 32'd1);
    expect_write("consume", AxiAddrW'(RegLogRdIndex), 32'd9, Okay);

    // self-test, and its result in the clock of an event
    expect_write("selftest go", AxiAddrW'(RegSelftest), 32'h8000_0105, Okay);
    check("selftest bit", 32'(selftest_bit), 32'd5);
    check("selftest real", 32'(selftest_real), 32'd1);
    expect_read("selftest running", AxiAddrW'(RegSelftest), 32'h8000_0105);
    @(negedge clk) selftest_busy = 1'b1;
    expect_write("selftest while running", AxiAddrW'(RegSelftest), 32'h8000_0009, Okay);
    expect_read("selftest unchanged", AxiAddrW'(RegSelftest), 32'h8000_0105);
    @(negedge clk);
    selftest_done        = 1'b1;
    selftest_passed      = 1'b1;
    event_valid          = 1'b1;
    event_word           = '0;
    event_word.kind      = EVENT_ROLLBACK;
    event_word.cause     = CAUSE_SELFTEST;
    event_word.group     = GROUP_FETCH;
    event_word.bit_index = 8'd5;
    @(negedge clk);
    selftest_done = 1'b0;
    selftest_busy = 1'b0;
    event_valid   = 1'b0;
    expect_read("selftest idle", AxiAddrW'(RegSelftest), 32'h0000_0105);
    expect_read("selftest status", AxiAddrW'(RegSelftestStatus), 32'h0028_0107);
    expect_read("selftests not counted in mismatch mode", counter(COUNT_SELFTESTS), 32'd0);
    expect_read("fetch mismatch from selftest", counter(COUNT_MISMATCH_FETCH), 32'd1);
    expect_read("log write index after pair", AxiAddrW'(RegLogWrIndex), 32'd11);
    expect_read("pair first", log_word(9, 2),
                32'(EVENT_ROLLBACK) | 32'(CAUSE_SELFTEST) << 4 | 32'd5 << 10);
    expect_read("pair second", log_word(10, 2), 32'(EVENT_SELFTEST) | 32'd1 << 21);
    expect_read("pair second value", log_word(10, 3), 32'd5);
    read(log_word(9, 0), data, resp);
    expect_read("pair same time", log_word(10, 0), data);

    // overflow: 14 free entries, then 16 events
    for (int i = 0; i < 16; i++) begin
      send(EVENT_SLOT_FIXED, CAUSE_NONE, GROUP_FETCH, 8'd0, 32'(i));
    end
    expect_read("log full", AxiAddrW'(RegLogWrIndex), 32'd25);
    expect_read("overflow", AxiAddrW'(RegLogOverflow), 32'd2);
    expect_write("bad read index", AxiAddrW'(RegLogRdIndex), 32'd30, Okay);
    send(EVENT_SLOT_FIXED, CAUSE_NONE, GROUP_FETCH, 8'd0, 32'd9);
    expect_read("nothing written past the read index", AxiAddrW'(RegLogWrIndex), 32'd25);
    expect_read("overflow after bad index", AxiAddrW'(RegLogOverflow), 32'd3);
    expect_write("clear overflow", AxiAddrW'(RegCommand), 32'h2, Okay);
    expect_read("overflow cleared", AxiAddrW'(RegLogOverflow), 32'd0);

    // slot window
    expect_read("slot without commit", AxiAddrW'(RegSlotFirst) + 15'd12, 32'd0);
    slot_valid = 1'b1;
    expect_read("slot word 3", AxiAddrW'(RegSlotFirst) + 15'd12, 32'ha003);
    expect_read("slot word 39", AxiAddrW'(RegSlotFirst) + 15'd156, 32'ha027);
    expect_read("slot word 40", AxiAddrW'(RegSlotFirst) + 15'd160, 32'd0);


    // random events, self-test ends and host writes against the reference
    expect_write("selftest report mode", AxiAddrW'(RegSelftest), 32'h0000_0011, Okay);
    expect_write("clear before random", AxiAddrW'(RegCommand), 32'h2, Okay);
    expect_write("irq clear before random", AxiAddrW'(RegIrqStatus), 32'hff, Okay);
    read(AxiAddrW'(RegLogWrIndex), data, resp);
    expect_write("consume before random", AxiAddrW'(RegLogRdIndex), data, Okay);
    @(negedge clk);
    model_count    = '0;
    model_overflow = '0;
    model_irq      = '0;
    model_irq_out  = 1'b0;
    model_mask     = u_dut.irq_mask_q;
    model_wr       = data[4:0];
    model_rd       = data[4:0];
    for (int e = 0; e < LogDepth; e++) begin
      for (int w = 0; w < 4; w++) begin
        read(log_word(e, w), model_log[e][w], resp);
      end
    end
    model_on = 1'b1;
    for (int round = 0; round < 8; round++) begin
      fork
        begin
          for (int c = 0; c < 300; c++) begin
            @(negedge clk);
            event_valid = ($urandom_range(99) < 45);
            event_word  = '0;
            unique case ($urandom_range(
                4
            ))
              0: event_word.kind = EVENT_CHECKPOINT;
              1: event_word.kind = EVENT_ROLLBACK;
              2: event_word.kind = EVENT_FATAL;
              3: event_word.kind = EVENT_DRAIN_ERROR;
              default: event_word.kind = EVENT_SLOT_FIXED;
            endcase
            event_word.cause         = cause_e'($urandom_range(8));
            event_word.group         = group_e'($urandom_range(3));
            event_word.bit_index     = 8'($urandom);
            event_word.device_repeat = 1'($urandom);
            event_word.abandoned     = 1'($urandom);
            event_word.no_slot       = 1'($urandom);
            event_word.value         = $urandom;
            selftest_done            = ($urandom_range(99) < 10);
            selftest_passed          = 1'($urandom);
          end
          @(negedge clk);
          event_valid   = 1'b0;
          selftest_done = 1'b0;
        end
        begin
          for (int c = 0; c < 40; c++) begin
            unique case ($urandom_range(
                9
            ))
              0: write(AxiAddrW'(RegCommand), 32'h2, resp);
              1, 2: write(AxiAddrW'(RegIrqStatus), $urandom, resp);
              3: write(AxiAddrW'(RegIrqMask), $urandom, resp);
              4: write(AxiAddrW'(RegLogRdIndex), $urandom, resp);
              5, 6:
              write(AxiAddrW'(RegLogRdIndex), 32'(model_wr - 5'($urandom_range(12, 16))), resp);
              default: write(AxiAddrW'(RegLogRdIndex), 32'(model_wr - 5'($urandom_range(4))), resp);
            endcase
            repeat ($urandom_range(6)) @(negedge clk);
          end
        end
      join
      repeat (3) @(negedge clk);
      for (int k = 0; k < NumCounters; k++) begin
        expect_read($sformatf("round %0d counter %0d", round, k), counter(counter_e'(k)),
                    model_count[k]);
      end
      expect_read($sformatf("round %0d LOG_WR_INDEX", round), AxiAddrW'(RegLogWrIndex),
                  32'(model_wr));
      expect_read($sformatf("round %0d LOG_RD_INDEX", round), AxiAddrW'(RegLogRdIndex),
                  32'(model_rd));
      expect_read($sformatf("round %0d LOG_OVERFLOW", round), AxiAddrW'(RegLogOverflow),
                  32'(model_overflow));
      expect_read($sformatf("round %0d IRQ_STATUS", round), AxiAddrW'(RegIrqStatus),
                  32'(model_irq));
      for (int e = 0; e < LogDepth; e++) begin
        for (int w = 0; w < 4; w++) begin
          expect_read($sformatf("round %0d entry %0d word %0d", round, e, w), log_word(e, w),
                      model_log[e][w]);
        end
      end
    end
    model_on = 1'b0;

    repeat (5) @(posedge clk);
    if (errors == 0) begin
      $display("host smoke test: 1 passed, 0 failed");
    end else begin
      $display("host smoke test: 0 passed, 1 failed (%0d checks)", errors);
    end
    $finish;
  end

  initial begin
    #200us;
    $error("host smoke test: time-out");
    $finish;
  end

endmodule
