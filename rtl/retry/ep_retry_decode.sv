module ep_retry_decode
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic  [15:0] command1_i,
    input  logic  [15:0] command2_i,
    input  logic         rt_rt_i,
    input  logic         tag_words_i,
    output xfer_e        xfer_o,
    output logic         broadcast_o,
    output logic  [ 5:0] words_o,
    output logic         moves_data_o,
    output logic         receive_o,
    output logic  [ 4:0] rows_o,
    output logic         command_error_o,
    output logic         rt1_used_o,
    output logic         rt2_used_o
);

  localparam logic [4:0] ModeSubaddressLow = 5'd0;
  localparam logic [4:0] ModeSubaddressHigh = 5'd31;
  localparam int unsigned ModeDataBit = 4;

  command_t command1;
  command_t command2;
  logic mode1;
  logic mode2;
  logic broadcast1;
  logic [5:0] count;

  assign command1 = command_t'(command1_i);
  assign command2 = command_t'(command2_i);
  assign mode1 = (command1.subaddress == ModeSubaddressLow) ||
      (command1.subaddress == ModeSubaddressHigh);
  assign mode2 = (command2.subaddress == ModeSubaddressLow) ||
      (command2.subaddress == ModeSubaddressHigh);
  assign broadcast1 = command1.rt == rt_addr_t'(BroadcastRt);

  assign count = (command1.count == '0) ? 6'(MaxDataWords) : {1'b0, command1.count};

  // transfer type and command checks
  always_comb begin
    xfer_o = XFER_INVALID;
    broadcast_o = broadcast1;
    words_o = count;
    moves_data_o = 1'b1;
    receive_o = 1'b1;
    command_error_o = 1'b0;

    if (rt_rt_i) begin
      xfer_o = XFER_RT_RT;
      command_error_o = command1.transmit || !command2.transmit || mode1 || mode2 ||
          (command1.count != command2.count) || (command2.rt == rt_addr_t'(BroadcastRt)) ||
          (command1.rt == command2.rt);
    end else if (mode1 && !command1.count[ModeDataBit]) begin
      xfer_o = XFER_MODE;
      words_o = '0;
      moves_data_o = 1'b0;
      receive_o = 1'b0;
    end else if (mode1 && !command1.transmit) begin
      xfer_o = XFER_MODE_RX;
      words_o = 6'd1;
      receive_o = 1'b0;
    end else if (mode1) begin
      xfer_o = XFER_MODE_TX;
      words_o = 6'd1;
      command_error_o = broadcast1;
    end else if (!command1.transmit) begin
      xfer_o = XFER_BC_RT;
      receive_o = 1'b0;
    end else begin
      xfer_o = XFER_RT_BC;
      command_error_o = broadcast1;
    end
  end

  // buffer rows
  always_comb begin
    if (tag_words_i) begin
      rows_o = 5'((words_o + 6'd1) >> 1);
    end else begin
      rows_o = 5'((words_o + 6'd3) >> 2);
    end
  end

  // addressed terminals, which take health events and steer the bus choice
  assign rt1_used_o = !broadcast1;
  assign rt2_used_o = rt_rt_i;

endmodule
