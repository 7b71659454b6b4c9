module ep_host_pingpong
  import ep_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  desc_index_t lookup_index_i,
    output pp_state_t   lookup_state_o,
    input  desc_index_t end_index_i,
    output pp_state_t   end_state_o,
    input  logic        end_write_i,
    input  logic        end_current_i,
    input  logic        end_applied_i,
    input  logic        toggle_write_i,
    input  desc_index_t toggle_index_i,
    input  logic        toggle_value_i
);

  `include "ep_assert.svh"

  logic [NumDescs-1:0] current_q;
  logic [NumDescs-1:0] applied_q;
  logic [NumDescs-1:0] toggle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      applied_q <= '0;
      toggle_q  <= '0;
    end else begin
      if (end_write_i) begin
        current_q[end_index_i] <= end_current_i;
        applied_q[end_index_i] <= end_applied_i;
      end
      if (toggle_write_i) begin
        toggle_q[toggle_index_i] <= toggle_value_i;
      end
    end
  end

  assign lookup_state_o.swap_toggle    = toggle_q[lookup_index_i];
  assign lookup_state_o.swap_applied   = applied_q[lookup_index_i];
  assign lookup_state_o.current_buffer = current_q[lookup_index_i];

  assign end_state_o.swap_toggle       = toggle_q[end_index_i];
  assign end_state_o.swap_applied      = applied_q[end_index_i];
  assign end_state_o.current_buffer    = current_q[end_index_i];

  `EP_ASSERT(EndWriteKnown_A, end_write_i |-> !$isunknown
                              ({end_index_i, end_current_i, end_applied_i}))
  `EP_ASSERT(ToggleWriteKnown_A, toggle_write_i |-> !$isunknown({toggle_index_i, toggle_value_i}))

endmodule
