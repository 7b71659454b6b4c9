module rt_buf_formal
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_valid_i,
    input  rt_buf_start_t                start_i,
    input  logic                         rx_valid_i,
    input  logic          [        15:0] rx_data_i,
    input  logic                         tx_ready_i,
    input  logic                         end_valid_i,
    input  logic                         end_commit_i,
    input  logic                         lock_valid_i,
    input  logic          [AxiDataW-1:0] lock_value_i,
    input  logic                         gnt_i,
    input  ram_data_t                    rdata_i,
    input  logic          [         4:0] tracked_i,
    input  rt_desc_cfg_t                 tracked_config_i,
    output logic                         start_done_o,
    output logic                         end_done_o,
    output logic                         lock_done_o,
    output logic                         tx_valid_o,
    output logic                         rx_busy_o
);

  word_addr_t start_addr;
  logic [15:0] tx_data;
  ram_req_t ram_req;
  ram_rsp_t ram_rsp;

  ep_rt_buf u_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_i      (start_i),
      .start_done_o (start_done_o),
      .start_addr_o (start_addr),
      .rx_valid_i   (rx_valid_i),
      .rx_data_i    (rx_data_i),
      .tx_valid_o   (tx_valid_o),
      .tx_data_o    (tx_data),
      .tx_ready_i   (tx_ready_i),
      .end_valid_i  (end_valid_i),
      .end_commit_i (end_commit_i),
      .end_done_o   (end_done_o),
      .lock_valid_i (lock_valid_i),
      .lock_value_i (lock_value_i),
      .lock_done_o  (lock_done_o),
      .ram_req_o    (ram_req),
      .ram_rsp_i    (ram_rsp)
  );

  assign rx_busy_o = u_buf.u_data.busy_o;

  // ram: any grant pattern, reads back two cycles on; the followed receive
  // descriptor's configuration row reads the same every time
  logic [RamReadLatency-1:0] read_q;
  ram_addr_t read_addr_q[RamReadLatency];
  ram_addr_t config_row;

  assign config_row = RamAddrW'(RtDescRowBase) + RamAddrW'({1'b0, tracked_i, 1'b0});

  always_comb begin
    ram_rsp.gnt = gnt_i && ram_req.req;
    ram_rsp.rvalid = read_q[RamReadLatency-1];
    ram_rsp.rdata = (read_addr_q[RamReadLatency-1] == config_row) ? RamDataW'(tracked_config_i) : rdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      for (int i = 0; i < RamReadLatency; i++) begin
        read_addr_q[i] <= '0;
      end
    end else begin
      read_q <= {read_q[RamReadLatency-2:0], ram_rsp.gnt && !ram_req.write};
      read_addr_q[0] <= ram_req.addr;
      for (int i = 1; i < RamReadLatency; i++) begin
        read_addr_q[i] <= read_addr_q[i-1];
      end
    end
  end

  // the message engine and the host unit as the contracts allow: a start
  // waits for its done, one message runs, its end is held or a pulse, and a
  // lock write is held with its value until its done
  logic start_wait_q;
  logic start_held_q;
  rt_buf_start_t start_q;
  logic running_q;
  logic ending_q;
  logic end_held_q;
  logic end_commit_q;
  word_count_t rx_count_q;
  logic lock_open_q;
  logic [AxiDataW-1:0] lock_value_q;
  logic start_take;
  logic end_take;
  logic lock_take;

  assign start_take = start_valid_i && !start_wait_q;
  assign end_take = end_valid_i && !ending_q;
  assign lock_take = lock_valid_i && !lock_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= 1'b0;
      start_held_q <= 1'b0;
      start_q <= '0;
      running_q <= 1'b0;
      ending_q <= 1'b0;
      end_held_q <= 1'b0;
      end_commit_q <= 1'b0;
      rx_count_q <= '0;
      lock_open_q <= 1'b0;
      lock_value_q <= '0;
    end else begin
      start_held_q <= start_valid_i;
      if (start_take) begin
        start_wait_q <= 1'b1;
        start_q <= start_i;
      end else if (start_done_o) begin
        start_wait_q <= 1'b0;
      end
      if (start_done_o) begin
        running_q  <= 1'b1;
        rx_count_q <= '0;
      end else if (end_take) begin
        running_q <= 1'b0;
      end
      if (rx_valid_i) begin
        rx_count_q <= rx_count_q + WordCountW'(1);
      end

      end_held_q <= end_valid_i;
      if (end_take) begin
        ending_q <= 1'b1;
        end_commit_q <= end_commit_i;
      end else if (end_done_o) begin
        ending_q <= 1'b0;
      end

      if (lock_take) begin
        lock_open_q  <= 1'b1;
        lock_value_q <= lock_value_i;
      end else if (lock_done_o) begin
        lock_open_q <= 1'b0;
      end
    end
  end

  logic lock_ok;
  logic rx_base_ok;
  logic rx_write_ok;
  logic rx_whole_ok;
  logic tx_base_ok;
  logic tx_stable_ok;
  logic mirror_ok;
  logic commit_flip;
  logic lock_flip;
  logic swap;
  logic lock_waited;
  rt_desc_index_t rx_index;
  rt_desc_index_t tx_index;
  rt_desc_state_t rx_flops;
  rt_desc_state_t tx_flops;

  assign rx_index = {1'b0, tracked_i};
  assign tx_index = {1'b1, tracked_i};

  always_comb begin
    rx_flops = '0;
    rx_flops.current = u_buf.u_state.current_q[rx_index];
    rx_flops.fresh = u_buf.u_state.fresh_q[rx_index];
    rx_flops.swap_applied = u_buf.u_state.applied_q[rx_index];
    rx_flops.ring_pointer = u_buf.u_state.pointer_q[rx_index];
    tx_flops = '0;
    tx_flops.current = u_buf.u_state.current_q[tx_index];
    tx_flops.fresh = u_buf.u_state.fresh_q[tx_index];
    tx_flops.swap_applied = u_buf.u_state.applied_q[tx_index];
    tx_flops.ring_pointer = u_buf.u_state.pointer_q[tx_index];
  end

  rt_buf_observer u_observer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tracked_i     (tracked_i),
      .start_take_i  (start_take),
      .start_i       (start_i),
      .start_done_i  (start_done_o),
      .start_addr_i  (start_addr),
      .config_i      (u_buf.config_q),
      .end_take_i    (end_take),
      .end_commit_i  (end_commit_i),
      .end_done_i    (end_done_o),
      .rx_valid_i    (rx_valid_i),
      .data_write_i  (u_buf.data_gnt && ram_req.write),
      .ram_req_i     (ram_req),
      .ram_gnt_i     (ram_rsp.gnt),
      .lock_take_i   (lock_take),
      .lock_value_i  (lock_value_i),
      .lock_done_i   (lock_done_o),
      .lock_waiting_i(u_buf.lock_pending_q),
      .rx_flops_i    (rx_flops),
      .rx_written_i  (u_buf.write && (u_buf.index == rx_index)),
      .tx_flops_i    (tx_flops),
      .rx_base_ok_o  (rx_base_ok),
      .rx_write_ok_o (rx_write_ok),
      .rx_whole_ok_o (rx_whole_ok),
      .tx_base_ok_o  (tx_base_ok),
      .tx_stable_ok_o(tx_stable_ok),
      .lock_ok_o     (lock_ok),
      .mirror_ok_o   (mirror_ok),
      .commit_flip_o (commit_flip),
      .lock_flip_o   (lock_flip),
      .swap_o        (swap),
      .lock_waited_o (lock_waited)
  );

`ifdef FORMAL

  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  // two subaddresses, one to three words, their two lock bits; the followed
  // subaddress and its receive configuration are chosen once
  logic [4:0] tracked_q;
  rt_desc_cfg_t tracked_config_q;

  always_ff @(posedge clk_i) begin
    tracked_q <= tracked_i;
    tracked_config_q <= tracked_config_i;
  end

  always_comb begin
    assume ((tracked_i == 5'd1) || (tracked_i == 5'd2));
    if (powered) begin
      assume (tracked_i == tracked_q);
      assume (tracked_config_i == tracked_config_q);
    end

    if (start_take) begin
      assume (!running_q);
      assume ((start_i.subaddress == 5'd1) || (start_i.subaddress == 5'd2));
      assume ((start_i.words != '0) && (start_i.words <= WordCountW'(3)));
    end
    if (start_valid_i && start_wait_q) begin
      assume (start_held_q && (start_i == start_q));
    end

    if (end_take) begin
      assume (running_q && !start_done_o);
      if (end_commit_i && !start_q.transmit) begin
        assume (rx_count_q == start_q.words);
      end
    end
    if (end_valid_i && ending_q) begin
      assume (end_held_q && (end_commit_i == end_commit_q));
    end

    if (rx_valid_i) begin
      assume (running_q && !start_q.transmit && (rx_count_q < start_q.words));
      assume (!end_valid_i && !rx_busy_o);
    end

    assume ((lock_value_i & ~AxiDataW'('h6)) == '0);
    if (lock_open_q) begin
      assume (lock_valid_i && (lock_value_i == lock_value_q));
    end
  end

  rt_rx_other_buffer :
  assert property (@(posedge clk_i) !rst_ni || rx_base_ok);
  rt_rx_write_place :
  assert property (@(posedge clk_i) !rst_ni || rx_write_ok);
  rt_rx_whole :
  assert property (@(posedge clk_i) !rst_ni || rx_whole_ok);
  rt_tx_sends_current :
  assert property (@(posedge clk_i) !rst_ni || tx_base_ok);
  rt_tx_buffer_stable :
  assert property (@(posedge clk_i) !rst_ni || tx_stable_ok);
  rt_lock_after_rows :
  assert property (@(posedge clk_i) !rst_ni || lock_ok);
  rt_row_mirror :
  assert property (@(posedge clk_i) !rst_ni || mirror_ok);

  // inductive strengthening: the contracts' flags, the observer and the
  // unit's own registers agree; state codes are those of ep_rt_buf
  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] Resolve = 3'd4;
  localparam logic [2:0] Open = 3'd5;
  localparam logic [2:0] Ending = 3'd6;
  localparam logic [2:0] Row = 3'd7;
  localparam logic [NumRtDescs-1:0] Used = NumRtDescs'('h6_0000_0006);

  logic [2:0] state;
  logic fetching;
  logic closing;
  logic rx_last;
  logic [15:0] rx_word;
  logic lock_changes;

  assign state = u_buf.state_q;
  assign fetching = (state != Idle) && (state < Open);
  assign closing = (state == Ending) || (state == Row);
  assign rx_last = u_observer.rx_last;
  assign rx_word = 16'(u_observer.word);
  assign lock_changes = lock_value_q[tracked_i] != u_observer.lock_bit_q;

  rt_lemma_running :
  assert property (@(posedge clk_i) !rst_ni || (running_q == (state == Open)));
  rt_lemma_ending :
  assert property (@(posedge clk_i) !rst_ni || (ending_q == closing));
  rt_lemma_start_wait :
  assert property (@(posedge clk_i) !rst_ni || ((start_wait_q == u_buf.starting_q) &&
      (start_wait_q == (u_buf.pending_q || fetching))));
  rt_lemma_pending :
  assert property (@(posedge clk_i) !rst_ni || !u_buf.pending_q || ((state == Idle) || closing));
  rt_lemma_start_kept :
  assert property (@(posedge clk_i) !rst_ni ||
      (!(u_buf.pending_q) || (u_buf.next_q == start_q)) &&
      (!(fetching || (state == Open)) || (u_buf.start_q == start_q)));
  rt_lemma_subaddress :
  assert property (@(posedge clk_i) !rst_ni ||
      ((state == Idle) || ((u_buf.start_q.subaddress != '0) && (u_buf.start_q.subaddress < 5'd3))) &&
      (!u_buf.pending_q || ((u_buf.next_q.subaddress != '0) && (u_buf.next_q.subaddress < 5'd3))) &&
      (tracked_i != '0) && (tracked_i < 5'd3));
  rt_lemma_unused_flops :
  assert property (@(posedge clk_i) !rst_ni ||
      (((u_buf.u_state.current_q | u_buf.u_state.fresh_q | u_buf.u_state.applied_q |
         u_buf.u_state.dirty_q | u_buf.u_state.waiting_q) & ~Used) == '0) &&
      ((u_buf.u_state.locked_q & ~NumSubaddresses'('h6)) == '0));
  rt_lemma_reads :
  assert property (@(posedge clk_i) !rst_ni ||
      ((read_q[0] == (u_buf.owner_q[0] != 2'd0)) && (read_q[1] == (u_buf.owner_q[1] != 2'd0))));
  rt_lemma_words :
  assert property (@(posedge clk_i) !rst_ni || (state != Open) || start_q.transmit ||
      (u_buf.u_data.active_q && !u_buf.u_data.transmit_q && (u_buf.u_data.words_q == start_q.words) &&
       (u_buf.u_data.index_q == rx_count_q) && (rx_count_q <= start_q.words)));
  rt_lemma_write_pending :
  assert property (@(posedge clk_i) !rst_ni || !rx_busy_o ||
      (((state == Open) || (state == Ending)) && !u_buf.start_q.transmit));
  rt_lemma_mover :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_buf.u_data.active_q == (state == Open)) &&
      (!(state >= Open) || (u_buf.u_data.transmit_q == u_buf.start_q.transmit)) &&
      (!((state >= Open) && u_buf.start_q.transmit) || !u_buf.u_data.req_q.write) &&
      (!u_buf.u_data.word_valid_q || ((state == Open) && u_buf.start_q.transmit)) &&
      (!u_buf.u_data.req_q.req || (u_buf.u_data.req_q.write ? ((state == Open) || (state == Ending)) :
                                   ((state == Open) && u_buf.start_q.transmit))) &&
      (!u_buf.u_data.wait_q || (state == Idle) || ((state >= Open) && u_buf.start_q.transmit)) &&
      (u_buf.u_data.wait_q == ((u_buf.owner_q[0] == 2'd2) || (u_buf.owner_q[1] == 2'd2))) &&
      (32'(u_buf.u_data.req_q.req && !u_buf.u_data.req_q.write) + 32'(u_buf.u_data.wait_q) +
       32'(u_buf.u_data.word_valid_q) <= 32'd1));
  rt_lemma_active :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_observer.active_q == ((state >= Open))) &&
       (!fetching || (u_observer.next_index_q == u_buf.index)) &&
       (!u_buf.pending_q || (u_observer.next_index_q == {u_buf.next_q.transmit, u_buf.next_q.subaddress})) &&
       (!(state >= Open) || ((u_observer.last_index_q == u_buf.index) &&
                             (u_observer.last_pp_q == u_buf.ping_pong)))));
  rt_lemma_rx_place :
  assert property (@(posedge clk_i) !rst_ni || !rx_last || !((state == Open) || (state == Ending)) ||
      ((u_observer.base_q == u_buf.u_data.offset_q) && (u_buf.u_data.fixed_q == '0) &&
       (u_buf.u_data.mask_q == '1) && !u_buf.u_data.transmit_q &&
       (u_buf.u_data.index_q == (u_observer.count_q + WordCountW'(rx_busy_o))) &&
       (rx_flops.current == u_observer.rx_start_current_q) &&
       (!rx_busy_o || ((u_buf.u_data.req_q.addr == ram_addr_t'(rx_word[WordAddrW-1:2])) &&
                       (u_buf.u_data.req_q.lanes == (RamLanes'(1) << rx_word[1:0]))))));
  rt_lemma_torn :
  assert property (@(posedge clk_i) !rst_ni ||
      (!u_observer.torn_q || !rx_flops.fresh) &&
      (!(closing && u_buf.commit_q && rx_last) || !u_observer.torn_q) &&
      (!((state == Open) && rx_last && (u_buf.u_data.index_q != '0)) || !rx_flops.fresh));
  rt_lemma_tx :
  assert property (@(posedge clk_i) !rst_ni ||
      (!u_observer.tx_check_q || (state == Open)) &&
      (!u_observer.tx_open_q || ((state >= Open) && (u_buf.index == tx_index) && u_buf.ping_pong &&
                                 (u_observer.tx_sent_q == tx_flops.current))));
  rt_lemma_lock :
  assert property (@(posedge clk_i) !rst_ni ||
      (lock_open_q == (u_buf.lock_pending_q || u_buf.lock_wait_q)) &&
      !(u_buf.lock_pending_q && u_buf.lock_wait_q) &&
      (!lock_open_q || (u_buf.lock_value_q == lock_value_q)) &&
      (u_buf.lock_wait_q || (u_buf.u_state.locked_q[tracked_i] == u_observer.lock_bit_q)) &&
      (!u_buf.lock_wait_q || (u_buf.u_state.locked_q[tracked_i] == lock_value_q[tracked_i])));
  rt_lemma_commit_due :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_observer.commit_due_q == (closing && u_buf.commit_q && rx_last)) &&
      (!(u_observer.commit_due_q && (state == Row)) || u_buf.u_state.dirty_q[rx_index]) &&
      (!u_observer.due_at_lock_q || (u_observer.commit_due_q && lock_open_q)) &&
      (!(u_observer.due_at_lock_q && (state == Ending)) || u_buf.lock_pending_q) &&
      (!(u_observer.due_at_lock_q && u_buf.lock_wait_q && lock_changes) ||
       u_buf.u_state.waiting_q[rx_index]));
  rt_lemma_flip_due :
  assert property (@(posedge clk_i) !rst_ni || !u_observer.flip_due_q ||
      (u_buf.u_state.dirty_q[rx_index] && u_buf.u_state.waiting_q[rx_index] && u_buf.lock_wait_q));

  rt_commit_flip_seen :
  cover property (@(posedge clk_i) rst_ni && commit_flip);
  rt_lock_flip_seen :
  cover property (@(posedge clk_i) rst_ni && lock_flip);
  rt_swap_seen :
  cover property (@(posedge clk_i) rst_ni && swap);
  rt_lock_waited_seen :
  cover property (@(posedge clk_i) rst_ni && lock_waited);

`else

  rt_buf_sva u_sva (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rx_base_ok_i  (rx_base_ok),
      .rx_write_ok_i (rx_write_ok),
      .rx_whole_ok_i (rx_whole_ok),
      .tx_base_ok_i  (tx_base_ok),
      .tx_stable_ok_i(tx_stable_ok),
      .lock_ok_i     (lock_ok),
      .mirror_ok_i   (mirror_ok)
  );

`endif

endmodule
