`include "ep_assert.svh"

module ep_lockstep_store
  import ep_lockstep_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           push_i,
    input  store_entry_t                   push_entry_i,
    input  logic                           lookup_i,
    input  word_addr_t                     lookup_addr_i,
    input  logic                           forward_pop_i,
    output be_t                            forward_mask_o,
    output data_t                          forward_data_o,
    output logic                           full_o,
    output logic                           empty_o,
    output logic         [StoreCountW-1:0] count_o,
    output logic                           highwater_o,
    output logic                           device_o,
    output logic                           parity_error_o,
    input  logic                           drain_start_i,
    output logic                           drain_req_o,
    output store_entry_t                   drain_entry_o,
    input  logic                           drain_gnt_i,
    input  logic                           drain_rvalid_i,
    input  logic                           drain_err_i,
    output logic                           drain_done_o,
    output logic                           drain_error_o,
    output addr_t                          drain_error_addr_o,
    input  logic                           flush_i
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned ForwardDepth = 2;
  localparam int unsigned DrainCountW = $clog2(DrainOutstanding + 1);
  localparam int unsigned DrainSlotW = $clog2(DrainOutstanding);

  store_entry_t                   entry_q [StoreDepth];
  logic         [StoreCountW-1:0] count_q;
  logic         [StoreCountW-1:0] count_d;
  logic                           open_q;
  logic                           open_d;
  logic         [ StoreDepth-1:0] valid;

  // valid entries form a prefix from entry 0
  always_comb begin
    for (int i = 0; i < StoreDepth; i++) begin
      valid[i] = StoreCountW'(i) < count_q;
    end
  end

  // push and merge
  logic         [StoreIndexW-1:0] youngest_index;
  logic         [StoreIndexW-1:0] new_index;
  store_entry_t                   youngest_entry;
  store_entry_t                   merged_entry;
  store_entry_t                   new_entry;
  logic                           merge;
  logic                           append;

  assign youngest_index = StoreIndexW'(count_q - StoreCountW'(1));
  assign new_index = StoreIndexW'(count_q);
  assign youngest_entry = entry_q[youngest_index];

  assign merge = push_i && open_q && (count_q != '0) && !youngest_entry.device &&
                 !push_entry_i.device && (youngest_entry.word_addr == push_entry_i.word_addr);
  assign append = push_i && !merge && !full_o;

  always_comb begin
    new_entry = push_entry_i;
    new_entry.parity = ^{push_entry_i.device, push_entry_i.be, push_entry_i.word_addr,
                         push_entry_i.data};
  end

  // The merged parity is updated by the bits that change rather than
  // recomputed, so a flipped bit already in the entry stays detectable.
  always_comb begin
    merged_entry    = youngest_entry;
    merged_entry.be = youngest_entry.be | push_entry_i.be;
    for (int b = 0; b < BeW; b++) begin
      if (push_entry_i.be[b]) begin
        merged_entry.data[b*ByteW+:ByteW] = push_entry_i.data[b*ByteW+:ByteW];
      end
    end
    merged_entry.parity = youngest_entry.parity ^ ^(merged_entry.be ^ youngest_entry.be) ^
                          ^(merged_entry.data ^ youngest_entry.data);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < StoreDepth; i++) begin
        entry_q[i] <= '0;
      end
    end else if (merge) begin
      entry_q[youngest_index] <= merged_entry;
    end else if (append) begin
      entry_q[new_index] <= new_entry;
    end
  end

  // forwarding look-up, address stage
  logic       lookup_valid_q;
  word_addr_t lookup_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_addr_q  <= '0;
    end else begin
      lookup_valid_q <= lookup_i;
      if (lookup_i) begin
        lookup_addr_q <= lookup_addr_i;
      end
    end
  end

  // match stage into a queue of two
  logic [StoreDepth-1:0] match;
  logic [StoreDepth-1:0] forward_match_q [ForwardDepth];
  logic [           1:0] forward_count_q;
  logic [           1:0] forward_count_d;

  always_comb begin
    for (int i = 0; i < StoreDepth; i++) begin
      match[i] = valid[i] && (entry_q[i].word_addr == lookup_addr_q);
    end
  end

  always_comb begin
    forward_count_d = forward_count_q;
    if (forward_pop_i) begin
      forward_count_d = forward_count_d - 2'd1;
    end
    if (lookup_valid_q) begin
      forward_count_d = forward_count_d + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_count_q <= '0;
      for (int n = 0; n < ForwardDepth; n++) begin
        forward_match_q[n] <= '0;
      end
    end else begin
      forward_count_q <= forward_count_d;
      if (forward_pop_i) begin
        forward_match_q[0] <= forward_match_q[1];
      end
      if (lookup_valid_q) begin
        if (forward_pop_i ? (forward_count_q == 2'd1) : (forward_count_q == 2'd0)) begin
          forward_match_q[0] <= match;
        end else begin
          forward_match_q[1] <= match;
        end
      end
    end
  end

  // youngest byte select
  // Each byte is picked by a tree of two-way selects, five levels deep, to
  // keep the 32-entry priority off a ripple chain.
  logic [ByteW-1:0] node_data[StoreDepth];
  logic             node_hit [StoreDepth];

  always_comb begin
    forward_mask_o = '0;
    forward_data_o = '0;
    for (int b = 0; b < BeW; b++) begin
      for (int i = 0; i < StoreDepth; i++) begin
        node_hit[i]  = forward_match_q[0][i] && entry_q[i].be[b];
        node_data[i] = entry_q[i].data[b*ByteW+:ByteW];
      end
      for (int level = 1; level <= StoreIndexW; level++) begin
        for (int n = 0; n < (StoreDepth >> level); n++) begin
          node_data[n] = node_hit[2*n+1] ? node_data[2*n+1] : node_data[2*n];
          node_hit[n]  = node_hit[2*n+1] || node_hit[2*n];
        end
      end
      forward_mask_o[b] = node_hit[0] && (forward_count_q != '0);
      forward_data_o[b*ByteW+:ByteW] = node_data[0];
    end
  end

  // drain
  // A write is counted from the data path's grant, while it still waits in
  // the slice, to hold the system port to DrainOutstanding writes at any
  // latency. A system that answers 8 clocks after its grant therefore sees
  // one idle clock after every 8 writes.
  logic                    drain_active_q;
  logic  [StoreCountW-1:0] drain_index_q;
  logic  [DrainCountW-1:0] drain_outstanding_q;
  logic  [DrainCountW-1:0] drain_outstanding_d;
  logic                    drain_finish;
  logic                    drain_done_q;
  logic                    drain_error_q;
  addr_t                   drain_error_addr_q;

  assign drain_entry_o = entry_q[drain_index_q[StoreIndexW-1:0]];
  assign drain_req_o = drain_active_q && (drain_index_q < count_q) &&
                       ((drain_outstanding_q < DrainCountW'(DrainOutstanding)) || drain_rvalid_i);

  always_comb begin
    drain_outstanding_d = drain_outstanding_q;
    if (drain_gnt_i) begin
      drain_outstanding_d = drain_outstanding_d + DrainCountW'(1);
    end
    if (drain_rvalid_i) begin
      drain_outstanding_d = drain_outstanding_d - DrainCountW'(1);
    end
  end

  assign drain_finish = (drain_active_q && (drain_index_q >= count_q) && (drain_outstanding_d == '0)) ||
                        (drain_start_i && (count_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q      <= 1'b0;
      drain_index_q       <= '0;
      drain_outstanding_q <= '0;
      drain_done_q        <= 1'b0;
    end else begin
      drain_done_q <= drain_finish && !flush_i;
      if (flush_i || drain_finish) begin
        drain_active_q      <= 1'b0;
        drain_index_q       <= '0;
        drain_outstanding_q <= '0;
      end else if (drain_start_i) begin
        drain_active_q      <= 1'b1;
        drain_index_q       <= '0;
        drain_outstanding_q <= '0;
      end else begin
        drain_outstanding_q <= drain_outstanding_d;
        if (drain_gnt_i) begin
          drain_index_q <= drain_index_q + StoreCountW'(1);
        end
      end
    end
  end

  // addresses of the writes in flight
  word_addr_t                  drain_addr_q [DrainOutstanding];
  logic       [DrainSlotW-1:0] drain_head_q;
  logic       [DrainSlotW-1:0] drain_tail_q;

  function automatic logic [DrainSlotW-1:0] next_slot(input logic [DrainSlotW-1:0] slot);
    return (slot == DrainSlotW'(DrainOutstanding - 1)) ? '0 : slot + DrainSlotW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_head_q <= '0;
      drain_tail_q <= '0;
      for (int n = 0; n < DrainOutstanding; n++) begin
        drain_addr_q[n] <= '0;
      end
    end else if (flush_i || drain_finish || drain_start_i) begin
      drain_head_q <= '0;
      drain_tail_q <= '0;
    end else begin
      if (drain_rvalid_i) begin
        drain_head_q <= next_slot(drain_head_q);
      end
      if (drain_gnt_i) begin
        drain_addr_q[drain_tail_q] <= drain_entry_o.word_addr;
        drain_tail_q               <= next_slot(drain_tail_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_error_q      <= 1'b0;
      drain_error_addr_q <= '0;
    end else begin
      drain_error_q <= drain_rvalid_i && drain_err_i;
      if (drain_rvalid_i && drain_err_i) begin
        drain_error_addr_q <= {drain_addr_q[drain_head_q], 2'b00};
      end
    end
  end

  assign drain_done_o       = drain_done_q;
  assign drain_error_o      = drain_error_q;
  assign drain_error_addr_o = drain_error_addr_q;

  // count and open flag
  always_comb begin
    count_d = count_q;
    open_d  = open_q;
    if (push_i) begin
      open_d = 1'b1;
    end
    if (lookup_i) begin
      open_d = 1'b0;
    end
    if (append) begin
      count_d = count_q + StoreCountW'(1);
    end
    if (flush_i || drain_finish) begin
      count_d = '0;
      open_d  = 1'b0;
    end
  end

  // status
  logic full_q;
  logic empty_q;
  logic highwater_q;
  logic parity_error_q;
  logic [StoreDepth-1:0] parity_fail;
  logic [StoreDepth-1:0] device_held;

  always_comb begin
    for (int i = 0; i < StoreDepth; i++) begin
      parity_fail[i] = valid[i] && ^entry_q[i];
      device_held[i] = valid[i] && entry_q[i].device;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      open_q         <= 1'b0;
      full_q         <= 1'b0;
      empty_q        <= 1'b1;
      highwater_q    <= 1'b0;
      parity_error_q <= 1'b0;
    end else begin
      count_q        <= count_d;
      open_q         <= open_d;
      full_q         <= count_d == StoreCountW'(StoreDepth);
      empty_q        <= count_d == '0;
      highwater_q    <= count_d >= StoreCountW'(StoreHighWater);
      parity_error_q <= |parity_fail;
    end
  end

  assign full_o         = full_q;
  assign empty_o        = empty_q;
  assign count_o        = count_q;
  assign highwater_o    = highwater_q;
  assign parity_error_o = parity_error_q;
  assign device_o       = |device_held;

`ifndef SYNTHESIS
  store_entry_t oldest_entry;
  assign oldest_entry = entry_q[0];

  // entries stay put through a drain, so the oldest write in flight is found
  // by its index
  logic       [StoreIndexW-1:0] drain_oldest_index;
  logic       [DrainCountW-1:0] drain_fill;
  word_addr_t                   drain_oldest_addr;
  logic                         drain_addr_full;

  assign drain_oldest_index = StoreIndexW'(drain_index_q - StoreCountW'(drain_outstanding_q));
  assign drain_fill = (drain_tail_q >= drain_head_q) ?
      DrainCountW'(drain_tail_q - drain_head_q) :
      DrainCountW'(DrainOutstanding) - DrainCountW'(drain_head_q - drain_tail_q);
  assign drain_addr_full = drain_outstanding_q == DrainCountW'(DrainOutstanding);
  assign drain_oldest_addr = entry_q[drain_oldest_index].word_addr;

  // buffer
  `EP_ASSERT(NoPushWhenFull_A, push_i |-> !full_o)
  `EP_ASSERT(CountInRange_A, count_q <= StoreCountW'(StoreDepth))
  `EP_ASSERT(
      MergeYoungestOpen_A,
      merge |-> open_q && !youngest_entry.device && !push_entry_i.device && (youngest_entry.word_addr == push_entry_i.word_addr))
  `EP_ASSERT(OlderEntriesKept_A, push_i && !flush_i && (count_q > StoreCountW'(1)) |=> $stable
                                 (oldest_entry))
  `EP_ASSERT(PushNotWithLookup_A, !(push_i && lookup_i))
  `EP_ASSERT(NoPushInDrain_A, !(push_i && drain_active_q))
  `EP_ASSERT(FullMatchesCount_A, full_o == (count_q == StoreCountW'(StoreDepth)))

  // forwarding queue
  `EP_ASSERT(ForwardNoOverflow_A,
             lookup_valid_q |-> (forward_count_q < 2'(ForwardDepth)) || forward_pop_i)
  `EP_ASSERT(ForwardNoUnderflow_A, forward_pop_i |-> forward_count_q != '0)
  `EP_ASSERT(ForwardCountInRange_A, forward_count_q <= 2'(ForwardDepth))

  // drain
  `EP_ASSERT(DrainStartIdle_A, drain_start_i |-> !drain_active_q)
  `EP_ASSERT(DrainFromZero_A,
             drain_start_i && (count_q != '0) |=> drain_active_q && (drain_index_q == '0))
  `EP_ASSERT(DrainInOrder_A, drain_gnt_i && !flush_i |=> drain_index_q == $past(drain_index_q)
                             + StoreCountW'(1))
  `EP_ASSERT(DrainOnlyInDrain_A, drain_gnt_i |-> drain_active_q && drain_req_o)
  `EP_ASSERT(DrainOutstanding_A, drain_outstanding_q <= DrainCountW'(DrainOutstanding))
  `EP_ASSERT(DrainResponseExpected_A, drain_rvalid_i |-> drain_outstanding_q != '0)

  // outstanding write addresses
  `EP_ASSERT(
      DrainAddrNoOverflow_A,
      drain_gnt_i |-> (drain_outstanding_q < DrainCountW'(DrainOutstanding)) || drain_rvalid_i)
  `EP_ASSERT(DrainAddrNoUnderflow_A,
             drain_rvalid_i |-> (drain_head_q != drain_tail_q) || drain_addr_full)
  `EP_ASSERT(DrainAddrFill_A,
             drain_addr_full ? (drain_head_q == drain_tail_q) : (drain_fill == drain_outstanding_q))
  `EP_ASSERT(DrainAddrOldest_A, drain_rvalid_i |-> drain_addr_q[drain_head_q] == drain_oldest_addr)
  `EP_ASSERT(
      DrainErrorAddr_A,
      drain_rvalid_i && drain_err_i |=> drain_error_o && (drain_error_addr_o[AddrW-1:2] == $past
      (drain_oldest_addr)))
  `EP_ASSERT(DrainReqHeld_A, drain_req_o && !drain_gnt_i && !flush_i |=> drain_req_o && $stable
                             (drain_entry_o))
  `EP_ASSERT(DrainDoneEmpty_A, drain_done_o |-> empty_o && (count_q == '0))
  `EP_ASSERT_KNOWN(ControlKnown_A, {push_i, lookup_i, forward_pop_i, drain_start_i, drain_gnt_i,
                                    drain_rvalid_i, flush_i, drain_req_o, drain_done_o})

  `EP_COVER(Merge_C, merge)
  `EP_COVER(
      MergeRefusedAfterLookup_C,
      push_i && !open_q && (count_q != '0) && (youngest_entry.word_addr == push_entry_i.word_addr))
  `EP_COVER(ForwardTwoQueued_C, forward_count_q == 2'(ForwardDepth))
  `EP_COVER(ForwardSeveralEntries_C, forward_count_q != '0 && !$onehot0(forward_match_q[0]))
  `EP_COVER(HighWater_C, highwater_o)
  `EP_COVER(Full_C, full_o)
  `EP_COVER(DrainAllOutstanding_C, drain_outstanding_q == DrainCountW'(DrainOutstanding))
  `EP_COVER(DrainError_C, drain_error_o)
  `EP_COVER(DrainEmpty_C, drain_start_i && (count_q == '0))
`endif

endmodule
