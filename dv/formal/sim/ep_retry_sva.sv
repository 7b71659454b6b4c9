`include "ep_assert.svh"

module ep_retry_sva
  import ep_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   offer_take_i,
    input logic [RetryCountW-1:0] retries_i,
    input logic                   forced_i,
    input logic                   preferred_i,
    input logic                   alternate_i,
    input logic                   arm_bus_i,
    input logic                   withdraw_i,
    input logic                   requeue_i,
    input logic                   withdrawn_i,
    input logic                   started_i,
    input logic                   arm_take_i,
    input logic                   seq_started_i,
    input logic                   end_take_i,
    input logic [            3:0] attempts_i
);

  // a withdrawal hands the message back when its withdraw asked for that
  logic requeue_asked_q;
  logic requeued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requeue_asked_q <= 1'b0;
    end else if (offer_take_i) begin
      requeue_asked_q <= 1'b0;
    end else if (withdraw_i) begin
      requeue_asked_q <= requeue_i;
    end
  end

  assign requeued = withdrawn_i && requeue_asked_q;

  // one end report per accepted offer, none without one
  `EP_ASSERT(RetryOfferAfterEnd_A, offer_take_i |=> !offer_take_i until (end_take_i || requeued))
  `EP_ASSERT(RetryEndOwed_A, end_take_i || requeued |=> !end_take_i until offer_take_i)

  // attempts never above 1 + retries, and the report counts those that started
  property attempt_bound_p;
    logic [RetryCountW-1:0] retries
    ;
    logic [3:0] arms;
    (offer_take_i,
    retries = retries_i
    ,
    arms = '0
    ) |=> (!offer_take_i && (!arm_take_i || (arms <= 4'(retries))),
    arms = arms + 4'(arm_take_i)
    ) [* 0: $] ##1 offer_take_i;
  endproperty

  property attempts_reported_p;
    logic [RetryCountW-1:0] retries
    ;
    logic [3:0] starts;
    (offer_take_i,
    retries = retries_i
    ,
    starts = '0
    ) |=> (!offer_take_i && !end_take_i,
    starts = starts + 4'(seq_started_i)
    ) [* 0: $] ##1
        (offer_take_i || (end_take_i && (attempts_i == starts) && (starts <= 4'(retries) + 4'd1)));
  endproperty

  `EP_ASSERT(RetryArmBound_A, attempt_bound_p)
  `EP_ASSERT(RetryAttemptsReported_A, attempts_reported_p)

  // a forced bus holds for every attempt; otherwise each retry goes to the
  // other bus, except a first retry that stays under same-bus-first
  property bus_choice_p;
    logic forced
    ;
    logic preferred
    ;
    logic alternate
    ;
    logic last
    ;
    logic [3:0] arms;
    (offer_take_i,
    forced = forced_i
    ,
    preferred = preferred_i
    ,
    alternate = alternate_i
    ,
    last = 1'b0
    ,
    arms = '0
    ) |=> (!offer_take_i &&
           (!arm_take_i || (forced ? (arm_bus_i == preferred) : (arms == '0) ||
                            (arm_bus_i == ((arms == 4'd1) && !alternate ? last : !last)))),
    last = arm_take_i ? arm_bus_i : last
    ,
    arms = arms + 4'(arm_take_i)
    ) [* 0: $] ##1 offer_take_i;
  endproperty

  `EP_ASSERT(RetryBusChoice_A, bus_choice_p)

  // a message starts once and, once started, is never withdrawn
  `EP_ASSERT(RetryStartedOnce_A, started_i |=> !(started_i || withdrawn_i) until offer_take_i)
  `EP_ASSERT(RetryWithdrawnUnstarted_A, withdrawn_i |-> !started_i)

endmodule
