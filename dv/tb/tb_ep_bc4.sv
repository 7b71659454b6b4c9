`timescale 1ns / 1ps

module tb_ep_bc4
  import ep_common_pkg::*;
#(
    parameter int unsigned XcvrDelayPs = 50_000
) ();

  logic rst_n;

  // clock, the two halves sum to 15.625 ns at 1 ps precision
  logic clk;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #0.001 rst_n = 1'b0;
  end

  always begin
    #7.813 clk = 1'b1;
    #7.812 clk = 1'b0;
  end

  // assertions on after the first reset
  tb_ep_assert_enable u_assert_enable (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // chip time base shared by the four blocks
  chip_time_t chip_time;
  chip_time_t time_start;
  logic time_load;

  initial begin
    chip_time  = '0;
    time_start = '0;
    time_load  = 1'b0;
  end

  always @(posedge clk) begin
    chip_time <= time_load ? time_start : chip_time + 1'b1;
  end

  // shared minor-frame sync generator
  chip_time_t sync_first;
  logic [31:0] sync_period;
  logic sync_enable;
  logic sync_load;
  chip_time_t sync_next;
  logic sync;
  logic [31:0] tick_count;

  initial begin
    sync_first  = '0;
    sync_period = 32'd64000;
    sync_enable = 1'b0;
    sync_load   = 1'b0;
    sync_next   = '0;
    tick_count  = '0;
  end

  assign sync = sync_enable && !sync_load && chip_time == sync_next;

  always @(posedge clk) begin
    if (sync_load) begin
      sync_next <= sync_first;
    end else if (sync) begin
      sync_next  <= sync_next + chip_time_t'(sync_period);
      tick_count <= tick_count + 1;
    end
  end

  // four blocks, each with its own buses and host port
  tb_ep_bc_lane #(
      .XcvrDelayPs(XcvrDelayPs)
  ) u_lane0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .chip_time(chip_time),
      .sync     (sync)
  );

  tb_ep_bc_lane #(
      .XcvrDelayPs(XcvrDelayPs)
  ) u_lane1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .chip_time(chip_time),
      .sync     (sync)
  );

  tb_ep_bc_lane #(
      .XcvrDelayPs(XcvrDelayPs)
  ) u_lane2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .chip_time(chip_time),
      .sync     (sync)
  );

  tb_ep_bc_lane #(
      .XcvrDelayPs(XcvrDelayPs)
  ) u_lane3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .chip_time(chip_time),
      .sync     (sync)
  );

endmodule
