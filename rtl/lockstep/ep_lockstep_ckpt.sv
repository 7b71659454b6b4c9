module ep_lockstep_ckpt
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault,
    parameter int unsigned StateWords = StateWordsDefault
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             enable_i,
    input  logic                             start_i,
    input  logic        [     IntervalW-1:0] interval_i,
    input  logic        [RollbackLimitW-1:0] max_rollbacks_i,
    input  logic        [    ResetHoldW-1:0] reset_hold_i,
    input  logic        [  HaltTimeoutW-1:0] halt_timeout_i,
    input  logic                             host_ckpt_req_i,
    output logic                             host_ckpt_taken_o,
    output logic                             core_rst_n_o,
    output logic                             halt_req_o,
    output state_addr_t                      state_addr_o,
    output logic                             state_we_o,
    output data_t                            state_wdata_o,
    input  logic                             halted_i,
    input  data_t                            state_rdata_i,
    input  logic        [               1:0] alert_i,
    input  mismatch_t                        mismatch_i,
    output logic                             compare_enable_o,
    output logic                             grant_enable_o,
    output logic                             drop_o,
    output logic                             drain_o,
    input  logic                             quiet_i,
    input  logic                             device_ckpt_req_i,
    input  logic                             device_load_i,
    input  logic                             highwater_i,
    input  logic                             device_store_i,
    input  logic                             parity_error_i,
    output logic                             drain_start_o,
    input  logic                             drain_done_i,
    input  logic                             drain_error_i,
    input  addr_t                            drain_error_addr_i,
    output logic                             flush_o,
    output phase_e                           phase_o,
    output logic                             fatal_o,
    output cause_e                           fatal_cause_o,
    output logic                             slot_valid_o,
    output logic        [          SeqW-1:0] commit_seq_o,
    input  state_addr_t                      window_index_i,
    output data_t                            window_data_o,
    output logic                             event_valid_o,
    output event_t                           event_o
);

  `include "ep_assert.svh"

  localparam int unsigned CountW = RollbackLimitW + 1;
  localparam int unsigned MuteW = 3;
  localparam logic [HaltTimeoutW-1:0] CompareWait = HaltTimeoutW'(Stagger + CompareLatency);
  localparam logic [MuteW-1:0] MuteClocks = MuteW'(Stagger + CompareLatency);
  localparam state_addr_t LastWord = StateAddrW'(StateWords - 1);
  localparam state_addr_t EndWord = StateAddrW'(StateWords);

  phase_e phase_q;
  phase_e phase_d;
  logic [HaltTimeoutW-1:0] step_q;
  logic [HaltTimeoutW-1:0] step_d;
  logic step_done;

  // phase groups
  logic in_run;
  logic in_check;
  logic in_keep;
  logic in_halt_wait;
  logic restoring;

  assign in_run = (phase_q == PHASE_RUN);
  assign in_check = phase_q inside {PHASE_CKPT_HALT, PHASE_CKPT_READ, PHASE_CKPT_COMPARE,
                                    PHASE_CKPT_PARITY};
  assign in_keep = phase_q inside {PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT, PHASE_RB_RESET,
                                   PHASE_RB_HALT, PHASE_RB_RESTORE, PHASE_RB_RELEASE};
  assign in_halt_wait = phase_q inside {PHASE_CKPT_HALT, PHASE_RB_HALT};
  assign step_done = (step_q == '0);

  // faults
  logic [MuteW-1:0] mute_q;
  logic [MuteW-1:0] mute_d;
  logic fault_seen;
  logic fault_now;
  logic fault_kept;
  cause_e fault_cause;
  group_e fault_group;
  logic [CompareBitW-1:0] fault_bit;
  logic halt_timeout;

  assign fault_seen = (mismatch_i.valid || (|alert_i)) && (mute_q == '0);
  assign fault_now = fault_seen && (in_run || in_check);
  assign fault_kept = fault_seen && in_keep;
  assign halt_timeout = in_halt_wait && step_done && !halted_i;

  always_comb begin
    fault_group = GROUP_FETCH;
    fault_bit   = '0;
    if (mismatch_i.valid) begin
      fault_cause = mismatch_i.selftest ? CAUSE_SELFTEST : CAUSE_MISMATCH;
      fault_group = mismatch_i.group;
      fault_bit   = mismatch_i.bit_index;
    end else if (alert_i[0]) begin
      fault_cause = CAUSE_ALERT_A;
    end else begin
      fault_cause = CAUSE_ALERT_B;
    end
  end

  // kept fault
  logic pending_q;
  logic pending_d;
  cause_e pending_cause_q;
  group_e pending_group_q;
  logic [CompareBitW-1:0] pending_bit_q;

  // checkpoint triggers
  logic [IntervalW-1:0] timer_q;
  logic [IntervalW-1:0] timer_d;
  logic interval_q;
  logic interval_d;
  logic trigger;

  assign trigger = interval_q || host_ckpt_req_i || device_load_i || highwater_i || device_store_i ||
      device_ckpt_req_i;

  // state port, restore and drain
  state_addr_t state_addr_d;
  state_addr_t state_addr_q;
  logic [StateAddrW-1:0] word_q;
  data_t restore_data;
  logic restore_corrected;
  logic restore_error;
  logic restore_error_q;
  logic drain_finished_q;
  logic slot_valid;

  assign restoring = (phase_q == PHASE_RB_RESTORE) && (word_q != EndWord);

  // rollback count
  logic [CountW-1:0] rollbacks_q;
  logic limit_q;

  // next phase
  logic stop;
  logic can_stop;
  logic starting;

  assign stop = !enable_i;
  assign can_stop = !(phase_q inside {PHASE_DISABLED, PHASE_FATAL, PHASE_CKPT_DRAIN, PHASE_STOPPING});
  assign starting = start_i && (phase_q inside {PHASE_DISABLED, PHASE_FATAL});

  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PHASE_DISABLED, PHASE_FATAL: begin
        if (starting) begin
          phase_d = PHASE_RUN;
        end
      end
      PHASE_RUN: begin
        if (trigger) begin
          phase_d = PHASE_CKPT_HALT;
        end
      end
      PHASE_CKPT_HALT: begin
        if (halt_timeout) begin
          phase_d = PHASE_RB_QUIESCE;
        end else if (halted_i) begin
          phase_d = PHASE_CKPT_READ;
        end
      end
      PHASE_CKPT_READ: begin
        if (state_addr_q == LastWord) begin
          phase_d = PHASE_CKPT_COMPARE;
        end
      end
      PHASE_CKPT_COMPARE: begin
        if (step_done) begin
          phase_d = PHASE_CKPT_PARITY;
        end
      end
      PHASE_CKPT_PARITY: begin
        if (parity_error_i) begin
          phase_d = PHASE_RB_QUIESCE;
        end else begin
          phase_d = PHASE_CKPT_DRAIN;
        end
      end
      PHASE_CKPT_DRAIN: begin
        // an errored last write is logged one clock ahead of the commit, so
        // that the two events take separate clocks
        if ((drain_done_i && !drain_error_i) || drain_finished_q) begin
          phase_d = PHASE_CKPT_COMMIT;
        end
      end
      PHASE_CKPT_COMMIT, PHASE_RB_RELEASE: begin
        phase_d = (pending_q || fault_kept) ? PHASE_RB_QUIESCE : PHASE_RUN;
      end
      PHASE_RB_QUIESCE: begin
        if (quiet_i) begin
          phase_d = limit_q ? PHASE_FATAL : PHASE_RB_RESET;
        end
      end
      PHASE_RB_RESET: begin
        if (step_done) begin
          phase_d = PHASE_RB_HALT;
        end
      end
      PHASE_RB_HALT: begin
        if (halt_timeout) begin
          phase_d = PHASE_RB_QUIESCE;
        end else if (halted_i) begin
          phase_d = slot_valid ? PHASE_RB_RESTORE : PHASE_RB_RELEASE;
        end
      end
      PHASE_RB_RESTORE: begin
        if (restore_error_q) begin
          phase_d = PHASE_FATAL;
        end else if (word_q == EndWord) begin
          phase_d = PHASE_RB_RELEASE;
        end
      end
      PHASE_STOPPING: begin
        if (quiet_i) begin
          phase_d = PHASE_DISABLED;
        end
      end
      default: begin
        phase_d = PHASE_DISABLED;
      end
    endcase

    if (fault_now) begin
      phase_d = PHASE_RB_QUIESCE;
    end

    // a drain runs on to its commit before a stop
    if (stop && can_stop) begin
      phase_d = PHASE_STOPPING;
    end
  end

  logic entering;
  logic rollback_start;
  logic commit;
  logic fatal_entry;
  logic ckpt_start;

  assign entering = (phase_d != phase_q);
  assign rollback_start = entering && (phase_d == PHASE_RB_QUIESCE);
  assign commit = entering && (phase_d == PHASE_CKPT_COMMIT);
  assign fatal_entry = entering && (phase_d == PHASE_FATAL);
  assign ckpt_start = entering && (phase_d == PHASE_CKPT_HALT);

  // phase timer
  always_comb begin
    step_d = step_done ? '0 : step_q - 1'b1;
    if (entering) begin
      unique case (phase_d)
        PHASE_CKPT_HALT, PHASE_RB_HALT: begin
          step_d = (halt_timeout_i == '0) ? '0 : halt_timeout_i - 1'b1;
        end
        PHASE_CKPT_COMPARE: begin
          step_d = CompareWait;
        end
        PHASE_RB_RESET: begin
          step_d = (reset_hold_i == '0) ? '0 : HaltTimeoutW'(reset_hold_i) - 1'b1;
        end
        default: begin
          step_d = '0;
        end
      endcase
    end
  end

  // core control
  logic core_rst_n_d;
  logic core_rst_n_q;
  logic halt_req_d;
  logic halt_req_q;
  logic flush_d;
  logic flush_q;

  always_comb begin
    core_rst_n_d = !(phase_d inside {PHASE_DISABLED, PHASE_RB_RESET, PHASE_FATAL});
    halt_req_d = phase_d inside {PHASE_CKPT_HALT, PHASE_CKPT_READ, PHASE_CKPT_COMPARE,
                                 PHASE_CKPT_PARITY, PHASE_CKPT_DRAIN, PHASE_RB_QUIESCE,
                                 PHASE_RB_RESET, PHASE_RB_HALT, PHASE_RB_RESTORE,
                                 PHASE_STOPPING};
    // a stop keeps the core in reset if a rollback had already put it there
    if (phase_d == PHASE_STOPPING) begin
      core_rst_n_d = core_rst_n_q;
    end
    flush_d = phase_d inside {PHASE_DISABLED, PHASE_RB_RESET, PHASE_FATAL};
  end

  // reports already in the comparator when core A enters reset belong to the
  // run before it, so they are ignored until the reset has reached them
  always_comb begin
    mute_d = (mute_q == '0) ? '0 : mute_q - 1'b1;
    if (core_rst_n_q && !core_rst_n_d) begin
      mute_d = MuteClocks;
    end
  end

  // state port
  logic  state_we_d;
  logic  state_we_q;
  data_t state_wdata_d;
  data_t state_wdata_q;
  logic  restore_write;

  assign restore_write = restoring && !restore_error && !restore_error_q &&
      (phase_d == PHASE_RB_RESTORE);

  always_comb begin
    state_addr_d = '0;
    if ((phase_d == PHASE_CKPT_READ) && (phase_q == PHASE_CKPT_READ)) begin
      state_addr_d = state_addr_q + 1'b1;
    end else if (restore_write) begin
      state_addr_d = word_q;
    end
    state_we_d = restore_write;
    state_wdata_d = restore_write ? restore_data : '0;
  end

  // capture of the read words
  logic capture_q;
  state_addr_t capture_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
      capture_index_q <= '0;
    end else begin
      capture_q <= (phase_q == PHASE_CKPT_READ);
      capture_index_q <= state_addr_q;
    end
  end

  // slots
  ep_lockstep_slots #(
      .StateWords(StateWords)
  ) u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (starting),
      .write_i            (capture_q),
      .write_index_i      (capture_index_q),
      .write_data_i       (state_rdata_i),
      .commit_i           (commit),
      .restore_index_i    (word_q),
      .restore_data_o     (restore_data),
      .restore_corrected_o(restore_corrected),
      .restore_error_o    (restore_error),
      .window_index_i     (window_index_i),
      .window_data_o      (window_data_o),
      .valid_o            (slot_valid)
  );

  // kept fault
  always_comb begin
    pending_d = pending_q;
    if (rollback_start || starting || (phase_d == PHASE_STOPPING)) begin
      pending_d = 1'b0;
    end else if (fault_kept) begin
      pending_d = 1'b1;
    end
  end

  // interval timer
  logic timer_restart;

  assign timer_restart = starting || commit || (entering && (phase_d == PHASE_RB_RELEASE));

  always_comb begin
    timer_d = (timer_q == '0) ? '0 : timer_q - 1'b1;
    interval_d = interval_q || (timer_q == IntervalW'(1));
    if (timer_restart) begin
      timer_d = interval_i;
      interval_d = 1'b0;
    end
    if (ckpt_start) begin
      interval_d = 1'b0;
    end
  end

  // rollback event fields
  cause_e rollback_cause;
  group_e rollback_group;
  logic [CompareBitW-1:0] rollback_bit;
  logic device_repeat_q;

  always_comb begin
    rollback_cause = CAUSE_HALT_TIMEOUT;
    rollback_group = GROUP_FETCH;
    rollback_bit   = '0;
    if (pending_q) begin
      rollback_cause = pending_cause_q;
      rollback_group = pending_group_q;
      rollback_bit   = pending_bit_q;
    end else if (fault_now || fault_kept) begin
      rollback_cause = fault_cause;
      rollback_group = fault_group;
      rollback_bit   = fault_bit;
    end else if ((phase_q == PHASE_CKPT_PARITY) && parity_error_i) begin
      rollback_cause = CAUSE_PARITY;
    end
  end

  // events
  event_t event_d;
  logic   event_valid_d;
  logic   slot_fixed;
  logic   drain_error;

  assign slot_fixed  = restore_write && restore_corrected;
  assign drain_error = (phase_q == PHASE_CKPT_DRAIN) && drain_error_i;

  always_comb begin
    event_d = '0;
    event_valid_d = rollback_start || commit || fatal_entry || drain_error || slot_fixed;
    if (rollback_start) begin
      event_d.kind = EVENT_ROLLBACK;
      event_d.cause = rollback_cause;
      event_d.group = rollback_group;
      event_d.bit_index = rollback_bit;
      event_d.device_repeat = device_repeat_q || device_load_i;
      event_d.abandoned = in_check;
      event_d.no_slot = !slot_valid;
      event_d.value = commit_seq_o;
    end else if (commit) begin
      event_d.kind  = EVENT_CHECKPOINT;
      event_d.value = commit_seq_o + 1'b1;
    end else if (fatal_entry) begin
      event_d.kind  = EVENT_FATAL;
      event_d.cause = (phase_q == PHASE_RB_QUIESCE) ? CAUSE_ROLLBACK_LIMIT : CAUSE_SLOT_ERROR;
    end else if (drain_error) begin
      event_d.kind  = EVENT_DRAIN_ERROR;
      event_d.value = drain_error_addr_i;
    end else if (slot_fixed) begin
      event_d.kind  = EVENT_SLOT_FIXED;
      event_d.value = 32'(word_q);
    end
  end

  // registers
  logic [SeqW-1:0] commit_seq_q;
  logic fatal_q;
  cause_e fatal_cause_q;
  logic drain_start_q;
  logic taken_q;
  event_t event_q;
  logic event_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_DISABLED;
      step_q <= '0;
      mute_q <= '0;
      core_rst_n_q <= 1'b0;
      halt_req_q <= 1'b0;
      flush_q <= 1'b1;
      state_addr_q <= '0;
      state_we_q <= 1'b0;
      state_wdata_q <= '0;
      word_q <= '0;
      restore_error_q <= 1'b0;
      drain_finished_q <= 1'b0;
      drain_start_q <= 1'b0;
      taken_q <= 1'b0;
      timer_q <= '0;
      interval_q <= 1'b0;
      pending_q <= 1'b0;
      pending_cause_q <= CAUSE_NONE;
      pending_group_q <= GROUP_FETCH;
      pending_bit_q <= '0;
      device_repeat_q <= 1'b0;
      rollbacks_q <= '0;
      limit_q <= 1'b0;
      commit_seq_q <= '0;
      fatal_q <= 1'b0;
      fatal_cause_q <= CAUSE_NONE;
      event_q <= '0;
      event_valid_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      step_q <= step_d;
      mute_q <= mute_d;
      core_rst_n_q <= core_rst_n_d;
      halt_req_q <= halt_req_d;
      flush_q <= flush_d;
      state_addr_q <= state_addr_d;
      state_we_q <= state_we_d;
      state_wdata_q <= state_wdata_d;
      word_q <= (phase_q == PHASE_RB_RESTORE) && !entering ? word_q + 1'b1 : '0;
      restore_error_q <= restoring && restore_error;
      drain_finished_q <= drain_done_i && drain_error;
      drain_start_q <= entering && (phase_d == PHASE_CKPT_DRAIN);
      taken_q <= ckpt_start;
      timer_q <= timer_d;
      interval_q <= interval_d;
      pending_q <= pending_d;
      if (fault_kept && !pending_q) begin
        pending_cause_q <= fault_cause;
        pending_group_q <= fault_group;
        pending_bit_q   <= fault_bit;
      end
      if (starting || commit || rollback_start) begin
        device_repeat_q <= 1'b0;
      end else if (device_load_i) begin
        device_repeat_q <= 1'b1;
      end
      if (starting || commit) begin
        rollbacks_q <= '0;
      end else if (rollback_start) begin
        rollbacks_q <= rollbacks_q + 1'b1;
      end
      if (rollback_start) begin
        limit_q <= (rollbacks_q > CountW'(max_rollbacks_i));
      end
      if (starting) begin
        commit_seq_q <= '0;
      end else if (commit) begin
        commit_seq_q <= commit_seq_q + 1'b1;
      end
      if (starting) begin
        fatal_q <= 1'b0;
        fatal_cause_q <= CAUSE_NONE;
      end else if (fatal_entry) begin
        fatal_q <= 1'b1;
        fatal_cause_q <= event_d.cause;
      end
      event_q <= event_d;
      event_valid_q <= event_valid_d;
    end
  end

  // outputs
  assign phase_o = phase_q;
  assign core_rst_n_o = core_rst_n_q;
  assign halt_req_o = halt_req_q;
  assign state_addr_o = state_addr_q;
  assign state_we_o = state_we_q;
  assign state_wdata_o = state_wdata_q;
  assign flush_o = flush_q;
  assign drain_start_o = drain_start_q;
  assign host_ckpt_taken_o = taken_q;
  assign compare_enable_o = !(phase_q inside {PHASE_RB_QUIESCE, PHASE_STOPPING});
  assign grant_enable_o = phase_q inside {PHASE_RUN, PHASE_CKPT_HALT, PHASE_CKPT_READ,
                                          PHASE_CKPT_COMPARE, PHASE_CKPT_PARITY,
                                          PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT};
  assign drop_o = phase_q inside {PHASE_RB_QUIESCE, PHASE_RB_RESET, PHASE_RB_HALT,
                                  PHASE_RB_RESTORE, PHASE_RB_RELEASE, PHASE_STOPPING};
  assign drain_o = (phase_q == PHASE_CKPT_DRAIN);
  assign fatal_o = fatal_q;
  assign fatal_cause_o = fatal_cause_q;
  assign slot_valid_o = slot_valid;
  assign commit_seq_o = commit_seq_q;
  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

`ifndef SYNTHESIS
  function automatic logic legal_step(phase_e from, phase_e to);
    unique case (from)
      PHASE_DISABLED, PHASE_FATAL: return to == PHASE_RUN;
      PHASE_RUN: return to inside {PHASE_STOPPING, PHASE_RB_QUIESCE, PHASE_CKPT_HALT};
      PHASE_CKPT_HALT: return to inside {PHASE_STOPPING, PHASE_RB_QUIESCE, PHASE_CKPT_READ};
      PHASE_CKPT_READ: return to inside {PHASE_STOPPING, PHASE_RB_QUIESCE, PHASE_CKPT_COMPARE};
      PHASE_CKPT_COMPARE: return to inside {PHASE_STOPPING, PHASE_RB_QUIESCE, PHASE_CKPT_PARITY};
      PHASE_CKPT_PARITY:
      return to inside {PHASE_STOPPING, PHASE_RB_QUIESCE, PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT};
      PHASE_CKPT_DRAIN: return to == PHASE_CKPT_COMMIT;
      PHASE_CKPT_COMMIT, PHASE_RB_RELEASE:
      return to inside {PHASE_STOPPING, PHASE_RB_QUIESCE, PHASE_RUN};
      PHASE_RB_QUIESCE: return to inside {PHASE_STOPPING, PHASE_RB_RESET, PHASE_FATAL};
      PHASE_RB_RESET: return to inside {PHASE_STOPPING, PHASE_RB_HALT};
      PHASE_RB_HALT:
      return to inside {PHASE_STOPPING, PHASE_RB_QUIESCE, PHASE_RB_RESTORE, PHASE_RB_RELEASE};
      PHASE_RB_RESTORE: return to inside {PHASE_STOPPING, PHASE_FATAL, PHASE_RB_RELEASE};
      PHASE_STOPPING: return to == PHASE_DISABLED;
      default: return 1'b0;
    endcase
  endfunction

  phase_e phase_prev_q;
  logic checkpoint_held;
  logic rollback_held;
  logic quiesce_entry;
  logic parity_entry;
  logic [MuteW:0] compare_clocks_q;
  logic checks_passed_q;
  logic [4:0] event_sources;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_prev_q <= PHASE_DISABLED;
      compare_clocks_q <= '0;
      checks_passed_q <= 1'b0;
    end else begin
      phase_prev_q <= phase_q;
      if (phase_q != PHASE_CKPT_COMPARE) begin
        compare_clocks_q <= '0;
      end else if (compare_clocks_q != '1) begin
        compare_clocks_q <= compare_clocks_q + 1'b1;
      end
      checks_passed_q <= (phase_q == PHASE_CKPT_PARITY) && !parity_error_i && !fault_now;
    end
  end

  assign checkpoint_held = phase_q inside {PHASE_CKPT_HALT, PHASE_CKPT_READ, PHASE_CKPT_COMPARE,
                                           PHASE_CKPT_PARITY, PHASE_CKPT_DRAIN};
  assign rollback_held = phase_q inside {PHASE_RB_QUIESCE, PHASE_RB_HALT, PHASE_RB_RESTORE};
  assign quiesce_entry = (phase_q == PHASE_RB_QUIESCE) && (phase_prev_q != PHASE_RB_QUIESCE);
  assign parity_entry = (phase_q == PHASE_CKPT_PARITY) && (phase_prev_q != PHASE_CKPT_PARITY);

  // phase register
  `EP_ASSERT(PhaseDefined_A, phase_q != phase_e'(4'd15))
  `EP_ASSERT(PhaseStep_A, (phase_q != phase_prev_q) |-> legal_step(phase_prev_q, phase_q))
  `EP_ASSERT(CommitOneClock_A, (phase_q == PHASE_CKPT_COMMIT) |=> (phase_q != PHASE_CKPT_COMMIT))
  `EP_ASSERT(ReleaseOneClock_A, (phase_q == PHASE_RB_RELEASE) |=> (phase_q != PHASE_RB_RELEASE))

  // core reset and halt request by phase
  `EP_ASSERT(CoreHeld_A,
             (phase_q inside {PHASE_DISABLED, PHASE_FATAL}) |-> !core_rst_n_o && !halt_req_o)
  `EP_ASSERT(CoreReset_A, (phase_q == PHASE_RB_RESET) |-> !core_rst_n_o && halt_req_o)
  `EP_ASSERT(
      CoreReleased_A,
      (phase_q inside {PHASE_RUN, PHASE_CKPT_COMMIT, PHASE_RB_RELEASE}) |-> core_rst_n_o && !halt_req_o)
  `EP_ASSERT(CheckpointHalted_A, checkpoint_held |-> core_rst_n_o && halt_req_o)
  `EP_ASSERT(RollbackHalted_A, rollback_held |-> core_rst_n_o && halt_req_o)
  `EP_ASSERT(StopHalted_A, (phase_q == PHASE_STOPPING) |-> halt_req_o)

  // checkpoint
  `EP_ASSERT(CompareWait_A,
             parity_entry |-> compare_clocks_q >= (MuteW + 1)'(Stagger + CompareLatency + 1))
  `EP_ASSERT(DrainChecked_A, drain_start_o |-> checks_passed_q)
  `EP_ASSERT(
      CommitChecked_A,
      (phase_q == PHASE_CKPT_COMMIT) |-> (phase_prev_q inside {PHASE_CKPT_PARITY, PHASE_CKPT_DRAIN}))

  // rollback
  `EP_ASSERT(RollbackEvent_A, quiesce_entry == (event_valid_o && (event_o.kind == EVENT_ROLLBACK)))
  `EP_ASSERT(RestoreFromSlot_A, state_we_o |-> slot_valid && (phase_prev_q == PHASE_RB_RESTORE))
  `EP_ASSERT(RollbackCount_A, rollbacks_q <= CountW'((1 << RollbackLimitW) + 1))

  // events and host
  assign event_sources = {rollback_start, commit, fatal_entry, drain_error, slot_fixed};

  `EP_ASSERT(EventSource_A, $onehot0(event_sources))
  `EP_ASSERT(StartEnabled_A, starting |=> enable_i)
  `EP_ASSERT_KNOWN(OutputsKnown_A, {phase_q, core_rst_n_o, halt_req_o, state_we_o, event_valid_o,
                                    flush_o, drain_start_o, host_ckpt_taken_o, fatal_o})

  `EP_COVER(KeptForCommit_C, (phase_prev_q == PHASE_CKPT_COMMIT) && quiesce_entry)
  `EP_COVER(RollbackAgain_C, (phase_prev_q == PHASE_RB_RELEASE) && quiesce_entry)
  `EP_COVER(HaltTimeoutAgain_C, (phase_prev_q == PHASE_RB_HALT) && quiesce_entry)
  `EP_COVER(RollbackLimit_C, (phase_prev_q == PHASE_RB_QUIESCE) && (phase_q == PHASE_FATAL))
  `EP_COVER(SlotError_C, (phase_prev_q == PHASE_RB_RESTORE) && (phase_q == PHASE_FATAL))
  `EP_COVER(ErroredLastWrite_C, drain_finished_q)
  `EP_COVER(StopInDrain_C, (phase_q == PHASE_CKPT_DRAIN) && stop)
`endif

endmodule
