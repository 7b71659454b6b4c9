module ls_ckpt_bench
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned StateWords = 2,
    parameter int unsigned CoreHalt = 3,
    parameter int unsigned SysAnswer = 3,
    parameter int unsigned DrainMax = 3
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] commits_o,
    output logic [31:0] drained_commits_o,
    output logic [31:0] abandons_o,
    output logic [31:0] fatals_o
);

  logic                      enable;
  logic                      start;
  logic [     IntervalW-1:0] interval;
  logic [RollbackLimitW-1:0] max_rollbacks;
  logic [    ResetHoldW-1:0] reset_hold;
  logic [  HaltTimeoutW-1:0] halt_timeout;
  logic                      host_ckpt_req;
  logic                      halted;
  data_t                     state_rdata;
  logic [               1:0] alert;
  mismatch_t                 mismatch;
  logic                      quiet;
  logic                      device_ckpt_req;
  logic                      device_load;
  logic                      highwater;
  logic                      device_store;
  logic                      parity_error;
  logic                      drain_done;
  logic                      drain_error;
  addr_t                     drain_error_addr;
  logic [   StoreCountW-1:0] drain_length;
  state_addr_t               window_index;
  logic                      core_rst_n;
  logic                      halt_req;
  logic                      grant_enable;
  logic                      drain_start;
  phase_e                    phase;
  logic                      event_valid;
  event_t                    event_data;

  int halt_delay;
  int length;
  int drain_left;
  int quiet_delay;
  int stop_left;

  initial begin
    enable = 1'b0;
    start = 1'b0;
    interval = IntervalW'($urandom_range(400, 256));
    max_rollbacks = RollbackLimitW'($urandom_range(2));
    reset_hold = ResetHoldW'($urandom_range(2, 1));
    halt_timeout = HaltTimeoutFloor;
    host_ckpt_req = 1'b0;
    halted = 1'b0;
    state_rdata = '0;
    alert = '0;
    mismatch = '0;
    quiet = 1'b1;
    device_ckpt_req = 1'b0;
    device_load = 1'b0;
    highwater = 1'b0;
    device_store = 1'b0;
    parity_error = 1'b0;
    drain_done = 1'b0;
    drain_error = 1'b0;
    drain_error_addr = '0;
    drain_length = '0;
    window_index = '0;
    halt_delay = 0;
    drain_left = -1;
    quiet_delay = 0;
    stop_left = 0;
  end

  // the host, core A, the system ports and the store buffer, each within
  // the bounds the proof assumes; outputs seen here are those of this clock
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      enable <= 1'b0;
      start <= 1'b0;
      halted <= 1'b0;
      drain_done <= 1'b0;
      drain_error <= 1'b0;
      drain_left = -1;
      stop_left = 0;
    end else begin
      // host: enable from the disabled or fatal phase, now and then a stop
      start <= 1'b0;
      if ((phase inside {PHASE_DISABLED, PHASE_FATAL}) && !start && quiet && ($urandom_range(7) == 0)) begin
        start <= 1'b1;
        enable <= 1'b1;
        stop_left = 0;
      end else if (start) begin
        enable <= 1'b1;
      end else if (stop_left != 0) begin
        stop_left--;
        enable <= (stop_left != 0) ? 1'b0 : enable;
      end else if (!start && enable && ($urandom_range(1999) == 0)) begin
        stop_left = $urandom_range(30, 5);
        enable <= 1'b0;
      end
      host_ckpt_req <= ($urandom_range(99) == 0) || (host_ckpt_req && ($urandom_range(7) != 0));

      // core A halts one to CoreHalt - 1 clocks after it sees a halt request
      if (halt_req && core_rst_n) begin
        if (!halted) begin
          if (halt_delay == 0) begin
            halt_delay = $urandom_range(CoreHalt - 1, 1);
          end else begin
            halt_delay--;
            halted <= (halt_delay == 0);
          end
        end
      end else begin
        halted <= 1'b0;
        halt_delay = 0;
      end
      state_rdata <= $urandom;
      alert <= ($urandom_range(299) == 0) ? 2'($urandom_range(3, 1)) : 2'b00;
      mismatch.valid <= ($urandom_range(199) == 0);
      mismatch.selftest <= 1'b0;
      mismatch.group <= group_e'($urandom_range(3));
      mismatch.bit_index <= CompareBitW'($urandom_range(CoreOutW - 1));
      device_load <= grant_enable && !halt_req && ($urandom_range(149) == 0);
      device_ckpt_req <= ($urandom_range(299) == 0);
      device_store <= ($urandom_range(199) == 0);
      highwater <= ($urandom_range(199) == 0);
      parity_error <= ($urandom_range(19) == 0);

      // ports go quiet within SysAnswer clocks of the last grant
      if (grant_enable) begin
        quiet <= 1'($urandom_range(1));
        quiet_delay = $urandom_range(SysAnswer - 1);
      end else if (quiet_delay != 0) begin
        quiet_delay--;
        quiet <= (quiet_delay == 0);
      end else begin
        quiet <= 1'b1;
      end

      // drain: n stores, done within n + SysAnswer + 1 clocks of the start
      drain_done <= 1'b0;
      drain_error <= 1'b0;
      if (drain_start) begin
        length = $urandom_range(DrainMax);
        drain_length <= StoreCountW'(length);
        drain_left = (length == 0) ? 0 : $urandom_range(length + SysAnswer);
      end else if (drain_left > 0) begin
        drain_left--;
        drain_error <= ($urandom_range(9) == 0);
      end else if (drain_left == 0) begin
        drain_done <= 1'b1;
        drain_error <= ($urandom_range(9) == 0);
        drain_left = -1;
      end
    end
  end

  ls_ckpt_formal #(
      .StateWords(StateWords),
      .CoreHalt  (CoreHalt),
      .SysAnswer (SysAnswer),
      .DrainMax  (DrainMax)
  ) u_harness (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable),
      .start_i           (start),
      .interval_i        (interval),
      .max_rollbacks_i   (max_rollbacks),
      .reset_hold_i      (reset_hold),
      .halt_timeout_i    (halt_timeout),
      .host_ckpt_req_i   (host_ckpt_req),
      .halted_i          (halted),
      .state_rdata_i     (state_rdata),
      .alert_i           (alert),
      .mismatch_i        (mismatch),
      .quiet_i           (quiet),
      .device_ckpt_req_i (device_ckpt_req),
      .device_load_i     (device_load),
      .highwater_i       (highwater),
      .device_store_i    (device_store),
      .parity_error_i    (parity_error),
      .drain_done_i      (drain_done),
      .drain_error_i     (drain_error),
      .drain_error_addr_i(drain_error_addr),
      .drain_length_i    (drain_length),
      .window_index_i    (window_index),
      .core_rst_n_o      (core_rst_n),
      .halt_req_o        (halt_req),
      .grant_enable_o    (grant_enable),
      .drain_start_o     (drain_start),
      .phase_o           (phase),
      .event_valid_o     (event_valid),
      .event_o           (event_data)
  );

  // what the run reached
  initial begin
    commits_o = '0;
    drained_commits_o = '0;
    abandons_o = '0;
    fatals_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (event_valid && (event_data.kind == EVENT_CHECKPOINT)) begin
        commits_o <= commits_o + 1;
      end
      if (u_harness.commit_seen) begin
        drained_commits_o <= drained_commits_o + 1;
      end
      if (u_harness.abandon_seen) begin
        abandons_o <= abandons_o + 1;
      end
      if (u_harness.fatal_seen) begin
        fatals_o <= fatals_o + 1;
      end
    end
  end

endmodule
