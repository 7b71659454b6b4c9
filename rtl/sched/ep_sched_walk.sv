module ep_sched_walk
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  epoch_t                          epoch_i,
    input  logic          [ EpochCount-1:0] run_first_i,
    input  logic                            running_i,
    input  logic                            enable_i,
    input  logic          [MinorIndexW-1:0] minor_i,
    input  logic          [MinorCountW-1:0] minor_count_i,
    input  timing_t                         timing_i,
    input  policy_table_t                   policies_i,
    output logic                            slot_valid_o,
    output sched_entry_t                    slot_o,
    input  logic                            slot_take_i,
    output walk_state_e                     walk_state_o,
    output epoch_t                          walk_epoch_o,
    output logic          [MinorIndexW-1:0] walk_minor_o,
    input  logic                            head_fetch_i,
    input  desc_index_t                     head_index_i,
    output logic                            head_capture_o,
    output snapshot_t                       capture_o,
    output ram_req_t                        ram_req_o,
    input  ram_rsp_t                        ram_rsp_i
);

  `include "ep_assert.svh"

  // walker
  walk_state_e walk_state_q;
  walk_state_e walk_state_d;
  epoch_t walk_epoch_q;
  epoch_t walk_epoch_d;
  logic [MinorIndexW-1:0] walk_minor_q;
  logic [MinorIndexW-1:0] walk_minor_d;
  list_ptr_t walk_ptr_q;
  list_ptr_t walk_ptr_d;
  logic [ListLengthW-1:0] walk_left_q;
  logic [ListLengthW-1:0] walk_left_d;
  logic walk_first_q;
  logic walk_first_d;
  offset_t walk_previous_q;
  offset_t walk_previous_d;
  list_entry_t entry_q;
  list_entry_t entry_d;
  logic cache_valid_q;
  logic cache_valid_d;
  logic [ListWordW-1:0] cache_word_q;
  logic [ListWordW-1:0] cache_word_d;
  logic walk_wait_q;
  logic walk_wait_d;

  // lookahead slot
  logic slot_valid_q;
  logic slot_valid_d;
  sched_entry_t slot_q;
  sched_entry_t slot_d;

  // ram reads
  fetch_state_e fetch_q;
  fetch_state_e fetch_d;
  read_kind_e read_kind_q;
  read_kind_e read_kind_d;
  ram_addr_t read_addr_q;
  ram_addr_t read_addr_d;
  logic head_wait_q;
  logic head_wait_d;

  entry_class_e walk_class;
  entry_class_e slot_class;
  logic walk_drop;
  logic slot_free;
  logic walk_read;
  read_kind_e walk_read_kind;
  ram_addr_t walk_read_addr;
  logic delivered;
  logic walk_delivered;
  minor_entry_t table_entry;
  list_entry_t list_entry;
  snapshot_t capture;
  epoch_t cross_epoch;
  logic cross_allowed;
  logic [MinorIndexW-1:0] ahead_minor;
  logic [MinorIndexW-1:0] cross_minor;

  assign walk_class = entry_class(walk_epoch_q, epoch_i, running_i, enable_i);
  assign slot_class = entry_class(slot_q.epoch, epoch_i, running_i, enable_i);
  assign walk_drop = (walk_state_q != WALK_IDLE) && (walk_class == ENTRY_DROP);
  assign slot_free = !slot_valid_q || slot_take_i;

  // read delivered this cycle
  assign delivered = (fetch_q == FETCH_WAIT) && ram_rsp_i.rvalid;
  assign walk_delivered = delivered && walk_wait_q && (read_kind_q != READ_HEAD_DESC);

  assign table_entry = walk_minor_q[0] ? ram_rsp_i.rdata[63:32] : ram_rsp_i.rdata[31:0];
  assign list_entry = walk_ptr_q[0] ? ram_rsp_i.rdata[63:32] : ram_rsp_i.rdata[31:0];

  // snapshot of the descriptor row, its policy and the timing registers
  always_comb begin
    capture.cfg = desc_cfg_t'(ram_rsp_i.rdata);
    capture.policy = policies_i[capture.cfg.policy];
    capture.timing = timing_i;
  end

  // next ram read of the walker
  always_comb begin
    walk_read = 1'b0;
    walk_read_kind = READ_TABLE;
    walk_read_addr = '0;
    unique case (walk_state_q)
      WALK_TABLE: begin
        walk_read = 1'b1;
        walk_read_kind = READ_TABLE;
        walk_read_addr = RamAddrW'(MinorTableRowBase) + RamAddrW'(walk_minor_q[MinorIndexW-1:1]);
      end
      WALK_ENTRY: begin
        walk_read = !cache_valid_q;
        walk_read_kind = READ_LIST;
        walk_read_addr = walk_ptr_q[ListPtrW-1:1];
      end
      WALK_DESC: begin
        walk_read = slot_free;
        walk_read_kind = READ_ENTRY_DESC;
        walk_read_addr = RamAddrW'({entry_q.index, 1'b0});
      end
      default: ;
    endcase
  end

  // crossing into the following frame's list
  assign cross_epoch   = walk_epoch_q + EpochW'(1);
  assign cross_allowed = (cross_epoch != epoch_i + EpochW'(1)) || enable_i;

  // minor frame of the list entered
  // a walker that lags behind a stop and a new start of the frames can count
  // on from its own frame only within one run, so the current frame takes the
  // timer's index and a frame that began a run takes 0
  assign ahead_minor   = running_i ? next_minor(minor_i, minor_count_i) : '0;

  always_comb begin
    if (cross_epoch == epoch_i + EpochW'(1)) begin
      cross_minor = ahead_minor;
    end else if (cross_epoch == epoch_i) begin
      cross_minor = minor_i;
    end else if (run_first_i[cross_epoch]) begin
      cross_minor = '0;
    end else begin
      cross_minor = next_minor(walk_minor_q, minor_count_i);
    end
  end

  always_comb begin
    walk_state_d = walk_state_q;
    walk_epoch_d = walk_epoch_q;
    walk_minor_d = walk_minor_q;
    walk_ptr_d = walk_ptr_q;
    walk_left_d = walk_left_q;
    walk_first_d = walk_first_q;
    walk_previous_d = walk_previous_q;
    entry_d = entry_q;
    cache_valid_d = cache_valid_q;
    cache_word_d = cache_word_q;
    walk_wait_d = walk_wait_q;
    slot_valid_d = slot_valid_q && !slot_take_i;
    slot_d = slot_q;

    unique case (walk_state_q)
      WALK_IDLE: begin
        if (enable_i) begin
          walk_state_d = WALK_TABLE;
          walk_epoch_d = epoch_i + EpochW'(1);
          walk_minor_d = ahead_minor;
        end
      end
      WALK_TABLE: begin
        if (walk_delivered) begin
          walk_ptr_d = table_entry.list;
          walk_left_d = table_entry.count;
          walk_first_d = 1'b1;
          cache_valid_d = 1'b0;
          walk_state_d = (table_entry.count == '0) ? WALK_END : WALK_ENTRY;
        end
      end
      WALK_ENTRY: begin
        if (cache_valid_q) begin
          entry_d = list_entry_t'(cache_word_q);
          cache_valid_d = 1'b0;
          walk_state_d = WALK_DESC;
        end else if (walk_delivered) begin
          entry_d = list_entry;
          cache_word_d = ram_rsp_i.rdata[63:32];
          cache_valid_d = !walk_ptr_q[0];
          walk_state_d = WALK_DESC;
        end
      end
      WALK_DESC: begin
        if (walk_delivered) begin
          slot_valid_d = 1'b1;
          slot_d.index = entry_q.index;
          slot_d.offset = entry_q.offset;
          slot_d.out_of_order = !walk_first_q && (entry_q.offset < walk_previous_q);
          slot_d.epoch = walk_epoch_q;
          slot_d.snap = capture;
          walk_previous_d = entry_q.offset;
          walk_first_d = 1'b0;
          walk_ptr_d = walk_ptr_q + ListPtrW'(1);
          walk_left_d = walk_left_q - ListLengthW'(1);
          walk_state_d = (walk_left_q == ListLengthW'(1)) ? WALK_END : WALK_ENTRY;
        end
      end
      WALK_END: begin
        if (walk_class != ENTRY_AHEAD) begin
          if (cross_allowed) begin
            walk_state_d = WALK_TABLE;
            walk_epoch_d = cross_epoch;
            walk_minor_d = cross_minor;
          end else begin
            walk_state_d = WALK_IDLE;
          end
        end
      end
      default: walk_state_d = WALK_IDLE;
    endcase

    if (walk_delivered) begin
      walk_wait_d = 1'b0;
    end
    if ((fetch_q == FETCH_IDLE) && walk_read && !walk_wait_q) begin
      walk_wait_d = 1'b1;
    end

    // a lookahead into a frame that will not begin is dropped without an end
    if (walk_drop) begin
      walk_state_d  = WALK_IDLE;
      walk_wait_d   = 1'b0;
      cache_valid_d = 1'b0;
    end
    if (slot_valid_q && !slot_take_i && (slot_class == ENTRY_DROP)) begin
      slot_valid_d = 1'b0;
    end
  end

  // one read at a time, the walker ahead of the aperiodic head
  always_comb begin
    fetch_d = fetch_q;
    read_kind_d = read_kind_q;
    read_addr_d = read_addr_q;
    head_wait_d = head_wait_q;
    unique case (fetch_q)
      FETCH_IDLE: begin
        if (walk_read && !walk_wait_q && !walk_drop) begin
          fetch_d = FETCH_REQ;
          read_kind_d = walk_read_kind;
          read_addr_d = walk_read_addr;
        end else if (head_fetch_i && !head_wait_q) begin
          fetch_d = FETCH_REQ;
          read_kind_d = READ_HEAD_DESC;
          read_addr_d = RamAddrW'({head_index_i, 1'b0});
          head_wait_d = 1'b1;
        end
      end
      FETCH_REQ: begin
        if (ram_rsp_i.gnt) begin
          fetch_d = FETCH_WAIT;
        end
      end
      FETCH_WAIT: begin
        if (ram_rsp_i.rvalid) begin
          fetch_d = FETCH_IDLE;
          if (read_kind_q == READ_HEAD_DESC) begin
            head_wait_d = 1'b0;
          end
        end
      end
      default: fetch_d = FETCH_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WALK_IDLE;
      walk_epoch_q <= '0;
      walk_minor_q <= '0;
      walk_ptr_q <= '0;
      walk_left_q <= '0;
      walk_first_q <= 1'b1;
      walk_previous_q <= '0;
      entry_q <= '0;
      cache_valid_q <= 1'b0;
      cache_word_q <= '0;
      walk_wait_q <= 1'b0;
      slot_valid_q <= 1'b0;
      slot_q <= '0;
      fetch_q <= FETCH_IDLE;
      read_kind_q <= READ_TABLE;
      read_addr_q <= '0;
      head_wait_q <= 1'b0;
    end else begin
      walk_state_q <= walk_state_d;
      walk_epoch_q <= walk_epoch_d;
      walk_minor_q <= walk_minor_d;
      walk_ptr_q <= walk_ptr_d;
      walk_left_q <= walk_left_d;
      walk_first_q <= walk_first_d;
      walk_previous_q <= walk_previous_d;
      entry_q <= entry_d;
      cache_valid_q <= cache_valid_d;
      cache_word_q <= cache_word_d;
      walk_wait_q <= walk_wait_d;
      slot_valid_q <= slot_valid_d;
      slot_q <= slot_d;
      fetch_q <= fetch_d;
      read_kind_q <= read_kind_d;
      read_addr_q <= read_addr_d;
      head_wait_q <= head_wait_d;
    end
  end

  assign ram_req_o = '{
          req: (fetch_q == FETCH_REQ),
          write: 1'b0,
          addr: read_addr_q,
          wdata: '0,
          lanes: '0
      };

  assign slot_valid_o = slot_valid_q;
  assign slot_o = slot_q;
  assign walk_state_o = walk_state_q;
  assign walk_epoch_o = walk_epoch_q;
  assign walk_minor_o = walk_minor_q;
  assign head_capture_o = delivered && (read_kind_q == READ_HEAD_DESC);
  assign capture_o = capture;

  // reserved bits of the minor-frame table entry
  logic unused;
  assign unused = ^{table_entry.reserved_high, table_entry.reserved_mid, table_entry.reserved_low};

  // entries captured from the list being walked, for the checks only
`ifndef SYNTHESIS
  logic [ListLengthW-1:0] list_count_q;
  logic [ListLengthW-1:0] captured_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_count_q <= '0;
      captured_q   <= '0;
    end else if (walk_delivered && (walk_state_q == WALK_TABLE)) begin
      list_count_q <= table_entry.count;
      captured_q   <= '0;
    end else if (walk_delivered && (walk_state_q == WALK_DESC)) begin
      captured_q <= captured_q + ListLengthW'(1);
    end
  end

  `EP_ASSERT(
      ListWalkedWhole_A,
      (walk_state_d == WALK_END) && (walk_state_q != WALK_END) |=> (captured_q == list_count_q))
`endif

  `EP_ASSERT(ReqHeldUntilGrant_A, ram_req_o.req && !ram_rsp_i.gnt |=> ram_req_o.req)
  `EP_ASSERT(AddrHeldUntilGrant_A, ram_req_o.req && !ram_rsp_i.gnt |=> $stable(read_addr_q))
  `EP_ASSERT(ReadOnly_A, !ram_req_o.write)
  `EP_ASSERT(NoStrayData_A, ram_rsp_i.rvalid |-> (fetch_q == FETCH_WAIT))
  `EP_ASSERT(SlotNotOverwritten_A, walk_delivered && (walk_state_q == WALK_DESC) |-> slot_free)
  `EP_ASSERT(TakeOnlyValid_A, slot_take_i |-> slot_valid_q)
  `EP_ASSERT(ListWithinCount_A,
             (walk_state_q inside {WALK_ENTRY, WALK_DESC}) |-> (walk_left_q != '0))
  `EP_ASSERT(WaitMatchesFetch_A, walk_wait_q |-> (fetch_q != FETCH_IDLE))
  `EP_ASSERT(WalkerNotAheadTwice_A,
             (walk_state_q != WALK_IDLE) |-> (walk_epoch_q != epoch_i + EpochW'(2)))
  `EP_ASSERT(WalkerMinorCurrent_A,
             (walk_state_q != WALK_IDLE) && (walk_epoch_q == epoch_i) |-> (walk_minor_q == minor_i))
  `EP_ASSERT_KNOWN(ReqKnown_A, ram_req_o.req)
  `EP_ASSERT_KNOWN(SlotValidKnown_A, slot_valid_q)
  `EP_COVER(ListRowCached_C, (walk_state_q == WALK_ENTRY) && cache_valid_q)
  `EP_COVER(CrossAhead_C,
            (walk_state_q == WALK_END) && (walk_class == ENTRY_CURRENT) && cross_allowed)
  `EP_COVER(WalkDropped_C, walk_drop)
  `EP_COVER(
      CrossIntoStopped_C,
      (walk_state_q == WALK_END) && (walk_class == ENTRY_STALE) && (cross_epoch == epoch_i) && !running_i)
  `EP_COVER(
      CrossIntoRunStart_C,
      (walk_state_q == WALK_END) && (cross_epoch != epoch_i) && (cross_epoch != epoch_i + EpochW'(1)) && run_first_i[cross_epoch])
  `EP_COVER(SlotDropped_C, slot_valid_q && (slot_class == ENTRY_DROP))

endmodule
