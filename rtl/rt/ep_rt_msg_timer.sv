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
  logic [TimerW-1:0] remaining;

  // clocks from the cycle after arming to the target cycle; a target that has
  // already passed fires at once
  assign remaining = base_i + offset_i - time_i[TimerW-1:0] - TimerW'(1);

  always_comb begin
    armed_d = armed_q;
    count_d = count_q;
    if (armed_q) begin
      if (count_q == '0) begin
        armed_d = 1'b0;
      end else begin
        count_d = count_q - TimerW'(1);
      end
    end
    if (cancel_i) begin
      armed_d = 1'b0;
    end
    if (arm_i) begin
      armed_d = 1'b1;
      count_d = remaining[TimerW-1] ? '0 : remaining;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      count_q <= '0;
    end else begin
      armed_q <= armed_d;
      count_q <= count_d;
    end
  end

  assign fire_o = armed_q && (count_q == '0);

  // the upper time bits are not needed for targets this close
  logic unused_time;
  assign unused_time = ^time_i[TimeW-1:TimerW];

`ifndef SYNTHESIS
  `EP_ASSERT(FirePulse_A, fire_o && !arm_i |=> !fire_o)
  `EP_ASSERT_KNOWN(ControlKnown_A, {arm_i, cancel_i, fire_o})
  `EP_COVER(LateTarget_C, arm_i && remaining[TimerW-1])
`endif

endmodule
