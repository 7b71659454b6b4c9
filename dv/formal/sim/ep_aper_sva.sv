`include "ep_assert.svh"

module ep_aper_sva
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         push_valid_i,
    input logic                         push_ready_i,
    input desc_index_t                  push_index_i,
    input logic                         flush_i,
    input logic        [AperCountW-1:0] count_i,
    input logic        [AperPlaceW-1:0] occupancy_i,
    input logic        [AperCountW-1:0] queued_i,
    input desc_index_t                  head_index_i,
    input offer_e                       head_kind_i,
    input logic                         head_flushed_i,
    input logic                         head_take_i,
    input logic                         head_pop_i,
    input logic                         flight_i
);

  logic push;
  assign push = push_valid_i && push_ready_i;

  logic [AperPlaceW-1:0] owed;
  assign owed = occupancy_i - AperPlaceW'(queued_i);

  // queue size; flushed entries that owe their skip end hold a place but
  // are no longer counted as queued
  `EP_ASSERT(
      AperCountBound_A,
      (count_i <= AperCountW'(AperDepth)) && (occupancy_i <= AperPlaceW'(AperPlaces)) && (AperPlaceW'(count_i) <= occupancy_i))
  `EP_ASSERT(AperStatusCount_A, count_i == queued_i)
  `EP_ASSERT(AperNoPopEmpty_A, head_pop_i |-> occupancy_i != '0)
  `EP_ASSERT(AperFlushFrees_A, flush_i && (owed == '0) |=> push_ready_i)

  // a push is refused only when 16 entries are queued, or when the queued
  // entries and the owed skip ends fill all 32 places; checked where either
  // side changes, so a lasting mismatch is reported once
  `EP_ASSERT(
      AperFullRefused_A,
      $changed({push_ready_i, occupancy_i, queued_i})
      |-> push_ready_i == ((queued_i < AperCountW'(AperDepth)) && (occupancy_i < AperPlaceW'(AperPlaces))))

  // every accepted push leaves the head in push order with its own index
  property entry_order_p;
    desc_index_t index
    ;
    logic [AperPlaceW-1:0] ahead;
    (push,
    index = push_index_i
    ,
    ahead = occupancy_i - AperPlaceW'(head_pop_i)
    ) |=> (!(head_pop_i && (ahead == '0)),
    ahead = ahead - AperPlaceW'(head_pop_i)
    ) [* 0: $] ##1
        (head_pop_i && (ahead == '0) && (head_index_i == index));
  endproperty

  // a flush after the push, while the entry was neither accepted nor failed,
  // marks it, and its offers are skips exactly while it is marked
  property entry_flush_p;
    logic [AperPlaceW-1:0] ahead
    ;
    logic flushed;
    (push,
    ahead = occupancy_i - AperPlaceW'(head_pop_i)
    ,
    flushed = 1'b0
    ) |=> (!(head_pop_i && (ahead == '0)) &&
           ((ahead != '0) || ((head_flushed_i == flushed) &&
                              (!head_take_i || ((head_kind_i == OFFER_SKIP) == flushed)))),
    flushed = flushed || (flush_i && !((ahead == '0) && (flight_i || (head_kind_i == OFFER_FAIL))))
    ,
    ahead = ahead - AperPlaceW'(head_pop_i)
    ) [* 0: $] ##1
        (head_pop_i && (ahead == '0) && (head_flushed_i == flushed));
  endproperty

  `EP_ASSERT(AperEntryOrder_A, entry_order_p)
  `EP_ASSERT(AperEntryFlush_A, entry_flush_p)

endmodule
