module ep_retry_formal
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       offer_valid_i,
    input  offer_t                                     offer_i,
    input  logic                                       withdraw_i,
    input  logic                                       withdraw_requeue_i,
    input  pp_state_t                                  pp_state_i,
    input  logic            [NumBuses-1:0][NumRts-1:0] demoted_i,
    input  logic                                       health_busy_i,
    input  logic                                       health_ready_i,
    input  logic                                       arm_ready_i,
    input  logic                                       aborted_i,
    input  logic                                       seq_started_i,
    input  logic                                       done_valid_i,
    input  attempt_result_t                            done_i,
    input  logic                                       end_ready_i,
    input  logic                                       event_ready_i,
    output logic                                       offer_ready_o,
    output logic                                       busy_o,
    output logic                                       abort_o,
    output logic                                       owed_o,
    output logic                                       withdraw_seen_o,
    output logic                                       seq_armed_o,
    output logic                                       seq_started_o,
    output logic                                       abort_asked_o
);

  logic started;
  logic withdrawn;
  desc_index_t pp_index;
  logic health_valid;
  health_event_t health;
  logic arm_valid;
  attempt_t arm;
  logic end_valid;
  end_report_t end_report;
  logic event_valid;
  event_t event_entry;

  ep_retry u_retry (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .offer_valid_i     (offer_valid_i),
      .offer_i           (offer_i),
      .offer_ready_o     (offer_ready_o),
      .withdraw_i        (withdraw_i),
      .withdraw_requeue_i(withdraw_requeue_i),
      .busy_o            (busy_o),
      .started_o         (started),
      .withdrawn_o       (withdrawn),
      .pp_index_o        (pp_index),
      .pp_state_i        (pp_state_i),
      .demoted_i         (demoted_i),
      .health_busy_i     (health_busy_i),
      .health_valid_o    (health_valid),
      .health_o          (health),
      .health_ready_i    (health_ready_i),
      .arm_valid_o       (arm_valid),
      .arm_o             (arm),
      .arm_ready_i       (arm_ready_i),
      .abort_o           (abort_o),
      .aborted_i         (aborted_i),
      .seq_started_i     (seq_started_i),
      .done_valid_i      (done_valid_i),
      .done_i            (done_i),
      .end_valid_o       (end_valid),
      .end_o             (end_report),
      .end_ready_i       (end_ready_i),
      .event_valid_o     (event_valid),
      .event_o           (event_entry),
      .event_ready_i     (event_ready_i)
  );

  logic offer_take;
  logic arm_take;
  logic end_take;
  logic [RetryCountW-1:0] retries;
  logic [3:0] arms;
  logic [3:0] starts;
  logic message_started;
  logic bus_checked;
  logic bus_expected;

  assign offer_take = offer_valid_i && offer_ready_o;
  assign arm_take   = arm_valid && arm_ready_i;
  assign end_take   = end_valid && end_ready_i;

  ep_retry_observer u_observer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .offer_take_i      (offer_take),
      .offer_retries_i   (offer_i.policy.retries),
      .offer_forced_i    (offer_i.cfg.forced_bus),
      .offer_preferred_i (offer_i.cfg.preferred_bus),
      .offer_alternate_i (offer_i.policy.alternate_first),
      .arm_bus_i         (arm.bus),
      .withdraw_i        (withdraw_i),
      .withdraw_requeue_i(withdraw_requeue_i),
      .started_i         (started),
      .withdrawn_i       (withdrawn),
      .arm_take_i        (arm_take),
      .abort_i           (abort_o),
      .seq_started_i     (seq_started_i),
      .done_valid_i      (done_valid_i),
      .aborted_i         (aborted_i),
      .end_take_i        (end_take),
      .owed_o            (owed_o),
      .withdraw_seen_o   (withdraw_seen_o),
      .retries_o         (retries),
      .arms_o            (arms),
      .starts_o          (starts),
      .started_o         (message_started),
      .seq_armed_o       (seq_armed_o),
      .seq_started_o     (seq_started_o),
      .bus_checked_o     (bus_checked),
      .bus_expected_o    (bus_expected),
      .abort_asked_o     (abort_asked_o)
  );

`ifdef FORMAL

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o()
  );

  always_comb begin
    if (rst_ni) begin
      assume (!withdraw_i || (owed_o && !withdraw_seen_o && !offer_take));
      assume (!arm_ready_i || !seq_armed_o);
      assume (!seq_started_i || (seq_armed_o && !seq_started_o && !done_valid_i && !aborted_i));
      assume (!done_valid_i || (seq_armed_o && !aborted_i));
      assume (!aborted_i || (seq_armed_o && !seq_started_o && abort_asked_o));
    end
  end

  // one end report per accepted offer, none without one
  retry_end_owed :
  assert property (@(posedge clk_i) !(rst_ni && end_take) || owed_o);
  retry_offer_after_end :
  assert property (@(posedge clk_i) !(rst_ni && offer_take) || !owed_o);

  // attempts never above 1 + retries, and the report counts those that started
  retry_arm_bound :
  assert property (@(posedge clk_i) !(rst_ni && arm_take) || (arms <= 4'(retries)));
  retry_attempts_reported :
  assert property (@(posedge clk_i)
      !(rst_ni && end_take) || ((end_report.attempts == starts) &&
                                (starts <= 4'(retries) + 4'd1)));

  // the bus of each attempt follows the policy
  retry_bus_choice :
  assert property (@(posedge clk_i)
      !(rst_ni && arm_take && bus_checked) || (arm.bus == bus_expected));

  // a message that started is never withdrawn, and starts once
  retry_started_once :
  assert property (@(posedge clk_i) !(rst_ni && started) || !message_started);
  retry_withdrawn_unstarted :
  assert property (@(posedge clk_i) !(rst_ni && withdrawn) || (!message_started && !started));

  retry_last_attempt_seen :
  cover property (@(posedge clk_i) rst_ni && end_take && (retries == 3'd2) && (starts == 4'd3));
  retry_requeue_seen :
  cover property (@(posedge clk_i) rst_ni && withdrawn && u_observer.requeue_q);
  retry_bus_switch_seen :
  cover property (@(posedge clk_i)
      rst_ni && arm_take && (arms == 4'd2) && !u_observer.alternate_q && !u_observer.forced_q);
  retry_abort_seen :
  cover property (@(posedge clk_i) rst_ni && aborted_i);

  // inductive strengthening on the engine's own state; the codes follow the
  // order of its state enum
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateWait = 4'd4;
  localparam logic [3:0] StateAbort = 4'd5;
  localparam logic [3:0] StateResult = 4'd6;
  localparam logic [3:0] StateWithdrawn = 4'd7;
  localparam logic [3:0] StateEnd = 4'd8;

  logic [3:0] state;
  assign state = u_retry.state_q;
  logic [3:0] attempt;
  logic in_attempt;
  assign attempt = 4'(u_retry.attempt_q);
  assign in_attempt = state inside {StateWait, StateAbort, StateResult};

  retry_state_owed :
  assert property (@(posedge clk_i)
      !rst_ni || ((owed_o == (state != StateIdle)) &&
                  (message_started == u_retry.started_q) && (starts == u_retry.starts_q) &&
                  (!owed_o || (retries == u_retry.offer_q.policy.retries)) &&
                  (message_started == (starts != '0)) &&
                  (!u_retry.withdraw_q || (withdraw_seen_o && !message_started &&
                                           (u_retry.requeue_q == u_observer.requeue_q)))));
  retry_state_sequencer :
  assert property (@(posedge clk_i)
      !rst_ni || ((seq_armed_o == u_retry.armed_q) &&
                  (seq_armed_o == (state inside {StateWait, StateAbort})) &&
                  ((state == StateAbort) == (abort_asked_o && !seq_started_o)) &&
                  ((state != StateAbort) || !message_started) &&
                  (!(state inside {StateAbort, StateWithdrawn}) || u_retry.withdraw_q) &&
                  (!seq_started_o || ((state == StateWait) && message_started))));
  retry_state_attempts :
  assert property (@(posedge clk_i)
      !(rst_ni && owed_o) || ((u_retry.attempt_q <= retries) &&
                              (arms == attempt + 4'(in_attempt) ||
                               ((state inside {StateEnd, StateWithdrawn}) &&
                                (arms == attempt + 4'd1))) &&
                              (5'(starts) + 5'(seq_armed_o && !seq_started_o) <= 5'(arms))));

  localparam logic [3:0] StateArm = 4'd3;

  retry_state_bus :
  assert property (@(posedge clk_i)
      !(rst_ni && owed_o) ||
      ((u_observer.forced_q == u_retry.offer_q.cfg.forced_bus) &&
       (u_observer.preferred_q == u_retry.offer_q.cfg.preferred_bus) &&
       (u_observer.alternate_q == u_retry.offer_q.policy.alternate_first) &&
       (!in_attempt || (u_observer.last_bus_q == u_retry.bus_q)) &&
       (!((state == StateArm) && bus_checked) || (u_retry.bus_q == bus_expected))));

`else

  ep_retry_sva u_sva (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .offer_take_i (offer_take),
      .retries_i    (offer_i.policy.retries),
      .forced_i     (offer_i.cfg.forced_bus),
      .preferred_i  (offer_i.cfg.preferred_bus),
      .alternate_i  (offer_i.policy.alternate_first),
      .arm_bus_i    (arm.bus),
      .withdraw_i   (withdraw_i),
      .requeue_i    (withdraw_requeue_i),
      .withdrawn_i  (withdrawn),
      .started_i    (started),
      .arm_take_i   (arm_take),
      .seq_started_i(seq_started_i),
      .end_take_i   (end_take),
      .attempts_i   (end_report.attempts)
  );

`endif

endmodule
