`include "ep_assert.svh"

module rt_buf_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic rx_base_ok_i,
    input logic rx_write_ok_i,
    input logic rx_whole_ok_i,
    input logic tx_base_ok_i,
    input logic tx_stable_ok_i,
    input logic lock_ok_i,
    input logic mirror_ok_i
);

  // ping-pong receive
  `EP_ASSERT(RtRxOtherBuffer_A, rx_base_ok_i)
  `EP_ASSERT(RtRxWritePlace_A, rx_write_ok_i)
  `EP_ASSERT(RtRxWhole_A, rx_whole_ok_i)

  // ping-pong transmit
  `EP_ASSERT(RtTxSendsCurrent_A, tx_base_ok_i)
  `EP_ASSERT(RtTxBufferStable_A, tx_stable_ok_i)

  // lock response and state rows
  `EP_ASSERT(RtLockAfterRows_A, lock_ok_i)
  `EP_ASSERT(RtRowMirror_A, mirror_ok_i)

endmodule
