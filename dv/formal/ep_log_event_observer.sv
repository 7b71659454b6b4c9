module ep_log_event_observer
  import ep_common_pkg::*;
  import ep_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           accept_i,
    input  event_t                         event_i,
    input  chip_time_t                     time_i,
    input  logic                           pop_i,
    input  logic                           drop_i,
    input  logic                           clear_overflow_i,
    input  logic       [ LogOverflowW-1:0] overflow_i,
    input  logic                           pick_i,
    output logic       [  $clog2(Depth):0] count_o,
    output logic                           tracking_o,
    output logic       [$clog2(Depth)-1:0] ahead_o,
    output event_t                         event_o,
    output chip_time_t                     tag_o,
    output logic                           drop_counted_o
);

  localparam int unsigned CountW = $clog2(Depth) + 1;

  logic [CountW-1:0] count_q;
  logic tracking_q;
  logic [CountW-2:0] ahead_q;
  event_t event_q;
  chip_time_t tag_q;
  logic at_head;
  logic drop_q;
  logic clear_q;
  logic [LogOverflowW-1:0] overflow_q;

  assign at_head = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
      event_q <= '0;
      tag_q <= '0;
      drop_q <= 1'b0;
      clear_q <= 1'b0;
      overflow_q <= '0;
    end else begin
      count_q <= count_q + CountW'(accept_i) - CountW'(pop_i);

      // one event followed from its acceptance to its rows or its drop
      if (tracking_q) begin
        if (pop_i) begin
          tracking_q <= !at_head;
          ahead_q <= ahead_q - (CountW - 1)'(!at_head);
        end
      end else if (accept_i && pick_i) begin
        tracking_q <= 1'b1;
        ahead_q <= (CountW - 1)'(count_q - CountW'(pop_i));
        event_q <= event_i;
        tag_q <= time_i;
      end

      drop_q <= drop_i;
      clear_q <= clear_overflow_i;
      overflow_q <= overflow_i;
    end
  end

  // a drop counts once in LOG_OVERFLOW, which saturates and restarts from a
  // clear
  always_comb begin
    drop_counted_o = 1'b1;
    if (drop_q) begin
      drop_counted_o = clear_q ? (overflow_i == LogOverflowW'(1)) :
          (overflow_i == ((overflow_q == '1) ? overflow_q : overflow_q + 1'b1));
    end
  end

  assign count_o = count_q;
  assign tracking_o = tracking_q;
  assign ahead_o = ahead_q;
  assign event_o = event_q;
  assign tag_o = tag_q;

endmodule
