module tb_ls_ckpt
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = 2,
    parameter int unsigned StateWords = 40
);

  localparam int unsigned HaltDelay = 3;
  localparam int unsigned DrainClocks = 6;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             enable = 1'b0;
  logic                             start = 1'b0;
  logic        [     IntervalW-1:0] interval = '0;
  logic        [RollbackLimitW-1:0] max_rollbacks = 8'd3;
  logic        [    ResetHoldW-1:0] reset_hold = 8'd4;
  logic        [  HaltTimeoutW-1:0] halt_timeout = 16'd64;
  logic                             host_req = 1'b0;
  logic                             host_taken;
  logic                             core_rst_n;
  logic                             halt_req;
  state_addr_t                      state_addr;
  logic                             state_we;
  data_t                            state_wdata;
  logic                             halted = 1'b0;
  data_t                            state_rdata = '0;
  logic        [               1:0] alert = '0;
  mismatch_t                        mismatch = '0;
  logic                             compare_enable;
  logic                             grant_enable;
  logic                             drop;
  logic                             drain;
  logic                             quiet = 1'b1;
  logic                             device_ckpt_req = 1'b0;
  logic                             device_load = 1'b0;
  logic                             highwater = 1'b0;
  logic                             device_store = 1'b0;
  logic                             parity_error = 1'b0;
  logic                             drain_start;
  logic                             drain_done = 1'b0;
  logic                             drain_error = 1'b0;
  addr_t                            drain_error_addr = '0;
  logic                             flush;
  phase_e                           phase;
  logic                             fatal;
  cause_e                           fatal_cause;
  logic                             slot_valid;
  logic        [          SeqW-1:0] commit_seq;
  state_addr_t                      window_index = '0;
  data_t                            window_data;
  logic                             event_valid;
  event_t                           event_data;

  ep_lockstep_ckpt #(
      .Stagger   (Stagger),
      .StateWords(StateWords)
  ) u_ckpt (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .start_i           (start),
      .interval_i        (interval),
      .max_rollbacks_i   (max_rollbacks),
      .reset_hold_i      (reset_hold),
      .halt_timeout_i    (halt_timeout),
      .host_ckpt_req_i   (host_req),
      .host_ckpt_taken_o (host_taken),
      .core_rst_n_o      (core_rst_n),
      .halt_req_o        (halt_req),
      .state_addr_o      (state_addr),
      .state_we_o        (state_we),
      .state_wdata_o     (state_wdata),
      .halted_i          (halted),
      .state_rdata_i     (state_rdata),
      .alert_i           (alert),
      .mismatch_i        (mismatch),
      .compare_enable_o  (compare_enable),
      .grant_enable_o    (grant_enable),
      .drop_o            (drop),
      .drain_o           (drain),
      .quiet_i           (quiet),
      .device_ckpt_req_i (device_ckpt_req),
      .device_load_i     (device_load),
      .highwater_i       (highwater),
      .device_store_i    (device_store),
      .parity_error_i    (parity_error),
      .drain_start_o     (drain_start),
      .drain_done_i      (drain_done),
      .drain_error_i     (drain_error),
      .drain_error_addr_i(drain_error_addr),
      .flush_o           (flush),
      .phase_o           (phase),
      .fatal_o           (fatal),
      .fatal_cause_o     (fatal_cause),
      .slot_valid_o      (slot_valid),
      .commit_seq_o      (commit_seq),
      .window_index_i    (window_index),
      .window_data_o     (window_data),
      .event_valid_o     (event_valid),
      .event_o           (event_data)
  );

  always #5 clk = !clk;

  int clock_count = 0;
  int errors = 0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
  end

  task automatic check(input logic condition, input string what);
    if (!condition) begin
      errors++;
      $display("ERROR clock %0d: %s", clock_count, what);
    end
  endtask

  // core A: halts HaltDelay clocks after its request, and changes its state
  // while it runs, so that a restore can be seen
  data_t state[StateWords];
  int halt_count = 0;
  logic never_halt = 1'b0;

  always @(posedge clk) begin
    state_rdata <= (int'(state_addr) < StateWords) ? state[state_addr] : '0;
    if (!core_rst_n) begin
      halted <= 1'b0;
      halt_count <= 0;
      for (int i = 0; i < StateWords; i++) begin
        state[i] <= '0;
      end
    end else if (halt_req) begin
      if (state_we) begin
        state[state_addr] <= state_wdata;
      end
      if (halt_count == HaltDelay && !never_halt) begin
        halted <= 1'b1;
      end else begin
        halt_count <= halt_count + 1;
      end
    end else begin
      halted <= 1'b0;
      halt_count <= 0;
      for (int i = 0; i < StateWords; i++) begin
        state[i] <= state[i] + data_t'(i + 1);
      end
    end
  end

  // store buffer: a drain ends DrainClocks after its start
  int   drain_count = -1;
  logic drain_error_last = 1'b0;

  always @(posedge clk) begin
    drain_done  <= 1'b0;
    drain_error <= 1'b0;
    if (drain_start) begin
      drain_count <= DrainClocks;
    end else if (drain_count > 0) begin
      drain_count <= drain_count - 1;
    end else if (drain_count == 0) begin
      drain_count <= -1;
      drain_done <= 1'b1;
      drain_error <= drain_error_last;
      drain_error_addr <= 32'h0000_1230;
    end
  end

  // events, one a clock at most
  event_t events[$];
  int event_clocks[$];

  always @(negedge clk) begin
    if (event_valid) begin
      events.push_back(event_data);
      event_clocks.push_back(clock_count);
    end
  end

  task automatic step(input int clocks = 1);
    repeat (clocks) @(posedge clk);
    #1;
  endtask

  task automatic wait_phase(input phase_e target, input int limit = 2000);
    int waited = 0;
    while (phase != target && waited < limit) begin
      step();
      waited++;
    end
    check(phase == target, $sformatf("phase %s not reached, at %s", target.name(), phase.name()));
  endtask

  task automatic expect_event(input event_e kind, input cause_e cause, input logic [31:0] value);
    // the monitor takes an event at the falling edge of its clock
    if (events.size() == 0) begin
      @(negedge clk);
      #1;
    end
    check(events.size() > 0, $sformatf("no %s event", kind.name()));
    if (events.size() > 0) begin
      event_t seen = events.pop_front();
      void'(event_clocks.pop_front());
      check(seen.kind == kind, $sformatf("event %s, expected %s", seen.kind.name(), kind.name()));
      check(seen.cause == cause, $sformatf("cause %s, expected %s", seen.cause.name(), cause.name()
            ));
      check(seen.value == value, $sformatf("value %0d, expected %0d", seen.value, value));
    end
  endtask

  task automatic report(input group_e group, input int bit_index, input logic selftest = 1'b0);
    mismatch = '{
        valid: 1'b1,
        selftest: selftest,
        group: group,
        bit_index: CompareBitW'(bit_index)
    };
    step();
    mismatch = '0;
  endtask

  task automatic raise_alert(input logic [1:0] cores);
    alert = cores;
    step();
    alert = '0;
  endtask

  task automatic enable_block();
    enable = 1'b1;
    start  = 1'b1;
    step();
    start = 1'b0;
    check(phase == PHASE_RUN, "run after start");
    check(core_rst_n && !halt_req, "core released after start");
  endtask

  task automatic checkpoint(input int seq);
    int halted_clock;
    int released_clock;
    host_req = 1'b1;
    wait_phase(PHASE_CKPT_HALT);
    check(host_taken, "host request taken in the first halt clock");
    host_req = 1'b0;
    while (!halted) step();
    halted_clock = clock_count;
    wait_phase(PHASE_CKPT_COMMIT);
    check(!halt_req, "halt released in the commit clock");
    released_clock = clock_count;
    check(released_clock - halted_clock <= StateWords + Stagger + DrainClocks + 16, $sformatf(
          "checkpoint took %0d clocks", released_clock - halted_clock));
    step();
    check(commit_seq == seq, $sformatf("commit sequence %0d", commit_seq));
  endtask

  data_t saved[StateWords];
  int    mismatch_clock;
  int    commit_clock;
  int    halt_clock;

  initial begin
    step(3);
    rst_n = 1'b1;
    step(2);
    check(phase == PHASE_DISABLED && !core_rst_n && !halt_req && flush, "disabled after reset");

    // checkpoint, then window reads of the committed slot
    enable_block();
    step(20);
    checkpoint(1);
    expect_event(EVENT_CHECKPOINT, CAUSE_NONE, 1);
    for (int i = 0; i < StateWords; i++) begin
      saved[i] = u_ckpt.u_slots.code_q[u_ckpt.u_slots.committed_q][i][DataW-1:0];
    end
    window_index = 6'd5;
    step(2);
    check(window_data == saved[5], "window word 5");
    window_index = StateAddrW'(StateWords);
    step(2);
    check(window_data == '0, "window past the state words");

    // a mismatch reported in clock t+2 starts the rollback in t+3, and the
    // restore returns the core to the checkpoint
    step(30);
    u_ckpt.u_slots.code_q[u_ckpt.u_slots.committed_q][7][3] ^= 1'b1;
    mismatch_clock = clock_count;
    report(GROUP_DATA, 40);
    check(phase == PHASE_RB_QUIESCE, "quiesce in the clock after the report");
    check(event_valid && event_data.kind == EVENT_ROLLBACK && clock_count == mismatch_clock + 1,
          "rollback event in the clock after the report");
    check(
        event_data.group == GROUP_DATA && event_data.bit_index == 8'd40 && !event_data.abandoned &&
          !event_data.no_slot,
        "rollback event fields");
    expect_event(EVENT_ROLLBACK, CAUSE_MISMATCH, 1);
    wait_phase(PHASE_RB_RESET);
    check(!core_rst_n && halt_req && compare_enable, "core reset with halt high");
    wait_phase(PHASE_RB_RELEASE);
    check(!halt_req, "halt low in release");
    for (int i = 0; i < StateWords; i++) begin
      check(state[i] == saved[i], $sformatf("word %0d restored", i));
    end
    expect_event(EVENT_SLOT_FIXED, CAUSE_NONE, 7);
    step();
    check(phase == PHASE_RUN, "run after release");

    // a report on core B's last state word, in the last compare clock,
    // abandons the checkpoint
    step(10);
    host_req = 1'b1;
    wait_phase(PHASE_CKPT_READ);
    host_req = 1'b0;
    step(StateWords + Stagger + 2);
    check(phase == PHASE_CKPT_COMPARE, "last compare clock");
    report(GROUP_STATE, 103);
    check(phase == PHASE_RB_QUIESCE && event_valid && event_data.abandoned,
          "abandoned in the last compare clock");
    expect_event(EVENT_ROLLBACK, CAUSE_MISMATCH, 1);
    wait_phase(PHASE_RUN);
    expect_event(EVENT_SLOT_FIXED, CAUSE_NONE, 7);

    // a buffer parity error abandons the checkpoint
    step(10);
    host_req = 1'b1;
    wait_phase(PHASE_CKPT_COMPARE);
    host_req = 1'b0;
    parity_error = 1'b1;
    wait_phase(PHASE_RB_QUIESCE, 20);
    parity_error = 1'b0;
    check(event_valid && event_data.abandoned, "abandoned for parity");
    expect_event(EVENT_ROLLBACK, CAUSE_PARITY, 1);
    wait_phase(PHASE_RUN);
    expect_event(EVENT_SLOT_FIXED, CAUSE_NONE, 7);

    // a device load asks for a checkpoint, and a rollback before its commit
    // repeats the load
    step(10);
    device_load = 1'b1;
    step();
    device_load = 1'b0;
    check(phase == PHASE_CKPT_HALT, "checkpoint for a device load");
    wait_phase(PHASE_CKPT_READ);
    raise_alert(2'b01);
    check(event_valid && event_data.device_repeat, "device load repeated");
    expect_event(EVENT_ROLLBACK, CAUSE_ALERT_A, 1);
    wait_phase(PHASE_RUN);
    expect_event(EVENT_SLOT_FIXED, CAUSE_NONE, 7);

    // an alert in clock a rolls back in a+1, and with MAX_ROLLBACKS 0 the
    // second rollback since the commit is fatal
    max_rollbacks = '0;
    step(10);
    raise_alert(2'b11);
    check(phase == PHASE_RB_QUIESCE, "quiesce in the clock after an alert");
    expect_event(EVENT_ROLLBACK, CAUSE_ALERT_A, 1);
    wait_phase(PHASE_FATAL);
    step();
    check(fatal && fatal_cause == CAUSE_ROLLBACK_LIMIT && !core_rst_n && !halt_req && flush,
          "fatal for the rollback limit");
    expect_event(EVENT_FATAL, CAUSE_ROLLBACK_LIMIT, 0);

    // a new start clears the slots and the count, and a rollback without a
    // slot restarts the cores
    max_rollbacks = 8'd3;
    enable_block();
    check(!fatal && !slot_valid && commit_seq == 0, "start clears fatal, slots and sequence");
    step(10);
    report(GROUP_STATE, 110, 1'b1);
    check(event_valid && event_data.no_slot, "rollback without a slot");
    expect_event(EVENT_ROLLBACK, CAUSE_SELFTEST, 0);
    wait_phase(PHASE_RB_HALT);
    wait_phase(PHASE_RB_RELEASE, 20);

    // a mismatch during the drain waits for the commit
    wait_phase(PHASE_RUN);
    step(10);
    host_req = 1'b1;
    wait_phase(PHASE_CKPT_DRAIN);
    host_req = 1'b0;
    step();
    report(GROUP_FETCH, 3);
    wait_phase(PHASE_CKPT_COMMIT, 20);
    step();
    check(phase == PHASE_RB_QUIESCE, "rollback right after the commit");
    expect_event(EVENT_CHECKPOINT, CAUSE_NONE, 1);
    expect_event(EVENT_ROLLBACK, CAUSE_MISMATCH, 1);
    wait_phase(PHASE_RUN);

    // a core that does not halt is rolled back, abandoning the checkpoint
    never_halt = 1'b1;
    step(10);
    host_req = 1'b1;
    wait_phase(PHASE_CKPT_HALT);
    host_req   = 1'b0;
    halt_clock = clock_count;
    wait_phase(PHASE_RB_QUIESCE, halt_timeout + 2);
    check(clock_count - halt_clock == halt_timeout, $sformatf(
          "halt timeout after %0d clocks", clock_count - halt_clock));
    check(event_valid && event_data.abandoned, "abandoned by the halt timeout");
    expect_event(EVENT_ROLLBACK, CAUSE_HALT_TIMEOUT, 1);
    wait_phase(PHASE_RB_HALT);
    wait_phase(PHASE_RB_QUIESCE, halt_timeout + 2);
    expect_event(EVENT_ROLLBACK, CAUSE_HALT_TIMEOUT, 1);
    never_halt = 1'b0;
    wait_phase(PHASE_RUN);

    // an errored last drain write is logged ahead of the commit, and the
    // interval timer starts at the commit
    drain_error_last = 1'b1;
    interval = 24'd300;
    checkpoint(2);
    drain_error_last = 1'b0;
    expect_event(EVENT_DRAIN_ERROR, CAUSE_NONE, 32'h0000_1230);
    commit_clock = clock_count - 1;
    expect_event(EVENT_CHECKPOINT, CAUSE_NONE, 2);
    wait_phase(PHASE_CKPT_HALT, 400);
    check(clock_count - commit_clock == 301, $sformatf(
          "interval checkpoint %0d clocks after the commit", clock_count - commit_clock));
    interval = '0;
    wait_phase(PHASE_CKPT_COMMIT);
    step();
    expect_event(EVENT_CHECKPOINT, CAUSE_NONE, 3);

    // reports are ignored until Stagger + 2 clocks into core A's reset, and
    // one after that starts a new rollback right after the halt release
    step(10);
    raise_alert(2'b01);
    expect_event(EVENT_ROLLBACK, CAUSE_ALERT_A, 3);
    wait_phase(PHASE_RB_RESET);
    step(Stagger + 1);
    report(GROUP_FETCH, 1);
    report(GROUP_CONTROL, 135);
    wait_phase(PHASE_RB_RELEASE);
    step();
    check(
        phase == PHASE_RB_QUIESCE && event_valid && event_data.group == GROUP_CONTROL &&
          event_data.bit_index == 8'd135,
        "kept report rolls back after the release");
    expect_event(EVENT_ROLLBACK, CAUSE_MISMATCH, 3);
    wait_phase(PHASE_RUN);

    // a double error in the committed slot is fatal during the restore
    step(10);
    u_ckpt.u_slots.code_q[u_ckpt.u_slots.committed_q][12][3:2] ^= 2'b11;
    raise_alert(2'b01);
    expect_event(EVENT_ROLLBACK, CAUSE_ALERT_A, 3);
    wait_phase(PHASE_FATAL);
    expect_event(EVENT_FATAL, CAUSE_SLOT_ERROR, 0);
    check(
        state[11] == u_ckpt.u_slots.code_q[u_ckpt.u_slots.committed_q][11][DataW-1:0] &&
          state[12] != u_ckpt.u_slots.code_q[u_ckpt.u_slots.committed_q][12][DataW-1:0],
        "restore stops at the bad word");

    // ENABLE cleared in the reset of a rollback keeps the core in reset
    enable_block();
    step(10);
    raise_alert(2'b10);
    expect_event(EVENT_ROLLBACK, CAUSE_ALERT_B, 0);
    wait_phase(PHASE_RB_RESET);
    enable = 1'b0;
    step();
    check(phase == PHASE_STOPPING && !core_rst_n && halt_req, "stopping in reset");
    wait_phase(PHASE_DISABLED, 5);

    // ENABLE cleared in the run phase and in a checkpoint
    enable_block();
    step(10);
    enable = 1'b0;
    quiet  = 1'b0;
    step();
    check(phase == PHASE_STOPPING && !compare_enable && drop, "stopping");
    step(5);
    quiet = 1'b1;
    wait_phase(PHASE_DISABLED, 5);
    check(!core_rst_n && !halt_req && flush, "disabled after the stop");
    enable_block();
    step(10);
    host_req = 1'b1;
    wait_phase(PHASE_CKPT_DRAIN);
    host_req = 1'b0;
    enable   = 1'b0;
    wait_phase(PHASE_CKPT_COMMIT, 20);
    step();
    check(phase == PHASE_STOPPING, "stop after the commit");
    wait_phase(PHASE_DISABLED, 5);
    expect_event(EVENT_CHECKPOINT, CAUSE_NONE, 1);

    step(10);
    check(events.size() == 0, $sformatf("%0d events left over", events.size()));
    if (errors == 0) begin
      $display("tb_ls_ckpt: passed");
    end else begin
      $error("tb_ls_ckpt: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $error("tb_ls_ckpt: time-out");
    $finish;
  end

endmodule
