module ep_sched_timer_miter
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input chip_time_t                   time_i,
    input logic                         sync_i,
    input sched_cfg_t                   cfg_i,
    input logic                         walk_ahead_i,
    input logic       [MinorIndexW-1:0] walk_minor_i
);

  typedef struct packed {
    frame_t                 frame;
    logic                   tick;
    logic                   running;
    epoch_t                 epoch;
    epoch_t                 first_epoch;
    logic                   first_valid;
    logic [MinorIndexW-1:0] minor;
    offset_t                minor_period;
  } timer_out_t;

  timer_out_t gold;
  timer_out_t gate;
  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  ep_sched_timer_gold u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .sync_i        (sync_i),
      .cfg_i         (cfg_i),
      .walk_ahead_i  (walk_ahead_i),
      .walk_minor_i  (walk_minor_i),
      .frame_o       (gold.frame),
      .tick_o        (gold.tick),
      .running_o     (gold.running),
      .epoch_o       (gold.epoch),
      .first_epoch_o (gold.first_epoch),
      .first_valid_o (gold.first_valid),
      .minor_o       (gold.minor),
      .minor_period_o(gold.minor_period)
  );

  ep_sched_timer_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .sync_i        (sync_i),
      .cfg_i         (cfg_i),
      .walk_ahead_i  (walk_ahead_i),
      .walk_minor_i  (walk_minor_i),
      .frame_o       (gate.frame),
      .tick_o        (gate.tick),
      .running_o     (gate.running),
      .epoch_o       (gate.epoch),
      .first_epoch_o (gate.first_epoch),
      .first_valid_o (gate.first_valid),
      .minor_o       (gate.minor),
      .minor_period_o(gate.minor_period)
  );

  // every output in every cycle, reset cycles included
  always_comb begin
    if (powered) begin
      assert (gold == gate);
    end
  end

endmodule
