`include "ep_assert.svh"

module ep_rt_buf
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_valid_i,
    input  rt_buf_start_t                start_i,
    output logic                         start_done_o,
    output word_addr_t                   start_addr_o,
    input  logic                         rx_valid_i,
    input  logic          [        15:0] rx_data_i,
    output logic                         tx_valid_o,
    output logic          [        15:0] tx_data_o,
    input  logic                         tx_ready_i,
    input  logic                         end_valid_i,
    input  logic                         end_commit_i,
    output logic                         end_done_o,
    input  logic                         lock_valid_i,
    input  logic          [AxiDataW-1:0] lock_value_i,
    output logic                         lock_done_o,
    output ram_req_t                     ram_req_o,
    input  ram_rsp_t                     ram_rsp_i
);

  typedef enum logic [2:0] {
    BUF_IDLE,
    BUF_CONFIG,
    BUF_STATE,
    BUF_WAIT,
    BUF_RESOLVE,
    BUF_OPEN,
    BUF_END,
    BUF_ROW
  } buf_state_e;

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_CONTROL,
    OWNER_DATA
  } owner_e;

  buf_state_e                    state_q;
  buf_state_e                    state_d;
  rt_buf_start_t                 start_q;
  rt_buf_start_t                 next_q;
  logic                          pending_q;
  logic                          starting_q;
  logic                          start_accept;
  logic                          lock_accept;
  rt_desc_cfg_t                  config_q;
  rt_desc_state_t                row_q;
  logic                          config_valid_q;
  logic                          commit_q;
  logic           [         7:0] wrap_add_q;
  logic                          lock_pending_q;
  logic                          lock_wait_q;
  logic           [AxiDataW-1:0] lock_value_q;
  owner_e                        owner_q        [RamReadLatency];

  rt_desc_index_t                index;
  buf_mode_e                     mode;
  logic                          ping_pong;
  logic                          circular;
  word_addr_t                    ring_mask;
  word_addr_t                    ring_base;
  logic                          swap;
  logic                          buffer;
  word_addr_t                    fixed;
  word_addr_t                    offset;
  word_addr_t                    mask;
  logic           [ WordAddrW:0] advanced;
  logic           [ WordAddrW:0] wraps;

  // descriptor flops
  logic                          current;
  logic                          fresh;
  logic                          applied;
  word_addr_t                    pointer;
  logic                          locked;
  logic                          open;
  rt_desc_index_t                open_index;
  logic                          write;
  logic                          write_current;
  logic                          write_fresh;
  logic                          write_applied;
  word_addr_t                    write_pointer;
  logic                          row_done;
  logic                          lock_apply;
  logic                          lock_busy;

  // ram requesters
  ram_req_t                      control_req;
  ram_req_t                      data_req;
  ram_req_t                      row_req;
  logic                          control_gnt;
  logic                          data_gnt;
  logic                          row_gnt;
  logic                          control_rvalid;
  logic                          data_rvalid;

  logic                          data_begin;
  logic                          data_stop;
  logic                          data_busy;
  logic                          first_write;

  assign index = {start_q.transmit, start_q.subaddress};
  assign mode = config_q.mode;
  assign ping_pong = (mode == BUF_PING_PONG);
  assign circular = (mode == BUF_CIRCULAR);

  // a start taken but not yet read keeps its subaddress from an unlock flip too
  assign open = pending_q || ((state_q != BUF_IDLE) && (state_q != BUF_ROW));
  assign open_index = pending_q ? {next_q.transmit, next_q.subaddress} : index;

  // ring of 2 ^ ring_log2 words at buffer0 with its low bits cleared
  assign ring_mask = WordAddrW'((WordAddrW'(1) << config_q.ring_size_log2) - WordAddrW'(1));
  assign ring_base = config_q.buffer0 & ~ring_mask;

  // transmit swap and buffer choice, taken in the resolve cycle
  assign swap = start_q.transmit && ping_pong && (config_q.swap_toggle != applied);
  assign buffer = start_q.transmit ? (current ^ swap) : !current;

  always_comb begin
    fixed  = '0;
    offset = config_q.buffer0;
    mask   = '1;
    if (circular) begin
      fixed  = ring_base;
      offset = pointer & ring_mask;
      mask   = ring_mask;
    end else if (ping_pong && buffer) begin
      offset = config_q.buffer1;
    end
  end

  // circular commit, pointer and wraps past the end of the ring
  assign advanced = {1'b0, pointer & ring_mask} + (WordAddrW + 1)'(start_q.words);
  assign wraps = advanced >> config_q.ring_size_log2;

  // control sequence
  always_comb begin
    state_d = state_q;
    write = 1'b0;
    write_current = current;
    write_fresh = fresh;
    write_applied = applied;
    write_pointer = pointer;
    row_done = 1'b0;
    data_begin = 1'b0;
    data_stop = 1'b0;
    start_done_o = 1'b0;
    end_done_o = 1'b0;

    unique case (state_q)
      BUF_IDLE: begin
        if (pending_q) begin
          state_d = BUF_CONFIG;
        end
      end
      BUF_CONFIG: begin
        if (control_gnt) begin
          state_d = BUF_STATE;
        end
      end
      BUF_STATE: begin
        if (control_gnt) begin
          state_d = BUF_WAIT;
        end
      end
      BUF_WAIT: begin
        if (control_rvalid && config_valid_q) begin
          state_d = BUF_RESOLVE;
        end
      end
      BUF_RESOLVE: begin
        start_done_o = 1'b1;
        data_begin   = 1'b1;
        if (swap) begin
          write = 1'b1;
          write_current = !current;
          write_applied = config_q.swap_toggle;
        end
        state_d = BUF_OPEN;
      end
      BUF_OPEN: begin
        if (first_write && ping_pong && fresh) begin
          write = 1'b1;
          write_fresh = 1'b0;
        end
        if (end_valid_i) begin
          data_stop = 1'b1;
          state_d   = BUF_END;
        end
      end
      BUF_END: begin
        // the last receive word reaches the ram before the state changes
        if (!data_busy) begin
          if (!start_q.transmit && ping_pong) begin
            if (commit_q && locked) begin
              write = 1'b1;
              write_fresh = 1'b1;
            end else if (commit_q || (!locked && fresh)) begin
              write = 1'b1;
              write_current = !current;
              write_fresh = 1'b0;
            end
          end
          if (commit_q && circular) begin
            write = 1'b1;
            write_pointer = advanced[WordAddrW-1:0] & ring_mask;
          end
          if (commit_q || write) begin
            state_d = BUF_ROW;
          end else begin
            end_done_o = 1'b1;
            state_d = BUF_IDLE;
          end
        end
      end
      BUF_ROW: begin
        if (control_gnt) begin
          row_done = 1'b1;
          end_done_o = 1'b1;
          state_d = BUF_IDLE;
        end
      end
      default: state_d = BUF_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BUF_IDLE;
      start_q <= '0;
      next_q <= '0;
      pending_q <= 1'b0;
      starting_q <= 1'b0;
      config_q <= '0;
      row_q <= '0;
      config_valid_q <= 1'b0;
      commit_q <= 1'b0;
      wrap_add_q <= '0;
    end else begin
      state_q <= state_d;

      // a start may wait behind the end of the message before it
      if (start_accept) begin
        starting_q <= 1'b1;
      end else if (start_done_o) begin
        starting_q <= 1'b0;
      end
      if (start_accept) begin
        next_q <= start_i;
        pending_q <= 1'b1;
      end else if ((state_q == BUF_IDLE) && pending_q) begin
        start_q   <= next_q;
        pending_q <= 1'b0;
      end

      // configuration row first, then the state row
      if (state_q == BUF_CONFIG) begin
        config_valid_q <= 1'b0;
      end
      if (control_rvalid) begin
        if (config_valid_q) begin
          row_q <= rt_desc_state_t'(ram_rsp_i.rdata);
        end else begin
          config_q <= rt_desc_cfg_t'(ram_rsp_i.rdata);
          config_valid_q <= 1'b1;
        end
      end

      if ((state_q == BUF_OPEN) && end_valid_i) begin
        commit_q <= end_commit_i;
      end
      if (state_q == BUF_END) begin
        wrap_add_q <= circular ? wraps[7:0] : 8'd0;
      end
    end
  end

  // fields the buffer manager does not use
  logic unused;
  assign unused = ^{
    start_q.broadcast,
    config_q.irq,
    config_q.log_success,
    config_q.reserved0,
    config_q.reserved1,
    config_q.reserved2,
    config_q.reserved3,
    row_q.tag,
    row_q.swap_applied,
    row_q.fresh,
    row_q.current,
    row_q.ring_pointer,
    wraps[WordAddrW:8]
  };

  // start, end and lock requests stay raised until their done pulse
  assign start_accept = start_valid_i && !starting_q;
  assign lock_accept = lock_valid_i && !lock_pending_q && !lock_wait_q;

  assign start_addr_o = fixed | (offset & mask);

  // state row at the end, counts and tag only at a commit
  rt_desc_state_t row_new;

  always_comb begin
    row_new = '0;
    row_new.tag = start_q.tag;
    row_new.message_count = row_q.message_count + 8'd1;
    row_new.wrap_count = row_q.wrap_count + wrap_add_q;
    row_new.swap_applied = applied;
    row_new.fresh = fresh;
    row_new.current = current;
    row_new.ring_pointer = pointer;
  end

  // control reads and the state row written at the end
  always_comb begin
    control_req = '0;
    control_req.addr = RamAddrW'(RtDescRowBase) + RamAddrW'({index, 1'b0});
    control_req.lanes = '1;
    unique case (state_q)
      BUF_CONFIG: control_req.req = 1'b1;
      BUF_STATE: begin
        control_req.req  = 1'b1;
        control_req.addr = RamAddrW'(RtDescRowBase) + RamAddrW'({index, 1'b1});
      end
      BUF_ROW: begin
        control_req.req   = 1'b1;
        control_req.write = 1'b1;
        control_req.addr  = RamAddrW'(RtDescRowBase) + RamAddrW'({index, 1'b1});
        control_req.wdata = RamDataW'(row_new);
        control_req.lanes = commit_q ? '1 : RamLanes'(1);
      end
      default: ;
    endcase
  end

  // lock register, applied once no decided end waits for the flops
  assign lock_apply = lock_pending_q && (state_q != BUF_END) &&
      !((state_q == BUF_OPEN) && end_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_pending_q <= 1'b0;
      lock_wait_q <= 1'b0;
      lock_value_q <= '0;
    end else begin
      if (lock_accept) begin
        lock_pending_q <= 1'b1;
        lock_value_q   <= lock_value_i;
      end else if (lock_apply) begin
        lock_pending_q <= 1'b0;
      end
      if (lock_apply) begin
        lock_wait_q <= 1'b1;
      end else if (!lock_busy) begin
        lock_wait_q <= 1'b0;
      end
    end
  end

  assign lock_done_o = lock_wait_q && !lock_busy;

  ep_rt_buf_state u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .index_i        (index),
      .current_o      (current),
      .fresh_o        (fresh),
      .applied_o      (applied),
      .pointer_o      (pointer),
      .locked_o       (locked),
      .write_i        (write),
      .write_current_i(write_current),
      .write_fresh_i  (write_fresh),
      .write_applied_i(write_applied),
      .write_pointer_i(write_pointer),
      .open_i         (open),
      .open_index_i   (open_index),
      .row_done_i     (row_done),
      .lock_apply_i   (lock_apply),
      .lock_value_i   (lock_value_q),
      .lock_busy_o    (lock_busy),
      .ram_req_o      (row_req),
      .ram_gnt_i      (row_gnt)
  );

  ep_rt_buf_data u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .begin_i      (data_begin),
      .transmit_i   (start_q.transmit),
      .fixed_i      (fixed),
      .offset_i     (offset),
      .mask_i       (mask),
      .words_i      (start_q.words),
      .stop_i       (data_stop),
      .rx_valid_i   (rx_valid_i),
      .rx_data_i    (rx_data_i),
      .tx_valid_o   (tx_valid_o),
      .tx_data_o    (tx_data_o),
      .tx_ready_i   (tx_ready_i),
      .first_write_o(first_write),
      .busy_o       (data_busy),
      .ram_req_o    (data_req),
      .ram_gnt_i    (data_gnt),
      .ram_rvalid_i (data_rvalid),
      .ram_rdata_i  (ram_rsp_i.rdata)
  );

  // ram port, data words first, then the control sequence, then row writes
  always_comb begin
    data_gnt = 1'b0;
    control_gnt = 1'b0;
    row_gnt = 1'b0;
    if (data_req.req) begin
      ram_req_o = data_req;
      data_gnt  = ram_rsp_i.gnt;
    end else if (control_req.req) begin
      ram_req_o   = control_req;
      control_gnt = ram_rsp_i.gnt;
    end else begin
      ram_req_o = row_req;
      row_gnt   = ram_rsp_i.gnt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RamReadLatency; i++) begin
        owner_q[i] <= OWNER_NONE;
      end
    end else begin
      owner_q[0] <= OWNER_NONE;
      if (ram_rsp_i.gnt && !ram_req_o.write) begin
        owner_q[0] <= data_gnt ? OWNER_DATA : OWNER_CONTROL;
      end
      for (int i = 1; i < RamReadLatency; i++) begin
        owner_q[i] <= owner_q[i-1];
      end
    end
  end

  assign control_rvalid = ram_rsp_i.rvalid && (owner_q[RamReadLatency-1] == OWNER_CONTROL);
  assign data_rvalid = ram_rsp_i.rvalid && (owner_q[RamReadLatency-1] == OWNER_DATA);

`ifndef SYNTHESIS
  // receive words written by the open message, for the checks below
  logic written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (state_q == BUF_RESOLVE) begin
      written_q <= 1'b0;
    end else if (first_write) begin
      written_q <= 1'b1;
    end
  end

  // handshakes
  logic ending;
  logic receive_pp;
  logic transmit_pp;
  logic flip;
  assign ending = (state_q == BUF_END) || (state_q == BUF_ROW);
  assign receive_pp = ping_pong && !start_q.transmit;
  assign transmit_pp = ping_pong && start_q.transmit;
  assign flip = write && (write_current != current);

  `EP_ASSERT(StartWhenFree_A, start_accept |-> !pending_q && ((state_q == BUF_IDLE) || ending))
  `EP_ASSERT(StartHeld_A, start_valid_i && starting_q |-> $stable(start_i))
  `EP_ASSERT(EndWhenOpen_A, end_valid_i |-> (state_q == BUF_OPEN) || ending)
  `EP_ASSERT(EndHeld_A, end_valid_i && ending |-> $stable(end_commit_i))
  `EP_ASSERT(LockHeld_A, lock_valid_i && (lock_pending_q || lock_wait_q) |-> $stable(lock_value_i))
  `EP_ASSERT(RxWhenOpen_A, rx_valid_i |-> (state_q == BUF_OPEN) && !start_q.transmit)
  `EP_ASSERT(RvalidOwned_A, ram_rsp_i.rvalid |-> (owner_q[RamReadLatency-1] != OWNER_NONE))
  `EP_ASSERT(GrantRequested_A, ram_rsp_i.gnt |-> ram_req_o.req)
  `EP_ASSERT_KNOWN(StartDoneKnown_A, start_done_o)
  `EP_ASSERT(StartAddrKnown_A, start_done_o |-> !$isunknown(start_addr_o))

  // the host never sees a torn ping-pong buffer
  `EP_ASSERT(CurrentNotWritten_A, rx_valid_i && receive_pp |-> (buffer != current))
  `EP_ASSERT(CurrentWhole_A,
             flip && receive_pp |-> (state_q == BUF_END) && (commit_q || !written_q))
  `EP_ASSERT(TxBufferStable_A, (state_q == BUF_OPEN) && transmit_pp |-> !flip)
  `EP_ASSERT(LockedStays_A, (state_q == BUF_END) && locked && receive_pp |-> !flip)
  `EP_COVER(LockDuringCommit_C, lock_pending_q && (state_q == BUF_END))
  `EP_COVER(StartQueued_C, start_accept && ending)
  `EP_COVER(DeferredFlip_C, (state_q == BUF_END) && !commit_q && !locked && fresh && receive_pp)
  `EP_COVER(Swap_C, (state_q == BUF_RESOLVE) && swap)
`endif

endmodule
