`include "ep_assert.svh"

module ep_rt_msg_timer #(
    parameter  int unsigned TimerW  = 16,
    parameter  int unsigned Choices = 1,
    localparam int unsigned ChoiceW = (Choices > 1) ? $clog2(Choices) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           arm_i,
    input  logic [ChoiceW-1:0]             choice_i,
    input  logic [Choices-1:0][TimerW-1:0] count_i,
    input  logic                           cancel_i,
    output logic                           fire_o
);

  logic armed_q;
  logic armed_d;
  logic [TimerW-1:0] count_q;
  logic [TimerW-1:0] count_d;
  logic pending_q;
  logic pending_d;
  logic [ChoiceW-1:0] choice_q;
  logic [ChoiceW-1:0] choice_d;
  logic [Choices-1:0][TimerW-1:0] counts_q;
  logic [TimerW-1:0] chosen;
  logic due;

  // every offered count is registered and the choice is applied a cycle
  // later, so the sums stay off the arming decision; a count with its top bit
  // set, or all ones, is a target that has already passed, which fires at once
  assign chosen = counts_q[choice_q];
  assign due = chosen[TimerW-1] || (&chosen[TimerW-2:0]);

  always_comb begin
    armed_d   = armed_q;
    count_d   = count_q;
    pending_d = 1'b0;
    choice_d  = choice_q;
    if (armed_q) begin
      if (count_q == '0) begin
        armed_d = 1'b0;
      end else begin
        count_d = count_q - TimerW'(1);
      end
    end
    if (pending_q && !due) begin
      armed_d = 1'b1;
      count_d = chosen;
    end
    if (cancel_i) begin
      armed_d = 1'b0;
    end
    if (arm_i) begin
      armed_d   = 1'b0;
      pending_d = 1'b1;
      choice_d  = choice_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      count_q   <= '0;
      pending_q <= 1'b0;
      choice_q  <= '0;
      counts_q  <= '0;
    end else begin
      armed_q   <= armed_d;
      count_q   <= count_d;
      pending_q <= pending_d;
      choice_q  <= choice_d;
      counts_q  <= count_i;
    end
  end

  assign fire_o = (armed_q && (count_q == '0)) || (pending_q && due);

`ifndef SYNTHESIS
  `EP_ASSERT(FirePulse_A, fire_o && !arm_i |=> !fire_o)
  `EP_ASSERT(PendingAlone_A, pending_q |-> !armed_q)
  `EP_ASSERT(ChoiceInRange_A, arm_i |-> (int'(choice_i) < Choices))
  `EP_ASSERT_KNOWN(ControlKnown_A, {arm_i, cancel_i, fire_o})
  `EP_COVER(LateTarget_C, pending_q && due)
`endif

endmodule
