module ep_retry_observer
  import ep_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   offer_take_i,
    input  logic [RetryCountW-1:0] offer_retries_i,
    input  logic                   offer_forced_i,
    input  logic                   offer_preferred_i,
    input  logic                   offer_alternate_i,
    input  logic                   arm_bus_i,
    input  logic                   withdraw_i,
    input  logic                   withdraw_requeue_i,
    input  logic                   started_i,
    input  logic                   withdrawn_i,
    input  logic                   arm_take_i,
    input  logic                   abort_i,
    input  logic                   seq_started_i,
    input  logic                   done_valid_i,
    input  logic                   aborted_i,
    input  logic                   end_take_i,
    output logic                   owed_o,
    output logic                   withdraw_seen_o,
    output logic [RetryCountW-1:0] retries_o,
    output logic [            3:0] arms_o,
    output logic [            3:0] starts_o,
    output logic                   started_o,
    output logic                   seq_armed_o,
    output logic                   seq_started_o,
    output logic                   bus_checked_o,
    output logic                   bus_expected_o,
    output logic                   abort_asked_o
);

  logic owed_q;
  logic withdraw_seen_q;
  logic requeue_q;
  logic [RetryCountW-1:0] retries_q;
  logic [3:0] arms_q;
  logic [3:0] starts_q;
  logic started_q;
  logic seq_armed_q;
  logic seq_started_q;
  logic abort_asked_q;
  logic forced_q;
  logic preferred_q;
  logic alternate_q;
  logic last_bus_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
      withdraw_seen_q <= 1'b0;
      requeue_q <= 1'b0;
      retries_q <= '0;
      arms_q <= '0;
      starts_q <= '0;
      started_q <= 1'b0;
      seq_armed_q <= 1'b0;
      seq_started_q <= 1'b0;
      abort_asked_q <= 1'b0;
      forced_q <= 1'b0;
      preferred_q <= 1'b0;
      alternate_q <= 1'b0;
      last_bus_q <= 1'b0;
    end else begin
      // one message from its acceptance to its end report, or to a
      // withdrawal that hands it back
      if (offer_take_i) begin
        owed_q <= 1'b1;
        withdraw_seen_q <= 1'b0;
        requeue_q <= 1'b0;
        retries_q <= offer_retries_i;
        forced_q <= offer_forced_i;
        preferred_q <= offer_preferred_i;
        alternate_q <= offer_alternate_i;
        arms_q <= '0;
        starts_q <= '0;
        started_q <= 1'b0;
      end else begin
        if (end_take_i || (withdrawn_i && requeue_q)) begin
          owed_q <= 1'b0;
        end
        if (withdraw_i) begin
          withdraw_seen_q <= 1'b1;
          requeue_q <= withdraw_requeue_i;
        end
        if (arm_take_i) begin
          arms_q <= arms_q + 4'd1;
          last_bus_q <= arm_bus_i;
        end
        if (seq_started_i) begin
          starts_q <= starts_q + 4'd1;
        end
        if (started_i) begin
          started_q <= 1'b1;
        end
      end

      // the sequencer runs one attempt at a time
      if (arm_take_i) begin
        seq_armed_q   <= 1'b1;
        seq_started_q <= 1'b0;
        abort_asked_q <= 1'b0;
      end else if (done_valid_i || aborted_i) begin
        seq_armed_q   <= 1'b0;
        seq_started_q <= 1'b0;
        abort_asked_q <= 1'b0;
      end else begin
        if (seq_started_i) begin
          seq_started_q <= 1'b1;
        end
        if (abort_i) begin
          abort_asked_q <= 1'b1;
        end
      end
    end
  end

  // a forced bus holds for every attempt; otherwise the first attempt
  // follows the health table, and each retry goes to the other bus, except
  // a first retry that stays under same-bus-first
  assign bus_checked_o = forced_q || (arms_q != '0);
  assign bus_expected_o = forced_q ? preferred_q :
      ((arms_q == 4'd1) && !alternate_q) ? last_bus_q : !last_bus_q;

  assign owed_o = owed_q;
  assign withdraw_seen_o = withdraw_seen_q;
  assign retries_o = retries_q;
  assign arms_o = arms_q;
  assign starts_o = starts_q;
  assign started_o = started_q;
  assign seq_armed_o = seq_armed_q;
  assign seq_started_o = seq_started_q;
  assign abort_asked_o = abort_asked_q;

endmodule
