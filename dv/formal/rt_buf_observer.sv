module rt_buf_observer
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic          [         4:0] tracked_i,
    input  logic                         start_take_i,
    input  rt_buf_start_t                start_i,
    input  logic                         start_done_i,
    input  word_addr_t                   start_addr_i,
    input  rt_desc_cfg_t                 config_i,
    input  logic                         end_take_i,
    input  logic                         end_commit_i,
    input  logic                         end_done_i,
    input  logic                         rx_valid_i,
    input  logic                         data_write_i,
    input  ram_req_t                     ram_req_i,
    input  logic                         ram_gnt_i,
    input  logic                         lock_take_i,
    input  logic          [AxiDataW-1:0] lock_value_i,
    input  logic                         lock_done_i,
    input  logic                         lock_waiting_i,
    input  rt_desc_state_t               rx_flops_i,
    input  logic                         rx_written_i,
    input  rt_desc_state_t               tx_flops_i,
    output logic                         rx_base_ok_o,
    output logic                         rx_write_ok_o,
    output logic                         rx_whole_ok_o,
    output logic                         tx_base_ok_o,
    output logic                         tx_stable_ok_o,
    output logic                         lock_ok_o,
    output logic                         mirror_ok_o,
    output logic                         commit_flip_o,
    output logic                         lock_flip_o,
    output logic                         swap_o,
    output logic                         lock_waited_o
);

  rt_desc_index_t rx_index;
  rt_desc_index_t tx_index;
  ram_addr_t rx_row;
  ram_addr_t tx_row;

  assign rx_index = {1'b0, tracked_i};
  assign tx_index = {1'b1, tracked_i};
  assign rx_row = RamAddrW'(RtDescRowBase) + RamAddrW'({rx_index, 1'b1});
  assign tx_row = RamAddrW'(RtDescRowBase) + RamAddrW'({tx_index, 1'b1});

  // the start waiting for its done and the last message resolved
  rt_desc_index_t next_index_q;
  rt_desc_index_t last_index_q;
  logic last_pp_q;
  logic active_q;
  logic rx_start;
  logic tx_start;
  logic rx_last;

  assign rx_start = start_done_i && (next_index_q == rx_index) && (config_i.mode == BUF_PING_PONG);
  assign tx_start = start_done_i && (next_index_q == tx_index) && (config_i.mode == BUF_PING_PONG);
  assign rx_last = (last_index_q == rx_index) && last_pp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
      last_index_q <= '0;
      last_pp_q <= 1'b0;
      active_q <= 1'b0;
    end else begin
      if (start_take_i) begin
        next_index_q <= {start_i.transmit, start_i.subaddress};
      end
      if (start_done_i) begin
        last_index_q <= next_index_q;
        last_pp_q <= (config_i.mode == BUF_PING_PONG);
        active_q <= 1'b1;
      end else if (end_done_i) begin
        active_q <= 1'b0;
      end
    end
  end

  // receive: the other buffer, word by word, while the current one stays
  word_addr_t base_q;
  word_addr_t word;
  word_count_t count_q;
  logic rx_current_q;
  logic rx_start_current_q;
  logic rx_written_q;
  logic torn_q;
  logic rx_flip;

  assign word = base_q + WordAddrW'(count_q);
  assign rx_flip = rx_flops_i.current != rx_current_q;

  assign rx_base_ok_o = !rx_start ||
      (start_addr_i == (rx_flops_i.current ? config_i.buffer0 : config_i.buffer1));
  assign rx_write_ok_o = !(data_write_i && rx_last) ||
      ((ram_req_i.addr == word[WordAddrW-1:2]) && (ram_req_i.lanes == (RamLanes'(1) << word[1:0])) &&
       (rx_flops_i.current == rx_start_current_q));
  assign rx_whole_ok_o = !rx_flip || !torn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      count_q <= '0;
      rx_current_q <= 1'b0;
      rx_start_current_q <= 1'b0;
      rx_written_q <= 1'b0;
      torn_q <= 1'b0;
    end else begin
      rx_current_q <= rx_flops_i.current;
      rx_written_q <= rx_written_i;
      if (start_done_i) begin
        base_q  <= start_addr_i;
        count_q <= '0;
        rx_start_current_q <= rx_flops_i.current;
      end else if (data_write_i) begin
        count_q <= count_q + WordCountW'(1);
      end
      if (rx_valid_i && rx_last) begin
        torn_q <= 1'b1;
      end else if (end_take_i && end_commit_i && active_q && rx_last) begin
        torn_q <= 1'b0;
      end
    end
  end

  // transmit: the buffer sent is the current one after the swap, and stays
  logic tx_check_q;
  logic tx_open_q;
  logic tx_sent_q;
  logic tx_current_q;
  word_addr_t tx_addr_q;
  word_addr_t tx_buffer0_q;
  word_addr_t tx_buffer1_q;

  assign tx_base_ok_o = !tx_check_q || (tx_addr_q == (tx_flops_i.current ? tx_buffer1_q : tx_buffer0_q));
  assign tx_stable_ok_o = !tx_open_q || (tx_flops_i.current == tx_sent_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_check_q <= 1'b0;
      tx_open_q <= 1'b0;
      tx_sent_q <= 1'b0;
      tx_current_q <= 1'b0;
      tx_addr_q <= '0;
      tx_buffer0_q <= '0;
      tx_buffer1_q <= '0;
    end else begin
      tx_check_q <= tx_start;
      tx_current_q <= tx_flops_i.current;
      if (tx_start) begin
        tx_addr_q <= start_addr_i;
        tx_buffer0_q <= config_i.buffer0;
        tx_buffer1_q <= config_i.buffer1;
      end
      if (tx_check_q) begin
        tx_open_q <= !end_done_i;
        tx_sent_q <= tx_flops_i.current;
      end else if (end_done_i) begin
        tx_open_q <= 1'b0;
      end
    end
  end

  // lock: commits decided before the write or while it waits to be applied,
  // and flips of its own unlocks, are in the state row
  logic lock_bit_q;
  logic commit_due_q;
  logic due_at_lock_q;
  logic flip_due_q;
  logic commit_now;
  logic full_row;
  logic any_row;
  logic lock_flip;
  logic changes;

  assign commit_now = end_take_i && end_commit_i && active_q && rx_last;
  assign any_row = ram_gnt_i && ram_req_i.req && ram_req_i.write && !data_write_i && (ram_req_i.addr == rx_row);
  assign full_row = any_row && (ram_req_i.lanes == '1);
  assign lock_flip = rx_flip && !rx_written_q;
  assign changes = lock_value_i[tracked_i] != lock_bit_q;
  assign lock_ok_o = !(lock_done_i && changes) || (!due_at_lock_q && !flip_due_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_bit_q <= 1'b0;
      commit_due_q <= 1'b0;
      due_at_lock_q <= 1'b0;
      flip_due_q <= 1'b0;
    end else begin
      if (lock_done_i) begin
        lock_bit_q <= lock_value_i[tracked_i];
      end

      if (commit_now) begin
        commit_due_q <= 1'b1;
      end else if (full_row) begin
        commit_due_q <= 1'b0;
      end
      if ((lock_take_i && ((commit_due_q && !full_row) || commit_now)) || (lock_waiting_i && commit_now)) begin
        due_at_lock_q <= 1'b1;
      end else if (full_row || lock_done_i) begin
        due_at_lock_q <= 1'b0;
      end
      // a row granted in the cycle the flip shows already carries it
      if (lock_flip && !any_row) begin
        flip_due_q <= 1'b1;
      end else if (any_row) begin
        flip_due_q <= 1'b0;
      end
    end
  end

  // every state row written of the followed descriptors mirrors their flops
  logic [15:0] rx_lane;
  logic [15:0] tx_lane;

  assign rx_lane = {rx_flops_i.swap_applied, rx_flops_i.fresh, rx_flops_i.current, rx_flops_i.ring_pointer};
  assign tx_lane = {tx_flops_i.swap_applied, tx_flops_i.fresh, tx_flops_i.current, tx_flops_i.ring_pointer};
  assign mirror_ok_o = !(ram_gnt_i && ram_req_i.req && ram_req_i.write && ram_req_i.lanes[0] && !data_write_i) ||
      ((ram_req_i.addr != rx_row) || (ram_req_i.wdata[15:0] == rx_lane)) &&
      ((ram_req_i.addr != tx_row) || (ram_req_i.wdata[15:0] == tx_lane));

  // cases the proof must reach
  assign commit_flip_o = rx_flip && rx_written_q;
  assign lock_flip_o = lock_flip;
  assign swap_o = tx_check_q && (tx_flops_i.current != tx_current_q);
  assign lock_waited_o = lock_take_i && changes && (commit_due_q || commit_now);

endmodule
