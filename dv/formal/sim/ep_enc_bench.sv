module ep_enc_bench
  import ep_common_pkg::*;
  import ep_pkg::*;
#(
    parameter int unsigned FramePeriod = 3000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] starts_o,
    output logic [31:0] trips_o,
    output logic [31:0] aborts_o,
    output logic [31:0] held_o,
    output logic [31:0] tick_starts_o
);

  typedef enum logic [2:0] {
    DRIVE_IDLE,
    DRIVE_FIRST,
    DRIVE_WAIT,
    DRIVE_ABORTED,
    DRIVE_STREAM,
    DRIVE_DRAIN
  } drive_e;

  frame_t frame;
  timing_t timing;
  logic word_valid;
  tx_word_t word;
  logic word_first;
  target_t target;
  logic word_ready;
  logic abort;
  logic hold;
  logic gap_restart;
  logic gap_restart_rx;
  logic started;
  logic end_pulse;
  logic failsafe_trip;
  logic armed;
  logic checked;

  // frame time base
  int unsigned frame_clock;

  always @(posedge clk_i) begin
    if (frame_clock == FramePeriod - 1) begin
      frame_clock <= 0;
      frame.frame <= frame.frame + 1'b1;
      frame.now   <= '0;
    end else begin
      frame_clock <= frame_clock + 1;
      frame.now   <= frame.now + 1'b1;
    end
  end

  assign frame.tick = (frame_clock == FramePeriod - 1);
  assign frame.running = 1'b1;

  // word source
  drive_e state;
  int unsigned delay;
  int unsigned words_left;
  logic endless;
  int unsigned hold_left;
  int unsigned offset;
  logic short_failsafe;
  logic deadline;

  initial begin
    frame_clock = 0;
    frame.frame = '0;
    frame.now = '0;
    state = DRIVE_IDLE;
    delay = 0;
    words_left = 0;
    endless = 1'b0;
    hold_left = 0;
    word_valid = 1'b0;
    word_first = 1'b0;
    word = '0;
    target = '0;
    timing = '0;
    abort = 1'b0;
    hold = 1'b0;
    gap_restart_rx = 1'b0;
    deadline = 1'b0;
  end

  always @(posedge clk_i) begin
    abort <= 1'b0;
    if (!checked) begin
      state <= DRIVE_IDLE;
      word_valid <= 1'b0;
      word_first <= 1'b0;
    end else begin
      case (state)
        DRIVE_IDLE: begin
          if (delay != 0) begin
            delay <= delay - 1;
          end else begin
            word_valid <= 1'b1;
            word_first <= 1'b1;
            word.sync  <= SYNC_CMD;
            word.data  <= 16'($urandom);
            offset = ($urandom_range(7) == 0) ? FramePeriod : $urandom_range(FramePeriod - 1);
            short_failsafe = ($urandom_range(2) == 0);
            target.asap <= ($urandom_range(1) == 0);
            target.frame <= frame.frame + FrameSeqW'(offset <= frame.now);
            target.offset <= OffsetW'(offset);
            timing.gap <= ($urandom_range(
                3
            ) == 0) ? GapW'($urandom_range(
                8
            )) : GapW'($urandom_range(
                300, MinGap
            ));
            timing.failsafe <= short_failsafe ? FailsafeW'($urandom_range(
                3000, 200
            )) : FailsafeW'(MinFailsafe);
            words_left <= $urandom_range(3);
            endless <= short_failsafe && ($urandom_range(3) == 0);
            state <= DRIVE_FIRST;
          end
        end
        DRIVE_FIRST: begin
          if (word_ready) begin
            word_valid <= 1'b0;
            word_first <= 1'b0;
            state <= DRIVE_WAIT;
          end
        end
        DRIVE_WAIT: begin
          if (started) begin
            state <= DRIVE_STREAM;
          end else if ($urandom_range(3999) == 0) begin
            abort <= 1'b1;
            state <= DRIVE_ABORTED;
          end
        end
        DRIVE_ABORTED: begin
          state <= started ? DRIVE_STREAM : DRIVE_IDLE;
          delay <= $urandom_range(200);
        end
        DRIVE_STREAM: begin
          if (end_pulse || failsafe_trip) begin
            word_valid <= 1'b0;
            state <= DRIVE_IDLE;
            delay <= $urandom_range(200);
          end else if (!word_valid || word_ready) begin
            if (endless || (words_left != 0)) begin
              word_valid <= 1'b1;
              word.sync  <= SYNC_DATA;
              word.data  <= 16'($urandom);
              words_left <= (words_left != 0) ? words_left - 1 : 0;
            end else begin
              // sometimes the next message is armed while this one still runs
              word_valid <= 1'b0;
              state <= ($urandom_range(3) == 0) ? DRIVE_IDLE : DRIVE_DRAIN;
              delay <= 0;
            end
          end
        end
        DRIVE_DRAIN: begin
          if (end_pulse || failsafe_trip) begin
            state <= DRIVE_IDLE;
            delay <= $urandom_range(200);
          end
        end
        default: state <= DRIVE_IDLE;
      endcase
    end

    // start holds, deadlines and receive ends
    if (hold_left != 0) begin
      hold_left <= hold_left - 1;
    end else if ($urandom_range(499) == 0) begin
      hold_left <= $urandom_range(150, 1);
    end
    hold <= (hold_left != 0);
    gap_restart_rx <= ($urandom_range(999) == 0);
    deadline <= ($urandom_range(1999) == 0);
  end

  assign gap_restart = end_pulse || failsafe_trip || deadline;

  ep_enc_formal u_harness (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .frame_i         (frame),
      .timing_i        (timing),
      .word_valid_i    (word_valid),
      .word_i          (word),
      .word_first_i    (word_first),
      .target_i        (target),
      .abort_i         (abort),
      .hold_i          (hold),
      .gap_restart_i   (gap_restart),
      .gap_restart_rx_i(gap_restart_rx),
      .word_ready_o    (word_ready),
      .started_o       (started),
      .end_o           (end_pulse),
      .failsafe_trip_o (failsafe_trip),
      .armed_o         (armed),
      .checked_o       (checked)
  );

  // what the run reached
  logic [1:0] hold_history;

  initial begin
    starts_o = '0;
    trips_o = '0;
    aborts_o = '0;
    held_o = '0;
    tick_starts_o = '0;
    hold_history = '0;
  end

  always @(posedge clk_i) begin
    hold_history <= {hold_history[0], hold};
    if (checked) begin
      if (started) begin
        starts_o <= starts_o + 1;
      end
      if (failsafe_trip) begin
        trips_o <= trips_o + 1;
      end
      if (abort && armed && !started) begin
        aborts_o <= aborts_o + 1;
      end
      if (started && !target.asap && (target.offset == OffsetW'(FramePeriod)) &&
          (frame.now == '0)) begin
        tick_starts_o <= tick_starts_o + 1;
      end
      if (started && (hold_history == 2'b10)) begin
        held_o <= held_o + 1;
      end
    end
  end

endmodule
