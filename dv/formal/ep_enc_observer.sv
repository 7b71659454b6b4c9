module ep_enc_observer
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    out_rst_ni,
    input  logic                    word_valid_i,
    input  logic                    word_ready_i,
    input  logic                    word_first_i,
    input  timing_t                 timing_i,
    input  target_t                 target_i,
    input  frame_t                  frame_i,
    input  logic                    abort_i,
    input  logic                    gap_restart_i,
    input  logic                    gap_restart_rx_i,
    input  logic                    started_i,
    input  logic                    failsafe_trip_i,
    input  logic                    tx_inh_i,
    output logic                    checked_o,
    output logic                    checked_before_o,
    output logic                    armed_o,
    output logic    [  FailsafeW:0] active_clocks_o,
    output logic    [FailsafeW-1:0] failsafe_limit_o,
    output logic    [       GapW:0] gap_age_o,
    output logic    [     GapW-1:0] gap_limit_o,
    output logic                    gap_open_o,
    output target_t                 target_o,
    output logic                    due_o
);

  localparam logic [GapW:0] RxEndAge = (GapW + 1)'(DecEndDelay);

  logic accept_first;
  logic checked_q;
  logic armed_q;
  logic [FailsafeW:0] active_q;
  logic [FailsafeW:0] active_now;
  logic [FailsafeW-1:0] pending_failsafe_q;
  logic [FailsafeW-1:0] failsafe_limit_q;
  logic [GapW-1:0] pending_gap_q;
  target_t target_q;
  logic [GapW:0] age_q;
  logic [GapW:0] age_next;
  logic [GapW:0] age_now;

  assign accept_first = word_valid_i && word_ready_i && word_first_i;
  assign checked_o = rst_ni && out_rst_ni;

  // clocks the pins have been active, this cycle included
  assign active_now = tx_inh_i ? '0 : (active_q == '1) ? active_q : active_q + (FailsafeW + 1)'(1);

  // age of the latest gap reference known in this cycle; a receive end
  // refers to a cycle DecEndDelay clocks back
  assign age_next = (age_q == '1) ? age_q : age_q + (GapW + 1)'(1);

  always_comb begin
    age_now = age_next;
    if (gap_restart_rx_i && (age_next > RxEndAge)) begin
      age_now = RxEndAge;
    end
    if (gap_restart_i) begin
      age_now = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
      armed_q <= 1'b0;
      active_q <= '0;
      pending_failsafe_q <= '0;
      failsafe_limit_q <= '0;
      pending_gap_q <= '0;
      target_q <= '0;
      age_q <= '1;
    end else begin
      checked_q <= checked_o;
      active_q <= active_now;
      age_q <= age_now;

      // first word waiting for its start; a start is seen one cycle after
      // its decision, so this stays set for one cycle after it
      armed_q <= accept_first || (armed_q && !abort_i && !started_i && !failsafe_trip_i);
      if (accept_first) begin
        pending_failsafe_q <= timing_i.failsafe;
        pending_gap_q <= timing_i.gap;
        target_q <= target_i;
      end

      if (started_i) begin
        failsafe_limit_q <= pending_failsafe_q;
      end
    end
  end

  assign checked_before_o = checked_q;
  assign armed_o = armed_q;
  assign active_clocks_o = active_now;
  assign failsafe_limit_o = started_i ? pending_failsafe_q : failsafe_limit_q;
  assign gap_age_o = age_q;
  assign gap_limit_o = pending_gap_q;
  assign target_o = target_q;

  // a start decided in this cycle would meet the gap rule at the pins
  assign gap_open_o = ((GapW + 2)'(age_now) + (GapW + 2)'(1) >= (GapW + 2)'(pending_gap_q));

  // the pin cycle of a start decided now is at or after the target; on a
  // tick that pin cycle is T0 of the next frame
  always_comb begin
    due_o = target_q.asap || ((frame_i.frame == target_q.frame) &&
        ((OffsetW + 1)'(frame_i.now) + 1'b1 >= (OffsetW + 1)'(target_q.offset)));
    if (frame_i.tick && (frame_i.frame + 1'b1 == target_q.frame) && (target_q.offset == '0)) begin
      due_o = 1'b1;
    end
  end

endmodule
