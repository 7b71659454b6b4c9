`include "ep_assert.svh"

module ep_lockstep_replay
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  core_in_t a_i,
    output core_in_t b_o
);

  core_in_t [Stagger-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= a_i;
      for (int unsigned i = 1; i < Stagger; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign b_o = stage_q[Stagger-1];

`ifndef SYNTHESIS
  // clocks since reset, up to the depth of the chain
  int unsigned filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 0;
    end else if (filled_q < Stagger) begin
      filled_q <= filled_q + 1;
    end
  end

  `EP_ASSERT(ResetValue_A, filled_q < Stagger |-> b_o == '0)
  `EP_ASSERT(Replay_A, filled_q >= Stagger |-> b_o == $past(a_i, Stagger))
  `EP_ASSERT_KNOWN(ControlKnown_A, {b_o.rst_n, b_o.halt_req, b_o.instr_gnt, b_o.data_gnt})
`endif

endmodule
