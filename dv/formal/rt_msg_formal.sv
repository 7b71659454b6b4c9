module rt_msg_formal
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  chip_time_t                time_i,
    input  rt_cfg_t                   cfg_i,
    input  logic       [NumBuses-1:0] word_valid_i,
    input  rx_word_t   [NumBuses-1:0] word_i,
    input  logic       [NumBuses-1:0] sync_valid_i,
    input  chip_time_t [NumBuses-1:0] sync_tag_i,
    input  logic       [NumBuses-1:0] hold_i,
    input  logic       [NumBuses-1:0] receiving_i,
    input  logic                      gnt_i,
    input  ram_data_t                 rdata_i,
    input  logic                      start_done_i,
    input  word_addr_t                start_addr_i,
    input  logic                      tx_valid_i,
    input  logic       [        15:0] tx_data_i,
    input  logic                      end_done_i,
    input  logic                      end_ready_i,
    output logic       [NumBuses-1:0] supersede_o,
    output logic                      cmd_valid_o,
    output logic                      ram_req_o,
    output logic       [NumBuses-1:0] tx_inh_o,
    output logic                      end_valid_o,
    output logic                      record_o,
    output rt_end_t                   record_end_o
);

  rt_state_t state;
  rt_cmd_t cmd;
  logic second_valid;
  rt_second_t second;
  ram_req_t ram_req;
  ram_rsp_t ram_rsp;
  logic [NumBuses-1:0] blank;

  logic buf_start_valid;
  rt_buf_start_t buf_start;
  logic buf_start_done;
  logic buf_rx_valid;
  logic [15:0] buf_rx_data;
  logic buf_tx_valid;
  logic buf_tx_ready;
  logic buf_end_valid;
  logic buf_end_commit;
  logic buf_end_done;
  rt_end_t end_report;
  logic failsafe;
  logic reset_rt;
  logic sync;

  logic [NumBuses-1:0] enc_valid;
  tx_word_t enc_word;
  logic enc_first;
  logic [NumBuses-1:0] enc_ready;
  logic [NumBuses-1:0] enc_abort;
  logic [NumBuses-1:0] enc_stop;
  logic [NumBuses-1:0] enc_hold;
  logic [NumBuses-1:0] enc_started;
  logic [NumBuses-1:0] enc_active;
  logic [NumBuses-1:0] enc_end;
  logic [NumBuses-1:0] enc_failsafe;
  logic [NumBuses-1:0] enc_mid_parity;
  logic [NumBuses-1:0] enc_gap_expired;
  logic [NumBuses-1:0][GapW-1:0] enc_gap_left;
  logic [NumBuses-1:0] tx_p;
  logic [NumBuses-1:0] tx_n;
  target_t enc_target;

  always_comb begin
    enc_target = '0;
    enc_target.asap = 1'b1;
  end

  ep_rt_cmd u_cmd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .dec_word_valid_i(word_valid_i),
      .dec_word_i      (word_i),
      .supersede_o     (supersede_o),
      .cmd_valid_o     (cmd_valid_o),
      .cmd_o           (cmd),
      .second_valid_o  (second_valid),
      .second_o        (second),
      .ram_req_o       (ram_req),
      .ram_rsp_i       (ram_rsp)
  );

  ep_rt_msg u_msg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .cfg_i            (cfg_i),
      .state_o          (state),
      .supersede_i      (supersede_o),
      .cmd_valid_i      (cmd_valid_o),
      .cmd_i            (cmd),
      .second_valid_i   (second_valid),
      .second_i         (second),
      .dec_sync_valid_i (sync_valid_i),
      .dec_sync_tag_i   (sync_tag_i),
      .dec_word_valid_i (word_valid_i),
      .dec_word_i       (word_i),
      .dec_hold_i       (hold_i),
      .dec_receiving_i  (receiving_i),
      .dec_blank_o      (blank),
      .enc_valid_o      (enc_valid),
      .enc_word_o       (enc_word),
      .enc_first_o      (enc_first),
      .enc_ready_i      (enc_ready),
      .enc_abort_o      (enc_abort),
      .enc_stop_o       (enc_stop),
      .enc_hold_o       (enc_hold),
      .enc_started_i    (enc_started),
      .enc_mid_parity_i (enc_mid_parity),
      .enc_active_i     (enc_active),
      .enc_end_i        (enc_end),
      .enc_failsafe_i   (enc_failsafe),
      .buf_start_valid_o(buf_start_valid),
      .buf_start_o      (buf_start),
      .buf_start_done_i (buf_start_done),
      .buf_start_addr_i (start_addr_i),
      .buf_rx_valid_o   (buf_rx_valid),
      .buf_rx_data_o    (buf_rx_data),
      .buf_tx_valid_i   (buf_tx_valid),
      .buf_tx_data_i    (tx_data_i),
      .buf_tx_ready_o   (buf_tx_ready),
      .buf_end_valid_o  (buf_end_valid),
      .buf_end_commit_o (buf_end_commit),
      .buf_end_done_i   (buf_end_done),
      .end_valid_o      (end_valid_o),
      .end_o            (end_report),
      .end_ready_i      (end_ready_i),
      .failsafe_o       (failsafe),
      .reset_rt_o       (reset_rt),
      .sync_o           (sync)
  );

  // replies start as soon as the engine offers them, as in the top level
  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    ep_mnch_enc u_enc (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .out_rst_ni      (rst_ni),
        .frame_i         ('0),
        .gap_i           (GapW'(RtGapClks)),
        .failsafe_i      (FailsafeW'(RtFailsafeClks)),
        .word_valid_i    (enc_valid[bus]),
        .word_i          (enc_word),
        .word_first_i    (enc_first),
        .target_i        (enc_target),
        .word_ready_o    (enc_ready[bus]),
        .abort_i         (enc_abort[bus]),
        .stop_i          (enc_stop[bus]),
        .hold_i          (enc_hold[bus]),
        .gap_restart_i   (enc_end[bus] | enc_failsafe[bus]),
        .gap_restart_rx_i(1'b0),
        .gap_expired_o   (enc_gap_expired[bus]),
        .gap_left_o      (enc_gap_left[bus]),
        .started_o       (enc_started[bus]),
        .mid_parity_o    (enc_mid_parity[bus]),
        .active_o        (enc_active[bus]),
        .end_o           (enc_end[bus]),
        .failsafe_trip_o (enc_failsafe[bus]),
        .tx_p_o          (tx_p[bus]),
        .tx_n_o          (tx_n[bus]),
        .tx_inh_o        (tx_inh_o[bus])
    );
  end

  assign ram_req_o = ram_req.req;

  // ram: a grant only to a request, read data two cycles on
  logic [RamReadLatency-1:0] read_q;

  assign ram_rsp.gnt = gnt_i && ram_req.req;
  assign ram_rsp.rvalid = read_q[RamReadLatency-1];
  assign ram_rsp.rdata = rdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[RamReadLatency-2:0], ram_rsp.gnt};
    end
  end

  // buffer manager: answers only a request it holds, sends any data
  logic start_open_q;
  logic end_open_q;

  assign buf_start_done = start_done_i && start_open_q;
  assign buf_end_done   = end_done_i && end_open_q;
  assign buf_tx_valid   = tx_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_open_q <= 1'b0;
      end_open_q   <= 1'b0;
    end else begin
      if (buf_start_valid) begin
        start_open_q <= 1'b1;
      end else if (buf_start_done) begin
        start_open_q <= 1'b0;
      end
      if (buf_end_valid) begin
        end_open_q <= 1'b1;
      end else if (buf_end_done) begin
        end_open_q <= 1'b0;
      end
    end
  end

  // decoder contract, in word times
  // A confirmed sync is followed by its word with no sync between, and a hold
  // ends within a word time of its onset or of a sync. No tag is older than a
  // word time when it is delivered.
  localparam int unsigned WordTimeW = 11;
  localparam logic [WordTimeW-1:0] WordTime = WordTimeW'(WordClks);

  logic [NumBuses-1:0] sync_owed_q;
  logic [NumBuses-1:0][WordTimeW-1:0] sync_age_q;
  logic [NumBuses-1:0][WordTimeW-1:0] hold_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_owed_q <= '0;
      sync_age_q  <= '0;
      hold_run_q  <= '0;
    end else begin
      for (int bus = 0; bus < NumBuses; bus++) begin
        if (sync_valid_i[bus]) begin
          sync_owed_q[bus] <= 1'b1;
        end else if (word_valid_i[bus]) begin
          sync_owed_q[bus] <= 1'b0;
        end
        sync_age_q[bus] <= (sync_owed_q[bus] && !sync_valid_i[bus] && !word_valid_i[bus]) ?
            sync_age_q[bus] + 1'b1 : '0;
        hold_run_q[bus] <= (sync_valid_i[bus] || !hold_i[bus]) ? '0 : hold_run_q[bus] + 1'b1;
      end
    end
  end

  // longest wait between two events of a message
  // It is a withheld reply on a shut-down bus, due RESP_DELAY + 1055 after
  // the last word at the latest, held a word time by the line and then timed
  // for 33 words.
  localparam int unsigned ReplyWaitMax = RtReplyOffset + RespDelayMax - 1;
  localparam int unsigned ShadowMax = (MaxDataWords + 1) * WordClks;
  localparam int unsigned EndBound = ReplyWaitMax + WordClks + ShadowMax + 1;

  // the end records the engine pushes towards the log writer
  assign record_o = u_msg.emit && !u_msg.drop;
  assign record_end_o = u_msg.end_record;

  logic one_bus_ok;
  logic shutdown_ok;
  logic stopped_ok;
  logic record_ok;
  logic ended_ok;
  logic bound_ok;
  logic open;
  rt_cmd_t open_cmd;
  logic [16:0] age;
  logic dropped;
  logic stopped_sending;

  rt_msg_observer #(
      .EndBound(EndBound)
  ) u_observer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .supersede_i      (supersede_o),
      .cmd_valid_i      (cmd_valid_o),
      .cmd_i            (cmd),
      .record_i         (record_o),
      .record_end_i     (record_end_o),
      .shutdown_i       (state.shutdown),
      .tx_p_i           (tx_p),
      .tx_n_i           (tx_n),
      .tx_inh_i         (tx_inh_o),
      .word_valid_i     (word_valid_i),
      .sync_valid_i     (sync_valid_i),
      .hold_i           (hold_i),
      .started_i        (enc_started),
      .mid_parity_i     (enc_mid_parity),
      .one_bus_ok_o     (one_bus_ok),
      .shutdown_ok_o    (shutdown_ok),
      .stopped_ok_o     (stopped_ok),
      .record_ok_o      (record_ok),
      .ended_ok_o       (ended_ok),
      .bound_ok_o       (bound_ok),
      .open_o           (open),
      .open_cmd_o       (open_cmd),
      .age_o            (age),
      .dropped_o        (dropped),
      .stopped_sending_o(stopped_sending)
  );

  // a ram request waits at most two cycles for its grant
  logic [1:0] ram_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wait_q <= '0;
    end else begin
      ram_wait_q <= (ram_req.req && !ram_rsp.gnt) ? ram_wait_q + 2'd1 : '0;
    end
  end

`ifdef FORMAL

  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  chip_time_t time_q;

  always_ff @(posedge clk_i) begin
    time_q <= time_i;
  end

  always_comb begin
    if (powered) begin
      assume (time_i == time_q + 1'b1);
    end
    assume (cfg_i.address != rt_addr_t'(BroadcastRt));
    // a bus brings its next command for this rt only after the previous one
    // has left its slot, because words on one bus are 1280 clocks apart
    for (int bus = 0; bus < NumBuses; bus++) begin
      if (supersede_o[bus]) begin
        assume (!u_cmd.slot_valid_q[bus] || (u_cmd.serve_done && (u_cmd.serve_bus_q == bus)));
      end
    end
    if (ram_req.req && (ram_wait_q == 2'd2)) begin
      assume (gnt_i);
    end

    assume ((cfg_i.resp_delay >= RespDelayW'(RespDelayMin)) &&
            (cfg_i.resp_delay <= RespDelayW'(RespDelayMax)));
    assume ((cfg_i.rtrt_timeout >= RtrtTimeoutW'(RtrtTimeoutMin)) &&
            (cfg_i.rtrt_timeout <= RtrtTimeoutW'(RtrtTimeoutMax)));
    for (int bus = 0; bus < NumBuses; bus++) begin
      if (word_valid_i[bus]) begin
        assume (RtTimerW'(time_i - word_i[bus].tag) <= RtTimerW'(WordClks));
      end
      if (sync_valid_i[bus]) begin
        assume (RtTimerW'(time_i - sync_tag_i[bus]) <= RtTimerW'(WordClks));
        assume (!sync_owed_q[bus] || word_valid_i[bus]);
      end
      if (sync_owed_q[bus] && (sync_age_q[bus] >= WordTime)) begin
        assume (word_valid_i[bus]);
      end
      if (hold_run_q[bus] >= WordTime) begin
        assume (!hold_i[bus] || sync_valid_i[bus]);
      end
    end
  end

  // properties
  rt_one_bus :
  assert property (@(posedge clk_i) !rst_ni || one_bus_ok);
  rt_not_shut_down :
  assert property (@(posedge clk_i) !rst_ni || shutdown_ok);
  rt_supersede_stops :
  assert property (@(posedge clk_i) !rst_ni || stopped_ok);
  rt_record_owed :
  assert property (@(posedge clk_i) !rst_ni || record_ok);
  rt_ended_before_next :
  assert property (@(posedge clk_i) !rst_ni || ended_ok);
  rt_end_bound :
  assert property (@(posedge clk_i) !rst_ni || bound_ok);

  // inductive strengthening on the units' own registers
  logic [2:0] waiting;
  logic msg_bus;
  rt_msg_phase_e phase;
  logic [NumBuses-1:0] sending;
  logic [NumBuses-1:0] pending;
  logic [NumBuses-1:0] later_word;

  assign waiting = 3'(u_cmd.slot_valid_q[0]) + 3'(u_cmd.slot_valid_q[1]) + 3'(cmd_valid_o);
  assign msg_bus = u_msg.msg_q.bus;
  assign phase   = u_msg.phase_q;

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_lemma
    assign sending[bus] = g_bus[bus].u_enc.sending_q;
    assign pending[bus] = g_bus[bus].u_enc.buffer_valid_q && g_bus[bus].u_enc.buffer_first_q;
    assign later_word[bus] = g_bus[bus].u_enc.buffer_valid_q && !g_bus[bus].u_enc.buffer_first_q;

    rt_lemma_pins :
    assert property (@(posedge clk_i) !rst_ni ||
        ((tx_inh_o[bus] == !sending[bus]) && (tx_inh_o[bus] ? !(tx_p[bus] || tx_n[bus]) :
                                              (tx_p[bus] != tx_n[bus]))));
    rt_lemma_sending :
    assert property (@(posedge clk_i) !rst_ni || !sending[bus] ||
        ((msg_bus == bus) && u_msg.reply_q && u_msg.status_taken_q && !state.shutdown[bus] &&
         ((phase == MSG_TRANSMIT) || ((phase == MSG_REPLY_WAIT) && enc_started[bus]))));
    rt_lemma_pending :
    assert property (@(posedge clk_i) !rst_ni || !pending[bus] ||
        ((msg_bus == bus) && u_msg.reply_q && u_msg.status_taken_q && !state.shutdown[bus] &&
         (phase == MSG_REPLY_WAIT) &&
         !sending[bus]));
    rt_lemma_encoder_setup :
    assert property (@(posedge clk_i) !rst_ni || !pending[bus] ||
        (g_bus[bus].u_enc.target_asap_q && (g_bus[bus].u_enc.gap_q == '0)));
    rt_lemma_decoder_counts :
    assert property (@(posedge clk_i) !rst_ni ||
        ((hold_run_q[bus] <= WordTime) && (sync_age_q[bus] <= WordTime) &&
         (sync_owed_q[bus] || (sync_age_q[bus] == '0))));
    rt_lemma_word_clock :
    assert property (@(posedge clk_i) !rst_ni || (g_bus[bus].u_enc.word_clock_q <= 11'(WordClks - 1)));
    rt_lemma_later_word :
    assert property (@(posedge clk_i) !rst_ni || !later_word[bus] || sending[bus]);
  end

  rt_lemma_waiting :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_msg.announced_q == waiting) && ((u_cmd.state_q == CMD_IDLE) ||
                                           u_cmd.slot_valid_q[u_cmd.serve_bus_q])));
  rt_lemma_frozen :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_msg.announced_q == '0) || (phase == MSG_IDLE) || (phase == MSG_SUPERSEDED)) &&
      ((phase != MSG_SUPERSEDED) || (u_msg.outcome_q inside {RT_ILLEGAL, RT_SUPERSEDED, RT_WORD_COUNT,
                                                             RT_DISABLED})));
  rt_lemma_strobe :
  assert property (@(posedge clk_i) !rst_ni || !u_observer.strobe_q[0] ||
      ((phase == MSG_IDLE) || (phase == MSG_SUPERSEDED)) && (pending == '0));
  rt_lemma_reply :
  assert property (@(posedge clk_i) !rst_ni || !u_msg.reply_q || (phase == MSG_IDLE) ||
      (phase == MSG_SUPERSEDED) || !state.shutdown[msg_bus]);
  rt_lemma_open :
  assert property (@(posedge clk_i) !rst_ni ||
      ((open == (phase != MSG_IDLE)) && (!open || (open_cmd == u_msg.msg_q))));

  // the bound, phase by phase
  localparam int unsigned WatchMax = RtWatchOffset - 1;
  localparam int unsigned DecideMax = RtStatusDecideBase + RtrtTimeoutMax - 1;
  localparam int unsigned HeldMax = ReplyWaitMax + WordClks;
  localparam int unsigned MidParityClock = MidParityClks;

  logic armed;
  logic [RtTimerW:0] due;
  logic [10:0] word_clock;
  logic [RtTimerW:0] age_wide;

  assign armed = u_msg.u_timer.armed_q;
  assign due = (RtTimerW + 1)'(age) + (RtTimerW + 1)'(u_msg.u_timer.count_q);
  assign age_wide = (RtTimerW + 1)'(age);
  assign word_clock = msg_bus ? g_bus[1].u_enc.word_clock_q : g_bus[0].u_enc.word_clock_q;

  rt_lemma_receive :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_RECEIVE) ||
      (armed ? (due <= (RtTimerW + 1)'(WatchMax)) :
               (sync_owed_q[msg_bus] && (age_wide <= (RtTimerW + 1)'(sync_age_q[msg_bus])))));
  rt_lemma_rtrt_wait :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_RTRT_WAIT) ||
      (armed && (due <= (RtTimerW + 1)'(DecideMax))));
  rt_lemma_rtrt_word :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_RTRT_WORD) ||
      (sync_owed_q[msg_bus] && (age_wide <= (RtTimerW + 1)'(sync_age_q[msg_bus]))));
  rt_lemma_reply_due :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_REPLY_WAIT) || u_msg.released_q ||
      u_msg.shadow_q || (armed && (due <= (RtTimerW + 1)'(ReplyWaitMax))));
  rt_lemma_reply_offer :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_REPLY_WAIT) || !u_msg.reply_q ||
      (u_msg.status_taken_q ? (pending[msg_bus] || sending[msg_bus]) :
       (!u_msg.released_q && enc_ready[msg_bus] && !sending[msg_bus] && !pending[msg_bus] &&
        armed && (u_msg.u_timer.count_q != '0))));
  rt_lemma_reply_held :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_REPLY_WAIT) || !u_msg.released_q ||
      u_msg.shadow_q || sending[msg_bus] ||
      (u_observer.hold_q[msg_bus] && hold_i[msg_bus] ||
       u_observer.hold_q[msg_bus] && (age_wide <= (RtTimerW + 1)'(HeldMax))) &&
      (age_wide <= (RtTimerW + 1)'(ReplyWaitMax) + (RtTimerW + 1)'(hold_run_q[msg_bus])));
  rt_lemma_shadow :
  assert property (@(posedge clk_i) !rst_ni || !u_msg.shadow_q || (phase == MSG_IDLE) ||
      (phase == MSG_SUPERSEDED) ||
      ((phase == MSG_REPLY_WAIT) && !u_msg.reply_q && u_msg.shut_q && u_msg.released_q && armed &&
       (due <= (RtTimerW + 1)'(EndBound))));
  rt_lemma_before_reply :
  assert property (@(posedge clk_i) !rst_ni ||
      !((phase == MSG_RECEIVE) || (phase == MSG_RTRT_WAIT) || (phase == MSG_RTRT_WORD)) ||
      (!u_msg.status_taken_q && !u_msg.released_q && !u_msg.shadow_q));
  rt_lemma_words :
  assert property (@(posedge clk_i) !rst_ni || (phase <= MSG_SUPERSEDED) &&
      (u_msg.tx_left_q <= WordCountW'(MaxDataWords)) &&
      ((phase == MSG_IDLE) ||
       (u_msg.resp_delay_q >= RespDelayW'(RespDelayMin)) && (u_msg.resp_delay_q <= RespDelayW'(RespDelayMax)) &&
       (u_msg.rtrt_timeout_q >= RtrtTimeoutW'(RtrtTimeoutMin))));
  rt_lemma_transmit :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_TRANSMIT) ||
      (sending[msg_bus] ?
       ((word_clock > 11'(MidParityClock)) ? (age_wide + (RtTimerW + 1)'(MidParityClock + 1) <=
                                              (RtTimerW + 1)'(word_clock)) :
        (age_wide <= (RtTimerW + 1)'(word_clock) + (RtTimerW + 1)'(WordClks - MidParityClock + 1))) :
       (enc_end[msg_bus] || enc_failsafe[msg_bus])));
  // command look-up progress: clocks left at most, by state
  localparam int unsigned LookupMax = 28;
  localparam int unsigned ServeMax = 8;

  logic [NumBuses-1:0][5:0] slot_age_q;
  logic [5:0] serve_left;
  logic serve_bus;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_age_q <= '0;
    end else begin
      for (int bus = 0; bus < NumBuses; bus++) begin
        if (supersede_o[bus]) begin
          slot_age_q[bus] <= '0;
        end else if (slot_age_q[bus] != '1) begin
          slot_age_q[bus] <= slot_age_q[bus] + 6'd1;
        end
      end
    end
  end

  assign serve_bus = u_cmd.serve_bus_q;

  always_comb begin
    unique case (u_cmd.state_q)
      CMD_TABLE: serve_left = 6'(ServeMax) - 6'(ram_wait_q);
      CMD_DESC:  serve_left = 6'd5 - 6'(ram_wait_q);
      CMD_WAIT:  serve_left = read_q[0] ? 6'd2 : 6'd1;
      default:   serve_left = '0;
    endcase
  end

  rt_lemma_reads :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_cmd.reads_q == 2'(read_q[0]) + 2'(read_q[1])) &&
       ((u_cmd.state_q != CMD_TABLE) || (read_q == '0)) &&
       ((u_cmd.state_q != CMD_DESC) || !read_q[1] || !read_q[0]) &&
       ((u_cmd.state_q != CMD_IDLE) || (read_q == '0)) &&
       ((u_cmd.state_q == CMD_TABLE) || (u_cmd.state_q == CMD_DESC) || (ram_wait_q == '0))));
  rt_lemma_lookup :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_cmd.state_q == CMD_IDLE) ?
       ((!u_cmd.slot_valid_q[0] || (slot_age_q[0] <= 6'(LookupMax - ServeMax - 5))) &&
        (!u_cmd.slot_valid_q[1] || (slot_age_q[1] <= 6'(LookupMax - ServeMax - 5)))) :
       ((7'(slot_age_q[serve_bus]) + 7'(serve_left) <= 7'(LookupMax)) &&
        (!u_cmd.slot_valid_q[!serve_bus] ||
         (7'(slot_age_q[!serve_bus]) + 7'(serve_left) <= 7'(LookupMax - ServeMax - 5))))));
  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_tag_lemma
    rt_lemma_slot_tag :
    assert property (@(posedge clk_i) !rst_ni || !u_cmd.slot_valid_q[bus] ||
        (RtTimerW'(time_i - u_cmd.slot_tag_q[bus]) <= RtTimerW'(WordClks + 1) + RtTimerW'(slot_age_q[bus])));
  end
  rt_lemma_cmd_tag :
  assert property (@(posedge clk_i) !rst_ni || !cmd_valid_o ||
      (RtTimerW'(time_i - cmd.tag) <= RtTimerW'(WordClks + LookupMax + 2)));

  rt_lemma_frozen_age :
  assert property (@(posedge clk_i) !rst_ni || (phase != MSG_SUPERSEDED) ||
      ((u_msg.announced_q == '0) ? (age == '0) :
       (cmd_valid_o ? (age <= 17'(LookupMax + 1)) :
        ((u_cmd.slot_valid_q[0] && (age <= 17'(slot_age_q[0]))) ||
         (u_cmd.slot_valid_q[1] && (age <= 17'(slot_age_q[1])))))));

  // reachable cases
  rt_record_seen :
  cover property (@(posedge clk_i) rst_ni && record_o);
  rt_supersede_offer_seen :
  cover property (@(posedge clk_i) rst_ni && (|supersede_o) && (pending != '0));
  rt_drop_seen :
  cover property (@(posedge clk_i) rst_ni && dropped);

`else

  rt_msg_sva #(
      .EndBound(EndBound)
  ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .supersede_i(supersede_o),
      .tx_p_i     (tx_p),
      .tx_n_i     (tx_n),
      .tx_inh_i   (tx_inh_o),
      .shutdown_i (state.shutdown),
      .cmd_valid_i(cmd_valid_o),
      .record_i   (record_o),
      .dropped_i  (dropped),
      .record_ok_i(record_ok),
      .open_i     (open),
      .age_i      (age)
  );

`endif

endmodule
