module ep_enc_formal
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  frame_t   frame_i,
    input  timing_t  timing_i,
    input  logic     word_valid_i,
    input  tx_word_t word_i,
    input  logic     word_first_i,
    input  target_t  target_i,
    input  logic     abort_i,
    input  logic     hold_i,
    input  logic     gap_restart_i,
    input  logic     gap_restart_rx_i,
    output logic     word_ready_o,
    output logic     started_o,
    output logic     end_o,
    output logic     failsafe_trip_o,
    output logic     armed_o,
    output logic     checked_o
);

  logic core_rst_n;
  logic [GapW-1:0] gap_left;
  logic gap_expired;
  logic mid_parity;
  logic active;
  logic tx_p;
  logic tx_n;
  logic tx_inh;

  logic powered;
  logic reset_done;
  logic checked;
  logic checked_before;
  logic [FailsafeW:0] active_clocks;
  logic [FailsafeW-1:0] failsafe_limit;
  logic [GapW:0] gap_age;
  logic [GapW-1:0] gap_limit;
  logic gap_open;
  target_t target;
  logic due;

  ep_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  ep_mnch_enc u_enc (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .out_rst_ni      (rst_ni),
      .frame_i         (frame_i),
      .gap_i           (timing_i.gap),
      .failsafe_i      (timing_i.failsafe),
      .word_valid_i    (word_valid_i),
      .word_i          (word_i),
      .word_first_i    (word_first_i),
      .target_i        (target_i),
      .word_ready_o    (word_ready_o),
      .abort_i         (abort_i),
      .stop_i          (1'b0),
      .hold_i          (hold_i),
      .gap_restart_i   (gap_restart_i),
      .gap_restart_rx_i(gap_restart_rx_i),
      .gap_expired_o   (gap_expired),
      .gap_left_o      (gap_left),
      .started_o       (started_o),
      .mid_parity_o    (mid_parity),
      .active_o        (active),
      .end_o           (end_o),
      .failsafe_trip_o (failsafe_trip_o),
      .tx_p_o          (tx_p),
      .tx_n_o          (tx_n),
      .tx_inh_o        (tx_inh)
  );

  ep_enc_observer u_observer (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .out_rst_ni      (rst_ni),
      .word_valid_i    (word_valid_i),
      .word_ready_i    (word_ready_o),
      .word_first_i    (word_first_i),
      .timing_i        (timing_i),
      .target_i        (target_i),
      .frame_i         (frame_i),
      .abort_i         (abort_i),
      .gap_restart_i   (gap_restart_i),
      .gap_restart_rx_i(gap_restart_rx_i),
      .started_i       (started_o),
      .failsafe_trip_i (failsafe_trip_o),
      .tx_inh_i        (tx_inh),
      .checked_o       (reset_done),
      .checked_before_o(checked_before),
      .armed_o         (armed_o),
      .active_clocks_o (active_clocks),
      .failsafe_limit_o(failsafe_limit),
      .gap_age_o       (gap_age),
      .gap_limit_o     (gap_limit),
      .gap_open_o      (gap_open),
      .target_o        (target),
      .due_o           (due)
  );

  // rst_ni stays low until the synchronizer holds a known reset
  ep_formal_power #(
      .ResetClocks(3)
  ) u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  assign checked   = powered && reset_done;
  assign checked_o = checked;

`ifdef FORMAL

  // the frame time counts up by one and restarts at 0 after a tick
  frame_t frame_q;

  always_ff @(posedge clk_i) begin
    frame_q <= frame_i;
  end

  always_comb begin
    assume (timing_i.failsafe != '0);
    if (powered) begin
      assume (frame_i.now == (frame_q.tick ? '0 : frame_q.now + 1'b1));
      assume (frame_i.frame == frame_q.frame + FrameSeqW'(frame_q.tick));
    end
  end

  // pins
  enc_never_both_high :
  assert property (@(posedge clk_i) !(tx_p && tx_n));
  enc_idle_when_inhibited :
  assert property (@(posedge clk_i) !tx_inh || (!tx_p && !tx_n));

  // fail-safe bound
  enc_failsafe_bound :
  assert property (@(posedge clk_i)
      !checked || (active_clocks <= (FailsafeW + 1)'(failsafe_limit)));

  // starts
  enc_start_from_idle :
  assert property (@(posedge clk_i) !(checked && checked_before && started_o) || ($past(
      tx_inh
  ) && !tx_inh));
  enc_start_when_armed :
  assert property (@(posedge clk_i) !(checked && checked_before && started_o) || $past(armed_o));
  enc_start_not_held :
  assert property (@(posedge clk_i) !(checked && checked_before && started_o) || !$past(hold_i));
  enc_start_after_gap :
  assert property (@(posedge clk_i)
      !(checked && started_o) ||
      ((GapW + 2)'(gap_age) + (GapW + 2)'(1) >= (GapW + 2)'(gap_limit)));

  // a scheduled start is never early, and a start is not late once its
  // target, the gap and the transmitter allow it
  enc_start_not_early :
  assert property (@(posedge clk_i) !(checked && checked_before && started_o) || $past(due));
  enc_start_on_time :
  assert property (@(posedge clk_i) !(checked && checked_before && $past(
      armed_o && due && gap_open && tx_inh && !hold_i && !abort_i && !failsafe_trip_o
  )) || started_o);

  // reachability of the checked cases
  enc_scheduled_start_seen :
  cover property (@(posedge clk_i)
      checked && started_o && !target.asap && (target.offset != '0) &&
      (frame_i.now == target.offset));
  enc_start_seen :
  cover property (@(posedge clk_i) checked && checked_before && started_o);
  enc_trip_seen :
  cover property (@(posedge clk_i) checked && failsafe_trip_o);
  enc_gap_start_seen :
  cover property (@(posedge clk_i)
      checked && started_o && (gap_limit > GapW'(2)) &&
      ((GapW + 2)'(gap_age) + (GapW + 2)'(1) == (GapW + 2)'(gap_limit)));
  enc_start_after_hold_seen :
  cover property (@(posedge clk_i) checked && checked_before && started_o && $past(hold_i, 2));

  // inductive strengthening on the encoder's own state
  logic core_up;
  assign core_up = powered && core_rst_n;

  enc_pins_follow_state :
  assert property (@(posedge clk_i) !(checked && checked_before) || (tx_inh == !u_enc.sending_q));
  enc_active_count :
  assert property (@(posedge clk_i)
      !(checked && checked_before && !tx_inh) ||
      (active_clocks == (FailsafeW + 1)'(u_enc.active_clocks_q) + (FailsafeW + 1)'(1)));
  enc_active_limit :
  assert property (@(posedge clk_i)
      !(core_up && u_enc.sending_q) ||
      ((u_enc.active_clocks_q <= u_enc.failsafe_last_q) &&
       ((FailsafeW + 1)'(u_enc.failsafe_last_q) + (FailsafeW + 1)'(1) ==
        (FailsafeW + 1)'(failsafe_limit))));
  enc_buffer_state :
  assert property (@(posedge clk_i)
      !core_up || (!(u_enc.inhibit_q && u_enc.buffer_valid_q) &&
                   (!word_ready_o || u_enc.inhibit_q || !u_enc.buffer_valid_q)));
  enc_armed_pending :
  assert property (@(posedge clk_i)
      !(core_up && armed_o && !started_o && !failsafe_trip_o) || u_enc.pending);
  enc_pending_values :
  assert property (@(posedge clk_i)
      !(core_up && u_enc.pending) ||
      (armed_o && (u_enc.gap_q == gap_limit) && (u_enc.target_asap_q == target.asap) &&
       (u_enc.target_frame_q == target.frame) &&
       (u_enc.target_zero_q == (target.offset == '0)) &&
       (u_enc.target_before_q == target.offset - 1'b1) &&
       ((FailsafeW + 1)'(u_enc.failsafe_q) + (FailsafeW + 1)'(1) ==
        (FailsafeW + 1)'(u_observer.pending_failsafe_q))));
  enc_gap_age :
  assert property (@(posedge clk_i)
      !core_up || (u_enc.since_q == ((gap_age >= (GapW + 1)'((1 << GapW) - 2)) ?
                                     '1 : GapW'(gap_age + (GapW + 1)'(1)))));

`else

  ep_enc_sva u_sva (
      .clk_i           (clk_i),
      .checked_i       (checked),
      .hold_i          (hold_i),
      .abort_i         (abort_i),
      .failsafe_trip_i (failsafe_trip_o),
      .due_i           (due),
      .gap_open_i      (gap_open),
      .started_i       (started_o),
      .tx_p_i          (tx_p),
      .tx_n_i          (tx_n),
      .tx_inh_i        (tx_inh),
      .armed_i         (armed_o),
      .failsafe_limit_i(failsafe_limit),
      .gap_age_i       (gap_age),
      .gap_limit_i     (gap_limit)
  );

`endif

endmodule
