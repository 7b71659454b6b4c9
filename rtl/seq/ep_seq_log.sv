`include "ep_assert.svh"

module ep_seq_log
  import ep_pkg::*;
#(
    parameter int unsigned NumSlots = 3
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic   [NumSlots-1:0] post_valid_i,
    input  event_t [NumSlots-1:0] post_i,
    output logic                  event_valid_o,
    output event_t                event_o,
    input  logic                  event_ready_i
);

  // one slot per source, so sources that post in one cycle both keep their event
  logic [NumSlots-1:0] slot_valid_q;
  logic [NumSlots-1:0] slot_valid_d;
  event_t [NumSlots-1:0] slot_q;
  event_t [NumSlots-1:0] slot_d;
  logic out_valid_q;
  logic out_valid_d;
  event_t out_q;
  event_t out_d;

  logic load;
  logic [NumSlots-1:0] pick;

  assign load = !out_valid_q || event_ready_i;

  // lowest slot first
  always_comb begin
    pick = '0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (slot_valid_q[slot]) begin
        pick = '0;
        pick[slot] = 1'b1;
      end
    end
    if (!load) begin
      pick = '0;
    end
  end

  always_comb begin
    slot_valid_d = slot_valid_q & ~pick;
    slot_d = slot_q;
    out_valid_d = out_valid_q && !event_ready_i;
    out_d = out_q;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (pick[slot]) begin
        out_valid_d = 1'b1;
        out_d = slot_q[slot];
      end
      if (post_valid_i[slot] && !slot_valid_d[slot]) begin
        slot_valid_d[slot] = 1'b1;
        slot_d[slot] = post_i[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_q <= slot_d;
      out_valid_q <= out_valid_d;
      out_q <= out_d;
    end
  end

  assign event_valid_o = out_valid_q;
  assign event_o = out_q;

`ifndef SYNTHESIS
  `EP_ASSERT(NoEventLost_A, (post_valid_i & slot_valid_q & ~pick) == '0)
  `EP_ASSERT(EventStable_A, event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_o))
  `EP_ASSERT_KNOWN(EventValidKnown_A, event_valid_o)
  `EP_COVER(PostsMeet_C, !$onehot0(post_valid_i))
`endif

endmodule
