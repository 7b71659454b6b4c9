module ep_host_log
  import ep_common_pkg::*;
  import ep_pkg::*;
#(
    parameter int unsigned NumSources = 5,
    parameter int unsigned Depth = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  chip_time_t                    time_i,
    input  logic       [  NumSources-1:0] event_valid_i,
    input  event_t     [  NumSources-1:0] event_i,
    output logic       [  NumSources-1:0] event_ready_o,
    input  log_cfg_t                      cfg_i,
    input  logic                          restart_i,
    input  logic                          rd_write_i,
    input  logic       [   LogIndexW-1:0] rd_index_i,
    input  logic                          clear_overflow_i,
    output logic       [   LogIndexW-1:0] wr_index_o,
    output logic       [   LogIndexW-1:0] rd_index_o,
    output logic       [LogOverflowW-1:0] overflow_o,
    output logic                          late_o,
    output logic                          overrun_o,
    output ram_req_t                      ram_req_o,
    input  ram_rsp_t                      ram_rsp_i
);

  `include "ep_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned SourceW = $clog2(NumSources);

  typedef enum logic [1:0] {
    WR_CHECK,
    WR_TAG,
    WR_CODE
  } writer_state_e;

  // source selection, lowest index first
  logic                 fifo_full;
  logic                 fifo_empty;
  logic                 source_any;
  logic   [SourceW-1:0] source_sel;
  logic                 push;
  event_t               push_event;

  ep_host_first #(
      .Width    (NumSources),
      .IndexW   (SourceW),
      .payload_t(event_t)
  ) u_first (
      .request_i(event_valid_i),
      .payload_i(event_i),
      .any_o    (source_any),
      .index_o  (source_sel),
      .payload_o(push_event)
  );

  always_comb begin
    for (int i = 0; i < NumSources; i++) begin
      event_ready_o[i] = !fifo_full && source_any && (source_sel == SourceW'(i));
    end
  end

  assign push = source_any && !fifo_full;

  // counter pulses a cycle after acceptance, to keep the source mux off the counter adders
  logic late_q;
  logic overrun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q    <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      late_q    <= push && (push_event.code == EV_LATE_START);
      overrun_q <= push && (push_event.code == EV_FRAME_OVERRUN);
    end
  end

  assign late_o    = late_q;
  assign overrun_o = overrun_q;

  // event fifo
  chip_time_t            tag_q   [Depth];
  event_t                event_q [Depth];
  logic       [PtrW-1:0] head_q;
  logic       [PtrW-1:0] tail_q;
  logic       [  PtrW:0] count_q;
  logic                  pop;

  assign fifo_full  = (count_q == (PtrW + 1)'(Depth));
  assign fifo_empty = (count_q == '0);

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
      tag_q[tail_q]   <= time_i;
      event_q[tail_q] <= push_event;
    end
  end

  // ring indices
  writer_state_e                    state_q;
  logic          [   LogIndexW-1:0] wr_q;
  logic          [   LogIndexW-1:0] rd_q;
  logic          [   LogIndexW-1:0] mask;
  logic          [   LogIndexW-1:0] wr_next;
  logic                             ring_full;
  logic          [LogOverflowW-1:0] overflow_q;
  logic                             drop;
  logic                             entry_done;

  assign mask       = LogIndexW'((1 << cfg_i.size_log2) - 1);
  assign wr_next    = (wr_q + 1'b1) & mask;
  assign ring_full  = (wr_next == rd_q);
  assign drop       = (state_q == WR_CHECK) && !fifo_empty && ring_full && !restart_i;
  assign entry_done = (state_q == WR_CODE) && ram_rsp_i.gnt && !restart_i;
  assign pop        = drop || entry_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WR_CHECK;
      wr_q    <= '0;
      rd_q    <= '0;
    end else if (restart_i) begin
      state_q <= WR_CHECK;
      wr_q    <= '0;
      rd_q    <= '0;
    end else begin
      if (rd_write_i) begin
        rd_q <= rd_index_i & mask;
      end
      unique case (state_q)
        WR_CHECK: begin
          if (!fifo_empty && !ring_full) begin
            state_q <= WR_TAG;
          end
        end
        WR_TAG: begin
          if (ram_rsp_i.gnt) begin
            state_q <= WR_CODE;
          end
        end
        WR_CODE: begin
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
      overflow_q <= LogOverflowW'(drop);
    end else if (drop && (overflow_q != '1)) begin
      overflow_q <= overflow_q + 1'b1;
    end
  end

  // entry rows
  event_t                 head_event;
  logic   [LogIndexW-1:0] entry;

  assign head_event = event_q[head_q];
  assign entry      = cfg_i.base + wr_q;

  always_comb begin
    ram_req_o       = '0;
    ram_req_o.req   = (state_q == WR_TAG) || (state_q == WR_CODE);
    ram_req_o.write = 1'b1;
    ram_req_o.addr  = {entry, state_q == WR_CODE};
    ram_req_o.lanes = '1;
    if (state_q == WR_CODE) begin
      ram_req_o.wdata = {
        head_event.detail,
        12'h000,
        head_event.attempt,
        head_event.bus,
        head_event.index,
        head_event.code
      };
    end else begin
      ram_req_o.wdata = tag_q[head_q];
    end
  end

  // the writer never reads
  logic unused_rsp;
  assign unused_rsp = ^{ram_rsp_i.rvalid, ram_rsp_i.rdata};

  assign wr_index_o = wr_q;
  assign rd_index_o = rd_q;
  assign overflow_o = overflow_q;

  // assertions
  `EP_ASSERT(FifoNoOverflow_A, push |-> !fifo_full)
  `EP_ASSERT(FifoNoUnderflow_A, pop |-> !fifo_empty)
  `EP_ASSERT(FifoCount_A, count_q <= (PtrW + 1)'(Depth))
  `EP_ASSERT(WrInRing_A, (wr_q & ~mask) == '0)
  `EP_ASSERT(RdInRing_A, (rd_q & ~mask) == '0)
  `EP_ASSERT(
      SizeInRange_A,
      cfg_i.size_log2 >= LogSizeW'(MinLogSizeLog2) && cfg_i.size_log2 <= LogSizeW'(MaxLogSizeLog2))
  // a restart withdraws a pending row, which then goes to the new ring
  `EP_ASSERT(ReqHeld_A, ram_req_o.req && !ram_rsp_i.gnt && !restart_i |=> ram_req_o.req && $stable
                        (ram_req_o))
  `EP_ASSERT(RowsOnlyWithEntry_A, ram_req_o.req |-> !fifo_empty)
  `EP_ASSERT(ReadyOnePort_A, $onehot0(event_ready_o))
  `EP_COVER(Drop_C, drop)
  `EP_COVER(FifoFull_C, fifo_full && source_any)

  for (genvar i = 0; i < NumSources; i++) begin : g_source_check
    `EP_ASSERT(EventHeld_A,
               event_valid_i[i] && !event_ready_o[i] |=> event_valid_i[i] && $stable(event_i[i]))
  end

endmodule
