`include "ep_assert.svh"

module ep_log_sva
  import ep_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 restart_i,
    input logic [LogIndexW-1:0] wr_index_i,
    input logic [LogIndexW-1:0] rd_index_i,
    input logic [LogIndexW-1:0] mask_i,
    input logic                 row_write_i,
    input logic                 slot_ok_i,
    input logic                 rows_done_i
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

endmodule
