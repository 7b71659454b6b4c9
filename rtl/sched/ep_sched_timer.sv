module ep_sched_timer
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  chip_time_t                   time_i,
    input  logic                         sync_i,
    input  sched_cfg_t                   cfg_i,
    input  logic                         walk_ahead_i,
    input  logic       [MinorIndexW-1:0] walk_minor_i,
    output frame_t                       frame_o,
    output logic                         tick_o,
    output logic                         running_o,
    output epoch_t                       epoch_o,
    output logic       [ EpochCount-1:0] run_first_o,
    output logic       [MinorIndexW-1:0] minor_o,
    output offset_t                      minor_period_o
);

  `include "ep_assert.svh"

chip_time_t start_before_q;
  logic start_zero_q;
  logic start_reached_q;
  logic running_q;
  logic running_d;
  epoch_t epoch_q;
  epoch_t epoch_d;
  logic [EpochCount-1:0] run_first_q;
  logic [EpochCount-1:0] run_first_d;
  offset_t now_q;
  offset_t now_d;
  logic [MinorIndexW-1:0] minor_q;
  logic [MinorIndexW-1:0] minor_d;
  offset_t minor_period_q;
  offset_t minor_period_d;
  logic tick;

  // start time compare against START_TIME - 1 formed a cycle earlier, so that
  // start_reached_q holds chip time >= START_TIME for the current cycle with
  // only a comparator behind the chip time input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_before_q <= '0;
      start_zero_q <= 1'b1;
      start_reached_q <= 1'b0;
    end else begin
      start_before_q <= cfg_i.start_time - TimeW'(1);
      start_zero_q <= (cfg_i.start_time == '0);
      start_reached_q <= start_zero_q || (time_i >= start_before_q);
    end
  end

  assign tick = sync_i && cfg_i.enable && (running_q || start_reached_q);

  always_comb begin
    running_d = cfg_i.enable && (running_q || tick);
    epoch_d = epoch_q;
    now_d = (now_q == '1) ? now_q : now_q + OffsetW'(1);
    minor_d = minor_q;
    minor_period_d = running_q ? minor_period_q : cfg_i.minor_period;
    run_first_d = run_first_q;

    if (tick) begin
      epoch_d = epoch_q + EpochW'(1);
      now_d = '0;
      run_first_d[epoch_d] = !running_q;
      minor_period_d = cfg_i.minor_period;
      if (walk_ahead_i) begin
        minor_d = walk_minor_i;
      end else if (!running_q) begin
        minor_d = '0;
      end else begin
        minor_d = next_minor(minor_q, cfg_i.minor_count);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      epoch_q <= '0;
      run_first_q <= '0;
      now_q <= '0;
      minor_q <= '0;
      minor_period_q <= '0;
    end else begin
      running_q <= running_d;
      epoch_q <= epoch_d;
      run_first_q <= run_first_d;
      now_q <= now_d;
      minor_q <= minor_d;
      minor_period_q <= minor_period_d;
    end
  end

  assign frame_o = '{tick: tick, running: running_q, frame: epoch_q[FrameSeqW-1:0], now: now_q};
  assign tick_o = tick;
  assign running_o = running_q;
  assign epoch_o = epoch_q;
  assign run_first_o = run_first_q;
  assign minor_o = minor_q;
  assign minor_period_o = minor_period_q;

  // the rest of the configuration is read elsewhere
  logic unused;
  assign unused = ^{cfg_i.aper_enable};

  `EP_ASSERT(StartReachedExact_A, rst_ni ##1 $stable(cfg_i.start_time) ##1 $stable(cfg_i.start_time)
                                  |-> start_reached_q == (time_i >= cfg_i.start_time))
  `EP_ASSERT(TickNeedsEnable_A, tick |-> cfg_i.enable)
  `EP_ASSERT(NowMonotonic_A, !tick && rst_ni |=> (now_q == '1) || (now_q == $past(now_q)
                             + OffsetW'(1)))
  `EP_ASSERT(NowZeroAfterTick_A, tick |=> (now_q == '0))
  `EP_ASSERT(EpochStepsAtTick_A, tick |=> (epoch_q == $past(epoch_q) + EpochW'(1)))
  `EP_ASSERT(EpochHeldOtherwise_A, !tick |=> $stable(epoch_q))
  `EP_ASSERT(RunningNeedsEnable_A, running_q |-> $past(cfg_i.enable))
  `EP_ASSERT_KNOWN(FrameKnown_A, frame_o)
  `EP_COVER(FirstTick_C, tick && !running_q)
  `EP_COVER(StopWhileRunning_C, running_q && !cfg_i.enable)

endmodule
