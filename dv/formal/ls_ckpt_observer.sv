module ls_ckpt_observer
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault,
    parameter int unsigned StateWords = StateWordsDefault,
    parameter int unsigned CoreHalt = 3,
    parameter int unsigned SysAnswer = 3
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        taken_i,
    input  phase_e                      phase_i,
    input  logic                        core_rst_n_i,
    input  logic                        halt_req_i,
    input  logic                        halted_i,
    input  state_addr_t                 state_addr_i,
    input  logic                        state_we_i,
    input  logic         [         1:0] alert_i,
    input  mismatch_t                   mismatch_i,
    input  logic                        parity_error_i,
    input  logic                        drain_start_i,
    input  logic         [StoreCountW-1:0] drain_length_i,
    input  logic         [ResetHoldW-1:0] reset_hold_i,
    input  logic                        event_valid_i,
    input  event_t                      event_i,
    output logic                        halt_held_ok_o,
    output logic                        drain_checked_ok_o,
    output logic                        rollback_event_ok_o,
    output logic                        ckpt_bound_ok_o,
    output logic                        rollback_bound_ok_o,
    output logic                        commit_seen_o,
    output logic                        abandon_seen_o,
    output logic                        fatal_seen_o
);

  localparam int unsigned CountW = 8;
  localparam int unsigned MuteClocks = Stagger + CompareLatency;
  localparam state_addr_t LastWord = StateAddrW'(StateWords - 1);

  logic commit_event;
  logic rollback_event;
  logic stopped;

  assign commit_event = event_valid_i && (event_i.kind == EVENT_CHECKPOINT);
  assign rollback_event = event_valid_i && (event_i.kind == EVENT_ROLLBACK);
  assign stopped = phase_i inside {PHASE_STOPPING, PHASE_DISABLED};

  // reports still in the comparator when core A enters reset are ignored
  logic                   rst_n_q;
  logic [$clog2(MuteClocks + 1)-1:0] mute_q;
  logic                   muted;
  logic                   fault;

  assign muted = (rst_n_q && !core_rst_n_i) || (mute_q != '0);
  assign fault = (mismatch_i.valid || (alert_i != '0)) && !muted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_n_q <= 1'b0;
      mute_q <= '0;
    end else begin
      rst_n_q <= core_rst_n_i;
      if (rst_n_q && !core_rst_n_i) begin
        mute_q <= ($clog2(MuteClocks + 1))'(MuteClocks - 1);
      end else if (mute_q != '0) begin
        mute_q <= mute_q - 1'b1;
      end
    end
  end

  // the open checkpoint: halt held, last word read, faults and parity seen
  logic              open_q;
  logic              halted_seen_q;
  logic              word_read_q;
  logic [CountW-1:0] since_word_q;
  logic              fault_q;
  logic              parity_q;
  logic              draining_q;
  logic [StoreCountW-1:0] length_q;
  logic [CountW-1:0] ckpt_clocks_q;
  logic              open;

  assign open = taken_i || open_q;
  assign halt_held_ok_o = !open || halt_req_i || commit_event;
  assign drain_checked_ok_o = !drain_start_i ||
      (open && word_read_q && (32'(since_word_q) >= Stagger + 4) && !fault_q && !parity_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      halted_seen_q <= 1'b0;
      word_read_q <= 1'b0;
      since_word_q <= '0;
      fault_q <= 1'b0;
      parity_q <= 1'b0;
      draining_q <= 1'b0;
      length_q <= '0;
      ckpt_clocks_q <= '0;
    end else begin
      parity_q <= parity_error_i;
      if (since_word_q != '1) begin
        since_word_q <= since_word_q + 1'b1;
      end
      if (taken_i) begin
        open_q <= 1'b1;
        halted_seen_q <= halted_i;
        word_read_q <= 1'b0;
        fault_q <= fault;
        draining_q <= 1'b0;
        ckpt_clocks_q <= '0;
      end else if (open_q) begin
        if (commit_event || rollback_event || stopped) begin
          open_q <= 1'b0;
        end
        if (halted_i) begin
          halted_seen_q <= 1'b1;
        end
        if (fault) begin
          fault_q <= 1'b1;
        end
        if (!halted_seen_q && halted_i) begin
          ckpt_clocks_q <= CountW'(1);
        end else if (halted_seen_q && (ckpt_clocks_q != '1)) begin
          ckpt_clocks_q <= ckpt_clocks_q + 1'b1;
        end
      end
      if (open && (state_addr_i == LastWord) && !state_we_i) begin
        word_read_q  <= 1'b1;
        since_word_q <= '0;
      end
      if (drain_start_i) begin
        draining_q <= 1'b1;
        length_q <= drain_length_i;
      end
    end
  end

  // a checkpoint ends within StateWords + Stagger + n + L + 16 clocks of the
  // core's halt
  assign ckpt_bound_ok_o = !(open_q && halted_seen_q) ||
      (32'(ckpt_clocks_q) <= StateWords + Stagger + (draining_q ? 32'(length_q) : 0) + SysAnswer + 16);

  // one rollback event for every entry to RB_QUIESCE
  phase_e phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_DISABLED;
    end else begin
      phase_q <= phase_i;
    end
  end

  assign rollback_event_ok_o = rollback_event ==
      ((phase_i == PHASE_RB_QUIESCE) && (phase_q != PHASE_RB_QUIESCE));

  // a rollback releases the halt request or ends fatal within
  // RESET_HOLD + StateWords + Stagger + n + H + 2L + 32 clocks of the clock
  // in which core B drove the difference, two clocks before the report, or
  // of the alert
  logic              rolling_q;
  logic [CountW-1:0] rollback_clocks_q;
  logic [StoreCountW-1:0] rollback_length_q;
  logic [ResetHoldW-1:0] hold_q;
  logic              acted;
  logic              finished;

  assign acted = phase_i inside {PHASE_RUN, PHASE_CKPT_HALT, PHASE_CKPT_READ, PHASE_CKPT_COMPARE,
                                 PHASE_CKPT_PARITY, PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT};
  assign finished = phase_i inside {PHASE_RB_RELEASE, PHASE_FATAL, PHASE_STOPPING, PHASE_DISABLED};
  assign rollback_bound_ok_o = !rolling_q ||
      (32'(rollback_clocks_q) <= 32'(hold_q) + StateWords + Stagger + 32'(rollback_length_q) + CoreHalt +
                                 2 * SysAnswer + 32);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rolling_q <= 1'b0;
      rollback_clocks_q <= '0;
      rollback_length_q <= '0;
      hold_q <= '0;
    end else begin
      hold_q <= reset_hold_i;
      if (rolling_q) begin
        if (finished) begin
          rolling_q <= 1'b0;
        end else if (rollback_clocks_q != '1) begin
          rollback_clocks_q <= rollback_clocks_q + 1'b1;
        end
        if (drain_start_i) begin
          rollback_length_q <= drain_length_i;
        end
      end else if (fault && acted) begin
        rolling_q <= 1'b1;
        rollback_clocks_q <= mismatch_i.valid ? CountW'(CompareLatency + 1) : CountW'(1);
        rollback_length_q <= (phase_i != PHASE_CKPT_DRAIN) ? '0 : drain_start_i ? drain_length_i : length_q;
      end else if (rollback_event) begin
        rolling_q <= 1'b1;
        rollback_clocks_q <= CountW'(CompareLatency + 2);
        rollback_length_q <= '0;
      end
    end
  end

  // cases the proof must reach
  assign commit_seen_o = commit_event && (length_q != '0);
  assign abandon_seen_o = rollback_event && event_i.abandoned;
  assign fatal_seen_o = (phase_i == PHASE_FATAL) && (phase_q != PHASE_FATAL);

endmodule
