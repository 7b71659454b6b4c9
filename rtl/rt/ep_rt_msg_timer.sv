`include "ep_assert.svh"

module ep_rt_msg_timer
  import ep_common_pkg::*;
#(
    parameter int unsigned TimerW = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  chip_time_t              time_i,
    input  logic                    arm_i,
    input  logic       [TimerW-1:0] base_i,
    input  logic       [TimerW-1:0] offset_i,
    input  logic                    cancel_i,
    output logic                    fire_o
);

  logic armed_q;
  logic armed_d;
  logic [TimerW-1:0] count_q;
  logic [TimerW-1:0] count_d;
  logic pending_q;
  logic pending_d;
  logic [TimerW-1:0] base_q;
  logic [TimerW-1:0] offset_q;
  logic [TimerW-1:0] now_q;
  logic [TimerW-1:0] remaining;
  logic due;

  // the arming inputs are registered every cycle and summed a cycle later, so
  // the sum stays off the arming decision; the count is the clocks from the
  // cycle after that one to the target, and a target that has already passed
  // (top bit set, or all ones) fires at once
  assign remaining = base_q + offset_q - now_q - TimerW'(2);
  assign due = remaining[TimerW-1] || (&remaining[TimerW-2:0]);

  always_comb begin
    armed_d   = armed_q;
    count_d   = count_q;
    pending_d = 1'b0;
    if (armed_q) begin
      if (count_q == '0) begin
        armed_d = 1'b0;
      end else begin
        count_d = count_q - TimerW'(1);
      end
    end
    if (pending_q && !due) begin
      armed_d = 1'b1;
      count_d = remaining;
    end
    if (cancel_i) begin
      armed_d = 1'b0;
    end
    if (arm_i) begin
      armed_d   = 1'b0;
      pending_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      count_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      armed_q   <= armed_d;
      count_q   <= count_d;
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      offset_q <= '0;
      now_q <= '0;
    end else begin
      base_q <= base_i;
      offset_q <= offset_i;
      now_q <= time_i[TimerW-1:0];
    end
  end

  assign fire_o = (armed_q && (count_q == '0)) || (pending_q && due);

  // the upper time bits are not needed for targets this close
  logic unused_time;
  assign unused_time = ^time_i[TimeW-1:TimerW];

`ifndef SYNTHESIS
  `EP_ASSERT(FirePulse_A, fire_o && !arm_i |=> !fire_o)
  `EP_ASSERT(PendingAlone_A, pending_q |-> !armed_q)
  `EP_ASSERT_KNOWN(ControlKnown_A, {arm_i, cancel_i, fire_o})
  `EP_COVER(LateTarget_C, pending_q && due)
`endif

endmodule
