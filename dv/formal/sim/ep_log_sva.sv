`include "ep_assert.svh"

module ep_log_sva
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          restart_i,
    input logic       [   LogIndexW-1:0] wr_index_i,
    input logic       [   LogIndexW-1:0] rd_index_i,
    input logic       [   LogIndexW-1:0] mask_i,
    input logic                          row_write_i,
    input logic                          slot_ok_i,
    input logic                          rows_done_i,
    input logic                          accept_i,
    input event_t                        event_i,
    input chip_time_t                    time_i,
    input logic       [             2:0] queued_i,
    input logic                          pop_i,
    input logic                          drop_i,
    input ram_addr_t                     row_addr_i,
    input ram_data_t                     row_data_i,
    input logic                          clear_overflow_i,
    input logic       [LogOverflowW-1:0] overflow_i
);

  // the write index moves by one entry, only after both rows are written
  `EP_ASSERT(LogRowsBeforeIndex_A, !restart_i ##1 (wr_index_i != $past(wr_index_i)
                                   ) |-> rows_done_i && (wr_index_i == (($past(wr_index_i)
                                   + 1'b1) & mask_i)))

  // rows go to the entry at the write index, which never runs onto the read
  // index
  `EP_ASSERT(LogRowSlot_A, row_write_i |-> slot_ok_i)
  `EP_ASSERT(LogNoOverrun_A, !restart_i ##1 (wr_index_i != $past(wr_index_i)
                             ) |-> wr_index_i != rd_index_i)

  // every accepted event leaves the queue in order, as the two rows of its
  // entry with its own tag and fields, or as a drop
  function automatic ram_data_t row_of(event_t entry, chip_time_t tag, logic row);
    return row ? {entry.detail, 12'h000, entry.attempt, entry.bus, entry.index, entry.code} : tag;
  endfunction

  property event_rows_p;
    event_t entry
    ;
    chip_time_t tag
    ;
    logic [2:0] ahead;
    (accept_i,
    entry = event_i
    ,
    tag = time_i
    ,
    ahead = queued_i - 3'(pop_i)
    ) |=> (!(pop_i && (ahead == '0)) && (!(row_write_i && (ahead == '0)) || (row_data_i == row_of(
        entry, tag, row_addr_i[0]
    ))),
    ahead = ahead - 3'(pop_i)
    ) [* 0: $] ##1
        (pop_i && (ahead == '0) && (!row_write_i || (row_data_i == row_of(
        entry, tag, row_addr_i[0]
    ))));
  endproperty

  `EP_ASSERT(LogEventRows_A, event_rows_p)

  // a drop counts once in LOG_OVERFLOW, which saturates and restarts from a
  // clear
  `EP_ASSERT(LogDropCounted_A, drop_i |=> overflow_i == ($past(clear_overflow_i) ? 1'b1 : ($past
                               (overflow_i) == '1) ? $past(overflow_i) : $past(overflow_i) + 1'b1))

endmodule
