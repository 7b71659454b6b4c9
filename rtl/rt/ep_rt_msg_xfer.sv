`include "ep_assert.svh"

module ep_rt_msg_xfer
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 want_i,
    input  rt_buf_start_t        start_i,
    input  logic                 emit_i,
    input  logic                 commit_i,
    input  logic                 take_i,
    input  logic          [15:0] data_i,
    output logic                 active_o,
    output logic                 counted_o,
    output logic                 owed_o,
    output word_addr_t           start_addr_o,
    output logic                 buf_start_valid_o,
    output rt_buf_start_t        buf_start_o,
    input  logic                 buf_start_done_i,
    input  word_addr_t           buf_start_addr_i,
    output logic                 buf_rx_valid_o,
    output logic          [15:0] buf_rx_data_o,
    output logic                 buf_end_valid_o,
    output logic                 buf_end_commit_o,
    input  logic                 buf_end_done_i
);

  rt_xfer_e xfer_q;
  rt_xfer_e xfer_d;
  logic entered_q;
  logic want_q;
  logic want_d;
  logic owns_q;
  logic owns_d;
  logic end_pending_q;
  logic end_pending_d;
  logic commit_q;
  logic commit_d;
  rt_buf_start_t start_q;
  rt_buf_start_t start_d;
  word_addr_t start_addr_q;
  word_addr_t start_addr_d;
  logic hold_q;
  logic hold_d;
  logic [15:0] data_q;
  logic [15:0] data_d;
  logic pass;

  // receive words wait here until the start is answered
  assign pass = hold_q && (xfer_q == XFER_ACTIVE);

  always_comb begin
    hold_d = hold_q && !pass;
    data_d = data_q;
    if (take_i) begin
      hold_d = 1'b1;
      data_d = data_i;
    end
    if (emit_i && !owns_q) begin
      hold_d = 1'b0;
    end
  end

  // a message that ends hands its last receive word over before its end, and
  // the next start waits for the end's answer
  always_comb begin
    xfer_d = xfer_q;
    want_d = want_q;
    owns_d = owns_q;
    end_pending_d = end_pending_q;
    commit_d = commit_q;
    start_d = start_q;
    start_addr_d = start_addr_q;

    unique case (xfer_q)
      XFER_IDLE: begin
        if (want_q) begin
          xfer_d  = XFER_START;
          want_d  = 1'b0;
          owns_d  = 1'b1;
          start_d = start_i;
        end
      end
      XFER_START: begin
        if (buf_start_done_i) begin
          start_addr_d = buf_start_addr_i;
          xfer_d = XFER_ACTIVE;
        end
      end
      XFER_ACTIVE: begin
        if (end_pending_q && !hold_q) begin
          xfer_d = XFER_END;
          end_pending_d = 1'b0;
        end
      end
      XFER_END: begin
        if (buf_end_done_i) begin
          xfer_d = XFER_IDLE;
        end
      end
      default: begin
        xfer_d = XFER_IDLE;
      end
    endcase

    // a start not yet sent is withdrawn
    if (emit_i) begin
      if (want_q) begin
        want_d = 1'b0;
        if (xfer_q == XFER_IDLE) begin
          xfer_d = XFER_IDLE;
          owns_d = 1'b0;
        end
      end else if (owns_q) begin
        owns_d = 1'b0;
        end_pending_d = 1'b1;
        commit_d = commit_i;
      end
    end
    if (want_i) begin
      want_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_q <= XFER_IDLE;
      entered_q <= 1'b0;
      want_q <= 1'b0;
      owns_q <= 1'b0;
      end_pending_q <= 1'b0;
      commit_q <= 1'b0;
      start_q <= '0;
      start_addr_q <= '0;
      hold_q <= 1'b0;
      data_q <= '0;
    end else begin
      xfer_q <= xfer_d;
      entered_q <= (xfer_d != xfer_q);
      want_q <= want_d;
      owns_q <= owns_d;
      end_pending_q <= end_pending_d;
      commit_q <= commit_d;
      start_q <= start_d;
      start_addr_q <= start_addr_d;
      hold_q <= hold_d;
      data_q <= data_d;
    end
  end

  // start and end are one-cycle requests, each answered by a done pulse
  assign buf_start_valid_o = (xfer_q == XFER_START) && entered_q;
  assign buf_start_o = start_q;
  assign buf_end_valid_o = (xfer_q == XFER_END) && entered_q;
  assign buf_end_commit_o = commit_q;
  assign buf_rx_valid_o = pass;
  assign buf_rx_data_o = data_q;

  assign active_o = (xfer_q == XFER_ACTIVE);
  assign counted_o = pass && !end_pending_q;
  assign owed_o = owns_q && hold_d;
  assign start_addr_o = start_addr_q;

`ifndef SYNTHESIS
  `EP_ASSERT(StartPulse_A, buf_start_valid_o |=> !buf_start_valid_o)
  `EP_ASSERT(StartDoneWanted_A, buf_start_done_i |-> xfer_q == XFER_START)
  `EP_ASSERT(EndPulse_A, buf_end_valid_o |=> !buf_end_valid_o)
  `EP_ASSERT(EndDoneWanted_A, buf_end_done_i |-> xfer_q == XFER_END)
  `EP_ASSERT(HoldFree_A, take_i |-> !hold_q || pass)
  `EP_ASSERT(OneStartWanted_A, want_i |-> (!want_q && !owns_q) || emit_i)
  `EP_ASSERT_KNOWN(ControlKnown_A, {want_i, emit_i, take_i, buf_start_valid_o, buf_rx_valid_o,
                                    buf_end_valid_o})
  `EP_COVER(EndBeforeStartDone_C, emit_i && (xfer_q == XFER_START))
  `EP_COVER(LastWordAfterEnd_C, emit_i && owed_o)
  `EP_COVER(StartBehindEnd_C, want_q && (xfer_q == XFER_END))
`endif

endmodule
