module rt_msg_bench
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] records_o,
    output logic [31:0] stops_o,
    output logic [31:0] drops_o,
    output logic [31:0] shutdown_ends_o,
    output logic [31:0] replies_o
);

  localparam rt_addr_t OwnRt = 5'd5;
  localparam rt_addr_t OtherRt = 5'd9;
  localparam int unsigned SyncConfirm = MidSyncClks + DecConfirmDelay;
  localparam int unsigned WordDelivery = MidSyncClks + 1184 + DecEndDelay;

  chip_time_t time_now;
  rt_cfg_t cfg;
  logic [NumBuses-1:0] word_valid;
  rx_word_t [NumBuses-1:0] word;
  logic [NumBuses-1:0] sync_valid;
  chip_time_t [NumBuses-1:0] sync_tag;
  logic [NumBuses-1:0] hold;
  logic [NumBuses-1:0] receiving;
  logic gnt;
  ram_data_t rdata;
  logic start_done;
  word_addr_t start_addr;
  logic tx_valid;
  logic [15:0] tx_data;
  logic end_done;
  logic end_ready;
  logic [NumBuses-1:0] supersede;
  logic cmd_valid;
  logic ram_req;
  logic [NumBuses-1:0] tx_inh;
  logic end_valid;
  logic record;
  rt_end_t record_end;

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.broadcast_enable = 1'b1;
    cfg.address = OwnRt;
    cfg.resp_delay = RespDelayW'(RespDelayMin);
    cfg.rtrt_timeout = RtrtTimeoutW'(RtrtTimeoutMin);
    gnt = 1'b0;
    rdata = '0;
    start_done = 1'b0;
    start_addr = '0;
    tx_valid = 1'b0;
    tx_data = '0;
    end_done = 1'b0;
    end_ready = 1'b1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_now <= 64'd5000;
    end else begin
      time_now <= time_now + 1'b1;
    end
  end

  // a transmit word offered stays until it is taken
  logic tx_keep;

  always @(posedge clk_i) begin
    tx_keep <= tx_valid && !u_harness.buf_tx_ready;
  end

  // host, ram and buffer manager; a grant is forced after two cycles of waiting
  always @(negedge clk_i) begin
    gnt <= ($urandom_range(2) != 0) || (u_harness.ram_wait_q == 2'd2);
    rdata <= ($urandom_range(7) == 0) ? {$urandom, $urandom} : '0;
    start_done <= ($urandom_range(3) == 0);
    start_addr <= WordAddrW'($urandom);
    tx_valid <= tx_keep || ($urandom_range(15) != 0);
    tx_data <= 16'($urandom);
    end_done <= ($urandom_range(3) == 0);
    end_ready <= ($urandom_range(3) != 0);
    if ($urandom_range(99_999) == 0) begin
      cfg.enable <= 1'b0;
    end else if (!cfg.enable && ($urandom_range(999) == 0)) begin
      cfg.enable <= 1'b1;
    end
    if ($urandom_range(9_999) == 0) begin
      cfg.resp_delay <= RespDelayW'($urandom_range(RespDelayMax, RespDelayMin));
      cfg.rtrt_timeout <= RtrtTimeoutW'($urandom_range(1024, RtrtTimeoutMin));
      cfg.busy <= ($urandom_range(7) == 0);
      cfg.broadcast_enable <= ($urandom_range(7) != 0);
    end
  end

  // commands for this rt, another rt or all, with mode codes 1, 2, 4, 5, 8,
  // 16 and 17 often enough to shut buses down and bring them back
  function automatic logic [15:0] random_command(input logic receive_only);
    command_t field;
    logic [2:0] mode_pick;
    field.rt = ($urandom_range(3) == 0) ?
        rt_addr_t'(BroadcastRt) : ($urandom_range(5) == 0) ? OtherRt : OwnRt;
    field.transmit = receive_only ? 1'b0 : 1'($urandom_range(1));
    field.subaddress = 5'($urandom_range(3, 1));
    field.count = 5'($urandom_range(3, 1));
    if (!receive_only && ($urandom_range(2) == 0)) begin
      mode_pick = 3'($urandom_range(7));
      field.subaddress = '0;
      field.transmit = 1'b1;
      unique case (mode_pick)
        3'd0: field.count = ModeSynchronize;
        3'd1: field.count = ModeTransmitStatus;
        3'd2: field.count = ModeTxShutdown;
        3'd3: field.count = ModeTxOverride;
        3'd4: field.count = ModeResetRt;
        3'd5: field.count = ModeVectorWord;
        3'd6: field.count = ModeTxShutdown;
        default: begin
          field.count = ModeSyncData;
          field.transmit = 1'b0;
        end
      endcase
    end
    return 16'(field);
  endfunction

  // one decoder a bus: words with their sync, tag and line activity, changed
  // between clock edges
  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_line
    initial begin
      word_valid[bus] = 1'b0;
      word[bus] = '0;
      sync_valid[bus] = 1'b0;
      sync_tag[bus] = '0;
      hold[bus] = 1'b0;
      receiving[bus] = 1'b0;
    end

    task automatic send_word(input sync_e sync, input logic [15:0] data, input logic contiguous,
                             input logic bad);
      chip_time_t mid_sync;
      receiving[bus] = 1'b1;
      hold[bus] = 1'b1;
      repeat (MidSyncClks) @(negedge clk_i);
      mid_sync = time_now;
      repeat (SyncConfirm - MidSyncClks) @(negedge clk_i);
      hold[bus] = 1'b0;
      sync_valid[bus] = 1'b1;
      sync_tag[bus] = mid_sync;
      @(negedge clk_i);
      sync_valid[bus] = 1'b0;
      repeat (WordDelivery - SyncConfirm - 1) @(negedge clk_i);
      word_valid[bus] = 1'b1;
      word[bus] = '0;
      word[bus].sync = sync;
      word[bus].data = data;
      word[bus].contiguous = contiguous;
      word[bus].err_parity = bad;
      word[bus].tag = mid_sync;
      @(negedge clk_i);
      word_valid[bus] = 1'b0;
    endtask

    task automatic send_message();
      logic [15:0] first;
      command_t field;
      int unsigned words;
      first = random_command(1'b0);
      field = command_t'(first);
      words = 0;
      if (!field.transmit) begin
        words = (field.subaddress == '0) ? 1 : ((field.count == '0) ? 32 : int'(field.count));
      end
      send_word(SYNC_CMD, first, 1'b0, 1'b0);

      // a second command makes an rt-rt transfer or a broadcast sender
      if (!field.transmit && (field.subaddress != '0) && ($urandom_range(1) == 0)) begin
        command_t second;
        second = command_t'(random_command(1'b0));
        second.rt = (($urandom_range(1) == 0) && (field.rt == OwnRt)) ? OtherRt : OwnRt;
        second.transmit = 1'b1;
        second.subaddress = 5'($urandom_range(3, 1));
        send_word(SYNC_CMD, 16'(second), 1'b1, 1'b0);
        if (second.rt == OtherRt) begin
          repeat ($urandom_range(600, 200)) @(negedge clk_i);
          send_word(SYNC_CMD, {OtherRt, 11'($urandom_range(1) << 10)}, 1'b0, 1'b0);
        end else begin
          words = 0;
        end
      end

      for (int index = 0; index < words; index++) begin
        if ($urandom_range(49) == 0) begin
          break;
        end
        send_word(SYNC_DATA, 16'($urandom), 1'b1, ($urandom_range(99) == 0));
      end
      receiving[bus] = 1'b0;
    endtask

    initial begin
      @(posedge rst_ni);
      @(negedge clk_i);
      forever begin
        repeat ($urandom_range(1200, 20)) @(negedge clk_i);
        if ($urandom_range(9) == 0) begin
          // noise that forms no sync
          receiving[bus] = 1'b1;
          hold[bus] = 1'b1;
          repeat ($urandom_range(193, 1)) @(negedge clk_i);
          hold[bus] = 1'b0;
          receiving[bus] = 1'b0;
        end else begin
          send_message();
        end
      end
    end
  end

  rt_msg_formal u_harness (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_now),
      .cfg_i       (cfg),
      .word_valid_i(word_valid),
      .word_i      (word),
      .sync_valid_i(sync_valid),
      .sync_tag_i  (sync_tag),
      .hold_i      (hold),
      .receiving_i (receiving),
      .gnt_i       (gnt),
      .rdata_i     (rdata),
      .start_done_i(start_done),
      .start_addr_i(start_addr),
      .tx_valid_i  (tx_valid),
      .tx_data_i   (tx_data),
      .end_done_i  (end_done),
      .end_ready_i (end_ready),
      .supersede_o (supersede),
      .cmd_valid_o (cmd_valid),
      .ram_req_o   (ram_req),
      .tx_inh_o    (tx_inh),
      .end_valid_o (end_valid),
      .record_o    (record),
      .record_end_o(record_end)
  );

  // what the run reached
  logic [NumBuses-1:0] tx_inh_q;

  initial begin
    records_o = '0;
    stops_o = '0;
    drops_o = '0;
    shutdown_ends_o = '0;
    replies_o = '0;
  end

  always @(posedge clk_i) begin
    tx_inh_q <= tx_inh;
    if (rst_ni) begin
      if (record) begin
        records_o <= records_o + 1;
      end
      if (u_harness.stopped_sending) begin
        stops_o <= stops_o + 1;
      end
      if (u_harness.dropped) begin
        drops_o <= drops_o + 1;
      end
      if (record && (record_end.outcome == RT_SHUTDOWN)) begin
        shutdown_ends_o <= shutdown_ends_o + 1;
      end
      if ((tx_inh_q & ~tx_inh) != '0) begin
        replies_o <= replies_o + 1;
      end
    end
  end

endmodule
