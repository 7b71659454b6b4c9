`include "ep_assert.svh"

module ep_rt_buf_data
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               begin_i,
    input  logic               transmit_i,
    input  word_addr_t         fixed_i,
    input  word_addr_t         offset_i,
    input  word_addr_t         mask_i,
    input  word_count_t        words_i,
    input  logic               stop_i,
    input  logic               rx_valid_i,
    input  logic        [15:0] rx_data_i,
    output logic               tx_valid_o,
    output logic        [15:0] tx_data_o,
    input  logic               tx_ready_i,
    output logic               first_write_o,
    output logic               busy_o,
    output ram_req_t           ram_req_o,
    input  logic               ram_gnt_i,
    input  logic               ram_rvalid_i,
    input  ram_data_t          ram_rdata_i
);

  logic               active_q;
  logic               active_d;
  logic               transmit_q;
  word_addr_t         fixed_q;
  word_addr_t         offset_q;
  word_addr_t         mask_q;
  word_count_t        words_q;
  word_count_t        index_q;
  word_count_t        index_d;
  ram_req_t           req_q;
  ram_req_t           req_d;
  logic               wait_q;
  logic               wait_d;
  logic        [ 1:0] lane_q;
  logic        [ 1:0] lane_d;
  logic               word_valid_q;
  logic               word_valid_d;
  logic        [15:0] word_q;
  logic        [15:0] word_d;

  word_addr_t         address;
  word_addr_t         next_address;
  word_addr_t         begin_address;
  logic               take;
  logic               more;

  // word k sits at fixed | ((offset + k) & mask); single and ping-pong use a full mask
  assign address = fixed_q | ((offset_q + WordAddrW'(index_q)) & mask_q);
  assign next_address = fixed_q | ((offset_q + WordAddrW'(index_q) + WordAddrW'(1)) & mask_q);
  assign begin_address = fixed_i | (offset_i & mask_i);

  assign take = tx_valid_o && tx_ready_i;
  assign more = (index_q + WordCountW'(1)) < words_q;

  always_comb begin
    active_d = active_q;
    index_d = index_q;
    req_d = req_q;
    wait_d = wait_q;
    lane_d = lane_q;
    word_valid_d = word_valid_q;
    word_d = word_q;

    if (ram_gnt_i) begin
      req_d.req = 1'b0;
      wait_d = !req_q.write;
    end

    // receive words, one lane write each
    if (active_q && !transmit_q && rx_valid_i) begin
      req_d.req = 1'b1;
      req_d.write = 1'b1;
      req_d.addr = address[WordAddrW-1:2];
      req_d.wdata = {RamLanes{rx_data_i}};
      req_d.lanes = RamLanes'(1) << address[1:0];
      index_d = index_q + WordCountW'(1);
    end

    // transmit words, the next one read as soon as this one is taken
    if (wait_q && ram_rvalid_i) begin
      wait_d = 1'b0;
      word_valid_d = active_q;
      word_d = ram_rdata_i[16*lane_q+:16];
    end
    if (take) begin
      word_valid_d = 1'b0;
      index_d = index_q + WordCountW'(1);
      if (more) begin
        req_d.req = 1'b1;
        req_d.write = 1'b0;
        req_d.addr = next_address[WordAddrW-1:2];
        lane_d = next_address[1:0];
      end
    end

    if (stop_i) begin
      active_d = 1'b0;
      word_valid_d = 1'b0;
      if (!req_q.write) begin
        req_d.req = 1'b0;
      end
    end

    if (begin_i) begin
      active_d = 1'b1;
      index_d = '0;
      word_valid_d = 1'b0;
      if (transmit_i) begin
        req_d.req = 1'b1;
        req_d.write = 1'b0;
        req_d.addr = begin_address[WordAddrW-1:2];
        lane_d = begin_address[1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      transmit_q <= 1'b0;
      fixed_q <= '0;
      offset_q <= '0;
      mask_q <= '0;
      words_q <= '0;
      index_q <= '0;
      req_q <= '0;
      wait_q <= 1'b0;
      lane_q <= '0;
      word_valid_q <= 1'b0;
      word_q <= '0;
    end else begin
      active_q <= active_d;
      index_q <= index_d;
      req_q <= req_d;
      wait_q <= wait_d;
      lane_q <= lane_d;
      word_valid_q <= word_valid_d;
      word_q <= word_d;
      if (begin_i) begin
        transmit_q <= transmit_i;
        fixed_q <= fixed_i;
        offset_q <= offset_i;
        mask_q <= mask_i;
        words_q <= words_i;
      end
    end
  end

  assign tx_valid_o = word_valid_q;
  assign tx_data_o = word_q;
  assign first_write_o = active_q && !transmit_q && rx_valid_i && (index_q == '0);
  assign busy_o = req_q.req && req_q.write;
  assign ram_req_o = req_q;

  `EP_ASSERT(RxOneWrite_A, rx_valid_i |-> !busy_o)
  `EP_ASSERT(RxInMessage_A, rx_valid_i |-> active_q && !transmit_q && (index_q < words_q))
  `EP_ASSERT(BeginQuiet_A, begin_i |-> !wait_q && !req_q.req)
  `EP_ASSERT(ReadReturns_A, ram_rvalid_i |-> wait_q)
  `EP_ASSERT(TxStable_A, tx_valid_o && !tx_ready_i && !stop_i |=> tx_valid_o && $stable(tx_data_o))
  `EP_ASSERT(TxKnown_A, tx_valid_o |-> !$isunknown(tx_data_o))
  `EP_COVER(RxWrapped_C, rx_valid_i && (mask_q != '1) && (address == fixed_q))

endmodule
