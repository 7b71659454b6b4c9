`include "ep_assert.svh"

module ep_seq_timer
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_seq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  window_time_t                now_i,
    input  logic         [TimeoutW-1:0] timeout_i,
    input  logic                        start_now_i,
    input  logic                        start_ref_i,
    input  window_time_t                ref_i,
    input  window_time_t [NumBuses-1:0] tag_i,
    output logic         [NumBuses-1:0] tag_late_o,
    output window_time_t                ref_o,
    output logic                        deadline_o,
    output logic                        decide_o
);

  // two slots, because the next window of an attempt can open before the
  // deadline of the previous one has been reached
  localparam int unsigned NumSlots = 2;

  window_time_t [NumSlots-1:0] deadline_q;
  window_time_t [NumSlots-1:0] deadline_d;
  logic [NumSlots-1:0] waiting_q;
  logic [NumSlots-1:0] waiting_d;
  logic current_q;
  logic current_d;
  window_time_t ref_q;
  window_time_t ref_d;
  logic confirm_active_q;
  logic confirm_active_d;
  logic [ConfirmW-1:0] confirm_q;
  logic [ConfirmW-1:0] confirm_d;

  logic start;
  logic next_slot;
  logic immediate;
  logic soon;
  window_time_t start_ref;
  window_time_t start_deadline;
  window_time_t [NumSlots-1:0] remaining;
  logic [NumSlots-1:0] due;
  logic [NumSlots-1:0] fire_q;
  logic [NumSlots-1:0] fire_d;

  assign start = start_now_i || start_ref_i;
  assign next_slot = !current_q;
  assign immediate = start_now_i && (timeout_i == '0);
  assign soon = start_now_i && (timeout_i == TimeoutW'(1));
  assign start_ref = start_now_i ? now_i : ref_i;
  assign start_deadline = start_ref + WindowW'(timeout_i);

  // deadline_o leaves a flop, from a compare made a cycle ahead, except for a
  // timeout of 0, whose deadline is the cycle of P itself
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    assign remaining[slot] = deadline_q[slot] - now_i;
    assign due[slot] = waiting_q[slot] &&
        (remaining[slot][WindowW-1] || (remaining[slot] <= WindowW'(1)));
  end

  assign deadline_o = (|fire_q) || immediate;

  // no-response decision DecConfirmDelay after the current deadline
  always_comb begin
    deadline_d = deadline_q;
    waiting_d = waiting_q & ~due;
    fire_d = due;
    current_d = current_q;
    ref_d = ref_q;
    confirm_active_d = confirm_active_q;
    confirm_d = confirm_q;

    if (confirm_active_q) begin
      if (confirm_q == '0) begin
        confirm_active_d = 1'b0;
      end else begin
        confirm_d = confirm_q - ConfirmW'(1);
      end
    end

    if (fire_q[current_q]) begin
      confirm_active_d = 1'b1;
      confirm_d = ConfirmW'(DecConfirmDelay - 1);
    end

    if (start) begin
      current_d = next_slot;
      ref_d = start_ref;
      deadline_d[next_slot] = start_deadline;
      waiting_d[next_slot] = !immediate && !soon;
      fire_d[next_slot] = soon;
      confirm_active_d = immediate;
      confirm_d = ConfirmW'(DecConfirmDelay - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_q <= '0;
      waiting_q <= '0;
      fire_q <= '0;
      current_q <= 1'b0;
      ref_q <= '0;
      confirm_active_q <= 1'b0;
      confirm_q <= '0;
    end else begin
      deadline_q <= deadline_d;
      waiting_q <= waiting_d;
      fire_q <= fire_d;
      current_q <= current_d;
      ref_q <= ref_d;
      confirm_active_q <= confirm_active_d;
      confirm_q <= confirm_d;
    end
  end

  // sync after the current deadline
  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    window_time_t margin;
    assign margin = deadline_q[current_q] - tag_i[bus];
    assign tag_late_o[bus] = margin[WindowW-1];
  end

  assign ref_o = ref_q;
  assign decide_o = confirm_active_q && (confirm_q == '0);

`ifndef SYNTHESIS
  logic [NumSlots-1:0] fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (start && (next_slot == 1'(slot))) begin
          fired_q[slot] <= 1'b0;
        end else if (fire_q[slot]) begin
          fired_q[slot] <= 1'b1;
        end
      end
    end
  end

  `EP_ASSERT(OneStart_A, !(start_now_i && start_ref_i))
  `EP_ASSERT(SlotFree_A, start |-> !waiting_q[next_slot] && !fire_q[next_slot])
  `EP_ASSERT(OneDeadlinePerWindow_A, (fire_q & fired_q) == '0)
  `EP_ASSERT(OneDeadlineAtOnce_A, $onehot0({fire_q, immediate}))
  `EP_ASSERT_KNOWN(DeadlineKnown_A, {deadline_o, decide_o})
  `EP_COVER(ImmediateDeadline_C, immediate)
  `EP_COVER(OverlappedWindows_C, start && (waiting_q != '0))
`endif

endmodule
