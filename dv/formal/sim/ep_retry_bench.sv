module ep_retry_bench
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] ends_o,
    output logic [31:0] retries_o,
    output logic [31:0] requeues_o,
    output logic [31:0] aborts_o
);

  logic offer_valid;
  offer_t offer;
  logic withdraw;
  logic withdraw_requeue;
  pp_state_t pp_state;
  logic [NumBuses-1:0][NumRts-1:0] demoted;
  logic health_busy;
  logic health_ready;
  logic arm_ready;
  logic aborted;
  logic seq_started;
  logic done_valid;
  attempt_result_t done;
  logic end_ready;
  logic event_ready;
  logic offer_ready;
  logic busy;
  logic abort;
  logic owed;
  logic withdraw_seen;
  logic seq_armed;
  logic seq_started_seen;
  logic abort_asked;

  // a transfer that decodes, mostly, with buffers inside the data rows
  function automatic offer_t random_offer();
    offer_t   next;
    command_t command;
    next = '0;
    next.kind = ($urandom_range(9) == 0) ? offer_e'($urandom_range(2)) : OFFER_RUN;
    next.fail_outcome = OUT_NEVER_FITS;
    next.aperiodic = 1'($urandom_range(1));
    next.index = desc_index_t'($urandom);
    command.rt = rt_addr_t'($urandom_range(30));
    command.transmit = 1'($urandom_range(1));
    command.subaddress = 5'($urandom_range(30, 1));
    command.count = 5'($urandom);
    next.cfg.command1 = command;
    command.rt = rt_addr_t'($urandom_range(30));
    command.transmit = 1'b1;
    next.cfg.command2 = command;
    next.cfg.rt_rt = ($urandom_range(4) == 0);
    next.cfg.ping_pong = 1'($urandom_range(1));
    next.cfg.preferred_bus = 1'($urandom_range(1));
    next.cfg.forced_bus = ($urandom_range(3) == 0);
    next.cfg.buffer0 = ram_addr_t'($urandom_range(1900, DataRowBase));
    next.cfg.buffer1 = ram_addr_t'($urandom_range(1900, DataRowBase));
    next.policy.retries = RetryCountW'($urandom);
    next.policy.alternate_first = 1'($urandom_range(1));
    next.policy.triggers = 4'($urandom_range(15, 1));
    next.timing.gap = GapW'(MinGap);
    next.target.asap = 1'b1;
    return next;
  endfunction

  initial begin
    offer_valid = 1'b0;
    offer = '0;
    withdraw_requeue = 1'b0;
    pp_state = '0;
    demoted = '0;
    health_busy = 1'b0;
    done = '0;
  end

  // scheduler side: offers held until taken, at most one withdraw each
  logic [7:0] choice;

  initial choice = '0;

  always @(posedge clk_i) begin
    choice <= 8'($urandom);
    if (!rst_ni) begin
      offer_valid <= 1'b0;
    end else if (offer_valid && offer_ready) begin
      offer_valid <= 1'b0;
    end else if (!offer_valid && ($urandom_range(7) == 0)) begin
      offer_valid <= 1'b1;
      offer <= random_offer();
    end
    withdraw_requeue <= 1'($urandom_range(1));
    pp_state <= pp_state_t'($urandom);
    demoted <= ($urandom_range(3) == 0) ? $bits(demoted)'({$urandom, $urandom}) : '0;
    health_busy <= ($urandom_range(7) == 0);
    done.outcome <= outcome_e'($urandom_range(5));
    done.fault_second <= 1'($urandom_range(1));
    done.status1 <= 16'($urandom);
    done.response_time <= RespTimeW'($urandom);
  end

  assign withdraw = rst_ni && owed && !withdraw_seen && !(offer_valid && offer_ready) &&
      (choice == 8'd0);

  // sequencer side: one armed attempt at a time, which starts, ends without
  // a start, or answers an abort
  assign arm_ready = !seq_armed && choice[0];
  assign seq_started = seq_armed && !seq_started_seen && (choice[7:4] == 4'd1);
  assign done_valid = seq_armed && !seq_started && (seq_started_seen ? (choice[7:4] == 4'd2) :
                                                    (choice == 8'h35));
  assign aborted = seq_armed && abort_asked && !seq_started_seen && !seq_started &&
      !done_valid && (choice[7:4] == 4'd4);

  assign health_ready = choice[1];
  assign end_ready = choice[2];
  assign event_ready = choice[3];

  ep_retry_formal u_harness (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .offer_valid_i     (offer_valid),
      .offer_i           (offer),
      .withdraw_i        (withdraw),
      .withdraw_requeue_i(withdraw_requeue),
      .pp_state_i        (pp_state),
      .demoted_i         (demoted),
      .health_busy_i     (health_busy),
      .health_ready_i    (health_ready),
      .arm_ready_i       (arm_ready),
      .aborted_i         (aborted),
      .seq_started_i     (seq_started),
      .done_valid_i      (done_valid),
      .done_i            (done),
      .end_ready_i       (end_ready),
      .event_ready_i     (event_ready),
      .offer_ready_o     (offer_ready),
      .busy_o            (busy),
      .abort_o           (abort),
      .owed_o            (owed),
      .withdraw_seen_o   (withdraw_seen),
      .seq_armed_o       (seq_armed),
      .seq_started_o     (seq_started_seen),
      .abort_asked_o     (abort_asked)
  );

  // what the run reached
  initial begin
    ends_o = '0;
    retries_o = '0;
    requeues_o = '0;
    aborts_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_harness.end_take) begin
        ends_o <= ends_o + 1;
      end
      if (u_harness.arm_take && (u_harness.arms == 4'(u_harness.retries))) begin
        retries_o <= retries_o + 1;
      end
      if (u_harness.withdrawn && u_harness.u_observer.requeue_q) begin
        requeues_o <= requeues_o + 1;
      end
      if (aborted) begin
        aborts_o <= aborts_o + 1;
      end
    end
  end

endmodule
