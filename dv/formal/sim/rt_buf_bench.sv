module rt_buf_bench
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] messages_o,
    output logic [31:0] commit_flips_o,
    output logic [31:0] lock_flips_o,
    output logic [31:0] swaps_o,
    output logic [31:0] lock_waits_o
);

  logic start_valid;
  rt_buf_start_t start;
  logic rx_valid;
  logic [15:0] rx_data;
  logic tx_ready;
  logic end_valid;
  logic end_commit;
  logic lock_valid;
  logic [AxiDataW-1:0] lock_value;
  logic gnt;
  ram_data_t rdata;
  logic [4:0] tracked;
  rt_desc_cfg_t tracked_config;
  logic start_done;
  logic end_done;
  logic lock_done;
  logic tx_valid;
  logic rx_busy;

  logic start_hold;
  logic end_hold;

  // a ping-pong receive descriptor for the followed subaddress, two buffers apart
  initial begin
    tracked = 5'($urandom_range(2, 1));
    tracked_config = '0;
    tracked_config.mode = BUF_PING_PONG;
    tracked_config.buffer0 = WordAddrW'('h400 + 64 * $urandom_range(3));
    tracked_config.buffer1 = WordAddrW'('h800 + 64 * $urandom_range(3));
    start_valid = 1'b0;
    start = '0;
    rx_valid = 1'b0;
    rx_data = '0;
    tx_ready = 1'b0;
    end_valid = 1'b0;
    end_commit = 1'b0;
    lock_valid = 1'b0;
    lock_value = '0;
    gnt = 1'b0;
    rdata = '0;
    start_hold = 1'b0;
    end_hold = 1'b0;
  end

  // other descriptors read any mode, buffers in the data area
  function automatic ram_data_t random_row();
    rt_desc_cfg_t row;
    row = rt_desc_cfg_t'({$urandom, $urandom});
    row.buffer0 = WordAddrW'('h400 + $urandom_range('h1800));
    row.buffer1 = WordAddrW'('h400 + $urandom_range('h1800));
    return RamDataW'(row);
  endfunction

  // inputs change between clock edges, as the contracts allow for the state
  // the harness shows in this cycle
  always @(negedge clk_i) begin
    gnt <= ($urandom_range(3) != 0);
    rdata <= random_row();
    tx_ready <= ($urandom_range(1) == 0);
    rx_data <= 16'($urandom);

    if (!rst_ni) begin
      start_valid <= 1'b0;
      end_valid <= 1'b0;
      rx_valid <= 1'b0;
      lock_valid <= 1'b0;
    end else begin
      if (u_harness.start_wait_q) begin
        start_valid <= start_valid && start_hold;
      end else if (!u_harness.running_q && ($urandom_range(7) == 0)) begin
        start_valid <= 1'b1;
        start_hold <= 1'($urandom_range(1));
        start.transmit <= 1'($urandom_range(1));
        start.subaddress <= 5'($urandom_range(2, 1));
        start.words <= WordCountW'($urandom_range(3, 1));
        start.broadcast <= 1'b0;
        start.tag <= $urandom;
      end else begin
        start_valid <= 1'b0;
      end

      rx_valid <= 1'b0;
      if (u_harness.ending_q) begin
        end_valid <= end_valid && end_hold;
      end else if (u_harness.running_q && !start_done && ($urandom_range(15) == 0)) begin
        end_valid <= 1'b1;
        end_hold <= 1'($urandom_range(1));
        end_commit <= (u_harness.start_q.transmit || (u_harness.rx_count_q == u_harness.start_q.words)) &&
            ($urandom_range(4) != 0);
      end else begin
        end_valid <= 1'b0;
        if (u_harness.running_q && !u_harness.start_q.transmit && !rx_busy &&
            (u_harness.rx_count_q < u_harness.start_q.words) && ($urandom_range(3) == 0)) begin
          rx_valid <= 1'b1;
        end
      end

      if (u_harness.lock_open_q) begin
        lock_valid <= 1'b1;
      end else if ($urandom_range(31) == 0) begin
        lock_valid <= 1'b1;
        lock_value <= AxiDataW'($urandom_range(3) << 1);
      end else begin
        lock_valid <= 1'b0;
      end
    end
  end

  rt_buf_formal u_harness (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (start_valid),
      .start_i         (start),
      .rx_valid_i      (rx_valid),
      .rx_data_i       (rx_data),
      .tx_ready_i      (tx_ready),
      .end_valid_i     (end_valid),
      .end_commit_i    (end_commit),
      .lock_valid_i    (lock_valid),
      .lock_value_i    (lock_value),
      .gnt_i           (gnt),
      .rdata_i         (rdata),
      .tracked_i       (tracked),
      .tracked_config_i(tracked_config),
      .start_done_o    (start_done),
      .end_done_o      (end_done),
      .lock_done_o     (lock_done),
      .tx_valid_o      (tx_valid),
      .rx_busy_o       (rx_busy)
  );

  // what the run reached
  initial begin
    messages_o = '0;
    commit_flips_o = '0;
    lock_flips_o = '0;
    swaps_o = '0;
    lock_waits_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (end_done) begin
        messages_o <= messages_o + 1;
      end
      if (u_harness.commit_flip) begin
        commit_flips_o <= commit_flips_o + 1;
      end
      if (u_harness.lock_flip) begin
        lock_flips_o <= lock_flips_o + 1;
      end
      if (u_harness.swap) begin
        swaps_o <= swaps_o + 1;
      end
      if (u_harness.lock_waited) begin
        lock_waits_o <= lock_waits_o + 1;
      end
    end
  end

endmodule
