module ls_ckpt_formal
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault,
    parameter int unsigned StateWords = 2,
    parameter int unsigned CoreHalt = 3,
    parameter int unsigned SysAnswer = 3,
    parameter int unsigned ResetHoldMax = 2,
    parameter int unsigned DrainMax = 3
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
    input  logic                             halted_i,
    input  data_t                            state_rdata_i,
    input  logic        [               1:0] alert_i,
    input  mismatch_t                        mismatch_i,
    input  logic                             quiet_i,
    input  logic                             device_ckpt_req_i,
    input  logic                             device_load_i,
    input  logic                             highwater_i,
    input  logic                             device_store_i,
    input  logic                             parity_error_i,
    input  logic                             drain_done_i,
    input  logic                             drain_error_i,
    input  addr_t                            drain_error_addr_i,
    input  logic        [   StoreCountW-1:0] drain_length_i,
    input  state_addr_t                      window_index_i,
    output logic                             core_rst_n_o,
    output logic                             halt_req_o,
    output logic                             grant_enable_o,
    output logic                             drain_start_o,
    output phase_e                           phase_o,
    output logic                             event_valid_o,
    output event_t                           event_o
);

  logic        host_ckpt_taken;
  state_addr_t state_addr;
  logic        state_we;
  data_t       state_wdata;
  logic        compare_enable;
  logic        drop;
  logic        drain;
  logic        flush;
  logic        fatal;
  cause_e      fatal_cause;
  logic        slot_valid;
  logic [SeqW-1:0] commit_seq;
  data_t       window_data;

  ep_lockstep_ckpt #(
      .Stagger   (Stagger),
      .StateWords(StateWords)
  ) u_ckpt (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .start_i           (start_i),
      .interval_i        (interval_i),
      .max_rollbacks_i   (max_rollbacks_i),
      .reset_hold_i      (reset_hold_i),
      .halt_timeout_i    (halt_timeout_i),
      .host_ckpt_req_i   (host_ckpt_req_i),
      .host_ckpt_taken_o (host_ckpt_taken),
      .core_rst_n_o      (core_rst_n_o),
      .halt_req_o        (halt_req_o),
      .state_addr_o      (state_addr),
      .state_we_o        (state_we),
      .state_wdata_o     (state_wdata),
      .halted_i          (halted_i),
      .state_rdata_i     (state_rdata_i),
      .alert_i           (alert_i),
      .mismatch_i        (mismatch_i),
      .compare_enable_o  (compare_enable),
      .grant_enable_o    (grant_enable_o),
      .drop_o            (drop),
      .drain_o           (drain),
      .quiet_i           (quiet_i),
      .device_ckpt_req_i (device_ckpt_req_i),
      .device_load_i     (device_load_i),
      .highwater_i       (highwater_i),
      .device_store_i    (device_store_i),
      .parity_error_i    (parity_error_i),
      .drain_start_o     (drain_start_o),
      .drain_done_i      (drain_done_i),
      .drain_error_i     (drain_error_i),
      .drain_error_addr_i(drain_error_addr_i),
      .flush_o           (flush),
      .phase_o           (phase_o),
      .fatal_o           (fatal),
      .fatal_cause_o     (fatal_cause),
      .slot_valid_o      (slot_valid),
      .commit_seq_o      (commit_seq),
      .window_index_i    (window_index_i),
      .window_data_o     (window_data),
      .event_valid_o     (event_valid_o),
      .event_o           (event_o)
  );

  logic halt_held_ok;
  logic drain_checked_ok;
  logic rollback_event_ok;
  logic ckpt_bound_ok;
  logic rollback_bound_ok;
  logic commit_seen;
  logic abandon_seen;
  logic fatal_seen;

  ls_ckpt_observer #(
      .Stagger   (Stagger),
      .StateWords(StateWords),
      .CoreHalt  (CoreHalt),
      .SysAnswer (SysAnswer)
  ) u_observer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .taken_i            (host_ckpt_taken),
      .phase_i            (phase_o),
      .core_rst_n_i       (core_rst_n_o),
      .halt_req_i         (halt_req_o),
      .halted_i           (halted_i),
      .state_addr_i       (state_addr),
      .state_we_i         (state_we),
      .alert_i            (alert_i),
      .mismatch_i         (mismatch_i),
      .parity_error_i     (parity_error_i),
      .drain_start_i      (drain_start_o),
      .drain_length_i     (drain_length_i),
      .reset_hold_i       (reset_hold_i),
      .event_valid_i      (event_valid_o),
      .event_i            (event_o),
      .halt_held_ok_o     (halt_held_ok),
      .drain_checked_ok_o (drain_checked_ok),
      .rollback_event_ok_o(rollback_event_ok),
      .ckpt_bound_ok_o    (ckpt_bound_ok),
      .rollback_bound_ok_o(rollback_bound_ok),
      .commit_seen_o      (commit_seen),
      .abandon_seen_o     (abandon_seen),
      .fatal_seen_o       (fatal_seen)
  );

  // the core, the system ports and the store buffer as their contracts
  // allow: the core halts within CoreHalt clocks of a halt request it sees
  // out of reset and stays halted until the release; the ports are quiet
  // within SysAnswer clocks of the last grant and stay quiet; a drain of n
  // stores ends within n + SysAnswer + 2 clocks of its start
  logic [3:0] halt_wait_q;
  logic       halt_seen_q;
  logic       halted_q;
  logic [3:0] noisy_q;
  logic       quiet_q;
  logic       grant_enable_q;
  logic       draining_q;
  logic [StoreCountW-1:0] drain_length_q;
  logic [StoreCountW+2:0] drain_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_wait_q <= '0;
      halt_seen_q <= 1'b0;
      noisy_q <= '0;
      quiet_q <= 1'b0;
      grant_enable_q <= 1'b0;
      draining_q <= 1'b0;
      drain_length_q <= '0;
      drain_clocks_q <= '0;
    end else begin
      halt_seen_q <= halt_req_o && core_rst_n_o;
      halted_q <= halted_i;
      halt_wait_q <= (halt_req_o && core_rst_n_o && !halted_i) ? halt_wait_q + 1'b1 : '0;
      noisy_q <= (!grant_enable_o && !quiet_i) ? noisy_q + 1'b1 : '0;
      quiet_q <= quiet_i;
      grant_enable_q <= grant_enable_o;
      if (drain_start_o) begin
        draining_q <= 1'b1;
        drain_length_q <= drain_length_i;
        drain_clocks_q <= '0;
      end else if (drain_done_i) begin
        draining_q <= 1'b0;
      end else if (draining_q) begin
        drain_clocks_q <= drain_clocks_q + 1'b1;
      end
    end
  end

  // core A's other outputs and the host's views are not used here
  logic unused;
  assign unused = ^{state_wdata, compare_enable, drop, drain, flush, fatal, fatal_cause, slot_valid,
                    commit_seq, window_data};

`ifdef FORMAL

  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  logic [     IntervalW-1:0] interval_q;
  logic [RollbackLimitW-1:0] max_rollbacks_q;
  logic [    ResetHoldW-1:0] reset_hold_q;
  logic [  HaltTimeoutW-1:0] halt_timeout_q;
  logic                      start_q;

  always_ff @(posedge clk_i) begin
    interval_q <= interval_i;
    max_rollbacks_q <= max_rollbacks_i;
    reset_hold_q <= reset_hold_i;
    halt_timeout_q <= halt_timeout_i;
    start_q <= start_i && (phase_o inside {PHASE_DISABLED, PHASE_FATAL});
  end

  always_comb begin
    if (powered) begin
      assume (interval_i == interval_q);
      assume (max_rollbacks_i == max_rollbacks_q);
      assume (reset_hold_i == reset_hold_q);
      assume (halt_timeout_i == halt_timeout_q);
    end
    assume ((reset_hold_i != '0) && (32'(reset_hold_i) <= ResetHoldMax));
    assume (halt_timeout_i >= HaltTimeoutFloor);
    assume (drain_length_i <= StoreCountW'(DrainMax));

    // the host
    if (start_q) begin
      assume (enable_i);
    end
    if (start_i) begin
      assume (quiet_i);
    end

    // core A
    if (halted_i) begin
      assume (halt_seen_q && halt_req_o && core_rst_n_o);
    end
    if (halted_q && halt_req_o && core_rst_n_o) begin
      assume (halted_i);
    end
    assume (32'(halt_wait_q) < CoreHalt);
    if (device_load_i) begin
      assume (grant_enable_o && !halt_req_o);
    end

    // system ports
    assume (32'(noisy_q) < SysAnswer);
    if (!grant_enable_o && !grant_enable_q && quiet_q) begin
      assume (quiet_i);
    end

    // store buffer drain
    if (drain_done_i || drain_error_i) begin
      assume (draining_q);
    end
    if (draining_q && (drain_length_q == '0)) begin
      assume (drain_done_i && !drain_error_i);
    end
    if (draining_q) begin
      assume (drain_done_i || (32'(drain_clocks_q) + 1 < 32'(drain_length_q) + SysAnswer + 2));
    end
  end

  ls_ckpt_halt_held :
  assert property (@(posedge clk_i) !rst_ni || halt_held_ok);
  ls_ckpt_drain_checked :
  assert property (@(posedge clk_i) !rst_ni || drain_checked_ok);
  ls_rollback_event :
  assert property (@(posedge clk_i) !rst_ni || rollback_event_ok);
  ls_ckpt_bound :
  assert property (@(posedge clk_i) !rst_ni || ckpt_bound_ok);
  ls_rollback_bound :
  assert property (@(posedge clk_i) !rst_ni || rollback_bound_ok);

  // inductive strengthening: the controller's phase counters stay within
  // their phase lengths, the observer follows the phase and the mute, so
  // every run of the proof's depth passes through a whole checkpoint or
  // rollback; names and codes are those of ep_lockstep_ckpt
  phase_e phase;
  logic [HaltTimeoutW-1:0] step;
  logic fell;

  assign phase = u_ckpt.phase_q;
  assign step = u_ckpt.step_q;
  assign fell = u_observer.rst_n_q && !core_rst_n_o;

  ls_lemma_phase :
  assert property (@(posedge clk_i) !rst_ni ||
      ((phase <= PHASE_FATAL) &&
       ((phase != PHASE_RB_RESET) || (step < HaltTimeoutW'(reset_hold_i))) &&
       ((phase != PHASE_CKPT_COMPARE) || (32'(step) <= Stagger + CompareLatency)) &&
       (!(phase inside {PHASE_CKPT_HALT, PHASE_RB_HALT}) || (step < halt_timeout_i)) &&
       ((phase != PHASE_CKPT_READ) || (32'(u_ckpt.state_addr_q) < StateWords)) &&
       ((phase != PHASE_RB_RESTORE) || (32'(u_ckpt.word_q) <= StateWords))));
  ls_lemma_drain :
  assert property (@(posedge clk_i) !rst_ni ||
      ((32'(drain_length_q) <= DrainMax) && (u_observer.length_q == drain_length_q) &&
       (32'(u_observer.rollback_length_q) <= DrainMax) &&
       ((phase == PHASE_CKPT_DRAIN) == (drain_start_o || draining_q || u_ckpt.drain_finished_q)) &&
       (!drain_start_o || (!draining_q && !u_ckpt.drain_finished_q)) &&
       (!u_ckpt.drain_finished_q || !draining_q) &&
       (!draining_q || ((phase == PHASE_CKPT_DRAIN) &&
                        (32'(drain_clocks_q) < 32'(drain_length_q) + SysAnswer + 2)))));
  ls_lemma_mute :
  assert property (@(posedge clk_i) !rst_ni ||
      (fell ? (32'(u_ckpt.mute_q) == Stagger + CompareLatency) : (u_ckpt.mute_q == u_observer.mute_q)));
  ls_lemma_open :
  assert property (@(posedge clk_i) !rst_ni || !u_observer.open_q ||
      (phase inside {PHASE_CKPT_HALT, PHASE_CKPT_READ, PHASE_CKPT_COMPARE, PHASE_CKPT_PARITY,
                     PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT, PHASE_RB_QUIESCE, PHASE_STOPPING}));
  logic [31:0] ckpt_clocks;
  logic [31:0] drain_first;

  assign ckpt_clocks = 32'(u_observer.ckpt_clocks_q);
  assign drain_first = StateWords + Stagger + CompareLatency + 3;

  ls_lemma_ckpt_clocks :
  assert property (@(posedge clk_i) !rst_ni || !u_observer.open_q ||
      ((phase != PHASE_CKPT_HALT) || !u_observer.halted_seen_q) &&
      ((phase != PHASE_CKPT_READ) || (u_observer.halted_seen_q &&
                                      (ckpt_clocks == 32'(u_ckpt.state_addr_q) + 1))) &&
      ((phase != PHASE_CKPT_COMPARE) ||
       (u_observer.halted_seen_q && (ckpt_clocks == StateWords + 1 + Stagger + CompareLatency - 32'(step)))) &&
      ((phase != PHASE_CKPT_PARITY) || (u_observer.halted_seen_q && (ckpt_clocks == drain_first - 1))) &&
      ((phase != PHASE_CKPT_DRAIN) ||
       (u_observer.halted_seen_q && (u_observer.draining_q == (draining_q ||
                                                 u_ckpt.drain_finished_q)) &&
        (draining_q ? (ckpt_clocks == drain_first + 1 + 32'(drain_clocks_q)) :
         u_ckpt.drain_finished_q ? (ckpt_clocks <= drain_first + 32'(drain_length_q) + SysAnswer + 3) :
         (ckpt_clocks == drain_first)))) &&
      ((phase != PHASE_CKPT_COMMIT) ||
       (u_observer.halted_seen_q && (ckpt_clocks <= drain_first + 32'(drain_length_q) + SysAnswer + 4))));
  logic [31:0] rollback_clocks;
  logic [31:0] quiesce_last;

  assign rollback_clocks = 32'(u_observer.rollback_clocks_q);
  assign quiesce_last = 32'(u_observer.rollback_length_q) + 2 * SysAnswer + 10;

  ls_lemma_halt_wait :
  assert property (@(posedge clk_i) !rst_ni ||
      (!(phase inside {PHASE_CKPT_HALT, PHASE_RB_HALT}) ||
       (32'(step) + 32'(halt_wait_q) == 32'(halt_timeout_i) - 1)));
  ls_lemma_rollback_clocks :
  assert property (@(posedge clk_i) !rst_ni || !u_observer.rolling_q ||
      ((phase != PHASE_CKPT_DRAIN) || (u_observer.rollback_length_q == drain_length_q) &&
       (draining_q ? (rollback_clocks <= 32'(drain_clocks_q) + 4) :
        (rollback_clocks <= 32'(drain_length_q) + SysAnswer + 7))) &&
      ((phase != PHASE_CKPT_COMMIT) || (rollback_clocks <= 32'(drain_length_q) + SysAnswer + 8)) &&
      ((phase != PHASE_RB_QUIESCE) || (rollback_clocks <= quiesce_last - SysAnswer + 32'(noisy_q))) &&
      ((phase != PHASE_RB_RESET) ||
       (rollback_clocks <= quiesce_last + 32'(reset_hold_i) - 32'(step))) &&
      ((phase != PHASE_RB_HALT) ||
       (rollback_clocks <= quiesce_last + 32'(reset_hold_i) + 1 + 32'(halt_wait_q))) &&
      ((phase != PHASE_RB_RESTORE) ||
       (rollback_clocks <= quiesce_last + 32'(reset_hold_i) + CoreHalt + 1 + 32'(u_ckpt.word_q))) &&
      ((phase != PHASE_RB_RELEASE) ||
       (rollback_clocks <= quiesce_last + 32'(reset_hold_i) + CoreHalt + StateWords + 3)));
  ls_lemma_rolling :
  assert property (@(posedge clk_i) !rst_ni || !u_observer.rolling_q ||
      (phase inside {PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT, PHASE_RB_QUIESCE, PHASE_RB_RESET,
                     PHASE_RB_HALT, PHASE_RB_RESTORE, PHASE_RB_RELEASE, PHASE_STOPPING,
                     PHASE_FATAL}) &&
      (!(phase inside {PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT}) || u_ckpt.pending_q));

  ls_ckpt_commit_seen :
  cover property (@(posedge clk_i) rst_ni && commit_seen);
  ls_ckpt_abandon_seen :
  cover property (@(posedge clk_i) rst_ni && abandon_seen);
  ls_ckpt_fatal_seen :
  cover property (@(posedge clk_i) rst_ni && fatal_seen);
  ls_rollback_release_seen :
  cover property (@(posedge clk_i) rst_ni && u_observer.rolling_q && (phase_o == PHASE_RB_RELEASE) &&
                  (u_observer.rollback_length_q != '0));

`else

  ls_ckpt_sva u_sva (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .taken_i            (host_ckpt_taken),
      .phase_i            (phase_o),
      .halt_req_i         (halt_req_o),
      .parity_error_i     (parity_error_i),
      .drain_start_i      (drain_start_o),
      .event_valid_i      (event_valid_o),
      .event_i            (event_o),
      .drain_checked_ok_i (drain_checked_ok),
      .ckpt_bound_ok_i    (ckpt_bound_ok),
      .rollback_bound_ok_i(rollback_bound_ok)
  );

`endif

endmodule
