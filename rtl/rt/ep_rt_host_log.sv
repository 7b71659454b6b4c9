module ep_rt_host_log
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          end_valid_i,
    input  rt_end_t                       end_i,
    output logic                          end_ready_o,
    input  logic     [   RtLogIndexW-1:0] base_i,
    input  logic     [    RtLogSizeW-1:0] size_i,
    input  logic                          restart_i,
    input  logic                          rd_write_i,
    input  logic     [   RtLogIndexW-1:0] rd_index_i,
    input  logic                          clear_overflow_i,
    output logic     [   RtLogIndexW-1:0] wr_index_o,
    output logic     [   RtLogIndexW-1:0] rd_index_o,
    output logic     [RtLogOverflowW-1:0] overflow_o,
    output logic                          count_valid_o,
    output logic                          count_error_o,
    output logic                          count_illegal_o,
    output logic                          count_superseded_o,
    output logic                          cause_log_o,
    output logic                          cause_overflow_o,
    output ram_req_t                      ram_req_o,
    input  ram_rsp_t                      ram_rsp_i
);

  `include "ep_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);

  typedef enum logic [1:0] {
    WR_CHECK,
    WR_ROW0,
    WR_ROW1
  } writer_state_e;

  typedef struct packed {
    logic         irq;
    rt_log_row1_t row1;
    rt_log_row0_t row0;
  } entry_t;

  // counters see every end, logged or not
  logic accept;

  assign accept = end_valid_i && end_ready_o;

  always_comb begin
    count_valid_o      = 1'b0;
    count_error_o      = 1'b0;
    count_illegal_o    = 1'b0;
    count_superseded_o = 1'b0;
    unique case (end_i.outcome)
      RT_OK, RT_BUSY, RT_SHUTDOWN, RT_LATE_REPLY: count_valid_o = accept;
      RT_DATA_ERROR, RT_WORD_COUNT, RT_NO_STATUS, RT_BAD_STATUS: count_error_o = accept;
      RT_ILLEGAL: count_illegal_o = accept;
      RT_SUPERSEDED: count_superseded_o = accept;
      default: ;
    endcase
  end

  // entry rows of an end
  entry_t push_entry;

  always_comb begin
    push_entry                  = '0;
    push_entry.irq              = end_i.irq;
    push_entry.row0.tag         = end_i.tag[RtLogTagW-1:0];
    push_entry.row0.status_sent = end_i.status_sent;
    push_entry.row1.command     = end_i.command;
    push_entry.row1.second      = end_i.second;
    push_entry.row1.data_addr   = end_i.data_addr;
    push_entry.row1.words       = end_i.words;
    push_entry.row1.outcome     = end_i.outcome;
    push_entry.row1.bus         = end_i.bus;
    push_entry.row1.broadcast   = end_i.broadcast;
  end

  // entry fifo
  entry_t            entry_q    [Depth];
  logic   [PtrW-1:0] head_q;
  logic   [PtrW-1:0] tail_q;
  logic   [  PtrW:0] count_q;
  logic              fifo_full;
  logic              fifo_empty;
  logic              push;
  logic              pop;

  assign fifo_full   = (count_q == (PtrW + 1)'(Depth));
  assign fifo_empty  = (count_q == '0);
  assign end_ready_o = !fifo_full;
  assign push        = accept && end_i.log;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == PtrW'(Depth - 1)) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == PtrW'(Depth - 1)) ? '0 : head_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= push_entry;
    end
  end

  // ring indices
  writer_state_e                      state_q;
  logic          [   RtLogIndexW-1:0] wr_q;
  logic          [   RtLogIndexW-1:0] rd_q;
  logic          [   RtLogIndexW-1:0] mask;
  logic          [   RtLogIndexW-1:0] wr_next;
  logic                               ring_full;
  logic          [RtLogOverflowW-1:0] overflow_q;
  logic                               drop;
  logic                               entry_done;
  entry_t                             head_entry;

  assign head_entry = entry_q[head_q];
  assign mask       = RtLogIndexW'((1 << size_i) - 1);
  assign wr_next    = (wr_q + 1'b1) & mask;
  assign ring_full  = (wr_next == rd_q);
  assign drop       = (state_q == WR_CHECK) && !fifo_empty && ring_full && !restart_i;
  assign entry_done = (state_q == WR_ROW1) && ram_rsp_i.gnt && !restart_i;
  assign pop        = drop || entry_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WR_CHECK;
      wr_q    <= '0;
      rd_q    <= '0;
    end else if (restart_i) begin
      // an entry under way starts again at row 0 of the new ring rather than
      // going back to the check, so restarts a few clocks apart cannot stall
      // the writer
      state_q <= fifo_empty ? WR_CHECK : WR_ROW0;
      wr_q    <= '0;
      rd_q    <= '0;
    end else begin
      if (rd_write_i) begin
        rd_q <= rd_index_i & mask;
      end
      unique case (state_q)
        WR_CHECK: begin
          if (!fifo_empty && !ring_full) begin
            state_q <= WR_ROW0;
          end
        end
        WR_ROW0: begin
          if (ram_rsp_i.gnt) begin
            state_q <= WR_ROW1;
          end
        end
        WR_ROW1: begin
          if (ram_rsp_i.gnt) begin
            wr_q    <= wr_next;
            state_q <= WR_CHECK;
          end
        end
        default: state_q <= WR_CHECK;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if (clear_overflow_i) begin
      overflow_q <= RtLogOverflowW'(drop);
    end else if (drop && (overflow_q != '1)) begin
      overflow_q <= overflow_q + 1'b1;
    end
  end

  // entry rows, row 0 first, and the index only after row 1
  logic [RtLogIndexW-1:0] entry;

  assign entry = base_i + wr_q;

  always_comb begin
    ram_req_o       = '0;
    ram_req_o.req   = (state_q == WR_ROW0) || (state_q == WR_ROW1);
    ram_req_o.write = 1'b1;
    ram_req_o.addr  = {entry, state_q == WR_ROW1};
    ram_req_o.lanes = '1;
    ram_req_o.wdata = (state_q == WR_ROW1) ? head_entry.row1 : head_entry.row0;
  end

  // the writer never reads
  logic unused_rsp;
  assign unused_rsp       = ^{ram_rsp_i.rvalid, ram_rsp_i.rdata, end_i.tag[TimeW-1:RtLogTagW]};

  assign wr_index_o       = wr_q;
  assign rd_index_o       = rd_q;
  assign overflow_o       = overflow_q;
  assign cause_log_o      = entry_done && head_entry.irq;
  assign cause_overflow_o = drop;

  // assertions
  `EP_ASSERT(FifoNoOverflow_A, push |-> !fifo_full)
  `EP_ASSERT(FifoNoUnderflow_A, pop |-> !fifo_empty)
  `EP_ASSERT(FifoCount_A, count_q <= (PtrW + 1)'(Depth))
  `EP_ASSERT(WrInRing_A, (wr_q & ~mask) == '0)
  `EP_ASSERT(RdInRing_A, (rd_q & ~mask) == '0)
  `EP_ASSERT(OneCount_A, $onehot0(
                             {count_valid_o, count_error_o, count_illegal_o, count_superseded_o}))
  // a restart withdraws a pending row, which then goes to the new ring
  `EP_ASSERT(ReqHeld_A, ram_req_o.req && !ram_rsp_i.gnt && !restart_i |=> ram_req_o.req && $stable
                        (ram_req_o))
  `EP_ASSERT(RowsOnlyWithEntry_A, ram_req_o.req |-> !fifo_empty)
  `EP_ASSERT(EndHeld_A, end_valid_i && !end_ready_o |=> end_valid_i && $stable(end_i))
  `EP_ASSERT_KNOWN(EndValidKnown_A, end_valid_i)
  `EP_ASSERT_KNOWN(EndKnown_A, end_valid_i ? end_i : '0)
  `EP_COVER(Drop_C, drop)
  `EP_COVER(FifoFull_C, fifo_full && end_valid_i)
  `EP_COVER(RestartMidEntry_C, restart_i && ram_req_o.req)
  `EP_ASSERT(RestartKeepsEntry_A, restart_i && !fifo_empty |=> state_q == WR_ROW0)

endmodule
