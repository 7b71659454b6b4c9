module rt_msg_observer
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
#(
    parameter int unsigned AgeW = 17,
    parameter int unsigned EndBound = 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic    [NumBuses-1:0] supersede_i,
    input  logic                   cmd_valid_i,
    input  rt_cmd_t                cmd_i,
    input  logic                   record_i,
    input  rt_end_t                record_end_i,
    input  logic    [NumBuses-1:0] shutdown_i,
    input  logic    [NumBuses-1:0] tx_p_i,
    input  logic    [NumBuses-1:0] tx_n_i,
    input  logic    [NumBuses-1:0] tx_inh_i,
    input  logic    [NumBuses-1:0] word_valid_i,
    input  logic    [NumBuses-1:0] sync_valid_i,
    input  logic    [NumBuses-1:0] hold_i,
    input  logic    [NumBuses-1:0] started_i,
    input  logic    [NumBuses-1:0] mid_parity_i,
    output logic                   one_bus_ok_o,
    output logic                   shutdown_ok_o,
    output logic                   stopped_ok_o,
    output logic                   record_ok_o,
    output logic                   ended_ok_o,
    output logic                   bound_ok_o,
    output logic                   open_o,
    output rt_cmd_t                open_cmd_o,
    output logic    [    AgeW-1:0] age_o,
    output logic                   dropped_o,
    output logic                   stopped_sending_o
);

  // transmitters
  logic [NumBuses-1:0] idle;
  logic [1:0] strobe_q;

  assign idle = tx_inh_i & ~tx_p_i & ~tx_n_i;
  assign one_bus_ok_o = tx_inh_i != '0;
  assign shutdown_ok_o = (~tx_inh_i & shutdown_i) == '0;
  assign stopped_ok_o = (strobe_q == '0) || (idle == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= {strobe_q[0], |supersede_i};
    end
  end

  // the validated command without its end yet
  logic open_q;
  rt_cmd_t open_cmd_q;
  command_t open_field;
  logic drop;

  assign open_field = command_t'(open_cmd_q.word);

  // a broadcast receive is dropped when its sender's transmit command follows on its bus
  assign drop = cmd_valid_i && cmd_i.sender_of_broadcast && open_q && open_cmd_q.broadcast &&
      !open_cmd_q.mode && !open_field.transmit && (open_cmd_q.bus == cmd_i.bus);

  assign record_ok_o = !record_i || (open_q && !drop && (record_end_i.command == open_cmd_q.word) &&
                                     (record_end_i.tag == open_cmd_q.tag) &&
                                     (record_end_i.bus == open_cmd_q.bus));
  assign ended_ok_o = !(cmd_valid_i && open_q) || record_i || drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_cmd_q <= '0;
    end else begin
      if (record_i || drop) begin
        open_q <= 1'b0;
      end
      if (cmd_valid_i) begin
        open_q <= 1'b1;
        open_cmd_q <= cmd_i;
      end
    end
  end

  // clocks since the open message's last word, sync, hold release, encoder
  // start or mid-parity on its bus, its validation or a command for this rt
  logic [AgeW-1:0] age_q;
  logic [NumBuses-1:0] hold_q;
  logic event_seen;
  logic bus;

  assign bus = open_cmd_q.bus;
  assign event_seen = word_valid_i[bus] || sync_valid_i[bus] || (hold_q[bus] && !hold_i[bus]) ||
      started_i[bus] || mid_parity_i[bus] || (|supersede_i);
  assign bound_ok_o = !open_q || (age_q <= AgeW'(EndBound));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q  <= '0;
      hold_q <= '0;
    end else begin
      hold_q <= hold_i;
      if (cmd_valid_i || !open_q || event_seen) begin
        age_q <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + AgeW'(1);
      end
    end
  end

  assign open_o = open_q;
  assign open_cmd_o = open_cmd_q;
  assign age_o = age_q;
  assign dropped_o = drop;
  assign stopped_sending_o = (|supersede_i) && (tx_inh_i != '1);

endmodule
