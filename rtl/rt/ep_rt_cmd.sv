`include "ep_assert.svh"

module ep_rt_cmd
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  rt_cfg_t                   cfg_i,
    input  logic       [NumBuses-1:0] dec_word_valid_i,
    input  rx_word_t   [NumBuses-1:0] dec_word_i,
    output logic       [NumBuses-1:0] supersede_o,
    output logic                      cmd_valid_o,
    output rt_cmd_t                   cmd_o,
    output logic                      second_valid_o,
    output rt_second_t                second_o,
    output ram_req_t                  ram_req_o,
    input  ram_rsp_t                  ram_rsp_i
);

  localparam int unsigned BusW = $clog2(NumBuses);
  localparam int unsigned BitIndexW = $clog2(RamDataW);
  localparam logic [4:0] ModeSubaddressLow = 5'd0;
  localparam logic [4:0] ModeSubaddressHigh = 5'd31;
  localparam logic [4:0] FirstDataModeCode = 5'd16;

  typedef logic [IllegalIndexW-1:0] illegal_index_t;

  // command word fields of both buses
  command_t [NumBuses-1:0] field;
  logic [NumBuses-1:0] clean;
  logic [NumBuses-1:0] own;
  logic [NumBuses-1:0] broadcast;
  logic [NumBuses-1:0] mode;
  logic [NumBuses-1:0] mine;
  logic [NumBuses-1:0] second_word;
  logic [NumBuses-1:0] sender;
  logic [NumBuses-1:0] receive_before_q;
  logic [NumBuses-1:0] receive_before_d;
  logic [NumBuses-1:0] broadcast_receive_before_q;
  logic [NumBuses-1:0] broadcast_receive_before_d;

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    assign field[bus] = command_t'(dec_word_i[bus].data);
    assign clean[bus] = dec_word_valid_i[bus] && cfg_i.enable &&
        (dec_word_i[bus].sync == SYNC_CMD) && !dec_word_i[bus].err_manchester &&
        !dec_word_i[bus].err_parity && !dec_word_i[bus].err_bit_count;
    assign own[bus] = (field[bus].rt == cfg_i.address);
    assign broadcast[bus] = (field[bus].rt == rt_addr_t'(BroadcastRt)) && cfg_i.broadcast_enable;
    assign mode[bus] = (field[bus].subaddress == ModeSubaddressLow) ||
        (field[bus].subaddress == ModeSubaddressHigh);
    assign mine[bus] = clean[bus] && (own[bus] || broadcast[bus]);

    // rt-rt: the previous word on this bus was a receive command for this rt
    assign second_word[bus] = clean[bus] && dec_word_i[bus].contiguous && receive_before_q[bus] &&
        field[bus].transmit && !own[bus] && (field[bus].rt != rt_addr_t'(BroadcastRt)) &&
        !mode[bus];
    assign sender[bus] = mine[bus] && own[bus] && field[bus].transmit &&
        dec_word_i[bus].contiguous && broadcast_receive_before_q[bus];

    always_comb begin
      receive_before_d[bus] = receive_before_q[bus];
      broadcast_receive_before_d[bus] = broadcast_receive_before_q[bus];
      if (dec_word_valid_i[bus]) begin
        receive_before_d[bus] = mine[bus] && !field[bus].transmit && !mode[bus];
        broadcast_receive_before_d[bus] = mine[bus] && !own[bus] && !field[bus].transmit &&
            !mode[bus];
      end
      if (!cfg_i.enable) begin
        receive_before_d[bus] = 1'b0;
        broadcast_receive_before_d[bus] = 1'b0;
      end
    end
  end

  // supersede strobe, straight from the decoder word
  assign supersede_o = mine;

  // second command of an rt-rt transfer; bus B wins, as its command would
  always_comb begin
    second_valid_o = 1'b0;
    second_o = '0;
    for (int bus = 0; bus < NumBuses; bus++) begin
      if (second_word[bus]) begin
        second_valid_o = 1'b1;
        second_o.bus   = BusW'(bus);
        second_o.word  = dec_word_i[bus].data;
        second_o.tag   = dec_word_i[bus].tag;
      end
    end
  end

  // one waiting command a bus, served oldest first
  logic [NumBuses-1:0] slot_valid_q;
  logic [NumBuses-1:0] slot_valid_d;
  logic [NumBuses-1:0][15:0] slot_word_q;
  chip_time_t [NumBuses-1:0] slot_tag_q;
  logic [NumBuses-1:0] slot_sender_q;
  logic older_q;
  logic older_d;

  // look-up of the served command
  rt_cmd_state_e state_q;
  rt_cmd_state_e state_d;
  logic serve_bus_q;
  logic serve_bus_d;
  logic [1:0] reads_q;
  logic [1:0] reads_d;
  logic table_seen_q;
  logic table_seen_d;
  logic table_bit_q;
  logic table_bit_d;
  rt_desc_cfg_t desc_q;
  rt_desc_cfg_t desc_d;
  logic cmd_valid_q;
  logic cmd_valid_d;
  rt_cmd_t cmd_q;
  rt_cmd_t cmd_d;

  logic pick;
  logic serve_done;
  command_t serve_field;
  logic serve_mode;
  logic serve_broadcast;
  illegal_index_t serve_index;
  logic forbidden;
  logic table_bit;

  assign pick = (&slot_valid_q) ? older_q : slot_valid_q[1];

  always_comb begin
    slot_valid_d = slot_valid_q;
    older_d = older_q;
    if (serve_done) begin
      slot_valid_d[serve_bus_q] = 1'b0;
    end
    for (int bus = 0; bus < NumBuses; bus++) begin
      if (mine[bus]) begin
        slot_valid_d[bus] = 1'b1;
      end
    end

    // same-cycle commands take bus A first
    if (&mine) begin
      older_d = 1'b0;
    end else if (mine[0] && slot_valid_d[1]) begin
      older_d = 1'b1;
    end else if (mine[1] && slot_valid_d[0]) begin
      older_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      older_q <= 1'b0;
      receive_before_q <= '0;
      broadcast_receive_before_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      older_q <= older_d;
      receive_before_q <= receive_before_d;
      broadcast_receive_before_q <= broadcast_receive_before_d;
    end
  end

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_word_q[bus] <= '0;
        slot_tag_q[bus] <= '0;
        slot_sender_q[bus] <= 1'b0;
      end else if (mine[bus]) begin
        slot_word_q[bus] <= dec_word_i[bus].data;
        slot_tag_q[bus] <= dec_word_i[bus].tag;
        slot_sender_q[bus] <= sender[bus];
      end
    end
  end

  // fields of the served command
  assign serve_field = command_t'(slot_word_q[serve_bus_q]);
  assign serve_mode = (serve_field.subaddress == ModeSubaddressLow) ||
      (serve_field.subaddress == ModeSubaddressHigh);
  assign serve_broadcast = (serve_field.rt == rt_addr_t'(BroadcastRt));
  assign serve_index = {
    serve_broadcast, serve_field.transmit, serve_field.subaddress, serve_field.count
  };

  // table row, then the descriptor's configuration row for a subaddress
  always_comb begin
    ram_req_o = '0;
    ram_req_o.req = (state_q == CMD_TABLE) || (state_q == CMD_DESC);
    if (state_q == CMD_TABLE) begin
      ram_req_o.addr = ram_addr_t'(IllegalRowBase) + ram_addr_t'(serve_index[IllegalIndexW-1:6]);
    end else begin
      ram_req_o.addr = ram_addr_t'(RtDescRowBase) +
          ram_addr_t'({serve_field.transmit, serve_field.subaddress, 1'b0});
    end
  end

  assign table_bit  = ram_rsp_i.rdata[serve_index[BitIndexW-1:0]];
  assign serve_done = (state_q == CMD_WAIT) && (reads_d == '0);

  always_comb begin
    state_d = state_q;
    serve_bus_d = serve_bus_q;
    reads_d = reads_q;
    table_seen_d = table_seen_q;
    table_bit_d = table_bit_q;
    desc_d = desc_q;

    if (ram_rsp_i.gnt) begin
      reads_d = reads_d + 2'd1;
    end
    if (ram_rsp_i.rvalid) begin
      reads_d = reads_d - 2'd1;
      if (!table_seen_q) begin
        table_seen_d = 1'b1;
        table_bit_d  = table_bit;
      end else begin
        desc_d = rt_desc_cfg_t'(ram_rsp_i.rdata);
      end
    end

    unique case (state_q)
      CMD_IDLE: begin
        if (|slot_valid_q) begin
          state_d = CMD_TABLE;
          serve_bus_d = pick;
          table_seen_d = 1'b0;
          desc_d = '0;
        end
      end
      CMD_TABLE: begin
        if (ram_rsp_i.gnt) begin
          state_d = serve_mode ? CMD_WAIT : CMD_DESC;
        end
      end
      CMD_DESC: begin
        if (ram_rsp_i.gnt) begin
          state_d = CMD_WAIT;
        end
      end
      CMD_WAIT: begin
        if (reads_d == '0) begin
          state_d = CMD_IDLE;
        end
      end
      default: begin
        state_d = CMD_IDLE;
      end
    endcase
  end

  // forms the standard forbids
  always_comb begin
    forbidden = 1'b0;
    if (serve_mode) begin
      unique case (serve_field.count)
        ModeDynamicBusControl, ModeTransmitStatus, ModeVectorWord, ModeLastCommand, ModeBitWord: begin
          forbidden = !serve_field.transmit || serve_broadcast;
        end
        ModeSyncData, ModeSelectedShutdown, ModeSelectedOverride: begin
          forbidden = serve_field.transmit;
        end
        default: begin
          forbidden = !serve_field.transmit && (serve_field.count < FirstDataModeCode);
        end
      endcase
    end else begin
      forbidden = serve_broadcast && serve_field.transmit;
    end
  end

  // validated command
  always_comb begin
    cmd_d = cmd_q;
    cmd_valid_d = 1'b0;
    if (serve_done) begin
      cmd_valid_d = 1'b1;
      cmd_d.bus = serve_bus_q;
      cmd_d.word = slot_word_q[serve_bus_q];
      cmd_d.tag = slot_tag_q[serve_bus_q];
      cmd_d.broadcast = serve_broadcast;
      cmd_d.mode = serve_mode;
      cmd_d.legal = !forbidden && !table_bit_d;
      if (serve_mode) begin
        cmd_d.words = serve_field.count[4] ? word_count_t'(1) : word_count_t'(0);
      end else begin
        cmd_d.words = (serve_field.count == '0) ? word_count_t'(MaxDataWords) :
            word_count_t'(serve_field.count);
      end
      cmd_d.sender_of_broadcast = slot_sender_q[serve_bus_q];
      cmd_d.log_success = !serve_mode && desc_d.log_success;
      cmd_d.irq = !serve_mode && desc_d.irq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CMD_IDLE;
      serve_bus_q <= 1'b0;
      reads_q <= '0;
      table_seen_q <= 1'b0;
      table_bit_q <= 1'b0;
      desc_q <= '0;
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      state_q <= state_d;
      serve_bus_q <= serve_bus_d;
      reads_q <= reads_d;
      table_seen_q <= table_seen_d;
      table_bit_q <= table_bit_d;
      desc_q <= desc_d;
      cmd_valid_q <= cmd_valid_d;
      cmd_q <= cmd_d;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // the rest of the configuration serves the message engine
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // checks
`ifndef SYNTHESIS
  // commands announced by the strobe and not yet handed over
  logic [1:0] owed_q;
  logic [1:0] owed_d;

  always_comb begin
    owed_d = owed_q - (cmd_valid_o ? 2'd1 : 2'd0);
    for (int bus = 0; bus < NumBuses; bus++) begin
      owed_d = owed_d + (supersede_o[bus] ? 2'd1 : 2'd0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  `EP_ASSERT(CommandAnnounced_A, cmd_valid_o |-> owed_q != '0)
  `EP_ASSERT(OwedBound_A, owed_q <= 2'd2)
  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_slot_check
    `EP_ASSERT(SlotFree_A, mine[bus] |-> !slot_valid_q[bus] || (serve_done && (serve_bus_q == bus)))
  end
  `EP_ASSERT(RamRequestHeld_A, ram_req_o.req && !ram_rsp_i.gnt |=> ram_req_o.req && $stable
                               (ram_req_o.addr))
  `EP_ASSERT(RamGrantWanted_A, ram_rsp_i.gnt |-> ram_req_o.req)
  `EP_ASSERT(RamReadOwed_A, ram_rsp_i.rvalid |-> reads_q != '0)
  `EP_ASSERT(ReadOnly_A, !ram_req_o.write)
  `EP_ASSERT(CommandPulse_A, cmd_valid_o |=> !cmd_valid_o)
  `EP_ASSERT(SecondIsNotMine_A, second_valid_o |-> !mine[second_o.bus])
  `EP_ASSERT_KNOWN(StrobeKnown_A, {supersede_o, cmd_valid_o, second_valid_o, ram_req_o.req})
  `EP_ASSERT_KNOWN(CommandKnown_A, cmd_valid_o ? cmd_o : '0)
  `EP_ASSERT_KNOWN(RamKnown_A, ram_req_o.req ? ram_req_o : '0)

  `EP_COVER(BothBuses_C, &mine)
  `EP_COVER(SecondCommand_C, second_valid_o)
  `EP_COVER(SenderOfBroadcast_C, cmd_valid_o && cmd_o.sender_of_broadcast)
  `EP_COVER(TableIllegal_C, serve_done && !forbidden && table_bit_d)
  `EP_COVER(FormIllegal_C, serve_done && forbidden)
  `EP_COVER(WaitingForOther_C, &slot_valid_q)
`endif

endmodule
