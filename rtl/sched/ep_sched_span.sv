module ep_sched_span
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  snapshot_t             snap_i,
    output logic                  valid_o,
    output logic      [SpanW-1:0] span_o
);

  `include "ep_assert.svh"

  localparam int unsigned WordCountW = 6;
  localparam int unsigned WindowCountW = 2;
  localparam int unsigned AttemptCountW = RetryCountW + 1;
  localparam int unsigned AttemptClksW = SpanW - RetryCountW;
  localparam logic [4:0] BroadcastAddr = 5'(BroadcastRt);
  localparam logic [4:0] ModeSubaddrLow = 5'd0;
  localparam logic [4:0] ModeSubaddrHigh = 5'd31;

  // the span is the worst-case duration plus one gap, which factors as
  // attempts * (attempt + gap) because retries are separated by one gap each
  command_t command;
  logic [WordCountW-1:0] data_words;
  logic mode;
  logic broadcast;
  logic [WordCountW-1:0] sent;
  logic [WordCountW-1:0] received;
  logic [WindowCountW-1:0] windows;

  logic decode_valid_q;
  logic [WordCountW-1:0] words_q;
  logic [WindowCountW-1:0] windows_q;
  logic [TimeoutW-1:0] timeout_q;
  logic [GapW-1:0] gap_q;
  logic [AttemptCountW-1:0] attempts_q;

  logic attempt_valid_q;
  logic [AttemptClksW-1:0] attempt_q;
  logic [AttemptCountW-1:0] attempts_stage_q;

  logic span_valid_q;
  logic [SpanW-1:0] span_q;

  logic [AttemptClksW-1:0] word_clks;
  logic [AttemptClksW-1:0] timeout_clks;

  // words on the bus for the transfer type
  assign command = command_t'(snap_i.cfg.command1);
  assign data_words = (command.count == '0) ? WordCountW'(MaxDataWords) : WordCountW'(command.count);
  assign mode = (command.subaddress == ModeSubaddrLow) || (command.subaddress == ModeSubaddrHigh);
  assign broadcast = (command.rt == BroadcastAddr);

  always_comb begin
    if (snap_i.cfg.rt_rt) begin
      sent = WordCountW'(2);
      received = data_words + WordCountW'(broadcast ? 1 : 2);
      windows = WindowCountW'(2);
    end else if (mode) begin
      windows = WindowCountW'(1);
      if (!command.count[4]) begin
        sent = WordCountW'(1);
        received = WordCountW'(broadcast ? 0 : 1);
      end else if (!command.transmit) begin
        sent = WordCountW'(2);
        received = WordCountW'(broadcast ? 0 : 1);
      end else begin
        sent = WordCountW'(1);
        received = WordCountW'(2);
      end
    end else if (!command.transmit) begin
      sent = data_words + WordCountW'(1);
      received = WordCountW'(broadcast ? 0 : 1);
      windows = WindowCountW'(1);
    end else begin
      sent = WordCountW'(1);
      received = data_words + WordCountW'(1);
      windows = WindowCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      words_q <= '0;
      windows_q <= '0;
      timeout_q <= '0;
      gap_q <= '0;
      attempts_q <= '0;
    end else begin
      decode_valid_q <= valid_i;
      if (valid_i) begin
        words_q <= sent + received;
        windows_q <= windows;
        timeout_q <= snap_i.timing.timeout;
        gap_q <= snap_i.timing.gap;
        attempts_q <= AttemptCountW'(snap_i.policy.retries) + AttemptCountW'(1);
      end
    end
  end

  // one attempt: 1280 clocks a word, one timeout a window, then the gap
  assign word_clks = (AttemptClksW'(words_q) << 10) + (AttemptClksW'(words_q) << 8);
  assign timeout_clks = (windows_q == WindowCountW'(2)) ? AttemptClksW'({timeout_q, 1'b0}) :
      AttemptClksW'(timeout_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_valid_q <= 1'b0;
      attempt_q <= '0;
      attempts_stage_q <= '0;
    end else begin
      attempt_valid_q <= decode_valid_q;
      if (decode_valid_q) begin
        attempt_q <= word_clks + timeout_clks + AttemptClksW'(gap_q);
        attempts_stage_q <= attempts_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_valid_q <= 1'b0;
      span_q <= '0;
    end else begin
      span_valid_q <= attempt_valid_q;
      if (attempt_valid_q) begin
        span_q <= SpanW'(attempt_q) * SpanW'(attempts_stage_q);
      end
    end
  end

  assign valid_o = span_valid_q;
  assign span_o  = span_q;

  // the rest of the snapshot is not needed for the duration
  logic unused;
  assign unused = ^{
      snap_i.cfg.command2,
      snap_i.cfg.buffer0,
      snap_i.cfg.buffer1,
      snap_i.cfg.policy,
      snap_i.cfg.preferred_bus,
      snap_i.cfg.forced_bus,
      snap_i.cfg.ping_pong,
      snap_i.cfg.tag_words,
      snap_i.cfg.log_success,
      snap_i.cfg.swap_toggle,
      snap_i.policy.triggers,
      snap_i.policy.alternate_first,
      snap_i.timing.failsafe,
      snap_i.timing.resp_max,
      snap_i.timing.resp_min
  };

  `EP_ASSERT(WordsInRange_A, decode_valid_q |-> (words_q <= WordCountW'(36)))
  `EP_ASSERT_KNOWN(ValidKnown_A, valid_o)

endmodule
