module ep_aper_observer
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         push_valid_i,
    input  logic                         push_ready_i,
    input  desc_index_t                  push_index_i,
    input  logic                         flush_i,
    input  logic                         head_take_i,
    input  logic                         head_fly_i,
    input  logic                         head_pop_i,
    input  logic                         head_return_i,
    input  logic                         head_flushed_i,
    input  offer_e                       head_kind_i,
    input  logic                         pick_i,
    output logic                         offered_o,
    output logic                         flight_o,
    output logic        [AperPlaceW-1:0] count_o,
    output logic        [AperCountW-1:0] queued_o,
    output logic                         tracking_o,
    output logic        [AperPlaceW-1:0] ahead_o,
    output desc_index_t                  index_o,
    output logic                         flushed_o
);

  logic push;
  logic offered_q;
  logic flight_q;
  logic [AperPlaceW-1:0] count_q;
  logic [AperCountW-1:0] queued_q;
  logic [AperCountW-1:0] queued_kept;
  logic spared;
  logic head_kept;
  logic tracking_q;
  logic [AperPlaceW-1:0] ahead_q;
  desc_index_t index_q;
  logic flushed_q;
  logic at_head;

  assign push = push_valid_i && push_ready_i;

  // entries not yet ended by a flush; a flush spares the head in flight and
  // a head that has already failed
  assign spared = flight_q || (head_kind_i == OFFER_FAIL);
  assign head_kept = !head_flushed_i && (!flush_i || spared);
  assign queued_kept = flush_i ? AperCountW'(spared && !head_flushed_i) : queued_q;
  assign at_head = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
      flight_q <= 1'b0;
      count_q <= '0;
      queued_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
      index_q <= '0;
      flushed_q <= 1'b0;
    end else begin
      // head offered to the retry engine, then accepted
      if (head_take_i) begin
        offered_q <= 1'b1;
      end else if (head_fly_i || head_pop_i) begin
        offered_q <= 1'b0;
      end
      if (head_fly_i) begin
        flight_q <= 1'b1;
      end else if (head_pop_i || head_return_i) begin
        flight_q <= 1'b0;
      end

      count_q  <= count_q + AperPlaceW'(push) - AperPlaceW'(head_pop_i);
      queued_q <= queued_kept + AperCountW'(push) - AperCountW'(head_pop_i && head_kept);

      // one entry followed from its push to its pop
      if (tracking_q) begin
        if (head_pop_i) begin
          tracking_q <= !at_head;
          ahead_q <= ahead_q - AperPlaceW'(!at_head);
        end
        if (flush_i && !(at_head && spared)) begin
          flushed_q <= 1'b1;
        end
      end else if (push && pick_i) begin
        tracking_q <= 1'b1;
        ahead_q <= count_q - AperPlaceW'(head_pop_i);
        index_q <= push_index_i;
        flushed_q <= 1'b0;
      end
    end
  end

  assign offered_o = offered_q;
  assign flight_o = flight_q;
  assign count_o = count_q;
  assign queued_o = queued_q;
  assign tracking_o = tracking_q;
  assign ahead_o = ahead_q;
  assign index_o = index_q;
  assign flushed_o = flushed_q;

endmodule
